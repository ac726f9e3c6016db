#!/usr/bin/env python3
"""One-line RTL faults: draw them into the table and run them against the unit tests."""

import argparse
import concurrent.futures
import csv
import glob
import json
import os
import re
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE = os.path.join("dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "enabled"]
SOURCES = ["rtl/hn/*.v", "rtl/lib/*.v"]

CONTROL_NAME_RE = re.compile(
    r"state|valid|ready|_en\b|^en\b|enable|busy|done|stall|hold|grant|req|ack|credit|cnt|count|full|empty|ptr|ok")
SKIP_RE = re.compile(r"^(module|endmodule|input|output|inout|parameter|localparam|function|endfunction|"
                     r"task|endtask|generate|endgenerate|genvar|integer|begin|end|`|//|case|casez|endcase|default)\b")
RESET_IF_RE = re.compile(r"\bif\s*\(\s*(!|~)\s*rst_n\s*\)")
KEYWORDS = {"if", "else", "begin", "end", "case", "assign", "wire", "reg", "logic", "signed", "for", "posedge",
            "negedge", "or", "and", "not"}


# Table

def read_table(path=TABLE):
    if not os.path.isfile(path):
        return []
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"{path}: header must be {' '.join(COLUMNS)}")
        return list(reader)


def write_table(rows, path=TABLE):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n", escapechar=None)
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# Where an expression sits in a line

def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def balanced_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def expression_region(code):
    """Return (kind, start, end) of the expression in a statement, or None."""
    match = re.match(r"^(end\s+)?(else\s+)?if\s*\(", code)
    if match:
        open_at = match.end() - 1
        close_at = balanced_end(code, open_at)
        if close_at < 0:
            return None
        return "if", open_at + 1, close_at
    if not code.endswith(";"):
        return None
    match = re.search(r"(?<![<>=!])<=(?!=)", code)
    if match and not code.startswith("assign"):
        return "assign", match.end(), len(code) - 1
    for index, char in enumerate(code):
        if char == "=" and code[index - 1:index] not in ("=", "!", "<", ">") and code[index + 1:index + 2] != "=":
            return "assign", index + 1, len(code) - 1
    return None


def outside_brackets(text, start, end):
    """Positions in [start, end) that are not inside [...] or {...}."""
    depth = 0
    positions = []
    for index in range(start, end):
        char = text[index]
        if char in "[{":
            depth += 1
        elif char in "]}":
            depth -= 1
        elif depth == 0:
            positions.append(index)
    return set(positions)


# Fault operators, each returns the new statement or None

def op_negate(code, region):
    kind, start, end = region
    if kind != "if":
        return None
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def op_swap_eq(code, region):
    _, start, end = region
    for match in re.finditer(r"(?<![=!])(==|!=)(?!=)", code[start:end]):
        at = start + match.start()
        new = "!=" if match.group(1) == "==" else "=="
        return code[:at] + new + code[at + 2:]
    return None


def op_swap_logic(code, region):
    _, start, end = region
    for match in re.finditer(r"&&|\|\|", code[start:end]):
        at = start + match.start()
        new = "||" if match.group(0) == "&&" else "&&"
        return code[:at] + new + code[at + 2:]
    return None


def op_off_by_one(code, region):
    _, start, end = region
    allowed = outside_brackets(code, start, end)
    for match in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<!['\w])(\d+)(?![\w'])", code[start:end]):
        at = start + match.start()
        if at not in allowed:
            continue
        if match.group(4) is not None:
            literal = str(int(match.group(4)) + 1)
        else:
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base) + 1
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            literal = f"{match.group(1)}'{match.group(2)}{digits}"
        return code[:at] + literal + code[start + match.end():]
    return None


def op_flip_reset(code, region, in_reset):
    kind, start, end = region
    if kind != "assign" or not in_reset:
        return None
    value = code[start:end].strip()
    if not re.fullmatch(r"[\w'{} ]+", value):
        return None
    return code[:start] + " ~(" + value + ")" + code[end:]


def op_tie(code, region, constant):
    _, start, end = region
    allowed = outside_brackets(code, start, end)
    for match in re.finditer(r"\b([a-z_][A-Za-z0-9_]*)((?:\[[^\]]*\])*)", code[start:end]):
        at = start + match.start()
        name = match.group(1)
        if at not in allowed or name in KEYWORDS or code[start + match.end():].lstrip().startswith("("):
            continue
        if at > 0 and code[at - 1] in "'$`.":
            continue
        return code[:at] + constant + code[start + match.end():]
    return None


