#!/usr/bin/env python3
import argparse
import csv
import random
import re
import shlex
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "table.csv"
PACKAGES = ("bcr_pkg.sv", "bcr_sincos_pkg.sv", "bcr_xcorr_pkg.sv", "bcr_solve_pkg.sv")

# unit, its sources and the test a row names until one is chosen for it
UNITS = {
    "bcr_ingress": (("bcr_ingress.sv", "bcr_delay_line.sv"), "unit/ingress/random_1"),
    "bcr_pow4": (("bcr_pow4.sv", "bcr_xcorr_csa.sv", "bcr_xcorr_acc.sv"), "unit/xcorr/basic"),
    "bcr_xcorr": (("bcr_xcorr.sv", "bcr_xcorr_mac.sv"), "unit/xcorr/basic"),
    "bcr_solve": (("bcr_solve.sv", "bcr_solve_dot.sv", "bcr_solve_fifo.sv", "bcr_solve_pass.sv",
                   "bcr_solve_queue.sv", "bcr_cordic.sv"), "unit/solve/mixed_1"),
    "bcr_nco": (("bcr_nco.sv", "bcr_nco_lut.sv", "bcr_nco_phase.sv", "bcr_nco_rot.sv"),
                "unit/nco/random"),
    "bcr_cpe": (("bcr_cpe.sv", "bcr_cpe_cordic.sv", "bcr_cpe_delay.sv", "bcr_cpe_pow4.sv",
                 "bcr_cpe_track.sv", "bcr_cpe_wsum.sv"), "unit/cpe/mixed"),
    "bcr_sync": (("bcr_sync.sv", "bcr_sync_corr.sv"), "unit/sync/mixed"),
    "bcr_egress": (("bcr_egress.sv", "bcr_egress_slots.sv"), "unit/egress/random"),
    "bcr_regs": (("bcr_regs.sv",), "top/apb_regs"),
}

# the fixed list, in the order the draw offers them
OPERATORS = ("invert", "logic", "compare", "constant", "complement", "zero", "one", "arith",
             "drop")

CONTROL_NAME = re.compile(
    r"(^|_)(state|count|cnt|ptr|addr|index|idx|seq|level|credit|pending|occupancy|slot|sel|"
    r"valid|ready|en|we|owed|open|busy|full|empty|ev|lanes)(_|$)|(^|_)(wr|rd)(_r)?$")

KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "assign", "automatic", "begin", "bit",
    "case", "casez", "casex", "default", "else", "end", "endcase", "endfunction", "endgenerate",
    "endmodule", "for", "function", "generate", "genvar", "if", "import", "initial", "inside",
    "input", "int", "integer", "localparam", "logic", "module", "negedge", "output", "parameter",
    "posedge", "priority", "reg", "return", "signed", "typedef", "unique", "unique0", "unsigned",
    "void", "wire", "inout", "var", "const", "struct", "packed", "enum", "property", "sequence",
    "assert", "assume", "cover", "endproperty", "endsequence",
}
DECL_WORDS = {"logic", "bit", "reg", "wire", "int", "integer", "localparam", "parameter",
              "typedef", "genvar", "var", "const", "input", "output", "inout"}
CHECK_WORDS = {"assert", "assume", "cover", "restrict"}

OPERATORS_BY_LENGTH = [
    "<<<=", ">>>=", "<<<", ">>>", "===", "!==", "==?", "!=?", "<<=", ">>=", "->", "&&", "||",
    "==", "!=", "<=", ">=", "<<", ">>", "++", "--", "+:", "-:", "::", "**", "~&", "~|", "~^",
    "^~", "+=", "-=", "|=", "&=", "^=",
]
TOKEN_RE = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<string>\"(?:\\.|[^\"\\])*\")"
    r"|(?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+"
    r"|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)"
    r"|(?P<name>[$`]?[A-Za-z_][\w$]*)"
    r"|(?P<op>" + "|".join(re.escape(op) for op in OPERATORS_BY_LENGTH) + r"|.)"
)
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}
COMPARE = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
TERM_OPS = {"+", "-", "&&", "||", "&", "|", "^"}
TERMINATORS = {")", "]", "}", ";", ",", "?", ":"}


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    depth: int = 0
    brace: int = 0


