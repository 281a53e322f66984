#!/usr/bin/env python3
"""Drop the parameter lists that synthesis leaves on black-box instances."""
import re
import sys

leaves = set(sys.argv[1].split())
opening = re.compile(r"^(\s*)(\w+) #\($")
closing = re.compile(r"^\s*\) (\\\S+|\w+)\s+\($")

with open(sys.argv[2]) as src, open(sys.argv[3], "w") as dst:
    pending = None
    for line in src:
        if pending is None:
            match = opening.match(line)
            if match and match.group(2) in leaves:
                pending = match
                continue
            dst.write(line)
        else:
            match = closing.match(line)
            if match:
                dst.write(f"{pending.group(1)}{pending.group(2)} {match.group(1)}  (\n")
                pending = None
            elif not re.match(r"^\s*\.\w+\(.*\),?$", line):
                sys.exit(f"unexpected line in a parameter list: {line.rstrip()}")
    if pending is not None:
        sys.exit("parameter list not closed")
