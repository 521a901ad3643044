#!/usr/bin/env python3
import argparse
import re
import sys
from collections import OrderedDict
from pathlib import Path

GROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.M)
ANONYMOUS = "__vlAnonCG_"
LISTED_BIN = re.compile(r"``(\w+_cg\.\w+\.[\w\[\]]+)``")


def read_bins(path):
    """Bins of every covergroup in a Verilator coverage file, with their counts summed."""
    bins = OrderedDict()
    with open(path, encoding="latin-1") as data:
        first = data.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path} is not a coverage data file")
        for number, line in enumerate(data, 2):
            if not line.startswith("C '"):
                continue
            end = line.rfind("'")
            try:
                count = int(line[end + 1:].strip())
            except ValueError:
                raise ValueError(f"{path}:{number}: cannot read the count")
            fields = {}
            for item in line[3:end].split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if fields.get("t") != "covergroup":
                continue
            if "h" not in fields:
                raise ValueError(f"{path}:{number}: covergroup bin without a name")
            name = fields["h"].replace(ANONYMOUS, "")
            bins[name] = bins.get(name, 0) + count
    return bins


def listed_bins(plan):
    """Bins that the verification plan lists as missed, each with its reason."""
    text = Path(plan).read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        raise ValueError(f"{plan} has no Cover points section")
    return set(LISTED_BIN.findall(text[start:]))


def main():
    parser = argparse.ArgumentParser(description="List every covergroup bin as hit or missed.")
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--groups", required=True, nargs="+", action="extend",
                        help="sources whose covergroups must all be present")
    parser.add_argument("--plan", help="plan whose Cover points section lists the missed bins")
    args = parser.parse_args()

    try:
        bins = read_bins(args.data)
        required = []
        for source in args.groups:
            found = GROUP.findall(Path(source).read_text())
            if not found:
                raise ValueError(f"{source} holds no covergroup")
            for group in found:
                if group in required:
                    raise ValueError(f"covergroup {group} of {source} is named twice")
            required += found
        listed = listed_bins(args.plan) if args.plan else set()
    except (OSError, ValueError) as error:
        print(f"cover bins: {error}")
        return 1

    status = 0
    groups = {name.split(".")[0] for name in bins}
    for group in required:
        if group not in groups:
            print(f"covergroup {group} has no data")
            status = 1
    if not bins:
        print("no covergroup bins in the data")
        return 1
    others = {name for name in bins if name.split(".")[0] not in required}
    if others:
        print(f"{len(others)} bins of covergroups outside {' '.join(args.groups)} are left out")
    bins = OrderedDict((name, count) for name, count in bins.items() if name not in others)

    hit = 0
    unlisted = 0
    for name, count in bins.items():
        if count:
            hit += 1
            note = "  (listed as missed)" if name in listed else ""
            print(f"hit     {count:8d}  {name}{note}")
        elif name in listed:
            print(f"missed  {count:8d}  {name}  (reason in the plan)")
        else:
            unlisted += 1
            print(f"MISSED  {count:8d}  {name}  (no reason in the plan)")
    print(f"{hit} of {len(bins)} bins hit, {len(bins) - hit - unlisted} missed with a reason, "
          f"{unlisted} missed without one")
    if args.plan and unlisted:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