@dataclass
class Site:
    operator: str
    new: str


@dataclass
class Line:
    unit: str
    file: str
    number: int
    text: str
    role: str
    target: str = ""
    block: int = 0
    owner: str = ""
    head: str = ""
    kind: str = ""
    sites: list = field(default_factory=list)


@dataclass
class Names:
    shapes: dict = field(default_factory=dict)
    member_bits: set = field(default_factory=set)
    constants: set = field(default_factory=set)
    vector_types: set = field(default_factory=set)
    bit_types: set = field(default_factory=set)
    outputs: set = field(default_factory=set)


# tokens

def tokenize(text):
    tokens = []
    depth = brace = 0
    for match in TOKEN_RE.finditer(text):
        kind = match.lastgroup
        if kind == "space":
            continue
        value = match.group()
        if kind == "op" and value in CLOSE:
            depth -= 1
            brace -= value == "}"
        tokens.append(Token(kind, value, match.start(), match.end(), depth, brace))
        if kind == "op" and value in OPEN:
            depth += 1
            brace += value == "{"
    return tokens


def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
                continue
            char = line[index]
            if char == '"':
                end = index + 1
                while end < len(line) and line[end] != '"':
                    end += 2 if line[end] == "\\" else 1
                out.append(line[index:end + 1])
                index = end + 1
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            else:
                out.append(char)
                index += 1
        code.append("".join(out).rstrip())
    return code


def match_close(tokens, index):
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position].text in OPEN:
            depth += 1
        elif tokens[position].text in CLOSE:
            depth -= 1
            if depth == 0:
                return position
    return None


def match_open(tokens, index):
    depth = 0
    for position in range(index, -1, -1):
        if tokens[position].text in CLOSE:
            depth += 1
        elif tokens[position].text in OPEN:
            depth -= 1
            if depth == 0:
                return position
    return None


def paren_balance(tokens):
    return sum((token.text in OPEN) - (token.text in CLOSE) for token in tokens
               if token.kind == "op")


def has_end(tokens, depth_before):
    depth = depth_before
    for token in tokens:
        if token.text in OPEN:
            depth += 1
        elif token.text in CLOSE:
            depth -= 1
        elif token.text == ";" and depth == 0:
            return True
    return False


# declarations

def declaration_names(tokens):
    index = 0
    while index < len(tokens) and tokens[index].text in ("input", "output", "inout", "var",
                                                           "const", "automatic"):
        index += 1
    if index >= len(tokens):
        return None, 0, []
    type_token = tokens[index]
    index += 1
    if index < len(tokens) and tokens[index].text == "::":
        index += 2
        type_token = tokens[index - 1]
    while index < len(tokens) and tokens[index].text in ("signed", "unsigned"):
        index += 1
    packed = 0
    while index < len(tokens) and tokens[index].text == "[":
        close = match_close(tokens, index)
        if close is None:
            return None, 0, []
        index = close + 1
        packed += 1
    if type_token.kind == "name" and type_token.text not in KEYWORDS and index < len(tokens) \
            and tokens[index].kind != "name":
        # a port or variable of an implicit logic type
        return None, 0, []
    declared = []
    depth = 0
    expect = True
    for token in tokens[index:]:
        if token.text in OPEN:
            if depth == 0 and token.text == "[" and declared and not expect:
                declared[-1][1] += 1
            depth += 1
        elif token.text in CLOSE:
            depth -= 1
        elif depth == 0 and token.text == ",":
            expect = True
        elif depth == 0 and token.text in ("=", ";"):
            expect = False
        elif depth == 0 and expect and token.kind == "name":
            declared.append([token.text, 0])
            expect = False
    return type_token.text, packed, declared


def is_declaration(tokens):
    if not tokens:
        return False
    first = tokens[0]
    if first.text in DECL_WORDS:
        return True
    if first.kind != "name" or first.text in KEYWORDS:
        return False
    index = 1
    if index < len(tokens) and tokens[index].text == "::":
        index += 2
    while index < len(tokens) and tokens[index].text in ("signed", "unsigned"):
        index += 1
    while index < len(tokens) and tokens[index].text == "[":
        close = match_close(tokens, index)
        if close is None:
            return False
        index = close + 1
    return index < len(tokens) and tokens[index].kind == "name" \
        and tokens[index].text not in KEYWORDS


