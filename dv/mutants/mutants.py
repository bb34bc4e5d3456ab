#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests."""

import argparse
import concurrent.futures
import csv
import json
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
WAIVERS = ROOT / "dv" / "mutants" / "waived.txt"
MAX_WAIVERS = 2
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
WORK = ROOT / "build" / "mutants"
RANDOM_SEED = 20261220
RANDOM_BYTES = 1 << 20
COPIED = ["rtl", "dv", "tools", "Makefile"]
RUN_TIMEOUT_S = 1800

SKIP_WORD = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|real|"
    r"parameter|localparam|typedef|import|export|function|endfunction|task|endtask|"
    r"package|endpackage|interface|endinterface|modport|genvar|generate|endgenerate|"
    r"always_ff|always_comb|always_latch|always|initial|final|begin|end|endcase|default|for|"
    r"return)\b"
)
SKIP_MARK = re.compile(r"^(`|\.|\)|\}|//|/\*|\*)")
ENUM_ITEM = re.compile(r"^[A-Za-z_]\w*\s*=\s*[^=;]*,?$")
DECLARATION = re.compile(r"^[a-z_][a-z0-9_]*(::[a-z_][a-z0-9_]*)?(\s*\[[^\]]*\])*\s+[a-z_][a-z0-9_]*(\s*\[[^\]]*\])*\s*(=|;|,)",
                         re.IGNORECASE)
CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|state|valid|ready|enable|_en\b|\ben\b|req|ack|"
    r"clear|open|full|empty|busy|pending|rst|start|stop|done|grant|select|sel\b",
    re.IGNORECASE,
)
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*_n\s*\)")
SIZED_LITERAL = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
TERNARY = re.compile(r"\?([^?:;]+):([^?:;]+);")


def _replace_first(pattern, replacement):
    def apply(text):
        match = re.search(pattern, text)
        if not match:
            return None
        return text[: match.start()] + replacement + text[match.end() :]

    return apply


def _invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end() : index]
                return text[: match.end()] + "!(" + inner + ")" + text[index:]
    return None


def _constant_plus_one(text):
    match = SIZED_LITERAL.search(text)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    radix = {"d": 10, "h": 16, "b": 2}[base]
    value = (int(digits, radix) + 1) % (1 << width)
    formatted = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
    return text[: match.start()] + f"{width}'{base}{formatted}" + text[match.end() :]


def _swap_ternary(text):
    match = TERNARY.search(text)
    if not match:
        return None
    first, second = match.group(1), match.group(2)
    return text[: match.start()] + f"?{second.rstrip()} : {first.strip()};" + text[match.end() :]


def _drop_reset_assignment(text, in_reset):
    if not in_reset or "<=" not in text:
        return None
    target = text.split("<=")[0].strip()
    return f"{target} <= {target};"


OPERATORS = [
    ("eq_to_ne", _replace_first(r"==", "!=")),
    ("ne_to_eq", _replace_first(r"!=", "==")),
    ("lt_to_le", _replace_first(r"(?<=[\w)\]]) < (?=[\w(])", " <= ")),
    ("gt_to_ge", _replace_first(r"(?<=[\w)\]]) > (?=[\w(])", " >= ")),
    ("and_to_or", _replace_first(r"&&", "||")),
    ("or_to_and", _replace_first(r"\|\|", "&&")),
    ("bitand_to_bitor", _replace_first(r"(?<=\s)&(?=\s)", "|")),
    ("bitor_to_bitand", _replace_first(r"(?<=\s)\|(?=\s)", "&")),
    ("plus_to_minus", _replace_first(r"(?<=\s)\+(?=\s)", "-")),
    ("minus_to_plus", _replace_first(r"(?<=\s)-(?=\s)", "+")),
    ("constant_plus_one", _constant_plus_one),
    ("invert_condition", _invert_condition),
    ("swap_ternary", _swap_ternary),
    ("drop_reset_assignment", None),
]


