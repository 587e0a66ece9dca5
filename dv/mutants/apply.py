#!/usr/bin/env python3
"""Replace one line of a file, found by its text; of several equal lines the one nearest the
recorded line number is taken."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
hits = [index for index, line in enumerate(lines) if line.strip() == old]
if not hits:
    print(f"{path}: line is gone: {old}")
    sys.exit(1)
index = min(hits, key=lambda hit: abs(hit + 1 - number))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
