#!/usr/bin/env python3
"""Print the source files of a Verilator/slang file list, expanding -F lists."""
import os
import sys


def expand(path):
    base = os.path.dirname(os.path.abspath(path))
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("-F "):
                files += expand(os.path.join(base, line[3:].strip()))
            else:
                files.append(os.path.normpath(os.path.join(base, line)))
    return files


if __name__ == "__main__":
    print(" ".join(expand(sys.argv[1])))