def candidate_lines(unit):
    """(file, line number, text, in reset branch) for every line that can take a fault."""
    found = []
    for path in sorted((ROOT / "rtl" / unit).rglob("*.sv")):
        in_reset = False
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            text = raw.strip()
            if RESET_BRANCH.search(text):
                in_reset = True
                continue
            if in_reset and re.match(r"^end\b|^else\b|^end else", text):
                in_reset = False
                continue
            if not text or SKIP_WORD.match(text) or SKIP_MARK.match(text) or DECLARATION.match(text) or ENUM_ITEM.match(text):
                continue
            code = text.split("//")[0].rstrip()
            if not code:
                continue
            found.append((str(path.relative_to(ROOT)), number, code, in_reset))
    return found


def mutations_of(code, in_reset):
    options = []
    for name, operator in OPERATORS:
        if name == "drop_reset_assignment":
            changed = _drop_reset_assignment(code, in_reset)
        else:
            changed = operator(code)
        if changed is not None and changed != code:
            options.append((name, changed))
    return options


def random_source():
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / "random_source"
    generator = random.Random(RANDOM_SEED)
    content = generator.randbytes(RANDOM_BYTES)
    if not path.exists() or path.read_bytes() != content:
        path.write_bytes(content)
    return path


def shuffle_pick(lines, count, source):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}", "-n", str(count)],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS)
        writer.writeheader()
        writer.writerows(rows)


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    control, datapath = [], []
    details = {}
    for unit in arguments.units.split(","):
        if not (ROOT / "rtl" / unit).is_dir():
            sys.exit(f"mutants: no folder rtl/{unit}")
        for file, number, code, in_reset in candidate_lines(unit):
            if (file, number) in taken or not mutations_of(code, in_reset):
                continue
            key = f"{file}:{number}"
            details[key] = (unit, file, number, code, in_reset)
            is_control = in_reset or CONTROL_WORDS.search(code)
            (control if is_control else datapath).append(key)

    source = random_source()
    control_count = (arguments.count + 1) // 2
    picked = [(key, "control") for key in shuffle_pick(control, control_count, source)]
    picked += [(key, "datapath") for key in shuffle_pick(datapath, arguments.count - len(picked), source)]
    if len(picked) < arguments.count:
        print(f"mutants: only {len(picked)} lines could be drawn of {arguments.count}")

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    for key, kind in picked:
        unit, file, number, code, in_reset = details[key]
        options = mutations_of(code, in_reset)
        name, changed = options[next_id % len(options)]
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": unit,
                "file": file,
                "line": number,
                "kind": kind,
                "old": code,
                "new": changed,
                "test": arguments.test or "",
            }
        )
        print(f"M{next_id:03d} {kind:8} {file}:{number} {name}")
        next_id += 1
    write_table(rows)
    return 0


def code_of(raw):
    return raw.split("//")[0].strip()


def relocate(arguments):
    """Follow each row's line when edits above it have moved it. A row whose old text is
    nowhere in its file any more has lost its line and leaves the table."""
    rows = read_table()
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number <= len(lines) and code_of(lines[number - 1]) == row["old"]:
            kept.append(row)
            continue
        matches = [index + 1 for index, raw in enumerate(lines) if code_of(raw) == row["old"]]
        if matches:
            moved = min(matches, key=lambda candidate: abs(candidate - number))
            print(f"{row['id']} moved     {row['file']}:{number} -> {moved}")
            row["line"] = moved
            kept.append(row)
            continue
        # a line split off into another module of the same unit keeps its row
        elsewhere = []
        for other in sorted((ROOT / "rtl" / row["unit"]).glob("*.sv")):
            for index, raw in enumerate(other.read_text().splitlines()):
                if code_of(raw) == row["old"]:
                    elsewhere.append((str(other.relative_to(ROOT)), index + 1))
        if len(elsewhere) == 1:
            print(f"{row['id']} moved     {row['file']}:{number} -> {elsewhere[0][0]}:{elsewhere[0][1]}")
            row["file"], row["line"] = elsewhere[0]
            kept.append(row)
            continue
        print(f"{row['id']} gone      {row['file']}:{number} no line holds the old text")
    write_table(kept)
    return 0