def op_swap_add_sub(code, region):
    _, start, end = region
    allowed = outside_brackets(code, start, end)
    for match in re.finditer(r" ([+-]) ", code[start:end]):
        at = start + match.start() + 1
        if at not in allowed:
            continue
        new = "-" if match.group(1) == "+" else "+"
        return code[:at] + new + code[at + 1:]
    return None


def op_lt_to_le(code, region):
    _, start, end = region
    for match in re.finditer(r"(?<![<])<(?![<=])", code[start:end]):
        at = start + match.start()
        return code[:at] + "<=" + code[at + 1:]
    return None


def mutations(text, in_reset):
    """All (operator, new text) that apply to one stripped line."""
    code, comment = split_comment(text)
    if not code or "\t" in text or SKIP_RE.match(code) or (code.split()[0] in ("wire", "reg") and "=" not in code):
        return []
    region = expression_region(code)
    if region is None:
        return []
    candidates = {
        "negate-condition": op_negate(code, region),
        "swap-eq-ne": op_swap_eq(code, region),
        "swap-and-or": op_swap_logic(code, region),
        "off-by-one": op_off_by_one(code, region),
        "flip-reset": op_flip_reset(code, region, in_reset),
        "tie-0": op_tie(code, region, "1'b0"),
        "tie-1": op_tie(code, region, "1'b1"),
        "swap-add-sub": op_swap_add_sub(code, region),
        "lt-to-le": op_lt_to_le(code, region),
    }
    tail = (" " + comment) if comment else ""
    return [(name, new + tail) for name, new in candidates.items() if new and new != code]


def is_control(text, in_reset):
    code, _ = split_comment(text)
    if code.startswith(("if", "else if", "end else if")) or in_reset:
        return True
    target = re.split(r"<=|=", code.replace("assign", "", 1), maxsplit=1)[0]
    return bool(CONTROL_NAME_RE.search(target.strip()))


def reset_lines(lines):
    """Indexes of lines in the reset arm of an if (!rst_n)."""
    inside = set()
    active = False
    depth = 0
    for index, line in enumerate(lines):
        code, _ = split_comment(line.strip())
        if RESET_IF_RE.search(code):
            active = True
            depth = 0
            if code.endswith("begin"):
                depth = 1
            elif not code.endswith(")"):
                inside.add(index)
                active = False
            continue
        if not active:
            continue
        if code.startswith("else") and depth <= 1:
            active = False
            continue
        if depth == 0:
            if code == "begin":
                depth = 1
                continue
            inside.add(index)
            active = False
            continue
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            active = False
            continue
        inside.add(index)
    return inside


# Units and tests

def parents(sources):
    """Modules of rtl/hn that instantiate each module."""
    found = {}
    for path in sources:
        with open(path) as handle:
            text = handle.read()
        module = os.path.splitext(os.path.basename(path))[0]
        for name in set(re.findall(r"^\s*(sch_\w+)\s+(?:#\s*\(|\w+\s*\()", text, re.M)):
            if name != module and path.startswith("rtl/hn/"):
                found.setdefault(name, set()).add(module)
    return found


def unit_for(path, above):
    """A library cell is unit lib; a submodule belongs to the unit that sch_top instantiates."""
    if path.startswith("rtl/lib/"):
        return "lib"
    module = os.path.splitext(os.path.basename(path))[0]
    seen = set()
    while module not in seen:
        seen.add(module)
        owners = above.get(module, set()) - {"sch_top"}
        if not owners or "sch_top" in above.get(module, set()):
            return module
        module = sorted(owners)[0]
    return module


def bench_test(row):
    """(bench, test name, plusargs) named by the row's test column, or a reason it names none."""
    bench, sep, name = row["test"].partition("/")
    if not sep or not bench or not name:
        return None, f"test '{row['test']}' is not <bench>/<test>"
    unit_dir = os.path.join("dv", "unit", bench)
    listed = os.path.join(unit_dir, "tests.txt")
    if not os.path.isfile(listed):
        return None, f"no bench {unit_dir}"
    with open(os.path.join(unit_dir, "files.f")) as handle:
        if row["file"] not in (line.strip() for line in handle):
            return None, f"bench {bench} does not compile {row['file']}"
    for test, plusargs in run_tests.read_tests(listed):
        if test == name:
            return (bench, test, plusargs), None
    return None, f"{listed} has no test {name}"


# Commands

