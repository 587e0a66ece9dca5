#!/usr/bin/env python3
"""List every RTL line that one operator of the fixed list can mutate, as tab-separated rows."""
import re
import sys

# Fixed operator list, tried in this order on each line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
]

# Arithmetic and ordering operators mutate the datapath; equality, logic and flag constants the
# control
DATA_OPERATORS = {">=", " > ", " < ", " + ", " - "}
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic|module|endmodule|function|endfunction|assert|assume|cover|property|endproperty)")


def rows(path):
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            line = text.rstrip("\n")
            if "// Assertions" in line:
                in_assertions = True
            if in_assertions or SKIP.match(line) or "$" in line:
                continue
            code = line.split("//")[0]
            for old, new in OPERATORS:
                if old in code:
                    kind = "data" if old in DATA_OPERATORS else "control"
                    mutated = line.replace(old, new, 1)
                    yield (path, number, kind, line.strip(), mutated.strip())
                    break


for name in sys.argv[1:]:
    for row in rows(name):
        print("\t".join(str(field) for field in row))