def learn_names(code, names, in_struct_lines):
    for number, text in enumerate(code):
        tokens = tokenize(text)
        if not tokens:
            continue
        if tokens[0].text in ("localparam", "parameter") or (
                len(tokens) > 1 and tokens[0].text == "," and tokens[1].text == "parameter"):
            for token_index, token in enumerate(tokens):
                if token.kind == "name" and token_index + 1 < len(tokens) \
                        and tokens[token_index + 1].text == "=":
                    names.constants.add(token.text)
            continue
        if tokens[0].text == "typedef":
            match = re.match(r"\s*typedef\s+(logic|bit)\s*(signed\s*)?(\[[^;]*\])?\s*(\w+)\s*;",
                             text)
            if match:
                (names.vector_types if match.group(3) else names.bit_types).add(match.group(4))
            continue
        if not is_declaration(tokens) and tokens[0].text not in ("input", "output"):
            continue
        type_name, packed, declared = declaration_names(tokens)
        if type_name is None:
            continue
        if type_name in ("logic", "bit", "reg", "wire", "input", "output"):
            width = "vector" if packed else "one"
        elif type_name in names.vector_types:
            width, packed = "vector", packed + 1
        elif type_name in names.bit_types:
            width = "vector" if packed else "one"
        else:
            width = ""
        if tokens[0].text == "output":
            names.outputs.update(name for name, _ in declared)
        for name, unpacked in declared:
            if number in in_struct_lines:
                if width == "one":
                    names.member_bits.add(name)
            elif width:
                names.shapes[name] = (packed, unpacked)


# line roles

