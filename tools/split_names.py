#!/usr/bin/env python3
# ============================================================================
# split_names.py : strips new instance prefixes from netlist cell names
# ============================================================================
"""Rename the cells of a flat synthesis netlist for the split proof.

Synthesis names a flattened register after its instance path, so a register
that moved into a new submodule is named u_part.name_q where the unsplit
reference names it name_q. The equivalence checker leaves its registers free
but pairs them by name to find a relation, and at the large size it finds
none without the old names. Only the escaped cell and net names that start
with one of the given instance prefixes are renamed, the logic is left as it
is, and a rename that would give two cells or nets one name fails.
"""

import re
import sys

ESCAPED = re.compile(r"\\(\S+)")


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: split_names.py NETLIST_IN NETLIST_OUT [PREFIX ..]")
    source, target, prefixes = sys.argv[1], sys.argv[2], [p + "." for p in sys.argv[3:]]
    text = open(source).read()

    before = set(ESCAPED.findall(text))
    renamed = {}
    for name in before:
        for prefix in prefixes:
            if name.startswith(prefix):
                renamed[name] = name[len(prefix):]
                break

    # A new name must not be taken already, nor be given twice
    taken = before - set(renamed)
    clashes = sorted(new for new in renamed.values() if new in taken)
    if clashes or len(set(renamed.values())) != len(renamed):
        raise SystemExit(f"split_names.py: renaming would merge names, such as {clashes[:5]}")

    text = ESCAPED.sub(lambda match: "\\" + renamed.get(match.group(1), match.group(1)), text)
    open(target, "w").write(text)
    print(f"split_names.py: {len(renamed)} names renamed by the prefixes {' '.join(sys.argv[3:])}")


if __name__ == "__main__":
    main()
