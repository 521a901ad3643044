#!/usr/bin/env python3
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
PROOF = "dv/formal/cam/kz_cam.sby"

# Deliberate test bugs: name, file, text, replacement
BUGS = [
    ("farther_on_tie", "rtl/kz_cam_prio.sv",
     """  assign index     = (near_any_q != '0) ? {near_group, near_bit_q[near_group]}
                                        : {far_group, far_bit_q[far_group]};""",
     """  assign index     = (far_any_q != '0) ? {far_group, far_bit_q[far_group]}
                                        : {near_group, near_bit_q[near_group]};"""),
    ("lane1_without_patch", "rtl/kz_cam_bank.sv",
     "assign lane1_byte = lane_here_q[index] ? lane_byte_q[0] : window_byte;",
     "assign lane1_byte = window_byte;"),
    ("select_without_restart", "rtl/kz_cam_match.sv",
     "assign pe_vector_o[1] = run0_any ? run1 : restart1;",
     "assign pe_vector_o[1] = run1;"),
]


def run(build, name, path, text, replacement, task):
    work = build / name
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    shutil.copytree(REPO / "dv" / "formal" / "cam", work / "dv" / "formal" / "cam")
    target = work / path
    source = target.read_text()
    if source.count(text) != 1:
        return f"{name}: the text to change was not found once in {path}"
    target.write_text(source.replace(text, replacement))
    log = work / "sby.log"
    with log.open("w") as out:
        subprocess.run(["sby", "-f", "-d", "run", PROOF, task], cwd=work, stdout=out,
                       stderr=subprocess.STDOUT)
    found = re.findall(r"failed assertion \S+ at \S+ step \d+", log.read_text())
    if "DONE (FAIL" in log.read_text() and found:
        return f"{name}: caught, " + "; ".join(dict.fromkeys(found))
    return f"{name}: not caught, see {log}"


def main():
    args = sys.argv[1:]
    task = "bmc"
    if args[:1] == ["--task"]:
        task = args[1]
        args = args[2:]
    build = Path(args[0] if args else REPO / "build" / "formal_bugs" / "cam").resolve() / task
    names = args[1:]
    status = 0
    for name, path, text, replacement in BUGS:
        if names and name not in names:
            continue
        result = run(build, name, path, text, replacement, task)
        print(result, flush=True)
        if ": caught" not in result:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