def scan(path, unit):
    raw = path.read_text().splitlines()
    code = strip_comments(raw)
    lines = []
    struct_lines = set()
    check_lines = set()
    read_lines = set()
    functions = {}

    mode = None
    depth = 0
    block = 0
    block_depth = 0
    directive_depth = 0
    statement = None
    head = ""
    after_check = False
    header_open = False
    for index, text in enumerate(code):
        number = index + 1
        stripped = text.strip()
        tokens = tokenize(text)

        # check-only regions
        if directive_depth:
            check_lines.add(index)
            if stripped.startswith(("`ifdef", "`ifndef")):
                directive_depth += 1
            elif stripped.startswith("`endif"):
                directive_depth -= 1
            continue
        if re.match(r"`(ifdef\s+FORMAL|ifndef\s+SYNTHESIS)\b", stripped):
            directive_depth = 1
            check_lines.add(index)
            continue
        if stripped.startswith("`"):
            continue
        if not tokens:
            continue

        if mode == "property":
            check_lines.add(index)
            if tokens[0].text in ("endproperty", "endsequence"):
                mode = None
            continue
        if mode == "initial":
            check_lines.add(index)
            for token in tokens:
                if token.text in ("begin", "case"):
                    block_depth += 1
                elif token.text in ("end", "endcase"):
                    block_depth -= 1
            if block_depth <= 0:
                mode = None
            continue
        if mode in ("skip", "check", "header", "struct", "instance"):
            if mode == "instance":
                read_lines.add(index)
            if mode == "check":
                check_lines.add(index)
            if mode == "struct":
                struct_lines.add(index)
            if mode == "header" and not header_open:
                header_open = any(token.text == "(" for token in tokens)
                if not header_open:
                    depth = 0
                    continue
            if has_end(tokens, depth):
                mode = None
                depth = 0
                after_check = index in check_lines
            else:
                depth += paren_balance(tokens)
            continue
        if after_check and tokens[0].text == "else":
            check_lines.add(index)
            if not has_end(tokens, 0):
                mode, depth = "check", paren_balance(tokens)
            continue
        after_check = False

        first = tokens[0].text
        if first.startswith("always") or first in ("assign", "function"):
            block += 1
        if first in ("property", "sequence"):
            mode = "property"
            check_lines.add(index)
            continue
        if first == "initial":
            check_lines.add(index)
            if any(token.text == "begin" for token in tokens):
                mode, block_depth = "initial", 0
                for token in tokens:
                    block_depth += token.text in ("begin", "case")
                    block_depth -= token.text in ("end", "endcase")
                if block_depth <= 0:
                    mode = None
            elif not has_end(tokens, 0):
                mode, depth = "check", paren_balance(tokens)
            continue
        labelled = len(tokens) > 2 and tokens[0].kind == "name" and tokens[1].text == ":"
        if first in CHECK_WORDS or (labelled and tokens[2].text in CHECK_WORDS) or (
                len(tokens) == 2 and tokens[1].text == ":" and tokens[0].kind == "name"
                and next_code(code, index).startswith(tuple(CHECK_WORDS))):
            check_lines.add(index)
            if len(tokens) > 2 and not has_end(tokens, 0):
                mode, depth = "check", paren_balance(tokens)
            after_check = len(tokens) > 2 and has_end(tokens, 0)
            continue
        if first == "module":
            mode, depth, header_open = "header", 0, any(token.text == "(" for token in tokens)
            if header_open and has_end(tokens, 0):
                mode = None
            elif header_open:
                depth = paren_balance(tokens)
            continue
        if first == "typedef":
            struct = any(token.text == "{" for token in tokens)
            if not has_end(tokens, 0):
                mode, depth = ("struct" if struct else "skip"), paren_balance(tokens)
            continue
        if first == "function":
            called = [token.text for position, token in enumerate(tokens[:-1])
                      if token.kind == "name" and tokens[position + 1].text == "("]
            if called:
                functions[block] = called[0]
            if not has_end(tokens, 0):
                mode, depth = "skip", paren_balance(tokens)
            continue
        if first == "for" or (first in ("end", "else") and any(t.text == "for" for t in tokens)):
            continue
        if is_declaration(tokens) or first == "import":
            if not has_end(tokens, 0):
                mode, depth = "skip", paren_balance(tokens)
            continue
        instance = tokens[0].kind == "name" and first not in KEYWORDS and len(tokens) > 1 and (
            tokens[1].text == "#" or (tokens[1].kind == "name" and len(tokens) > 2
                                      and tokens[2].text == "("))
        if instance:
            read_lines.add(index)
            if not has_end(tokens, 0):
                mode, depth = "instance", paren_balance(tokens)
            continue

        # statements
        if statement is not None:
            lines.append(Line(unit, path.name, number, text, "continuation", statement, block,
                              head=head))
            depth += paren_balance(tokens)
            if has_end(tokens, depth - paren_balance(tokens)) or (
                    statement == "(condition)" and depth <= 0):
                statement = None
                depth = 0
            continue
        words = [token.text for token in tokens]
        if "if" in words or first in ("case", "unique", "priority", "casez"):
            position = words.index("if") if "if" in words else words.index("(") - 1
            open_index = position + 1
            close = match_close(tokens, open_index)
            if close is None:
                statement = "(condition)"
                depth = paren_balance(tokens[open_index:])
            lines.append(Line(unit, path.name, number, text, "condition", "(condition)", block))
            continue
        if is_structure(tokens):
            continue
        target = statement_target(tokens)
        lines.append(Line(unit, path.name, number, text, "statement", target, block))
        if not has_end(tokens, 0) and not words[-1] == "begin":
            statement, head = target, text
            depth = paren_balance(tokens)
    for line in lines:
        line.owner = functions.get(line.block, line.target.split(".")[0])
    return lines, read_lines, struct_lines, code


def is_structure(tokens):
    if tokens[0].text.startswith("always"):
        return True
    words = [token.text for token in tokens]
    for index, word in enumerate(words):
        if word in ("begin", "end", "else", "endcase", "endmodule", "endfunction", "generate",
                    "endgenerate", "default", ":"):
            continue
        if index > 0 and words[index - 1] == ":" and tokens[index].kind == "name":
            continue
        return False
    return True


def next_code(code, index):
    for text in code[index + 1:]:
        if text.strip():
            return text.strip()
    return ""


