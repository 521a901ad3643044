#!/usr/bin/env python3
import argparse
import collections
import json
import os
import pathlib
import re
import subprocess
import sys

TARGET_PERCENT = 2.0  # idle flop bits enabled per cycle, worst cycle of each window
FRONT_END_TIMEOUT = 600  # seconds
TOP = "kz_top"
CASES = ("open", "timeout", "committed", "cold")  # idle windows of the testbench, in order

# Flop cells that the front end leaves after the passes below. A sync reset
# stays logic in front of D (opt -nosdff), so an enable is the whole load
# condition of its flop.
FLOP_TYPES = ("$dff", "$dffe", "$adff", "$adffe")


class MeasureError(Exception):
    pass


# ==============================================================================
# FRONT END
# ==============================================================================
# The design is read as synthesis reads it, so the RAM wrappers select their
# SRAM macros, which stay black boxes, and the smaller arrays become flops.
# The clock gate cell stays a black box too, so that its output is the clock
# net of the registers behind it.
def macro_models():
    root = os.environ.get("PDK_ROOT")
    if not root:
        raise MeasureError("PDK_ROOT is not set")
    folder = pathlib.Path(root) / "ihp-sg13g2/libs.ref/sg13g2_sram/verilog"
    models = sorted(folder.glob("RM_IHPSG13_*_bm_bist*.v"))
    if not models:
        raise MeasureError(f"no SRAM macro models in {folder}")
    return folder, models


def run_front_end(rtl_list, out):
    folder, models = macro_models()
    script = [f"read_verilog -lib -DFUNCTIONAL {model}" for model in models if "core" not in model.name]
    script += [
        "read_verilog -lib dv/activity/sg13g2_lgcp_1.v",
        f"read_slang -D SYNTHESIS --top {TOP} -f {rtl_list}",
        f"hierarchy -top {TOP}",
        "proc",
        "flatten",
        "opt -nosdff",
        "memory",
        "opt -nosdff",
        "opt_dff -nosdff",
        "opt_clean",
        f"write_json {out}/front_end.json",
    ]
    (out / "front_end.ys").write_text("\n".join(script) + "\n")
    run_yosys(out / "front_end.ys", out / "front_end.log")
    return folder


def run_yosys(script, log):
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log), str(script)], capture_output=True, text=True,
                                timeout=FRONT_END_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise MeasureError(f"front end timed out after {FRONT_END_TIMEOUT} s, see {log}")
    except FileNotFoundError:
        raise MeasureError("yosys is not installed")
    if result.returncode != 0:
        raise MeasureError(f"front end failed, see {log}: {result.stderr.strip()[-300:]}")


# ==============================================================================
# FLOPS AND THEIR UNITS
# ==============================================================================
def wire_names(module):
    names = collections.defaultdict(list)
    for name, net in module["netnames"].items():
        if net["hide_name"]:
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                names[bit].append(name)
    return names


def register_name(candidates):
    """Name of the register behind a flop output: the deepest name with a _q
    suffix, else the deepest name. Shallower names of the same net are the
    ports that carry it up."""
    registers = [name for name in candidates if re.search(r"_q(\[\d+\])*$", name)]
    pool = registers or candidates
    if not pool:
        return None
    return max(pool, key=lambda name: (name.count("."), name))


def unit_of(name):
    return name.split(".", 1)[0] if "." in name else "-"


def single_bit(cell, port):
    bits = cell["connections"][port]
    if len(bits) != 1:
        raise MeasureError(f"{cell['type']} with a {len(bits)}-bit {port}")
    return bits[0]


def collect_flops(module):
    names = wire_names(module)
    groups = collections.OrderedDict()
    unknown = collections.Counter()
    for cell_name, cell in sorted(module["cells"].items()):
        kind = cell["type"]
        if kind not in FLOP_TYPES:
            if re.fullmatch(r"\$_?(dff|adff|sdff|aldff|dffsr|dlatch|sr|mem).*", kind, re.IGNORECASE):
                unknown[kind] += 1
            continue
        parameters = cell["parameters"]
        width = int(parameters["WIDTH"], 2)
        if int(parameters["CLK_POLARITY"], 2) != 1:
            raise MeasureError(f"{cell_name} is clocked on the falling edge")
        clock = single_bit(cell, "CLK")
        if "EN" in cell["connections"]:
            enable = single_bit(cell, "EN")
            polarity = int(parameters["EN_POLARITY"], 2)
        else:
            enable, polarity = "1", 1
        name = register_name(names[cell["connections"]["Q"][0]])
        if name is None:
            raise MeasureError(f"flop {cell_name} drives no named net")
        name = re.sub(r"\[\d+\]$", "", name)
        key = (name, clock, enable, polarity)
        groups[key] = groups.get(key, 0) + width
    if unknown:
        raise MeasureError(f"storage cells of kinds this script does not count: {dict(unknown)}")
    return groups


# ==============================================================================
# INSTRUMENTED COPY
# ==============================================================================
def parameter(value):
    return format(value, "032b")


