#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(ROOT / "dv/eq/model"))

from check_header import bit_range, find_table, header_values, list_tables, number  # noqa: E402
from eqparams import EqParams  # noqa: E402

PREFIX = "BCR_EQ_"
HELPERS = {"BCR_EQ_REGS_H"}

# table commands by the verb the register table gives them
TABLE_OPS = {"reads": "READ", "writes": "WRITE", "marks": "INVAL"}


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def field_macros(expect, name, fields):
    for field, high, low in fields:
        stem = f"{PREFIX}{name}_{field}_" if field else f"{PREFIX}{name}_"
        expect[stem + "SHIFT"] = low
        expect[stem + "MASK"] = mask_of(high, low)


def parse_bits(name, text):
    # "31:0", "7:0", "0" or named fields such as "15:0 T, 20:16 M"
    fields = []
    for part in text.split(","):
        match = re.fullmatch(r"(\d+(?::\d+)?)(?: (\w+))?", part.strip())
        if not match:
            sys.exit(f"error: bits '{text}' of {name} not understood")
        high, low = bit_range(match.group(1))
        fields.append(((match.group(2) or "").upper(), high, low))
    return fields


def parse_reset(name, text, fields):
    if text in ("", "none"):
        return None
    if re.fullmatch(r"0x[0-9A-Fa-f_]+|\d+", text):
        return number(text)
    value = 0
    positions = {field: low for field, _, low in fields}
    for part in text.split(","):
        match = re.fullmatch(r"(\w+) (0x[0-9A-Fa-f_]+|\d+)", part.strip())
        if not match or match.group(1).upper() not in positions:
            sys.exit(f"error: reset '{text}' of {name} not understood")
        value |= number(match.group(2)) << positions[match.group(1).upper()]
    return value


def registers(rows, params, expect, resets):
    for row in rows:
        if len(row) != 6:
            sys.exit(f"error: register row {row} not understood")
        offset, name, access, bits, reset, text = row
        fields = parse_bits(name, bits)
        whole = fields == [("", 31, 0)]
        single = re.fullmatch(r"0x[0-9A-Fa-f]+", offset)
        span = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", offset)
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ 4w", offset)
        banked = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) b \+ 4w", offset)
        if access not in ("RO", "RW", "W1C"):
            sys.exit(f"error: access '{access}' of {name} not understood")

        if single:
            if not re.fullmatch(r"[A-Z_0-9]+", name):
                sys.exit(f"error: register name '{name}' not understood")
            expect[PREFIX + name] = number(offset)
            if not whole:
                field_macros(expect, name, fields)
            if name == "PARAMS":
                found = re.findall(r"([A-Z_]+(?:/\d+)?) in (\d+):(\d+)", text)
                if not found:
                    sys.exit("error: PARAMS fields not found")
                field_macros(expect, name, [(field.replace("/", "_DIV"), int(high), int(low))
                                            for field, high, low in found])
            if name == "TBL_CMD":
                ops = re.findall(r"(\d) (reads|writes|marks)", text)
                if len(ops) != 3:
                    sys.exit("error: table commands not found")
                for value, verb in ops:
                    expect[f"{PREFIX}TBL_OP_{TABLE_OPS[verb]}"] = int(value)
            value = parse_reset(name, reset, fields)
            if value is not None:
                expect[f"{PREFIX}{name}_RESET"] = value
                resets[name] = value
        elif span:
            names = re.match(r"([A-Z_, ]+), in that order", text)
            if not names:
                sys.exit(f"error: counter names of {offset} not found")
            names = [item.strip() for item in names.group(1).split(",")]
            start, end = number(span.group(1)), number(span.group(2))
            if (end - start) // 4 + 1 != len(names):
                sys.exit(f"error: {len(names)} counters in {offset}")
            for index, counter in enumerate(names):
                expect[PREFIX + counter] = start + 4 * index
            expect[PREFIX + "COUNTER_RESET"] = parse_reset(name, reset, fields)
        elif array:
            count = re.search(r"w = 0 to (\w+)-1 \((\d+)\)", text)
            if not count:
                sys.exit(f"error: word range of {name} not found")
            words = int(count.group(2))
            if words != getattr(params, count.group(1).lower()):
                sys.exit(f"error: {name} has {words} words, the model {count.group(1)} differs")
            base = number(array.group(1))
            for word in (0, 1, words - 1):
                expect[f"{PREFIX}{name}({word})"] = base + 4 * word
            expect[f"{PREFIX}{count.group(1)}"] = words
            value = parse_reset(name, reset, fields)
            if value is not None:
                expect[f"{PREFIX}{name}_RESET"] = value
        elif banked:
            count = re.search(r"w = 0 to T_MAX/(\d+)-1", text)
            layout = re.search(r"symbol (\d+)w\+s in bits (\d+)s\+(\d+):(\d+)s", text)
            if not count or not layout:
                sys.exit(f"error: word range or layout of {name} not found")
            words = params.t_max // int(count.group(1))
            base, stride = number(banked.group(1)), number(banked.group(2))
            for bank, word in ((0, 0), (0, 1), (1, 0), (1, words - 1)):
                expect[f"{PREFIX}{name}({bank},{word})"] = base + stride * bank + 4 * word
            expect[f"{PREFIX}TRAIN_WORDS"] = words
            value = parse_reset(name, reset, fields)
            if value is not None:
                expect[f"{PREFIX}{name}_RESET"] = value
            width = int(layout.group(3)) + 1
            step = int(layout.group(2))
            if int(layout.group(4)) != step or width != step:
                sys.exit(f"error: symbol layout of {name} not understood")
            for symbol in (0, 1, int(layout.group(1)) - 1):
                expect[f"{PREFIX}{name}_SYM_SHIFT({symbol})"] = step * symbol
                expect[f"{PREFIX}{name}_SYM_MASK({symbol})"] = ((1 << width) - 1) << (step * symbol)
        else:
            sys.exit(f"error: offset '{offset}' of {name} not understood")