def statement_target(tokens):
    index = 0
    if tokens[0].text in ("assign", "return"):
        if tokens[0].text == "return":
            return "(return)"
        index = 1
    # a case item label comes first
    for position, token in enumerate(tokens):
        if token.depth == 0 and token.text in ("=", "<=", "?"):
            break
        if token.depth == 0 and token.text == ":":
            index = position + 1
            if index < len(tokens) and tokens[index].text == "return":
                return "(return)"
            if index < len(tokens) and tokens[index].text == "begin":
                return "(label)"
            break
    chain = []
    while index < len(tokens):
        token = tokens[index]
        if token.kind == "name":
            chain.append(token.text)
        elif token.text == "[":
            close = match_close(tokens, index)
            if close is None:
                break
            index = close
        elif token.text != ".":
            break
        index += 1
    return ".".join(chain) if chain else "(label)"


# operator sites

def read_region(tokens, role):
    if role in ("continuation", "condition"):
        return 0
    for index, token in enumerate(tokens):
        if token.depth == 0 and token.kind == "op" and token.text in ("=", "<="):
            return index + 1
        if token.text == "return":
            return index + 1
    return len(tokens)


def label_end(tokens):
    for index, token in enumerate(tokens):
        if token.depth == 0 and token.text == ":":
            return index
        if token.depth == 0 and token.text in ("=", "<=", "?"):
            return None
    return None


def is_operand_end(token):
    return token.kind in ("name", "number") or token.text in CLOSE


def primary_end(tokens, index):
    position = index
    while position + 1 < len(tokens):
        following = tokens[position + 1]
        if following.text == "[":
            close = match_close(tokens, position + 1)
            if close is None:
                return None
            position = close
        elif following.text == "." and position + 2 < len(tokens) \
                and tokens[position + 2].kind == "name":
            position += 2
        else:
            break
    return position


def operand_end(tokens, index):
    token = tokens[index]
    if token.text == "(":
        return match_close(tokens, index)
    following = tokens[index + 1] if index + 1 < len(tokens) else None
    if token.kind in ("number", "name") and following is not None and following.text == "'":
        if index + 2 < len(tokens) and tokens[index + 2].text == "(":
            return match_close(tokens, index + 2)
        return None
    if token.kind == "number":
        return index
    if token.kind == "name":
        if following is not None and following.text == "(":
            return match_close(tokens, index + 1)
        if following is not None and following.text == "::":
            return None
        return primary_end(tokens, index)
    return None


def number_plus_one(text):
    match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width_text, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        width = int(width_text.replace("_", "")) if width_text else None
        new = value + 1
        if width is not None and new >= 1 << width:
            new = value - 1
        body = {2: "b", 8: "o", 10: "d", 16: "x"}[radix]
        body = format(new, body)
        if radix == 2:
            body = body.zfill(len(digits.replace("_", "")))
        return f"{width_text or ''}'{signed}{base}{body}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    if text == "'0":
        return "1"
    return None


def primary_width(tokens, start, end, names):
    last = tokens[end]
    if last.kind == "name" and end > start and tokens[end - 1].text == ".":
        return "one" if last.text in names.member_bits else ""
    if tokens[start].text not in names.shapes:
        return ""
    packed, unpacked = names.shapes[tokens[start].text]
    selects = []
    position = start + 1
    while position <= end:
        if tokens[position].text != "[":
            return ""
        close = match_close(tokens, position)
        selects.append(any(token.text in (":", "+:", "-:") and token.depth == tokens[position].depth + 1
                           for token in tokens[position + 1:close]))
        position = close + 1
    if any(selects[:-1]):
        return ""
    if len(selects) < unpacked:
        return ""
    if selects and selects[-1]:
        return "vector" if len(selects) > unpacked else ""
    return "one" if len(selects) == unpacked + packed else "vector"


