#!/usr/bin/env python3
"""Replace one line of a file, at exactly its recorded number and only if it holds the old text."""
import sys

# --check looks at the line and writes nothing
check = sys.argv[1] == "--check"
arguments = sys.argv[2:] if check else sys.argv[1:]
path, number, old, new = arguments[0], int(arguments[1]), arguments[2], arguments[3]
try:
    with open(path) as handle:
        lines = handle.readlines()
except OSError:
    print(f"{path}: line is gone: the file is missing")
    sys.exit(1)

# A row whose line moved or changed is never applied elsewhere; the table must be followed first
if not 1 <= number <= len(lines):
    print(f"{path}:{number}: line is gone: the file has {len(lines)} lines")
    sys.exit(1)
found = lines[number - 1].strip()
if found != old:
    print(f"{path}:{number}: line is gone: expected '{old}', found '{found}'")
    sys.exit(1)
if check:
    sys.exit(0)

indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