def instrument(module, groups):
    registers = {}
    units = {}
    for (name, _, _, _), width in groups.items():
        units.setdefault(unit_of(name), 0)
        units[unit_of(name)] += width
        registers.setdefault(name, 0)
        registers[name] += width
    unit_index = {unit: index for index, unit in enumerate(sorted(units))}
    register_index = {name: index for index, name in enumerate(sorted(registers))}

    for index, ((name, clock, enable, polarity), width) in enumerate(groups.items()):
        module["cells"][f"kz_act_probe_{index}"] = {
            "hide_name": 0,
            "type": "kz_act_probe",
            "parameters": {
                "UNIT": parameter(unit_index[unit_of(name)]),
                "REGISTER": parameter(register_index[name]),
                "WIDTH": parameter(width),
                "EN_POLARITY": parameter(polarity),
            },
            "attributes": {},
            "port_directions": {"clk_i": "input", "en_i": "input"},
            "connections": {"clk_i": [clock], "en_i": [enable]},
        }
    return units, registers


def write_map(path, units, registers):
    unit_names = sorted(units)
    register_names = sorted(registers)
    lines = ["// Written by dv/activity/activity.py from the front-end netlist.", "package kz_act_map_pkg;", ""]
    lines.append(f"  localparam int unsigned UNIT_COUNT = {len(unit_names)};")
    lines.append(f"  localparam int unsigned REGISTER_COUNT = {len(register_names)};")
    lines.append(f"  localparam int unsigned TOTAL_BITS = {sum(units.values())};")
    lines.append("  localparam string UNIT_NAME[UNIT_COUNT] = '{" + ", ".join(f'"{u}"' for u in unit_names) + "};")
    lines.append("  localparam int unsigned UNIT_BITS[UNIT_COUNT] = '{"
                 + ", ".join(str(units[u]) for u in unit_names) + "};")
    lines.append("  localparam string REGISTER_NAME[REGISTER_COUNT] = '{"
                 + ", ".join(f'"{r}"' for r in register_names) + "};")
    lines.append("  localparam int unsigned REGISTER_BITS[REGISTER_COUNT] = '{"
                 + ", ".join(str(registers[r]) for r in register_names) + "};")
    lines += ["", "  longint unsigned unit_enabled[UNIT_COUNT];",
              "  longint unsigned register_enabled[REGISTER_COUNT];", "", "endpackage", ""]
    path.write_text("\n".join(lines))


def build(args):
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    macro_folder = run_front_end(args.rtl_list, out)

    design = json.loads((out / "front_end.json").read_text())
    module = design["modules"][TOP]
    groups = collect_flops(module)
    units, registers = instrument(module, groups)
    (out / "instrumented.json").write_text(json.dumps(design))
    (out / "write.ys").write_text(f"read_json {out}/instrumented.json\nbmuxmap\ndemuxmap\nbwmuxmap\nwrite_verilog -noattr {out}/kz_top_act.v\n")
    run_yosys(out / "write.ys", out / "write.log")
    write_map(out / "kz_act_map_pkg.sv", units, registers)
    (out / "units.json").write_text(json.dumps({"units": units, "probes": len(groups)}, indent=1))

    macros = sorted({cell["type"] for cell in module["cells"].values() if cell["type"].startswith("RM_IHPSG13_")})
    files = ["-DFUNCTIONAL"]
    files += [str(model) for model in sorted(macro_folder.glob("RM_IHPSG13_*_core_behavioral*.v"))]
    files += [str(macro_folder / f"{macro}.v") for macro in macros]
    files += ["dv/activity/sg13g2_lgcp_1.v", f"{out}/kz_act_map_pkg.sv", "dv/activity/kz_act_probe.sv",
              f"{out}/kz_top_act.v", "dv/activity/kz_act_tb.sv"]
    (out / "files.f").write_text("\n".join(files) + "\n")
    print(f"{sum(units.values())} flop bits in {len(groups)} probes, {len(registers)} registers")


# ==============================================================================
# CHECK
# ==============================================================================
def synthesized_bits(summary_path):
    """Flops that synthesis kept and RTL register bits that it read, per unit."""
    if not summary_path.is_file():
        raise MeasureError(f"{summary_path} is missing")
    text = summary_path.read_text()
    match = re.search(r"^  flip-flops\s+(\d+)$", text, re.MULTILINE)
    if not match:
        raise MeasureError(f"{summary_path}: no flip-flops line")
    total = int(match.group(1))
    section = text.split("REGISTER BITS", 1)
    if len(section) != 2:
        raise MeasureError(f"{summary_path}: no REGISTER BITS table")
    rows = {}
    for line in section[1].splitlines()[2:]:
        if not line.strip():
            break
        words = line.split()
        if len(words) != 6:
            raise MeasureError(f"{summary_path}: cannot read '{line}'")
        rows[words[0]] = {"rtl": int(words[1]), "kept": int(words[2]), "merged": int(words[3])}
    if rows.pop("total", {}).get("kept") != total:
        raise MeasureError(f"{summary_path}: REGISTER BITS total disagrees with the flip-flops line")
    return total, rows