def find_sites(line, names):
    tokens = tokenize(line.text)
    sites = []
    if not tokens:
        return sites
    read_from = read_region(tokens, line.role)
    label = label_end(tokens) if line.role == "statement" else None

    def add(operator, first, last, replacement):
        head = line.text[:tokens[first].start]
        if not replacement:
            head = head.rstrip()
        new = (head + replacement + line.text[tokens[last].end:]).strip()
        if new != line.text.strip() and all(site.new != new for site in sites):
            sites.append(Site(operator, new))

    # invert
    for index, token in enumerate(tokens):
        if token.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = match_close(tokens, index + 1)
            if close is not None:
                inner = line.text[tokens[index + 1].end:tokens[close].start].strip()
                add("invert", index + 1, close, f"(!({inner}))")
    for index, token in enumerate(tokens):
        if token.text != "?" or index <= read_from:
            continue
        previous = tokens[index - 1]
        first = None
        if previous.text == ")":
            first = match_open(tokens, index - 1)
            if first is not None and first > 0 and tokens[first - 1].kind == "name" \
                    and tokens[first - 1].text not in KEYWORDS:
                first = None
        elif previous.kind == "name" or previous.text == "]":
            position = index - 1
            while position > 0:
                if tokens[position].text == "]":
                    position = match_open(tokens, position) - 1
                elif tokens[position - 1].text == ".":
                    position -= 2
                else:
                    break
            if tokens[position].kind == "name" and primary_end(tokens, position) == index - 1:
                first = position
        if first is None or first < read_from:
            continue
        before = tokens[first - 1].text if first > 0 else ""
        if first != read_from and before not in ("(", ",", "?", ":"):
            continue
        text = line.text[tokens[first].start:tokens[index - 1].end]
        add("invert", first, index - 1, f"!{text}")

    # logic, compare, arith and drop
    for index, token in enumerate(tokens):
        if index < read_from or token.kind != "op":
            continue
        binary = index > read_from and is_operand_end(tokens[index - 1]) or (
            index == 0 and line.role == "continuation")
        if token.text in ("&&", "||") and binary:
            add("logic", index, index, "||" if token.text == "&&" else "&&")
        if token.text in COMPARE and binary:
            add("compare", index, index, COMPARE[token.text])
        if token.text in ("+", "-") and binary:
            add("arith", index, index, "-" if token.text == "+" else "+")
        if token.text in TERM_OPS and binary and index + 1 < len(tokens):
            last = operand_end(tokens, index + 1)
            if last is not None and last + 1 < len(tokens) \
                    and tokens[last + 1].text in TERMINATORS:
                add("drop", index, last, "")

    # constant
    for index, token in enumerate(tokens):
        in_label = label is not None and index < label
        if token.kind != "number" or (index < read_from and not in_label):
            continue
        if index + 1 < len(tokens) and tokens[index + 1].text == "'":
            continue
        if token.text == "'0" and token.brace:
            continue
        new = number_plus_one(token.text)
        if new is not None:
            add("constant", index, index, new)

    # complement, zero and one
    for index, token in enumerate(tokens):
        if index < read_from or token.kind != "name" or token.text in KEYWORDS:
            continue
        if index > 0 and tokens[index - 1].text in (".", "::", "'"):
            continue
        if token.text in names.constants or token.text[0] in "$`":
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if following in ("(", "'", "::"):
            continue
        last = primary_end(tokens, index)
        if last is None:
            continue
        width = primary_width(tokens, index, last, names)
        text = line.text[token.start:tokens[last].end]
        if width == "one":
            add("complement", index, last, f"!{text}")
            add("zero", index, last, "1'b0")
            add("one", index, last, "1'b1")
        elif width == "vector":
            add("complement", index, last, f"(~{text})")
            if not token.brace:
                add("zero", index, last, "'0")
                add("one", index, last, "'1")
    return sites


# candidates

def classify(line, names):
    if line.role == "condition" or line.target in ("(condition)", "(label)"):
        return "control"
    if line.target == "(return)":
        return "datapath"
    parts = line.target.split(".")
    if CONTROL_NAME.search(parts[-1]) or CONTROL_NAME.search(parts[0]):
        return "control"
    tokens = tokenize(line.head or line.text)
    for index, token in enumerate(tokens):
        if token.kind == "name" and token.text == parts[0]:
            last = primary_end(tokens, index)
            if last is not None and primary_width(tokens, index, last, names) == "one":
                return "control"
            break
    return "datapath"


