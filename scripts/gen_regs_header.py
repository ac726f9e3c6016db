#!/usr/bin/env python3
"""Generate sw/sch_regs.h from the register include file of the RTL."""

import argparse
import ast
import difflib
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
PARAMS = ROOT / "rtl" / "include" / "sch_params.vh"
REGS = ROOT / "rtl" / "include" / "sch_regs.vh"
HEADER = ROOT / "sw" / "sch_regs.h"
SCRIPT = "scripts/gen_regs_header.py"

# Multi-bit register fields: width as an expression over the include files.
# BUILD field widths are not in the include files and are fixed here to match
# the interface specification.
FIELD_WIDTHS = {
    "BUILD_SET_LOG2": "4",
    "BUILD_TRACKERS": "8",
    "STATUS_SLICE_ID": "SLICE_W",
    "STATUS_PARTNER_ID": "SLICE_W",
    "STATUS_OPEN_TRACKERS": "TRK_W + 1",
    "ERRLOG_STATUS_COUNT": "4",
    "ERRLOG_CODE": "ERR_CODE_W",
    "ERRLOG_NODE": "NODE_W",
    "ERRLOG_ID": "ERR_ID_W",
    "ECC_INJECT_BIT_A": "ECC_BIT_INDEX_W",
    "ECC_INJECT_BIT_B": "ECC_BIT_INDEX_W",
}

# Constants of the hardware error port, not seen by software
HARDWARE_ONLY = re.compile(r"^(ERR_SRC_\w+|ERR_SRCS|ERR_EVENT_W|ERR_ID_W)$")

SIZES = {"IRQ_W", "ERRLOG_DEPTH", "ERR_COUNTERS", "ERR_COUNT_W", "ERR_CODE_W",
         "ECC_BIT_INDEX_W"}

LOCALPARAM = re.compile(
    r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
COMMENT = re.compile(r"^\s*//\s*(.*)$")
LITERAL = re.compile(r"(\d+)?'([bBdDhHoO])([0-9a-fA-F_xXzZ]+)")


class IncludeError(Exception):
    pass


def literal_to_int(match):
    base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(2).lower()]
    digits = match.group(3).replace("_", "")
    if re.search(r"[xXzZ]", digits):
        raise IncludeError("unknown bits in literal " + match.group(0))
    return str(int(digits, base))


def evaluate(text, names):
    expr = LITERAL.sub(literal_to_int, text.strip())
    tree = ast.parse(expr, mode="eval")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id not in names:
                raise IncludeError("unknown name " + node.id + " in " + text)
            return names[node.id]
        if isinstance(node, ast.BinOp):
            left = walk(node.left)
            right = walk(node.right)
            if isinstance(node.op, ast.Add):
                return left + right
            if isinstance(node.op, ast.Sub):
                return left - right
            if isinstance(node.op, ast.Mult):
                return left * right
            if isinstance(node.op, ast.Div):
                return left // right
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        raise IncludeError("unsupported expression " + text)

    return walk(tree)


def read_include(path, names):
    """Return the file as a list of ('comment', text) and ('param', name)."""
    items = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if "lint_" in line or not line.strip():
            continue
        param = LOCALPARAM.match(line)
        if param:
            name, value = param.group(1), param.group(2)
            try:
                names[name] = evaluate(value, names)
            except (IncludeError, SyntaxError) as error:
                raise IncludeError("%s:%d: %s" % (path.name, number, error))
            items.append(("param", name))
            continue
        comment = COMMENT.match(line)
        if comment:
            items.append(("comment", comment.group(1)))
            continue
        raise IncludeError("%s:%d: line not understood: %s"
                           % (path.name, number, line.strip()))
    return items


def hex32(value):
    return "0x%08Xu" % value


def field_lines(field, shift, width):
    mask = ((1 << width) - 1) << shift
    if mask >> 32:
        raise IncludeError("field %s does not fit 32 bits" % field)
    return ["#define SCH_%s_SHIFT %du" % (field, shift),
            "#define SCH_%s_WIDTH %du" % (field, width),
            "#define SCH_%s_MASK %s" % (field, hex32(mask))]


def convert(name, names):
    value = names[name]
    if HARDWARE_ONLY.match(name):
        return []
    if name.startswith("REG_") and name.endswith("_VALUE"):
        return ["#define SCH_%s %s" % (name, hex32(value))]
    if name.startswith("REG_"):
        return ["#define SCH_%s 0x%03Xu" % (name, value)]
    if name.endswith("_RESET"):
        return ["#define SCH_%s %du" % (name, value)]
    if name in SIZES:
        return ["#define SCH_%s %du" % (name, value)]
    if name.endswith("_BIT"):
        return field_lines(name[:-4], value, 1)
    if name.endswith("_LSB"):
        field = name[:-4]
        if field not in FIELD_WIDTHS:
            raise IncludeError("no width known for field " + field)
        return field_lines(field, value, evaluate(FIELD_WIDTHS[field], names))
    if name.startswith("IRQ_"):
        return field_lines(name, value, 1)
    if name.startswith("ERR_"):
        return ["#define SCH_%s %du" % (name, value)]
    raise IncludeError("no rule for " + name)


def generate():
    names = {}
    read_include(PARAMS, names)
    items = read_include(REGS, names)

    lines = [
        "/* Generated by %s from rtl/include/sch_regs.vh. Do not edit. */" % SCRIPT,
        "#ifndef SCH_REGS_H",
        "#define SCH_REGS_H",
        "",
    ]
    pending_comment = []
    for kind, text in items:
        if kind == "comment":
            if text.startswith("Each unit uses") or "APB register offsets" in text:
                continue
            pending_comment.append(text)
            continue
        converted = convert(text, names)
        if not converted:
            pending_comment = []
            continue
        if pending_comment:
            if lines[-1] != "":
                lines.append("")
            lines.append("/* " + " ".join(pending_comment) + " */")
            pending_comment = []
        lines.extend(converted)

    lines += [
        "",
        "/* Error counter of one code */",
        "#define SCH_REG_ERR_COUNT(code) (SCH_REG_ERR_COUNT_BASE + 4u * (code))",
        "",
        "#endif /* SCH_REGS_H */",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed header with a fresh one")
    parser.add_argument("--out", type=pathlib.Path, default=HEADER,
                        help="header to write or check")
    args = parser.parse_args()

    try:
        text = generate()
    except (IncludeError, OSError) as error:
        print("gen_regs_header: " + str(error), file=sys.stderr)
        return 2

    if args.check:
        try:
            committed = args.out.read_text()
        except OSError as error:
            print("gen_regs_header: " + str(error), file=sys.stderr)
            return 1
        if committed != text:
            sys.stderr.writelines(difflib.unified_diff(
                committed.splitlines(True), text.splitlines(True),
                str(args.out), "generated"))
            print("gen_regs_header: %s is out of date" % args.out,
                  file=sys.stderr)
            return 1
        print("gen_regs_header: %s is up to date" % args.out)
        return 0

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
