#!/usr/bin/env python3
"""Follow each row's line through the history of its file and report where it now stands.

Usage: relocate_mutants.py [--write] [ID ..]

A row's line is taken from the commit that gave the row its present file and line, and each
later commit of the file, then the working tree, is matched to the one before it line by line.
With --write the line column is set to the line found, so that the runner applies the row to the
line it was drawn for even when the file now holds the same text on other lines. A row whose
line was changed or deleted on the way is reported as gone and left as it is.
"""
import argparse
import csv
import difflib
import io
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = "dv/mutants/mutants.csv"


def git(*arguments):
    result = subprocess.run(["git", "-C", ROOT, *arguments], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def plain(text):
    return " ".join(text.split("//", 1)[0].split())


def origin(row, table_commits):
    """The first commit whose table gives the row its present file and line."""
    for commit in table_commits:
        table = git("show", f"{commit}:{TABLE}")
        for old in csv.DictReader(io.StringIO(table or "")):
            if old["id"] == row["id"] and old["file"] == row["file"] and old["line"] == row["line"]:
                return commit
    return None


def follow(row, start):
    """Index of the row's line in the working tree, or None when an edit took the line away."""
    lines = (git("show", f"{start}:{row['file']}") or "").splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or plain(lines[index]) != plain(row["old"]):
        return None
    later = (git("log", "--reverse", "--format=%H", f"{start}..HEAD", "--", row["file"]) or "").split()
    versions = [(git("show", f"{commit}:{row['file']}") or "").splitlines() for commit in later]
    with open(os.path.join(ROOT, row["file"])) as handle:
        versions.append(handle.read().splitlines())
    for version in versions:
        # White space is compared as one run, since reformatting realigns lines it keeps.
        matcher = difflib.SequenceMatcher(None, [plain(x) for x in lines],
                                          [plain(x) for x in version], autojunk=False)
        moved = None
        for before, after, size in matcher.get_matching_blocks():
            if before <= index < before + size:
                moved = after + index - before
        if moved is None:
            return None
        index, lines = moved, version
    return index


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()
    with open(os.path.join(ROOT, TABLE)) as handle:
        reader = csv.DictReader(handle)
        fields = reader.fieldnames
        rows = list(reader)
    table_commits = (git("log", "--reverse", "--format=%H", "--", TABLE) or "").split()

    gone = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        start = origin(row, table_commits)
        index = follow(row, start) if start else None
        if index is None:
            gone += 1
            print(f"GONE    mutant {row['id']:>2} {row['file']}:{row['line']}")
            continue
        if index + 1 != int(row["line"]):
            print(f"moved   mutant {row['id']:>2} {row['file']}:{row['line']} to line {index + 1}")
            row["line"] = str(index + 1)
        else:
            print(f"ok      mutant {row['id']:>2} {row['file']}:{row['line']}")
    if args.write:
        with open(os.path.join(ROOT, TABLE), "w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=fields)
            writer.writeheader()
            writer.writerows(rows)
    print(f"{gone} rows whose line is gone")
    return 1 if gone else 0


if __name__ == "__main__":
    sys.exit(main())
