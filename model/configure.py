#!/usr/bin/env python3
# ============================================================================
# configure.py : Murphi model with its constants overridden
# ============================================================================

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("output")
    parser.add_argument("constants", nargs="*", metavar="NAME=VALUE")
    args = parser.parse_args()

    with open(args.model) as handle:
        text = handle.read()

    # Overrides
    for item in args.constants:
        name, sep, value = item.partition("=")
        if not sep or not re.fullmatch(r"[A-Z_][A-Z0-9_]*", name) or not re.fullmatch(r"[0-9]+", value):
            sys.exit(f"configure: bad constant {item!r}")
        pattern = re.compile(rf"^(\s*{name}\s*:\s*)[0-9]+(\s*;)", re.MULTILINE)
        text, count = pattern.subn(rf"\g<1>{value}\g<2>", text)
        if count != 1:
            sys.exit(f"configure: constant {name} found {count} times in {args.model}")

    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
