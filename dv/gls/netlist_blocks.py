#!/usr/bin/env python3
# =============================================================================
# netlist_blocks.py : netlist split into separately verilated blocks
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

from netlist_part import MODULE, index, tree


def fail(message):
    sys.exit(f"netlist_blocks: {message}")


def unit(module):
    """Unit of a netlist module, named by its type and instance path."""
    return module.lstrip("\\").split("$")[0]


def plain_name(module):
    """A plain identifier for a module, because the library and wrapper of a
    block are named after it."""
    kind, _, path = module.lstrip("\\").partition("$")
    path = path.removeprefix("sgb_top.")
    return re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", f"{kind}__{path}")).strip("_")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out", help="folder of the block netlists and the rest")
    parser.add_argument("--blocks", nargs="+", required=True,
                        help="units whose every instance is a block, for example sgb_tree_lane")
    args = parser.parse_args()

    modules = index(args.netlist)
    roots = sorted(m for m in modules if unit(m) in args.blocks)
    missing = set(args.blocks) - {unit(m) for m in roots}
    if missing:
        fail(f"no module of {' '.join(sorted(missing))} in the netlist")
    # The largest blocks, by lines, come first, so that parallel builds end together
    size = {root: sum(modules[m][1] - modules[m][0] for m in tree(modules, root))
            for root in roots}
    roots.sort(key=lambda root: -size[root])
    names = {root: plain_name(root) for root in roots}
    if len(set(names.values())) != len(names):
        fail("two blocks have the same plain name")

    # Every line of a module goes to the file of its block, or to the rest
    owner = {}
    for root in roots:
        for name in tree(modules, root):
            if name in owner:
                fail(f"{name} is in two blocks")
            owner[name] = names[root]
    starts = {modules[m][0]: owner.get(m, "rest") for m in modules}

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    files = {name: open(out / f"{name}.v", "w") for name in ["rest", *names.values()]}
    renamed = {root.lstrip("\\"): name for root, name in names.items()}
    target = files["rest"]
    with open(args.netlist, errors="replace") as handle:
        for number, line in enumerate(handle):
            if number in starts:
                target = files[starts[number]]
            if line.startswith("module") or line.startswith("  \\"):
                kind = MODULE.match(line) if line.startswith("module") else None
                word = kind.group(1) if kind else line.split(None, 1)[0]
                if word.lstrip("\\") in renamed:
                    line = line.replace(word, renamed[word.lstrip("\\")], 1)
            target.write(line)
            if line.startswith("endmodule"):
                target = files["rest"]
    for handle in files.values():
        handle.close()
    (out / "blocks.txt").write_text("".join(f"{name}\n" for name in names.values()))
    print(f"netlist_blocks: {len(names)} blocks and the rest in {out}")


if __name__ == "__main__":
    main()
