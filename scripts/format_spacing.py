#!/usr/bin/env python3
# =============================================================================
# format_spacing.py : spacing and length of statements Verible leaves alone
# =============================================================================
import re
import sys
from collections import defaultdict

SPACE = " \t\r\n"
FORMAT_OFF = re.compile(r"//\s*verilog_format:\s*off\b")
FORMAT_ON = re.compile(r"//\s*verilog_format:\s*on\b")
# A comment line, or a string literal alone on its line, cannot be wrapped
UNBREAKABLE = re.compile(r'\s*(//.*|"([^"\\]|\\.)*"\s*(,|\)*;?)?)$')


# Each non-space character with the gap before it and its line
def split_gaps(text):
    gaps, chars, lines = [], [], []
    index, line = 0, 1
    while True:
        end = index
        while end < len(text) and text[end] in SPACE:
            end += 1
        gaps.append(text[index:end])
        line += text.count("\n", index, end)
        if end == len(text):
            return gaps, chars, lines
        chars.append(text[end])
        lines.append(line)
        index = end + 1


def long_lines(name, text, limit):
    errors = []
    formatting = True
    for number, line in enumerate(text.split("\n"), 1):
        if FORMAT_OFF.search(line):
            formatting = False
        elif FORMAT_ON.search(line):
            formatting = True
        elif formatting and len(line) > limit and not UNBREAKABLE.match(line):
            errors.append(f"{name}:{number}: {len(line)} columns, over the limit of {limit}")
    return errors


def statement_spacing(name, text, wide, limit):
    text_gaps, text_chars, text_lines = split_gaps(text)
    wide_gaps, wide_chars, wide_lines = split_gaps(wide)
    if text_chars != wide_chars:
        return [f"{name}: the unlimited-width format changed more than spacing"]

    # Source lines of each unlimited-width line
    wide_text = wide.split("\n")
    sources = defaultdict(set)
    for position, line in enumerate(wide_lines):
        sources[line].add(text_lines[position])

    # A statement is left as written when it does not fit on one line, and
    # only then is its own line break kept or its own line too long.
    errors = []
    for position in range(1, len(text_chars)):
        line = wide_lines[position]
        if wide_lines[position - 1] != line:
            continue
        if len(wide_text[line - 1]) <= limit and len(sources[line]) == 1:
            continue
        if "\n" in text_gaps[position] or text_gaps[position] == wide_gaps[position]:
            continue
        errors.append(f"{name}:{text_lines[position]}: {text_gaps[position]!r} before "
                      f"{text_chars[position]!r} where Verible puts {wide_gaps[position]!r}")
    return errors


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: format_spacing.py LIMIT FILE UNLIMITED_FORMAT")
    limit = int(sys.argv[1])
    name = sys.argv[2]
    with open(name) as handle:
        text = handle.read()
    with open(sys.argv[3]) as handle:
        wide = handle.read()
    errors = statement_spacing(name, text, wide, limit) + long_lines(name, text, limit)
    for error in errors:
        print(error)
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
