#!/usr/bin/env python3
"""Finds the current line of every row of the mutant table.

A row whose old text is no longer on its line is looked up by that exact text in the same file,
and the nearest match is taken. Without --write the result goes to stdout as id and line, one
row a line, and the run fails if a row's text is gone. With --write the table gets the new line
numbers, rows whose text is gone leave it, and each change is added to the history note.
"""

import argparse
import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()

    lines = TABLE.read_text().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    notes = [line for line in lines if line.startswith("#")]
    rows = [line for line in lines if not line.startswith("#")]
    header, rows = rows[0], rows[1:]
    columns = header.split("\t")

    kept = []
    located = []
    history = []
    gone = 0
    for row in rows:
        fields = row.split("\t")
        fields += [""] * (len(columns) - len(fields))
        item = dict(zip(columns, fields))
        path = Path(item["file"])
        line = int(item["line"])
        text = path.read_text().split("\n") if path.is_file() else []
        matches = [number + 1 for number, current in enumerate(text) if current == item["old"]]
        if line in matches:
            new_line = line
        elif matches:
            new_line = min(matches, key=lambda number: abs(number - line))
            print(f"row {item['id']}: {item['file']} line {line} moved to {new_line}"
                  f" ({len(matches)} matching line{'s' if len(matches) > 1 else ''})",
                  file=sys.stderr)
            history.append(f"# Row {item['id']} moved from line {line} to {new_line} of "
                           f"{item['file']}.")
        else:
            print(f"row {item['id']}: the text of {item['file']} line {line} is gone",
                  file=sys.stderr)
            history.append(f"# Row {item['id']} left the table: the text of {item['file']} "
                           f"line {line} is gone.")
            gone += 1
            continue
        item["line"] = str(new_line)
        located.append(f"{item['id']}\t{new_line}")
        kept.append("\t".join(item[column] for column in columns))

    if args.write:
        TABLE.write_text("\n".join(notes + history + [header] + kept) + "\n")
        print(f"{TABLE}: {len(kept)} rows, {gone} left, {len(history) - gone} moved")
        return
    print("\n".join(located))
    if gone:
        print(f"relocate: {gone} row(s) whose text is gone; run dv/mutants/relocate.py --write "
              "to take them out of the table", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
