#!/usr/bin/env python3
"""Flatten a file list for synthesis, leaving out the macros' simulation models."""
import sys


def walk(path, out):
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("-f "):
                child = line[3:].strip()
                if "rtl/models/" not in child:
                    walk(child, out)
            elif "rtl/models/" not in line:
                out.append(line)


files = []
walk(sys.argv[1], files)
print("\n".join(files))