def shuf(items, count):
    if not items or count <= 0:
        return []
    proc = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                          stdout=subprocess.PIPE, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def command_draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data, options = [], [], {}
    sources = sorted(set(p for pattern in args.sources for p in glob.glob(pattern)))
    above = parents(sources)
    for path in sources:
        with open(path) as handle:
            lines = handle.read().splitlines()
        resets = reset_lines(lines)
        for index, line in enumerate(lines):
            key = f"{path}:{index + 1}"
            if (path, str(index + 1)) in taken:
                continue
            found = mutations(line.strip(), index in resets)
            if not found:
                continue
            options[key] = (line.strip(), found)
            (control if is_control(line.strip(), index in resets) else data).append(key)

    half = args.count // 2
    picked = shuf(control, half)
    picked += shuf(data, args.count - len(picked))
    if len(picked) < args.count:
        rest = [k for k in control if k not in picked]
        picked += shuf(rest, args.count - len(picked))

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for key in picked:
        path, line = key.rsplit(":", 1)
        old, found = options[key]
        # The two ties count as one operator, so they are not drawn twice as often
        groups = sorted({name.split("-")[0] if name.startswith("tie") else name for name, _ in found})
        operator = shuf(groups, 1)[0]
        if operator == "tie":
            operator = shuf([name for name, _ in found if name.startswith("tie")], 1)[0]
        new = dict(found)[operator]
        rows.append({"id": f"m{next_id:03d}", "unit": unit_for(path, above), "file": path, "line": line,
                     "old": old, "new": new, "test": "-", "enabled": "no"})
        print(f"m{next_id:03d} {operator:16s} {key}: {old}  ->  {new}")
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added to {TABLE}")
    return 0


def command_enable(args):
    rows = read_table()
    count = 0
    for row in rows:
        if row["unit"] == args.unit:
            row["enabled"] = "yes"
            count += 1
    write_table(rows)
    print(f"{count} rows of {args.unit} enabled")
    return 0 if count else 1


def locate(row):
    """Line index of the row's old text, or None when it is gone."""
    if not os.path.isfile(row["file"]):
        return None, []
    with open(row["file"]) as handle:
        lines = handle.read().splitlines()
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index, lines
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    return (matches[0], lines) if len(matches) == 1 else (None, lines)


def mutated(lines, index, new):
    """A copy of the lines with the row's new text at its line, under the old indent."""
    copy = list(lines)
    copy[index] = copy[index][:len(copy[index]) - len(copy[index].lstrip())] + new
    return copy


def command_prune(args):
    rows = read_table()
    kept = []
    for row in rows:
        index, _ = locate(row)
        if index is None:
            print(f"{row['id']} removed: its line is gone from {row['file']}")
        else:
            kept.append(row)
    write_table(kept)
    return 0


def baseline(chosen, hook, out, timeout):
    """Reason the named test fails on the unmutated design, or None."""
    bench, name, options = chosen
    if bench == "top":
        tree = os.path.abspath(os.path.join(out, "baseline", "top", name))
        status, detail = run_top(name, options, tree, timeout, 2)
        return None if status == "SURVIVED" else detail
    unit_dir = os.path.join("dv", "unit", bench)
    work = os.path.join(out, "baseline", bench, name)
    try:
        reason, _ = run_tests.build_unit(hook, unit_dir, bench, work, os.path.join(work, "build.log"), timeout,
                                         os.getcwd())
        if reason:
            return reason
        reason, _ = run_tests.run_test(hook, "sim", unit_dir, bench, work, name, options,
                                       os.path.join(work, f"{name}.log"), timeout, os.getcwd())
    finally:
        keep_logs(work)
    return f"{name}: {reason}" if reason else None


# Equivalence proofs for rows that no test can kill

PROOF_DIR = os.path.join("dv", "mutants", "proofs")
FF_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
            "$dffsre"}


def read_proof(path):
    """A proof file: the module the proof is made at, the registers that may differ with the condition
    under which they may, and optionally inputs that are idle while reset settles, which must then
    be proved of the named parent, once with the unit and once with its mutant inside."""
    proof = {"module": None, "relax": {}, "idle": [], "context": None}
    with open(path) as handle:
        for raw in handle:
            words = raw.split("#")[0].split(None, 2)
            if not words:
                continue
            if words[0] in ("module", "context") and len(words) == 2:
                proof[words[0]] = words[1]
            elif words[0] == "relax" and len(words) == 3:
                proof["relax"][words[1]] = words[2].strip()
            elif words[0] == "idle" and len(words) >= 2:
                proof["idle"] += " ".join(words[1:]).split()
            else:
                raise ValueError(f"{path}: cannot read '{raw.strip()}'")
    if not proof["module"]:
        raise ValueError(f"{path}: no module line")
    if bool(proof["idle"]) != bool(proof["context"]):
        raise ValueError(f"{path}: idle inputs need a context module, and a context needs idle inputs")
    return proof