def apply_row(row, copy_root):
    path = copy_root / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_row(row):
    copy_root = WORK / row["id"]
    if copy_root.exists():
        shutil.rmtree(copy_root)
    copy_root.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy_root / name)
        elif source.exists():
            shutil.copy2(source, copy_root / name)

    if not row["test"]:
        return "no test", "the row names no test"
    if not apply_row(row, copy_root):
        return "gone", "the line no longer holds the old text"

    try:
        subprocess.run(
            [sys.executable, str(copy_root / "dv" / "run_tests.py"), "-k", f"^{re.escape(row['test'])}$", "-j", "1"],
            cwd=copy_root,
            capture_output=True,
            text=True,
            timeout=RUN_TIMEOUT_S,
            check=False,
        )
    except subprocess.TimeoutExpired:
        return "timeout", "wall clock time-out, not a kill"
    result_path = copy_root / "build" / "test" / row["test"] / "result.json"
    if not result_path.exists():
        return "no result", f"test {row['test']} did not run"
    result = json.loads(result_path.read_text())
    if result["status"] == "PASS":
        return "survived", ""
    if result["status"] == "FAIL":
        return "killed", result["reason"]
    if result["status"] == "BUILD":
        return "build error", "the mutant does not build, not a kill"
    return result["status"].lower(), result["reason"]


def run(arguments):
    if not TABLE.exists():
        if arguments.enabled:
            print("mutants: there is no mutant table yet, so no rows for the enabled units; nothing to run")
            return 0
        print(f"mutants: there is no mutant table yet ({TABLE.relative_to(ROOT)}); draw it first")
        return 1
    rows = read_table()
    if arguments.enabled:
        enabled_path = Path(arguments.enabled)
        enabled = set()
        if enabled_path.exists():
            for line in enabled_path.read_text().splitlines():
                word = line.split("#")[0].strip()
                if word:
                    enabled.add(word)
        rows = [row for row in rows if row["unit"] in enabled]
        if not rows:
            names = ", ".join(sorted(enabled)) or "none"
            print(f"mutants: the table has no rows for the enabled units ({names}), nothing to run")
            return 0
    if arguments.ids:
        wanted = set(arguments.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no rows selected")
        return 1

    waived = read_waivers()
    killed = 0
    problems = 0
    excused = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = pool.map(run_row, rows)
        for row, (status, reason) in zip(rows, results):
            if status == "killed":
                killed += 1
            elif status == "survived" and row["id"] in waived:
                excused += 1
                status = "waived"
                reason = waived[row["id"]]
            else:
                problems += 1
            detail = f"  {reason}" if reason else ""
            print(f"{row['id']} {status:11} {row['file']}:{row['line']} {row['test']}{detail}", flush=True)
    print(f"{killed} killed, {excused} survived and waived, {problems} not killed")
    return 1 if problems else 0


def read_waivers():
    """Waived survivors, at most two, each with its reason."""
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            text = line.split("#")[0].strip()
            if text:
                row_id, _, reason = text.partition(" ")
                if not reason.strip():
                    sys.exit(f"mutants: waiver of {row_id} has no reason")
                waived[row_id] = reason.strip()
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
    return waived


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows drawn from the given units")
    draw_parser.add_argument("--units", required=True, help="comma-separated unit folders under rtl/")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", help="test named in the new rows")
    run_parser = commands.add_parser("run", help="apply rows to copies and run their tests")
    run_parser.add_argument("--enabled", help="file listing the units whose rows run")
    run_parser.add_argument("--ids", help="comma-separated row ids")
    run_parser.add_argument("-j", dest="jobs", type=int, default=4)
    commands.add_parser("relocate", help="follow rows whose lines have moved, drop lost ones")
    arguments = parser.parse_args()
    if arguments.command == "relocate":
        return relocate(arguments)
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