# lines whose fault can reach an output or an instance, so not only the checks
def live_lines(lines, code, read_lines, names):
    def reads(text):
        return {token.text for token in tokenize(text) if token.kind == "name"}

    live = set(names.outputs)
    for index in read_lines:
        live |= reads(code[index])
    targets = {}
    for line in lines:
        if line.role != "condition":
            targets.setdefault(line.block, set()).add(line.owner)
    changed = True
    while changed:
        changed = False
        for line in lines:
            if line.role == "condition":
                alive = bool(targets.get(line.block, set()) & live)
            else:
                alive = line.owner in live or line.owner.startswith("(")
            if alive:
                new = reads(line.text) - live
                if new:
                    live |= new
                    changed = True
    found = set()
    for line in lines:
        if line.role == "condition":
            alive = bool(targets.get(line.block, set()) & live)
        else:
            alive = line.owner in live or line.owner.startswith("(")
        if alive:
            found.add(line.number)
    return found


def candidates():
    names = Names()
    for package in PACKAGES:
        code = strip_comments((RTL / package).read_text().splitlines())
        struct_lines = set()
        inside = False
        for index, text in enumerate(code):
            if re.match(r"\s*typedef\s+(struct|union)", text):
                inside = True
            elif inside and "}" in text:
                inside = False
            elif inside:
                struct_lines.add(index)
        learn_names(code, names, struct_lines)

    found = []
    for unit, (files, _) in UNITS.items():
        for name in files:
            path = RTL / name
            local = Names({}, set(names.member_bits), set(names.constants),
                          set(names.vector_types), set(names.bit_types))
            lines, read_lines, struct_lines, code = scan(path, unit)
            learn_names(code, local, struct_lines)
            # loop variables share names with signals elsewhere in the file
            for text in code:
                for loop in re.findall(r"\b(?:genvar|for\s*\(\s*(?:int|genvar))\s+(\w+)", text):
                    local.shapes.pop(loop, None)
            feeding = live_lines(lines, code, read_lines, local)
            for line in lines:
                if line.number not in feeding:
                    continue
                line.sites = find_sites(line, local)
                if not line.sites:
                    continue
                line.kind = classify(line, local)
                found.append(line)
    return found


# drawing

def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    command = f"shuf -n {count} --random-source=<(yes {shlex.quote(source)})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def apportion(total, counts):
    whole = sum(counts.values())
    shares = {unit: total * count / whole for unit, count in counts.items()}
    quota = {unit: int(share) for unit, share in shares.items()}
    order = sorted(counts, key=lambda unit: (-(shares[unit] - quota[unit]), list(counts).index(unit)))
    for unit in order[:total - sum(quota.values())]:
        quota[unit] += 1
    return quota


def read_table(path):
    if not path.is_file():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


FIELDS = ("id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "status",
          "reason")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and pick their faults.")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    found = candidates()
    if args.list:
        for line in found:
            operators = sorted({site.operator for site in line.sites}, key=OPERATORS.index)
            print(f"{line.unit:12} {line.kind:8} {line.file}:{line.number}  "
                  f"[{','.join(operators)}]  {line.text.strip()}")
        return 0

    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    new_rows = []
    for kind, total in (("control", args.control), ("datapath", args.datapath)):
        pool = [line for line in found if line.kind == kind
                and (line.file, line.text.strip()) not in taken]
        counts = {unit: sum(line.unit == unit for line in pool) for unit in UNITS}
        counts = {unit: count for unit, count in counts.items() if count}
        quota = apportion(total, counts)
        print(f"{kind}: " + ", ".join(f"{unit} {quota[unit]} of {counts[unit]}"
                                      for unit in counts))
        for unit in counts:
            keys = [f"{line.file}:{line.number}" for line in pool if line.unit == unit]
            by_key = {f"{line.file}:{line.number}": line for line in pool}
            for key in shuf(keys, quota[unit], args.seed):
                line = by_key[key]
                pick = random.Random(f"{args.seed}:{key}")
                operators = [operator for operator in OPERATORS
                             if any(site.operator == operator for site in line.sites)]
                operator = pick.choice(operators)
                new = pick.choice([site.new for site in line.sites if site.operator == operator])
                new_rows.append({
                    "unit": unit, "kind": kind, "file": line.file, "line": line.number,
                    "operator": operator, "old": line.text.strip(), "new": new,
                    "test": UNITS[unit][1], "status": "", "reason": "",
                })

    for row in new_rows:
        row["id"] = f"m{next_id:02d}"
        next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + new_rows)
    print(f"{len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
