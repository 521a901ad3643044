#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants.tsv"
RTL = REPO / "rtl"
# The Makefile passes its own folder, which follows BUILD_DIR.
MUTANT_DIR = os.environ.get("MUTANT_DIR", "build/mutants")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
MAX_WAIVERS = 2

# Statuses written by a run. Any other status was set by hand.
RUN_STATUSES = {"drawn", "killed", "survived", "no-build", "time-out", "line-gone"}
ACCEPTED_PREFIXES = ("equivalent:", "waived:")


# FAULT OPERATORS

def invert_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return []
    start = match.end()
    depth = 1
    for index in range(start, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                inner = line[start:index]
                return [line[:start] + "!(" + inner + ")" + line[index:]]
    return []


def substitutions(pattern, replacement):
    def apply(line):
        results = []
        for match in re.finditer(pattern, line):
            new = replacement(match) if callable(replacement) else replacement
            results.append(line[:match.start()] + new + line[match.end():])
        return results
    return apply


OPERATORS = [
    ("== to !=", substitutions(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", substitutions(r"!=(?!=)", "==")),
    ("< to <=", substitutions(r"(?<![<])<(?![<=])", "<=")),
    ("> to >=", substitutions(r"(?<![>=-])>(?![>=])", ">=")),
    ("&& to ||", substitutions(r"&&", "||")),
    ("|| to &&", substitutions(r"\|\|", "&&")),
    ("+ to -", substitutions(r"(?<![+'])\+(?![+:=])", "-")),
    ("- to +", substitutions(r"(?<![-'])-(?![-:>=])", "+")),
    ("1'b1 to 1'b0", substitutions(r"1'b1", "1'b0")),
    ("1'b0 to 1'b1", substitutions(r"1'b0", "1'b1")),
    ("~ dropped", substitutions(r"~(?=[\w(])", "")),
    ("index + 1", substitutions(r"\[([^\[\]:]+)\]", lambda m: f"[{m.group(1)} + 1]")),
    ("condition inverted", invert_condition),
]


# LINE SELECTION

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
    r"typedef|import|module|endmodule|package|endpackage|function|endfunction|task|endtask|"
    r"struct|enum|begin|end|endcase|endgenerate|generate|default|else|`)\b")
TYPED_DECLARATION = re.compile(r"^\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*[;,]$")
SKIPPED = re.compile(r"\b(assert|assume|cover|property|sequence|initial|localparam|parameter)\b|\$\w+|\"")
CONTROL_NAME = re.compile(
    r"(state|valid|ready|vld|rdy|_en\b|_en_|enable|req|ack|grant|start|done|busy|stall|full|"
    r"empty|err|hit|miss|pend|last|first|fire|sel|flag|irq|deny|accept|active|idle|wait|"
    r"go\b|load|clear|set\b|push|pop|take|issue|kick|abort|flush|lock|pin|we\b|cs\b|finish)", re.I)


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def unit_files(unit):
    files = sorted(RTL.glob(f"{unit}.sv")) + sorted(RTL.glob(f"{unit}_*.sv"))
    return [path for path in files if "_chk" not in path.name]


def candidate_lines(path):
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.lstrip().startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        code = code_part(text).strip()
        if not code or "\t" in text or SKIPPED.search(code):
            continue
        if DECLARATION.match(code) and "=" not in code and not code.startswith("else if"):
            continue
        if TYPED_DECLARATION.match(code):
            continue
        yield number, text


def line_kind(code):
    target = re.match(r"^\s*(?:assign\s+)?([\w.\[\]]+)\s*(?:<=|=)(?!=)", code)
    condition = code[target.end():] if target else code
    if re.search(r"\b(if|case|unique|priority)\b|\?|&&|\|\||==|!|[<>]", condition):
        return "control"
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "data"


def faults(text):
    code = code_part(text)
    comment = text[len(code):]
    found = []
    for name, operator in OPERATORS:
        for new_code in operator(code):
            if new_code != code:
                found.append((name, new_code + comment))
    return found


def shuf(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


# TABLE

def read_table():
    header, rows = [], []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            header.append(text)
        elif text.split("\t")[0] == "id":
            continue
        else:
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: cannot read row: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    lines = header + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def shares(header):
    table = {}
    for text in header:
        fields = text.lstrip("#").split()
        if len(fields) == 6 and fields[0] == "share":
            table[fields[1]] = {"rows": int(fields[2]), "control": int(fields[4]),
                                "test": fields[5]}
    return table


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows]
    return max(numbers, default=0) + 1


# DRAW

def draw(units):
    header, rows = read_table()
    unit_shares = shares(header)
    for unit in units:
        if unit not in unit_shares:
            sys.exit(f"mutants: {unit} has no share in the table")
        share = unit_shares[unit]
        present = [row for row in rows if row["unit"] == unit]
        taken = {(row["file"], int(row["line"])) for row in rows}
        control_wanted = max(0, share["control"] - sum(row["kind"] == "control" for row in present))
        data_wanted = max(0, share["rows"] - share["control"]
                          - sum(row["kind"] == "data" for row in present))

        pools = {"control": [], "data": []}
        for path in unit_files(unit):
            relative = path.relative_to(REPO).as_posix()
            for number, text in candidate_lines(path):
                if (relative, number) not in taken and faults(text):
                    pools[line_kind(code_part(text))].append(f"{relative}:{number}")
        if not any(pools.values()):
            sys.exit(f"mutants: no RTL lines found for {unit}")

        # A short pool hands its remainder to the other kind
        control_count = min(control_wanted, len(pools["control"]))
        data_count = min(data_wanted + control_wanted - control_count, len(pools["data"]))
        control_count = min(control_wanted + data_wanted - data_count, len(pools["control"]))

        picked = [("control", site) for site in shuf(pools["control"], control_count)]
        picked += [("data", site) for site in shuf(pools["data"], data_count)]
        for kind, site in picked:
            relative, number = site.rsplit(":", 1)
            text = (REPO / relative).read_text().splitlines()[int(number) - 1]
            options = faults(text)
            choice = int(shuf([str(index) for index in range(len(options))], 1)[0])
            rows.append({
                "id": f"M{next_id(rows):02d}", "unit": unit, "file": relative, "line": number,
                "kind": kind, "old": text.strip(), "new": options[choice][1].strip(),
                "test": share["test"], "status": "drawn",
            })
            print(f"{rows[-1]['id']}  {unit}  {site}  {kind}  {options[choice][0]}")
    write_table(header, rows)


# RUN

def git(*arguments):
    result = subprocess.run(["git", *arguments], cwd=REPO, capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else ""


def drawn_at(row):
    # The first commit of the table that holds the row, whose RTL it was drawn on
    key = f"{row['id']}\t{row['unit']}\t{row['file']}\t{row['line']}\t"
    for commit in git("log", "--reverse", "--format=%H", "--", "dv/mutants.tsv").split():
        if key in git("show", f"{commit}:dv/mutants.tsv"):
            return commit
    return None


def moved_line(row, lines, commit):
    # Follow the line through the changes to its file since the draw
    number, offset = int(row["line"]), 0
    diff = git("diff", "-U0", commit, "--", row["file"]).splitlines()
    for index, text in enumerate(diff):
        hunk = re.match(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", text)
        if not hunk:
            continue
        old_start, old_count = int(hunk[1]), int(hunk[2] or 1)
        new_start, new_count = int(hunk[3]), int(hunk[4] or 1)
        if old_count == 0:
            old_start += 1
        if number < old_start:
            break
        if number < old_start + old_count:
            added = [line[1:].strip() for line in diff[index + 1:] if line.startswith("+")][:new_count]
            if added.count(row["old"]) != 1:
                return None
            return new_start + added.index(row["old"])
        offset += new_count - old_count
    number += offset
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    return None


def locate(lines, row):
    commit = drawn_at(row)
    if commit is not None:
        return moved_line(row, lines, commit)
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def prepare(row):
    folder = REPO / MUTANT_DIR / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(RTL, folder / "rtl")
    copy_root = f"{MUTANT_DIR}/{row['id']}/rtl"
    for listing in (folder / "rtl").rglob("*.f"):
        text = listing.read_text()
        listing.write_text(re.sub(r"(?m)^(-f\s+)?rtl/", lambda m: (m.group(1) or "") + copy_root + "/", text))

    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate([text.rstrip("\n") for text in lines], row)
    if number is None:
        return False
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


# JOB SLOTS

class JobSlots:
    """Job slots of the make that started us with -j, shared with its other jobs.

    One run goes on the slot that make gave this process. Every further run
    takes a token from make's job server first and puts it back after. Outside
    such a make, or with a server we cannot open, the pool size alone limits.
    """

    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.server = None
        if match:
            try:
                self.server = os.open(match.group(1), os.O_RDWR)
            except OSError:
                self.server = None
        self.own_free = True
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            if self.own_free or self.server is None:
                self.own_free = False
                return None
        return os.read(self.server, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.server, token)


SLOTS = None


def run_one(row):
    token = SLOTS.take()
    try:
        return run_mutant(row)
    finally:
        SLOTS.give(token)


def run_mutant(row):
    if not prepare(row):
        return "line-gone"
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "mutant-run", f"MUTANT={row['id']}",
         f"MUTANT_TEST={row['test']}"],
        cwd=REPO, capture_output=True, text=True)
    verdict_file = REPO / MUTANT_DIR / row["id"] / "verdict"
    if result.returncode != 0 or not verdict_file.exists():
        sys.stderr.write(result.stdout + result.stderr)
        return "no-build"
    return verdict_file.read_text().strip()


def run(ids, units, record, check, jobs):
    header, rows = read_table()
    selected = [row for row in rows
                if (not ids or row["id"] in ids) and (not units or row["unit"] in units)]
    if not selected:
        print("mutants: no rows selected")
        return 1
    global SLOTS
    SLOTS = JobSlots()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = dict(zip([row["id"] for row in selected], pool.map(run_one, selected)))

    failures = 0
    for row in selected:
        verdict = verdicts[row["id"]]
        accepted = row["status"].startswith(ACCEPTED_PREFIXES) and \
            len(row["status"].split(":", 1)[1].strip()) > 0
        ok = verdict == "killed" or (verdict == "survived" and accepted)
        failures += not ok
        note = f"  ({row['status'].split(':', 1)[0]})" if accepted else ""
        print(f"{row['id']}  {row['unit']:<14} {row['file']}:{row['line']:<5} {row['test']:<10} "
              f"{verdict}{note}")
        if record and row["status"] in RUN_STATUSES:
            row["status"] = verdict
    if record:
        write_table(header, rows)

    waived = sum(row["status"].startswith("waived:") for row in rows)
    counts = {}
    for verdict in verdicts.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
          + f", {waived} waived in the table")
    if waived > MAX_WAIVERS:
        print(f"mutants: {waived} rows are waived, at most {MAX_WAIVERS} are allowed")
        failures += 1
    if check:
        for unit in units or []:
            if not any(row["unit"] == unit for row in rows):
                print(f"mutants: no rows drawn for {unit}")
                failures += 1
    return 1 if check and failures else 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutants of dv/mutants.tsv.")
    parser.add_argument("--table", type=Path, help="another table, for trying the flow")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw the share of lines of each unit")
    draw_parser.add_argument("units", nargs="+")
    run_parser = commands.add_parser("run", help="run mutants against their catching tests")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--units", nargs="+", help="only the rows of these units")
    run_parser.add_argument("--record", action="store_true", help="write the verdicts into the table")
    run_parser.add_argument("--check", action="store_true",
                            help="fail unless every row is killed, equivalent or waived")
    run_parser.add_argument("--jobs", type=int, default=4)
    prepare_parser = commands.add_parser("prepare", help="only make the mutated copies, for a proof")
    prepare_parser.add_argument("ids", nargs="+")
    arguments = parser.parse_args()
    if arguments.table:
        global TABLE
        TABLE = arguments.table.resolve()

    if arguments.command == "draw":
        draw(arguments.units)
        return 0
    if arguments.command == "prepare":
        _, rows = read_table()
        status = 0
        for row in rows:
            if row["id"] in arguments.ids and not prepare(row):
                print(f"mutants: the line of {row['id']} is gone")
                status = 1
        missing = set(arguments.ids) - {row["id"] for row in rows}
        if missing:
            print(f"mutants: no rows {' '.join(sorted(missing))}")
            status = 1
        return status
    return run(set(arguments.ids), arguments.units, arguments.record, arguments.check,
               arguments.jobs)


if __name__ == "__main__":
    sys.exit(main())