def declared_module(lines):
    for line in lines:
        found = re.match(r"\s*module\s+(\w+)", line)
        if found:
            return found.group(1)
    return None


def unit_state(module, sources, mutated_file, work, timeout):
    """Ports, registers and memories of a module and of every instance below it, as elaborated,
    the instance paths of the mutated file's module, and for each register the registers that
    share a bit with it. Registers come from the flip-flops, so the children's state is held
    equal too, which induction needs."""
    include = os.path.abspath(os.path.join("rtl", "include"))
    files = " ".join(os.path.abspath(path) for path in sources)
    script = (f"read_slang --keep-hierarchy -I{include} --top {module} {files}; hierarchy -top {module}; proc; "
              f"write_json hier.json; flatten; memory_collect; write_json flat.json")
    code, _ = run_tests.run_command(["yosys", "-q", "-p", script], os.path.join(work, "state.log"), timeout, work)
    if code == "timeout":
        raise ValueError("wall-clock time-out while elaborating the unit")
    if code != 0:
        raise ValueError(f"{module} does not elaborate, see {os.path.join(work, 'state.log')}")
    with open(os.path.join(work, "hier.json")) as handle:
        hier = json.load(handle)["modules"]
    with open(os.path.join(work, "flat.json")) as handle:
        flat = json.load(handle)["modules"][module]

    # Instance paths below the module, and those of the mutated file
    instances, mutated_paths = set(), []
    target = os.path.abspath(mutated_file)

    def walk(name, prefix):
        src = hier[name].get("attributes", {}).get("src", "")
        if src and os.path.abspath(os.path.join(work, src.split(":")[0])) == target:
            mutated_paths.append(prefix)
        for cell, body in hier[name]["cells"].items():
            if body["type"] in hier:
                path = prefix + cell
                instances.add(path)
                walk(body["type"], path + ".")
    walk(module, "")

    def reachable(name):
        # Locals of functions and generate scopes are left out, which only weakens the induction
        return "." not in name or name.rsplit(".", 1)[0] in instances

    ports = [(name, body["direction"], len(body["bits"])) for name, body in flat["ports"].items()]
    bit_names = {}
    for name, body in flat["netnames"].items():
        if not body.get("hide_name"):
            for bit in body["bits"]:
                bit_names.setdefault(str(bit), []).append(name)
    regs = set()
    memories = []
    aliases = {}
    for body in flat["cells"].values():
        if body["type"] in FF_TYPES:
            for bit in body["connections"]["Q"]:
                names = {name for name in bit_names.get(str(bit), []) if reachable(name)}
                regs.update(names)
                for name in names:
                    aliases.setdefault(name, set()).update(names)
        elif body["type"].startswith("$mem"):
            name = body["parameters"]["MEMID"].lstrip("\\")
            if reachable(name):
                memories.append((name, int(body["parameters"]["OFFSET"], 2), int(body["parameters"]["SIZE"], 2)))
    return ports, sorted(regs), sorted(memories), mutated_paths, aliases


# Reset settles over the reset cycles and the first cycle after them
SETTLING = ["  reg past_reset = 1'b1;", "  always @(posedge clk) past_reset <= !rst_n;",
            "  wire settling = !rst_n || past_reset;"]


def port_list(ports):
    inputs = [(name, width) for name, kind, width in ports if kind == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, width) for name, kind, width in ports if kind == "output"]
    return inputs, outputs


