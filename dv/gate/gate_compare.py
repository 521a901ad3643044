#!/usr/bin/env python3
import argparse
import sys


class TraceError(Exception):
    pass


def read_trace(path):
    """Port names and widths, the changes of each cycle and the end cycle."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise TraceError(f"cannot read {path}: {error.strerror}")
    ports = []
    changes = {}
    last = 0
    end = None
    for number, line in enumerate(lines, 1):
        words = line.split()
        if end is not None:
            raise TraceError(f"{path}:{number}: text after the end line")
        if not words:
            raise TraceError(f"{path}:{number}: empty line")
        if words[0] == "port" and len(words) == 4 and not changes and int(words[1]) == len(ports):
            ports.append((words[2], int(words[3])))
        elif words[0] == "end" and len(words) == 2:
            end = int(words[1])
        elif words[0].isdigit() and len(words) > 1:
            cycle = int(words[0])
            if changes and cycle <= last:
                raise TraceError(f"{path}:{number}: cycle {cycle} out of order")
            last = cycle
            values = {}
            for word in words[1:]:
                index, _, value = word.partition("=")
                if not index.isdigit() or int(index) >= len(ports) or not value:
                    raise TraceError(f"{path}:{number}: cannot read '{word}'")
                values[int(index)] = value
            changes[cycle] = values
        else:
            raise TraceError(f"{path}:{number}: cannot read '{line}'")
    if not ports:
        raise TraceError(f"{path}: no port lines")
    if not changes:
        raise TraceError(f"{path}: no cycles recorded")
    if end is None:
        raise TraceError(f"{path}: no end line, the run was cut short")
    if len(changes[min(changes)]) != len(ports):
        raise TraceError(f"{path}: the first line does not hold every port")
    return ports, changes, end


def compare(gated_path, open_path):
    gated_ports, gated_changes, gated_end = read_trace(gated_path)
    open_ports, open_changes, open_end = read_trace(open_path)
    if gated_ports != open_ports:
        raise TraceError("the two traces name different ports")

    # Replay both traces cycle by cycle and stop at the first difference
    gated_state = {}
    open_state = {}
    for cycle in sorted(set(gated_changes) | set(open_changes)):
        changed = set(gated_changes.get(cycle, {})) | set(open_changes.get(cycle, {}))
        gated_state.update(gated_changes.get(cycle, {}))
        open_state.update(open_changes.get(cycle, {}))
        differing = sorted(index for index in changed if gated_state.get(index) != open_state.get(index))
        if differing:
            print(f"outputs differ at cycle {cycle}:")
            for index in differing:
                name, width = gated_ports[index]
                print(f"  {name} [{width}]: gated {gated_state.get(index, '-')}, open {open_state.get(index, '-')}")
            return False
    if gated_end != open_end:
        print(f"outputs agree, but the gated run ends at cycle {gated_end} and the open run at {open_end}")
        return False
    print(f"outputs agree over {gated_end} cycles")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("gated")
    parser.add_argument("open")
    args = parser.parse_args()
    try:
        agree = compare(args.gated, args.open)
    except (TraceError, ValueError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)
    if not agree:
        print("FAIL: the clock gates change an output")
        sys.exit(1)


if __name__ == "__main__":
    main()
