#!/usr/bin/env bash
set -euo pipefail

# every tool the flow calls must be on PATH
missing=0
for tool in make c++ perl python3 timeout verilator verilator_coverage slang sby yosys yosys-abc \
  yosys-smtbmc yices-smt2 bitwuzla poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH; tools/README.rst lists what the flow needs" >&2
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  exit 1
fi

verilator_version=$(verilator --version | awk '{print $2}')
if [ "$(printf '%s\n' 5.052 "$verilator_version" | sort -V | head -n 1)" != 5.052 ]; then
  echo "error: verilator on PATH is $verilator_version, and the flow needs 5.052 or newer" >&2
  exit 1
fi