def proof_miter(module, ports, regs, memories, relax, skip, idle):
    """A miter that drives the unit and its mutant alike and asserts every output and register equal."""
    missing = sorted(set(relax) - set(regs))
    if missing:
        raise ValueError(f"relaxed names that are not registers of {module}: {' '.join(missing)}")
    unknown = sorted(set(idle) - {name for name, kind, _ in ports if kind == "input"})
    if unknown:
        raise ValueError(f"idle names that are not inputs of {module}: {' '.join(unknown)}")
    text = [f"module {module}_miter (", "    input clk,", "    input rst_n,"]
    inputs = [(name, width) for name, kind, width in ports if kind == "input" and name not in ("clk", "rst_n")]
    text += [f"    input [{width - 1}:0] in_{name}," for name, width in inputs]
    text[-1] = text[-1].rstrip(",")
    text.append(");")
    outputs = [(name, width) for name, kind, width in ports if kind == "output"]
    for side in ("gold", "mutant"):
        text += [f"  wire [{width - 1}:0] {side}_{name};" for name, width in outputs]
    for side, name in (("gold", module), ("mutant", module + "_mutant")):
        connections = [".clk(clk)", ".rst_n(rst_n)"] + [f".{n}(in_{n})" for n, _ in inputs]
        connections += [f".{n}({side}_{n})" for n, _ in outputs]
        text.append(f"  {name} {side} (")
        text.append(",\n".join(f"      {c}" for c in connections))
        text.append("  );")

    # Both copies start from one state, in reset, because flops without reset start unknown. The
    # mutated register is left out, because its reset value may be the fault. Memories have no
    # reset, and an induction step that left them free would start from copies that differ in a
    # word not yet read, so every word is held equal.
    def words(kind, name, offset, size):
        return (f"      for (int word = {offset}; word < {offset + size}; word++) "
                f"{kind} (gold.{name}[word] == mutant.{name}[word]);")

    text += ["  reg first = 1'b1;", "  always @(posedge clk) first <= 1'b0;"] + SETTLING
    if idle:
        text += ["  always @(*) begin", "    if (settling) begin"]
        text += [f"      assume (in_{name} == 0);" for name in idle]
        text += ["    end", "  end"]
    text += ["  always @(*) begin", "    if (first) begin", "      assume (!rst_n);"]
    text += [f"      assume (gold.{reg} == mutant.{reg});" for reg in regs if reg not in relax and reg not in skip]
    text += [words("assume", *memory) for memory in memories if memory[0] not in skip]
    text += ["    end else begin"]
    text += [f"      assert (gold_{n} == mutant_{n});" for n, _ in outputs]
    for reg in regs:
        if reg in relax:
            text.append(f"      assert (({relax[reg]}) || (gold.{reg} == mutant.{reg}));")
        else:
            text.append(f"      assert (gold.{reg} == mutant.{reg});")
    text += [words("assert", *memory) for memory in memories]
    text += ["    end", "  end", "endmodule", ""]
    return "\n".join(text)


def session_members(session):
    members = []
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
            except OSError:
                continue
            if int(fields[3]) == session:
                members.append(int(entry))
    return members


