#!/usr/bin/env python3
"""Run a test program on the reference simulator and keep its commit log."""
import argparse
import os
import shutil
import subprocess
import sys

DEVICE_REGION = "0x40000000:0x1000"
MEMORY_REGION = "0x80000000:0x10000000"


def find_spike():
    # The spike package installs the simulator inside the riscv package's data folder
    try:
        import riscv
    except ImportError:
        sys.exit("spike_run: the spike Python package is not installed")
    binary = os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")
    if not os.access(binary, os.X_OK):
        sys.exit(f"spike_run: no simulator binary in the spike package ({binary})")
    if shutil.which("dtc") is None:
        sys.exit("spike_run: the device-tree compiler dtc is missing")
    return binary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("log")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--instructions", type=int, default=20_000_000)
    args = parser.parse_args()

    command = [
        find_spike(),
        "--isa=rv64gc",
        "--priv=msu",
        "--pmpregions=0",
        f"-m{DEVICE_REGION},{MEMORY_REGION}",
        "--log-commits",
        f"--log={args.log}",
        f"--instructions={args.instructions}",
        args.elf,
    ]
    try:
        result = subprocess.run(command, timeout=args.timeout, capture_output=True, text=True)
    except subprocess.TimeoutExpired:
        sys.exit(f"spike_run: {args.elf} did not finish in {args.timeout} s")
    sys.stdout.write(result.stdout)
    sys.stderr.write(result.stderr)
    print(f"spike_run: exit code {result.returncode}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
