#!/usr/bin/env python3
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
PROOF = "dv/formal/tier/kz_tier.sby"

# Deliberate test bugs: name, file, text, replacement. A bug of several rows
# changes every place.
MIGRATE = "rtl/kz_migrate.sv"

# The three places where a swapped chain is put in a free slot
FREE_PUT = [
    ("    end else if (swap_done || ack_free) begin",
     "    end else if ({put} || ack_free) begin"),
    ("        if (swap_done && free_put == FREE_SLOT_W'(i)) begin",
     "        if ({put} && free_put == FREE_SLOT_W'(i)) begin"),
    ("      end else if (swap_done && free_put == FREE_SLOT_W'(i)) begin",
     "      end else if ({put} && free_put == FREE_SLOT_W'(i)) begin"),
]


def free_put(name, put):
    return [(name, MIGRATE, text, replacement.format(put=put))
            for text, replacement in FREE_PUT]


BUGS = [
    ("cold_on_fault", MIGRATE,
     "    if (head_failed) begin\n      back_entry.state = TIER_FAULTED;",
     "    if (1'b0) begin\n      back_entry.state = TIER_FAULTED;"),
    ("retry_counted_done", MIGRATE,
     "- OUTSTANDING_W'(resp_here && !retry_here);",
     "- OUTSTANDING_W'(resp_here);"),
    *free_put("free_before_swap", "take_done"),
    ("free_before_swap", MIGRATE,
     """  assign free_in.idx              = slot_idx_q[head_ptr_q];
  assign free_in.chain.first_page = head_loc.first_page;
  assign free_in.chain.last_page  = head_loc.last_page;
  assign free_in.chain.pages      = head_entry.pages;""",
     """  assign free_in.idx              = take_idx;
  assign free_in.chain.first_page = take_entry.loc[7:0];
  assign free_in.chain.last_page  = take_entry.loc[15:8];
  assign free_in.chain.pages      = take_entry.pages;"""),
    *free_put("free_on_fault", "ack_back"),
    ("withdraw_drops_chain", MIGRATE,
     "    end else if (swap_done || ack_free) begin",
     "    end else if (swap_done || ack_free || pin_withdraw) begin"),
    ("withdraw_drops_chain", MIGRATE,
     "        end else if (ack_free && free_sel_q == FREE_SLOT_W'(i)) begin",
     "        end else if ((ack_free || (pin_withdraw && owned[OWNER_FREE])) && free_sel_q == FREE_SLOT_W'(i)) begin"),
]


def run(build, name, changes, task):
    work = build / name
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    shutil.copytree(REPO / "dv" / "formal", work / "dv" / "formal")
    for path, text, replacement in changes:
        target = work / path
        source = target.read_text()
        if source.count(text) != 1:
            return f"{name}: the text to change was not found once in {path}"
        target.write_text(source.replace(text, replacement))
    log = work / "sby.log"
    with log.open("w") as out:
        subprocess.run(["sby", "-f", "-d", "run", PROOF, task], cwd=work, stdout=out,
                       stderr=subprocess.STDOUT)
    text = log.read_text()
    if "DONE (FAIL" in text:
        found = re.findall(r"failed assertion \S+ at \S+ step \d+", text)
        return f"{name}: caught, " + "; ".join(dict.fromkeys(found)) if found else f"{name}: caught"
    # A copy whose induction step fails is no longer proved, which counts as
    # caught, although that trace need not start from reset.
    found = re.findall(r"failed assertion (\S+)", text)
    if task == "prove" and "DONE (UNKNOWN" in text and found:
        return f"{name}: caught, induction step fails at " + "; ".join(dict.fromkeys(found))
    return f"{name}: not caught, see {log}"


def main():
    args = sys.argv[1:]
    task = "bugs"
    if args[:1] == ["--task"]:
        task = args[1]
        args = args[2:]
    build = Path(args[0] if args else REPO / "build" / "formal_bugs").resolve() / task
    names = args[1:]
    status = 0
    bugs = {}
    for name, path, text, replacement in BUGS:
        bugs.setdefault(name, []).append((path, text, replacement))
    for name, changes in bugs.items():
        if names and name not in names:
            continue
        result = run(build, name, changes, task)
        print(result, flush=True)
        if ": caught" not in result:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
