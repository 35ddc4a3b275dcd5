#!/usr/bin/env python3
"""Copy a netlist without the parameters of the named black-boxed modules' instances."""
import re
import sys

source, target, *boxes = sys.argv[1:]
names = "|".join(re.escape(box) for box in boxes)
pattern = re.compile(rf"^(\s*(?:{names}))\s*#\(\n(?:\s*\..*\n)*?\s*\)(\s*\S+\s*\()$", re.M)
text, count = pattern.subn(r"\1\2", open(source).read())
if count == 0:
    sys.exit(f"{source}: no instance of {' '.join(boxes)} found")
open(target, "w").write(text)
