#!/usr/bin/env python3
"""Copies an RTL file with $onehot of a plain name spelled out in bit operations."""
import re
import sys

source, target = sys.argv[1], sys.argv[2]
text = open(source).read()
text = re.sub(r"\$onehot\((\w+)\)", r"((\1 != '0) && ((\1 & (\1 - 1'b1)) == '0))", text)
if "$onehot(" in text:
    sys.exit(f"{source}: a $onehot of an expression is left")
open(target, "w").write(text)
