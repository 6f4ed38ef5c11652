#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))

from params import Params  # noqa: E402

# macros of the header that are helpers rather than register facts
HELPERS = {"BCR_REGS_H", "BCR_EST_CFG_VALUE"}


def list_tables(text):
    tables = []
    lines = text.splitlines()
    for number, line in enumerate(lines):
        if line.strip() != ".. list-table::":
            continue
        rows = []
        for body in lines[number + 1:]:
            if not body.strip() or body.lstrip().startswith(":"):
                if rows and not body.strip():
                    break
                continue
            if body.startswith("   * -"):
                rows.append([body[6:].strip()])
            elif body.startswith("     -"):
                rows[-1].append(body[6:].strip())
            elif body.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + body.strip()).strip()
            else:
                break
        tables.append(rows)
    return tables


def find_table(tables, header):
    found = [rows for rows in tables if rows and rows[0][:len(header)] == header]
    if len(found) != 1:
        sys.exit(f"error: {len(found)} tables with the header {header} in the specification")
    return found[0][1:]


def number(text):
    return int(text.replace("_", ""), 0)


def bit_range(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        sys.exit(f"error: bits '{text}' not understood")
    high = int(match.group(1))
    return high, int(match.group(2) or high)


def spec_registers(rows):
    registers, current = [], None
    for row in rows:
        offset, name, access, bits, field, reset, text = row
        if offset:
            match = re.fullmatch(r"(0x[0-9A-Fa-f]+)( \+ 4i)?", offset)
            if not match or not re.fullmatch(r"[A-Z_0-9]+i?", name):
                sys.exit(f"error: register row {row} not understood")
            count = 1
            if match.group(2):
                span = re.search(r"\(i = 0 to (\d+)\)", text)
                if not name.endswith("i") or not span:
                    sys.exit(f"error: register array row {row} not understood")
                name, count = name[:-1], int(span.group(1)) + 1
            current = dict(name=name, offset=number(match.group(1)), count=count, access=access,
                           fields=[])
            registers.append(current)
        if current is None:
            sys.exit(f"error: field row {row} before any register")
        high, low = bit_range(bits)
        current["fields"].append(dict(name=field, high=high, low=low, reset=number(reset)))
    return registers


def expectations(spec, params):
    tables = list_tables(spec.read_text())
    registers = spec_registers(find_table(
        tables, ["offset", "register", "access", "bits", "field", "reset", "description"]))
    counters = find_table(tables, ["offset", "counter", "counts"])
    sideband = find_table(tables, ["bits (production)", "field", "meaning"])
    expect = {}

    for register in registers:
        name, fields = register["name"], register["fields"]
        if register["count"] == 1:
            expect[f"BCR_{name}"] = register["offset"]
        else:
            for index in (0, 1, register["count"] - 1):
                expect[f"BCR_{name}({index})"] = register["offset"] + 4 * index
        reset = 0
        for field in fields:
            width = field["high"] - field["low"] + 1
            mask = ((1 << width) - 1) << field["low"]
            if field["reset"] >> width:
                sys.exit(f"error: reset of {name}.{field['name']} does not fit its bits")
            if reset & mask or mask >> 32:
                sys.exit(f"error: field {name}.{field['name']} overlaps or passes bit 31")
            reset |= field["reset"] << field["low"]
            if width == 32:
                continue
            if width == 1:
                expect[f"BCR_{name}_{field['name']}"] = mask
            else:
                expect[f"BCR_{name}_{field['name']}_SHIFT"] = field["low"]
                expect[f"BCR_{name}_{field['name']}_MASK"] = mask
        expect[f"BCR_{name}_RESET"] = reset
        register["reset"] = reset

    for offset, name, _ in counters:
        expect[f"BCR_{name}"] = number(offset)

    sideband_bits = {}
    for bits, field, meaning in sideband:
        name = field.strip("`")
        if name == "reserved":
            continue
        sideband_bits[name] = bit_range(bits)
        expect[f"BCR_TUSER_{name.upper()}_LSB"] = sideband_bits[name][1]
        if name == "reason":
            for value, word in re.findall(r"(\d+) (\w+)", meaning):
                expect[f"BCR_REASON_{word.upper()}"] = int(value)

    # the reference model takes its ID and reset values from its own parameters
    by_name = {register["name"]: register for register in registers}
    expect["BCR_ID_VALUE"] = by_name["ID"]["reset"]
    model = {"ID": params.id_value,
             "EST_CFG": params.n_reset | (params.m_reset << 16),
             "QUAL_THR": params.thr_reset,
             "CPE_CFG": params.l_reset,
             "SYNC_CFG": params.sync_thr_reset << 8}
    problems = []
    low = 0
    for name, width in params.tuser_fields():
        if sideband_bits.get(name) != (low + width - 1, low):
            problems.append(f"reference model tuser field {name} at {low + width - 1}:{low}, "
                            f"specification {sideband_bits.get(name)}")
        low += width
    problems += [f"reference model {name} reset 0x{value:08x}, specification "
                f"0x{by_name[name]['reset']:08x}"
                for name, value in model.items() if by_name[name]["reset"] != value]
    return expect, problems


def header_values(header, names, compiler):
    with tempfile.TemporaryDirectory() as folder:
        defined = subprocess.run([compiler, "-std=c99", "-dM", "-E", str(header)],
                                 capture_output=True, text=True)
        if defined.returncode:
            sys.exit(f"error: the header does not preprocess\n{defined.stderr}")
        macros = set(re.findall(r"(?m)^#define (BCR_\w+)", defined.stdout))
        wanted = [name for name in names if name.split("(")[0] in macros]
        source = Path(folder) / "probe.c"
        lines = ["#include <stdio.h>", f'#include "{header.resolve()}"', "int main(void) {"]
        lines += [f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));'
                  for name in wanted]
        lines += ["  return 0;", "}"]
        source.write_text("\n".join(lines) + "\n")
        binary = Path(folder) / "probe"
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                str(source), "-o", str(binary)], capture_output=True, text=True)
        if build.returncode:
            sys.exit(f"error: the header probe does not compile\n{build.stderr}")
        run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values, macros


def main():
    parser = argparse.ArgumentParser(
        description="Compare the C register header with the register map of the specification.")
    parser.add_argument("--spec", type=Path, default=ROOT / "doc/interface.rst")
    parser.add_argument("--header", type=Path, default=ROOT / "include/bcr_regs.h")
    parser.add_argument("--cc", default=os.environ.get("CC", "gcc"))
    args = parser.parse_args()

    if not shutil.which(args.cc):
        sys.exit(f"error: no C compiler {args.cc}")
    expect, problems = expectations(args.spec, Params())
    values, macros = header_values(args.header, sorted(expect), args.cc)
    for name, value in sorted(expect.items()):
        if name not in values:
            problems.append(f"{name} missing from the header")
        elif values[name] != value:
            problems.append(f"{name} is 0x{values[name]:x}, specification 0x{value:x}")
    known = {name.split("(")[0] for name in expect} | HELPERS
    problems += [f"{name} is not in the specification" for name in sorted(macros - known)]

    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{'FAIL' if problems else 'PASS'} header checks={len(expect)} problems={len(problems)}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
