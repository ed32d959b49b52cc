#!/usr/bin/env python3
"""Turn a program ELF into the memory model's image: 128-bit words for $readmemh."""
import argparse
import pathlib
import subprocess
import tempfile

MEMORY_BASE = 0x8000_0000
WORD_BYTES = 16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("hex")
    parser.add_argument("--objcopy", default="riscv64-unknown-elf-objcopy")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as folder:
        binary = pathlib.Path(folder) / "image.bin"
        subprocess.run([args.objcopy, "-O", "binary", args.elf, str(binary)], check=True)
        data = binary.read_bytes()

    # objcopy starts the binary at the lowest loaded address, the boot address
    data += bytes(-len(data) % WORD_BYTES)
    lines = []
    skipped = True
    for index in range(len(data) // WORD_BYTES):
        word = data[index * WORD_BYTES:(index + 1) * WORD_BYTES]
        if not any(word):
            skipped = True
            continue
        if skipped:
            lines.append(f"@{index:x}")
            skipped = False
        lines.append(int.from_bytes(word, "little").to_bytes(WORD_BYTES, "big").hex())
    pathlib.Path(args.hex).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
