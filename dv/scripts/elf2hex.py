#!/usr/bin/env python3
"""Turn a program ELF into the memory model's image: 128-bit words for $readmemh."""
import argparse
import pathlib
import struct
import subprocess
import tempfile

MEMORY_BASE = 0x8000_0000
WORD_BYTES = 16


def load_address(elf):
    """Lowest physical address of a loaded segment with contents, where objcopy's binary starts."""
    data = pathlib.Path(elf).read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise SystemExit(f"elf2hex: {elf} is not a little-endian 64-bit ELF file")
    header_offset, = struct.unpack_from("<Q", data, 0x20)
    entry_size, count = struct.unpack_from("<HH", data, 0x36)
    lowest = None
    for index in range(count):
        kind, _, _, _, physical, file_size = struct.unpack_from("<IIQQQQ", data, header_offset + index * entry_size)
        if kind == 1 and file_size != 0 and (lowest is None or physical < lowest):
            lowest = physical
    if lowest is None or lowest < MEMORY_BASE or (lowest - MEMORY_BASE) % WORD_BYTES:
        raise SystemExit(f"elf2hex: {elf} is not loaded at a 16-byte boundary in main memory")
    return lowest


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

    # objcopy starts the binary at the lowest loaded address, so a program
    # linked above the memory base is placed by that address
    first = (load_address(args.elf) - MEMORY_BASE) // WORD_BYTES
    data += bytes(-len(data) % WORD_BYTES)
    lines = []
    skipped = True
    for index in range(len(data) // WORD_BYTES):
        word = data[index * WORD_BYTES:(index + 1) * WORD_BYTES]
        if not any(word):
            skipped = True
            continue
        if skipped:
            lines.append(f"@{first + index:x}")
            skipped = False
        lines.append(int.from_bytes(word, "little").to_bytes(WORD_BYTES, "big").hex())
    pathlib.Path(args.hex).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
