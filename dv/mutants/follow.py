#!/usr/bin/env python3
"""Move the planted-fault rows from their lines at a revision to the working tree.

    follow.py [--rows ID,ID] [--draw] REV [TABLE]
"""
import argparse
import os
import re
import subprocess
import sys

HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")
LAST_ID = re.compile(r"^# highest id used: M(\d+)\s*$")


def git(*arguments):
    return subprocess.run(["git", *arguments], capture_output=True, text=True)


def hunks(revision, path):
    result = git("diff", "-U0", "--no-color", "--no-ext-diff", revision, "--", path)
    if result.returncode != 0:
        sys.exit(f"follow: git diff {revision} -- {path} failed: {result.stderr.strip()}")
    spans = []
    for text in result.stdout.splitlines():
        match = HUNK.match(text)
        if match:
            start, count = int(match[1]), 1 if match[2] is None else int(match[2])
            new_count = 1 if match[4] is None else int(match[4])
            spans.append((start, count, new_count))
    return spans


# New number of an old line, or None when the line lies in a changed or deleted range
def moved(number, spans):
    shift = 0
    for start, count, new_count in spans:
        if count == 0:
            # Lines inserted after old line start
            if start < number:
                shift += new_count
        elif start <= number < start + count:
            return None
        elif start + count <= number:
            shift += new_count - count
    return number + shift


def id_number(row_id):
    return int(row_id[1:])


def main():
    parser = argparse.ArgumentParser(description="Follow the planted-fault rows to the working tree")
    parser.add_argument("revision")
    parser.add_argument("table", nargs="?", default="dv/mutants/table.tsv")
    parser.add_argument("--rows", default="", help="comma-separated ids; all rows when empty")
    parser.add_argument("--draw", action="store_true", help="draw as many new rows as left")
    options = parser.parse_args()

    top = git("rev-parse", "--show-toplevel").stdout.strip()
    os.chdir(top)
    if git("rev-parse", "--verify", "--quiet", options.revision + "^{commit}").returncode != 0:
        sys.exit(f"follow: no revision {options.revision}")
    chosen = {name for name in options.rows.split(",") if name}
    folder = os.path.dirname(options.table)

    with open(options.table) as handle:
        lines = handle.read().splitlines()
    header = [text for text in lines if text.startswith("#")]
    rows = [text.split("\t") for text in lines if text and not text.startswith("#")]
    unknown = chosen - {row[0] for row in rows}
    if unknown:
        sys.exit(f"follow: no rows {' '.join(sorted(unknown))} in {options.table}")

    # Every row to follow must hold its old text at REV, or the table was not valid there
    sources = {}
    wrong = []
    for row in rows:
        row_id, path, number, old = row[0], row[1], int(row[2]), row[4]
        if chosen and row_id not in chosen:
            continue
        if path not in sources:
            shown = git("show", f"{options.revision}:{path}")
            sources[path] = shown.stdout.splitlines() if shown.returncode == 0 else []
        source = sources[path]
        if not 1 <= number <= len(source) or source[number - 1].strip() != old:
            wrong.append(f"{row_id} {path}:{number}")
    if wrong:
        sys.exit(f"follow: rows not on their text at {options.revision}, table left as it was: "
                 + ", ".join(wrong))

    kept, left = [], []
    spans = {}
    for row in rows:
        row_id, path, number = row[0], row[1], int(row[2])
        if chosen and row_id not in chosen:
            kept.append(row)
            continue
        if not os.path.isfile(path):
            left.append((row, "file is gone"))
            continue
        if path not in spans:
            spans[path] = hunks(options.revision, path)
        number_now = moved(number, spans[path])
        if number_now is None:
            left.append((row, "line changed or deleted"))
            continue
        with open(path) as handle:
            text = handle.read().splitlines()
        if text[number_now - 1].strip() != row[4]:
            sys.exit(f"follow: {row_id} moved to {path}:{number_now} but the text differs")
        if number_now != number:
            print(f"{row_id} {path}: line {number} -> {number_now}")
        kept.append([row_id, path, str(number_now), *row[3:]])

    # The highest id ever used stays recorded, so that a draw never reuses one
    highest = max([id_number(row[0]) for row in rows] or [0])
    for text in header:
        match = LAST_ID.match(text)
        if match:
            highest = max(highest, int(match[1]))
    header = [text for text in header if not LAST_ID.match(text)]
    header.insert(len(header) - 1 if header else 0, f"# highest id used: M{highest:02d}")

    with open(options.table, "w") as handle:
        for text in header:
            handle.write(text + "\n")
        for row in kept:
            handle.write("\t".join(row) + "\n")

    # A row that leaves takes its proof and waiver along
    waivers = os.path.join(folder, "waivers.tsv")
    for row, reason in left:
        row_id = row[0]
        print(f"{row_id} leaves ({reason}): {row[1]}:{row[2]}  {row[4]}")
        proofs = os.path.join(folder, "equivalent")
        if os.path.isdir(proofs):
            for name in sorted(os.listdir(proofs)):
                if name.startswith(row_id + "."):
                    os.remove(os.path.join(proofs, name))
                    print(f"  removed {os.path.join(proofs, name)}")
        if os.path.isfile(waivers):
            with open(waivers) as handle:
                entries = handle.read().splitlines(keepends=True)
            remaining = [text for text in entries if text.split("\t")[0] != row_id]
            if len(remaining) != len(entries):
                with open(waivers, "w") as handle:
                    handle.writelines(remaining)
                print(f"  removed its waiver from {waivers}")
    print(f"follow: {len(kept)} rows kept, {len(left)} left, lines as of the working tree")

    if options.draw and left:
        counts = {"control": 0, "data": 0}
        for row, _ in left:
            counts[row[3]] += 1
        environment = dict(os.environ, MUTANT_TABLE=options.table,
                           CONTROL=str(counts["control"]), DATA=str(counts["data"]))
        result = subprocess.run(["bash", "dv/mutants/draw.sh"], env=environment)
        if result.returncode != 0:
            sys.exit("follow: draw.sh failed")


if __name__ == "__main__":
    main()
