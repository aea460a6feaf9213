#!/usr/bin/env python3
"""Print the source files of .f file lists, nested -f lists expanded, as absolute paths."""

import sys
from pathlib import Path


def expand(list_file, root, seen):
    """Files in order; a list or file named twice is taken once."""
    for raw in Path(list_file).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#") or line.startswith("+"):
            continue
        if line.startswith("-f "):
            nested = root / line[3:].strip()
            if nested not in seen:
                seen.add(nested)
                yield from expand(nested, root, seen)
            continue
        if line.startswith("-"):
            sys.exit(f"{list_file}: option not handled: {line}")
        path = (root / line).resolve()
        if path not in seen:
            seen.add(path)
            yield str(path)


if __name__ == "__main__":
    seen = set()
    files = []
    for list_file in sys.argv[1:]:
        files.extend(expand(Path(list_file), Path.cwd(), seen))
    print(" ".join(files))
