"""Writes a make rule that makes a layout stamp depend on the RTL files of its unit."""

import argparse
import re
import sys
from pathlib import Path


def unit_files(file_list, top):
    folder = file_list.parent
    files = {Path(line).stem: folder / line for line in file_list.read_text().split()}
    if top not in files:
        sys.exit(f"{top} is not a file of {file_list}")
    seen = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in seen:
            continue
        seen.add(name)
        # Every module or package of the list that the file names, which
        # also catches a name in a comment, so the list errs on the long side.
        names = set(re.findall(r"\b(hsd_\w+)\b", files[name].read_text()))
        pending += sorted(names & files.keys())
    return sorted(str(files[name]) for name in seen)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, required=True, help="RTL file list")
    parser.add_argument("--target", required=True, help="stamp that depends on the files")
    parser.add_argument("top", help="module laid out")
    args = parser.parse_args()
    print(f"{args.target}: " + " ".join(unit_files(args.list, args.top)))


if __name__ == "__main__":
    main()
