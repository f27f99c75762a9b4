#!/usr/bin/env bash
set -euo pipefail

export HOME="${HOME:-/tmp}"
[ -d "$HOME" ] || HOME=/tmp
export DEBIAN_FRONTEND=noninteractive

# ASSEMBLER, LINKER AND DEVICE-TREE COMPILER
# Spike builds its device tree with dtc at start-up and stops without it.
if ! command -v riscv64-unknown-elf-as >/dev/null || ! command -v dtc >/dev/null; then
  apt-get update
  apt-get install -y binutils-riscv64-unknown-elf device-tree-compiler
fi

# SPIKE
python3 -m pip install --quiet --disable-pip-version-check --root-user-action=ignore \
  spike==0.0.5.dev20

# CHECK
for tool in riscv64-unknown-elf-as riscv64-unknown-elf-ld dtc spike; do
  command -v "$tool" >/dev/null || { echo "setup: $tool not found" >&2; exit 1; }
done