def simulated_figures(log_path):
    """Figures of each idle case: its total and its units."""
    if not log_path.is_file():
        raise MeasureError(f"{log_path} is missing")
    cases = collections.OrderedDict()
    pattern = r"^ACTIVITY (\S+) (unit (\S+)|total) bits (\d+) mean ([\d.]+) worst (\d+) cycles (\d+)$"
    for line in log_path.read_text().splitlines():
        if not line.startswith("ACTIVITY "):
            continue
        match = re.match(pattern, line)
        if not match:
            raise MeasureError(f"{log_path}: cannot read '{line}'")
        case = cases.setdefault(match.group(1), {"total": None, "units": {}})
        figures = {"bits": int(match.group(4)), "mean": float(match.group(5)), "worst": int(match.group(6)),
                   "cycles": int(match.group(7))}
        if match.group(3):
            case["units"][match.group(3)] = figures
        else:
            case["total"] = figures
    if tuple(cases) != CASES or any(case["total"] is None or not case["units"] for case in cases.values()):
        raise MeasureError(f"{log_path}: activity figures of the cases {', '.join(CASES)} missing")
    return cases


def check(args):
    faults = []
    cases = simulated_figures(pathlib.Path(args.sim_log))
    built = json.loads(pathlib.Path(args.units).read_text())["units"]
    for name, case in cases.items():
        if {unit: figures["bits"] for unit, figures in case["units"].items()} != built:
            faults.append(f"{name}: simulated units differ from the instrumented netlist")
        if case["total"]["bits"] != sum(built.values()):
            faults.append(f"{name}: unit bits do not add up to the total")

    # A unit's count must lie between the flops that synthesis kept less the
    # bits it merged, and the RTL register bits it read. The front end removes
    # constant, unread and duplicate bits less thoroughly than synthesis, and
    # may merge another choice of equal bits.
    synthesized, rows = synthesized_bits(pathlib.Path(args.synth_summary))
    for unit in sorted(set(rows) | set(built)):
        row = rows.get(unit, {"rtl": 0, "kept": 0, "merged": 0})
        if not row["kept"] - row["merged"] <= built.get(unit, 0) <= row["rtl"]:
            faults.append(f"{unit}: {built.get(unit, 0)} flop bits outside {row['kept'] - row['merged']} "
                          f"to {row['rtl']} of synthesis")
    low = sum(row["kept"] - row["merged"] for row in rows.values())
    high = sum(row["rtl"] for row in rows.values())
    total_bits = sum(built.values())

    # Percentages are of the smaller flop count, so that neither count's
    # excess lowers the figure
    base = min(total_bits, synthesized)

    names = list(cases)
    print(f"idle flop activity, worst cycle of each case in bits and in percent of {base}")
    print(f"  {'unit':<14} {'bits':>6} {'synth':>6}" + "".join(f" {name:>18}" for name in names))
    for unit in sorted(built):
        cells = "".join(f" {cases[name]['units'][unit]['worst']:>8} {percent(cases[name]['units'][unit]['worst'], base):>8}%"
                        for name in names)
        print(f"  {unit:<14} {built[unit]:>6} {rows.get(unit, {'kept': 0})['kept']:>6}{cells}")
    cells = "".join(f" {cases[name]['total']['worst']:>8} {percent(cases[name]['total']['worst'], base):>8}%"
                    for name in names)
    print(f"  {'total':<14} {total_bits:>6} {synthesized:>6}{cells}")

    # Every window is held to the target on its own
    figure = []
    for name in names:
        total = cases[name]["total"]
        figure.append(f"idle flop activity, window '{name}': worst cycle {percent(total['worst'], base)}% "
                      f"({total['worst']} bits), mean {percent(total['mean'], base)}%, "
                      f"target <= {TARGET_PERCENT:g}%")
        if 100.0 * total["worst"] / base > TARGET_PERCENT:
            faults.append(f"idle flop activity of window '{name}' above the target of {TARGET_PERCENT:g}%")
    figure.append(f"{total_bits} flop bits counted against {synthesized} synthesized, {low} to {high} allowed")
    pathlib.Path(args.figure).write_text("\n".join(figure) + "\n")
    print("\n".join(figure))
    for fault in faults:
        print(f"FAIL: {fault}")
    return not faults


def percent(bits, total):
    return f"{100.0 * bits / total:.3f}"


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    build_parser = commands.add_parser("build")
    build_parser.add_argument("--rtl-list", required=True)
    build_parser.add_argument("--out", required=True)
    check_parser = commands.add_parser("check")
    check_parser.add_argument("--sim-log", required=True)
    check_parser.add_argument("--units", required=True)
    check_parser.add_argument("--synth-summary", required=True)
    check_parser.add_argument("--figure", required=True)
    args = parser.parse_args()
    try:
        if args.command == "build":
            build(args)
        elif not check(args):
            sys.exit(1)
    except (MeasureError, OSError, ValueError, KeyError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)


if __name__ == "__main__":
    main()
