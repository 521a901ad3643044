#!/usr/bin/env python3
import argparse
import sys

import klayout.db as db


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("gds")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro-prefix", default="RM_IHPSG13_")
    args = parser.parse_args()

    layout = db.Layout()
    layout.read(args.gds)
    top = layout.cell(args.top)
    if top is None:
        print(f"FAILED: no cell {args.top} in {args.gds}")
        return 1

    # A cell that the flow only knew from its LEF view arrives without shapes.
    empty = []
    placed = {}
    for index in top.each_child_cell():
        cell = layout.cell(index)
        placed[cell.name] = cell
        if cell.is_empty() or all(cell.begin_shapes_rec(layer).at_end() for layer in layout.layer_indexes()):
            empty.append(cell.name)
    macros = sorted(name for name in placed if name.startswith(args.macro_prefix))
    pin_layers = sorted({f"{info.layer}/{info.datatype}" for info in layout.layer_infos() if info.datatype == 2})
    print(f"{args.top}: {len(placed)} cell types placed, {len(macros)} macro types with layout: "
          f"{' '.join(macros)}")
    print(f"pin shapes on datatype 2 of layers {' '.join(pin_layers)}")
    if empty:
        print(f"FAILED: placed cells without layout: {' '.join(sorted(empty))}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