def stop_sessions(signum, frame):
    """End every process of the sessions started here, then what the test runner started."""
    for proc in list(run_tests.RUNNING):
        for pid in session_members(proc.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except OSError:
                pass
    run_tests.stop_children(signum, frame)


def run_session(command, log_path, timeout, cwd):
    """Run a command in a session of its own; exit code, None when it cannot start, or "timeout".
    The proof tool starts its solvers in process groups of their own, so a time-out ends every
    process of the session, not only the tool's group."""
    with open(log_path, "w") as log:
        try:
            proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, start_new_session=True)
        except OSError:
            return None
        run_tests.RUNNING.add(proc)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            for pid in session_members(proc.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except OSError:
                    pass
            proc.wait()
            return "timeout"
        finally:
            run_tests.RUNNING.discard(proc)


def context_check(top, ports, paths, idle):
    """The parent with free inputs, asserting that the child's idle inputs are zero while reset settles."""
    inputs, outputs = port_list(ports)
    text = ["module context_check (", "    input clk,", "    input rst_n,"]
    text += [f"    input [{width - 1}:0] in_{name}," for name, width in inputs]
    text[-1] = text[-1].rstrip(",")
    text.append(");")
    text += [f"  wire [{width - 1}:0] out_{name};" for name, width in outputs]
    connections = [".clk(clk)", ".rst_n(rst_n)"] + [f".{n}(in_{n})" for n, _ in inputs]
    connections += [f".{n}(out_{n})" for n, _ in outputs]
    text += [f"  {top} dut (", ",\n".join(f"      {c}" for c in connections), "  );"]
    text += ["  reg first = 1'b1;", "  always @(posedge clk) first <= 1'b0;"] + SETTLING
    text += ["  always @(*) begin", "    if (first) begin", "      assume (!rst_n);", "    end else if (settling) begin"]
    text += [f"      assert (dut.{path}{name} == 0);" for path in paths for name in idle]
    text += ["    end", "  end", "endmodule", ""]
    return "\n".join(text)


def prove(work, top, text, extra, sources, timeout):
    """Run one induction proof of the wrapper text over the sources and the extra files; a status
    and a detail as for a mutant row."""
    os.makedirs(work, exist_ok=True)
    names = []
    for name, lines in extra:
        names.append(name)
        with open(os.path.join(work, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(work, "top.sv"), "w") as handle:
        handle.write(text)
    gold = [os.path.abspath(path) for path in sources]
    include = os.path.abspath(os.path.join("rtl", "include"))
    with open(os.path.join(work, "proof.sby"), "w") as handle:
        handle.write("\n".join([
            "[options]", "mode prove", "depth 3", "", "[engines]", "smtbmc bitwuzla", "", "[script]",
            f"read_slang -I{include} --top {top} "
            + " ".join(os.path.basename(path) for path in gold) + " " + " ".join(names) + " top.sv",
            f"prep -top {top}", "async2sync", "", "[files]"] + gold + names + ["top.sv", ""]))
    log = os.path.join(work, "proof.log")
    code = run_session(["sby", "-f", "proof.sby"], log, timeout, work)
    if code is None:
        return "NO-VERDICT", "the proof tool could not be started"
    if code == "timeout":
        return "NO-VERDICT", f"proof wall-clock time-out ({work})"
    with open(log, errors="replace") as handle:
        done = [line for line in handle if " DONE (" in line]
    if code == 0 and done and "DONE (PASS" in done[-1]:
        return "PASS", None
    if done and "DONE (FAIL" in done[-1]:
        return "SURVIVED", f"the proof found a difference, see {log}"
    return "NO-VERDICT", f"the proof gave no verdict, see {log}"


def renamed_parent(parent, child, sources):
    """The parent's source with itself and its instances of the child renamed to their mutant names."""
    files = [path for path in sources if declared_module(open(path).read().splitlines()) == parent]
    if len(files) != 1:
        raise ValueError(f"no single file declares {parent}")
    with open(files[0]) as handle:
        text = handle.read().splitlines()
    renamed = [re.sub(rf"^(\s*module\s+){parent}\b", rf"\g<1>{parent}_mutant", line) for line in text]
    renamed = [re.sub(rf"^(\s*){child}(\s)", rf"\g<1>{child}_mutant\g<2>", line) for line in renamed]
    if not any(line.strip().startswith(child + "_mutant") for line in renamed):
        raise ValueError(f"{parent} does not instantiate {child} directly")
    return renamed


def run_proof(row, lines, index, out, timeout):
    """Prove the mutant equal to the unit by induction; only a proof counts as equivalent. The proof
    file names the row's own module or the module that instantiates it."""
    name = row["test"].partition("/")[2]
    spec = os.path.join(PROOF_DIR, name)
    if not os.path.isfile(spec):
        return "NO-TEST", f"no proof file {spec}"
    work = os.path.abspath(os.path.join(out, row["id"], "proof"))
    if os.path.isdir(work):
        shutil.rmtree(work)
    os.makedirs(work)
    sources = sorted(set(p for pattern in SOURCES for p in glob.glob(pattern)))
    child = declared_module(lines)
    changed = mutated(lines, index, row["new"])
    mutant_child = ("mutant_child.v",
                    [re.sub(rf"^(\s*module\s+){child}\b", rf"\g<1>{child}_mutant", line) for line in changed])
    checks = []
    try:
        proof = read_proof(spec)
        module = proof["module"]
        if not child:
            raise ValueError(f"{row['file']} declares no module")
        ports, regs, memories, paths, aliases = unit_state(module, sources, row["file"], os.path.join(work, "unit"),
                                                           timeout)
        if not paths:
            raise ValueError(f"{module} does not contain {child}")

        # A register seen under other names, such as the parent's wire on a child's output, is
        # skipped and relaxed under every name. Holding an alias of the mutated register equal in
        # reset would contradict its reset values and leave the proof vacuous.
        target = re.match(r"\s*(\w+)", row["old"])
        skip = set()
        for name in ({path + target.group(1) for path in paths} if target else set()):
            skip |= aliases.get(name, {name})
        relax = dict(proof["relax"])
        for name, condition in proof["relax"].items():
            for alias in sorted(aliases.get(name, ())):
                relax.setdefault(alias, condition)
        extra = [mutant_child]
        if module != child:
            extra.append(("mutant_parent.v", renamed_parent(module, child, sources)))
        checks.append(("miter", module + "_miter",
                       proof_miter(module, ports, regs, memories, relax, skip, proof["idle"]), extra))

        # Idle inputs hold in the parent, whether it holds the unit or its mutant
        if proof["context"]:
            parent = proof["context"]
            parent_ports, _, _, parent_paths, _ = unit_state(parent, sources, row["file"],
                                                             os.path.join(work, "context"), timeout)
            if not parent_paths:
                raise ValueError(f"{parent} does not contain {child}")
            text = context_check(parent, parent_ports, parent_paths, proof["idle"])
            checks.append(("context_unit", "context_check", text, []))
            mutant_parent = ("mutant_parent.v", renamed_parent(parent, child, sources))
            checks.append(("context_mutant", "context_check", text.replace(f"  {parent} dut (", f"  {parent}_mutant dut ("),
                           [mutant_child, mutant_parent]))
    except ValueError as error:
        return "NO-VERDICT", str(error)

    for label, top, text, extra in checks:
        status, detail = prove(os.path.join(work, label), top, text, extra, sources, timeout)
        if status != "PASS":
            return status, f"{label}: {detail}"
    return "EQUIVALENT", f"proved equal by induction ({spec})"


def keep_logs(folder):
    """Remove all but the logs under a finished copy. Each copy holds its own compiled model, 50 to
    80 MB for a unit bench and some hundreds for a top-level testbench, which over a whole table
    would fill the disk."""
    for root, dirs, files in os.walk(folder, topdown=False):
        for name in files:
            if not name.endswith(".log"):
                os.remove(os.path.join(root, name))
        for name in dirs:
            path = os.path.join(root, name)
            if os.path.islink(path):
                os.remove(path)
            elif not os.listdir(path):
                os.rmdir(path)


# Top-level rows

TOP_TESTS = os.path.join("dv", "top", "tests.txt")
TOP_FILES = ("rtl", "dv", "tools", "Makefile")


def top_test(row):
    """(test name, testbench build) named by a top/<test> row, or a reason it names none."""
    name = row["test"].partition("/")[2]
    for test, plusargs in run_tests.read_tests(TOP_TESTS):
        if test == name:
            builds = [arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+build=")]
            return (name, builds[-1] if builds else "min64"), None
    return None, f"{TOP_TESTS} has no test {name}"


def run_top(name, build, tree, timeout, jobs, change=None):
    """Build one top-level testbench from a copy, with the changed file (path, text) when one is given,
    and run one test on it. A failure that the testbench reports, its cycle limit included, is a kill.
    A wall-clock time-out or a run that printed no verdict is not."""
    if os.path.isdir(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for item in TOP_FILES:
        copy = shutil.copytree if os.path.isdir(item) else shutil.copy
        copy(item, os.path.join(tree, item))
    if change:
        with open(os.path.join(tree, change[0]), "w") as handle:
            handle.write(change[1])
    try:
        code, _ = run_tests.run_command(["make", "--no-print-directory", "BUILD=build", f"TOP_BUILDS={build}",
                                         f"TOP_JOBS={jobs}", "top-build"],
                                        os.path.join(tree, "build", "top-build.log"), timeout, tree)
        if code == "timeout":
            return "NO-VERDICT", "testbench build wall-clock time-out"
        if code != 0:
            return "BUILD-ERROR", f"testbench build failed (exit {code})"
        log = os.path.join(tree, "build", f"{name}.log")
        code, _ = run_tests.run_command([sys.executable, os.path.join("dv", "top", "run_top.py"), "--tests", TOP_TESTS,
                                         "--out", os.path.join("build", "top"), "--jobs", "1", "--timeout",
                                         str(timeout), "--only", name], log, timeout + 60, tree)
        if code == "timeout":
            return "NO-VERDICT", f"{name}: wall-clock time-out"
        with open(log, errors="replace") as handle:
            verdicts = [m for m in (run_tests.RESULT_RE.match(line.strip()) for line in handle) if m]
        if len(verdicts) != 1 or verdicts[0].group(2) != name:
            return "NO-VERDICT", f"{name}: no single verdict line"
        if verdicts[0].group(1) == "PASSED":
            return "SURVIVED", f"{name} passed"
        reason = verdicts[0].group(3) or "failed"
        if reason.startswith(("wall-clock time-out", "testbench binary missing")) or "result lines" in reason:
            return "NO-VERDICT", f"{name}: {reason}"
        return "KILLED", f"{name}: {reason}"
    finally:
        keep_logs(tree)


def run_mutant(row, hook, out, timeout, jobs=2):
    index, lines = locate(row)
    if index is None:
        return "LINE-GONE", f"{row['file']}:{row['line']} no longer reads the old text"
    if row["test"].startswith("proof/"):
        return run_proof(row, lines, index, out, timeout)
    if row["test"].startswith("top/"):
        chosen, why = top_test(row)
        if chosen is None:
            return "NO-TEST", why
        tree = os.path.abspath(os.path.join(out, row["id"], "tree"))
        text = "\n".join(mutated(lines, index, row["new"])) + "\n"
        return run_top(*chosen, tree, timeout, jobs, (row["file"], text))
    chosen, why = bench_test(row)
    if chosen is None:
        return "NO-TEST", why
    bench, name, plusargs = chosen

    # Mutated copy of the sources and testbenches
    tree = os.path.abspath(os.path.join(out, row["id"], "tree"))
    if os.path.isdir(tree):
        shutil.rmtree(tree)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(tree, folder))
    with open(os.path.join(tree, row["file"]), "w") as handle:
        handle.write("\n".join(mutated(lines, index, row["new"])) + "\n")

    unit_dir = os.path.join("dv", "unit", bench)
    work = os.path.join(tree, "work")
    try:
        reason, _ = run_tests.build_unit(hook, unit_dir, bench, work, os.path.join(work, "build.log"), timeout,
                                         tree)
        if reason:
            return "BUILD-ERROR", reason
        reason, _ = run_tests.run_test(hook, "sim", unit_dir, bench, work, name, plusargs,
                                       os.path.join(work, f"{name}.log"), timeout, tree)
    finally:
        keep_logs(tree)
    if reason is None:
        return "SURVIVED", f"{name} passed"
    # A run that gave no verdict is not a kill
    if reason in ("wall-clock time-out", "simulator could not be started", "no log"):
        return "NO-VERDICT", f"{name}: {reason}"
    if reason.startswith(("no result line", "result line names")) or reason.endswith("result lines"):
        return "NO-VERDICT", f"{name}: {reason}"
    return "KILLED", f"{name}: {reason}"


def command_run(args):
    rows = read_table()
    if args.enabled:
        rows = [row for row in rows if row["enabled"] == "yes"]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print("no mutant rows selected")
        return 0
    known = run_tests.load_known_issues(os.path.join("dv", "known_issues.txt"))
    hook = os.path.abspath(args.sim)
    out = os.path.abspath(args.out)

    # Baseline first: a kill counts only against a test that passes unmutated
    chosen = {}
    for row in rows:
        if row["test"].startswith("top/"):
            found, _ = top_test(row)
            found = ("top",) + found if found else None
        else:
            found, _ = bench_test(row)
        if found:
            chosen[row["test"]] = found
    broken = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        names = sorted(chosen)
        for name, reason in zip(names, pool.map(lambda n: baseline(chosen[n], hook, out, args.timeout), names)):
            if reason:
                broken[name] = reason
                print(f"BASELINE-FAIL {name}: {reason}")

        runnable = [row for row in rows if row["test"] not in broken]
        outcomes = dict(zip((row["id"] for row in runnable),
                            pool.map(lambda r: run_mutant(r, hook, out, args.timeout), runnable)))
    for row in rows:
        if row["test"] in broken:
            outcomes[row["id"]] = ("BASELINE-FAIL", broken[row["test"]])

    counts = {}
    bad = 0
    for row in rows:
        status, detail = outcomes[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        listed = known.get(f"mutant/{row['id']}")
        if status not in ("KILLED", "EQUIVALENT") and not listed:
            bad += 1
        note = f" (known issue: {listed.reason})" if listed and status != "KILLED" else ""
        print(f"{status:13s} {row['id']} {row['unit']} {row['file']}:{row['line']}: {detail}{note}")
        if status == "BUILD-ERROR":
            print(f"              {row['id']} does not build and should leave the table")
    print(", ".join(f"{count} {status.lower()}" for status, count in sorted(counts.items())))
    print(f"mutants: {counts.get('KILLED', 0)} killed and {counts.get('EQUIVALENT', 0)} proved equivalent "
          f"of {len(rows)}, {bad} unexplained")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw", help="add rows drawn with shuf, about half on control lines")
    draw.add_argument("--count", type=int, default=30)
    draw.add_argument("--sources", nargs="+", default=SOURCES)
    enable = sub.add_parser("enable", help="put a unit's rows into CI once its tests pass")
    enable.add_argument("unit")
    sub.add_parser("prune", help="remove rows whose line is gone")
    run = sub.add_parser("run", help="apply rows to copies and run their tests")
    run.add_argument("--sim", required=True, help="simulator hook, as for the test runner")
    run.add_argument("--out", default="build/mutants")
    run.add_argument("--enabled", action="store_true", help="only rows enabled for CI")
    run.add_argument("--id", nargs="+")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per build or test")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_sessions)
    signal.signal(signal.SIGINT, stop_sessions)
    return {"draw": command_draw, "enable": command_enable, "prune": command_prune, "run": command_run}[
        args.command](args)


if __name__ == "__main__":
    sys.exit(main())