def status_bits(text, expect):
    match = re.search(r"STATUS and IRQ_EN bits: (.*?)\.\s", text, re.S)
    if not match:
        sys.exit("error: STATUS bits not found")
    found = re.findall(r"(\d+) ([A-Z_]+)", match.group(1))
    if not found:
        sys.exit("error: STATUS bits not understood")
    for bit, name in found:
        expect[f"{PREFIX}STATUS_{name}"] = 1 << int(bit)
    return [name for _, name in found]


def record(rows, expect):
    fields = []
    for bits, field, meaning in rows:
        name = field.strip("`")
        if name == "reserved":
            continue
        high, low = bit_range(bits)
        expect[f"{PREFIX}REC_{name.upper()}_LSB"] = low
        expect[f"{PREFIX}REC_{name.upper()}_WIDTH"] = high - low + 1
        fields.append((name, high - low + 1))
        if name in ("reason", "kind"):
            values = re.findall(r"(\d+) (\w+)", meaning)
            if not values:
                sys.exit(f"error: values of the record field {name} not found")
            for value, word in values:
                expect[f"{PREFIX}{name.upper()}_{word.upper()}"] = int(value)
    return fields


def expectations(spec, params):
    text = spec.read_text()
    tables = list_tables(text)
    expect, resets = {}, {}
    registers(find_table(tables, ["offset", "register", "access", "bits", "reset",
                                  "description"]), params, expect, resets)
    status_bits(text, expect)
    rec_fields = record(find_table(tables, ["bits (production)", "field", "meaning"]), expect)

    # the reference model takes its ID, resets and record layout from its own parameters
    problems = []
    model = {"ID": params.id_value,
             "TRAIN": params.t_reset | (params.eq_m_reset << 16),
             "AMP": params.amp_reset,
             "LAMBDA": params.lambda_reset,
             "THR": params.eq_thr_reset}
    problems += [f"reference model {name} reset 0x{value:08x}, specification "
                 f"0x{resets.get(name, -1):08x}"
                 for name, value in model.items() if resets.get(name) != value]
    if rec_fields != list(params.rec_fields):
        problems.append(f"reference model record fields {params.rec_fields}, specification "
                        f"{rec_fields}")
    return expect, problems


def main():
    parser = argparse.ArgumentParser(
        description="Compare the Bursa-EQ register header with the register map of its "
                    "specification.")
    parser.add_argument("--spec", type=Path, default=ROOT / "doc/eq_interface.rst")
    parser.add_argument("--header", type=Path, default=ROOT / "include/bcr_eq_regs.h")
    parser.add_argument("--cc", default=os.environ.get("CC", "gcc"))
    args = parser.parse_args()

    if not shutil.which(args.cc):
        sys.exit(f"error: no C compiler {args.cc}")
    expect, problems = expectations(args.spec, EqParams())
    values, macros = header_values(args.header, sorted(expect), args.cc)
    for name, value in sorted(expect.items()):
        if name not in values:
            problems.append(f"{name} missing from the header")
        elif values[name] != value:
            problems.append(f"{name} is 0x{values[name]:x}, specification 0x{value:x}")
    macros = {name for name in macros if name.startswith(PREFIX)}
    known = {name.split("(")[0] for name in expect} | HELPERS
    problems += [f"{name} is not in the specification" for name in sorted(macros - known)]

    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{'FAIL' if problems else 'PASS'} header checks={len(expect)} problems={len(problems)}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
