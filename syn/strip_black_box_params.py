#!/usr/bin/env python3
"""Drop parameter overrides from black-box instances, which OpenSTA cannot read."""

import re
import sys

path, modules = sys.argv[1], [name for name in sys.argv[2].split(",") if name]
with open(path, encoding="utf-8") as handle:
    text = handle.read()
for module in modules:
    pattern = re.compile(r"^(\s*)" + re.escape(module) + r" #\(\n(?:\s+\.\w+\([^()]*\),?\n)+\s*\) ",
                         re.MULTILINE)
    text, count = pattern.subn(lambda match: f"{match.group(1)}{module} ", text)
    print(f"{module}: {count} instances")
with open(path, "w", encoding="utf-8") as handle:
    handle.write(text)
