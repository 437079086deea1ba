"""Apply the first fitting operator of a fixed list to one RTL line."""
import re
import sys

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?=[a-z_(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"~(?=[a-z_(])", ""),
]


def mutate(line):
    code, sep, comment = line.partition("//")
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count and new != code:
            return new + sep + comment
    return None


if __name__ == "__main__":
    result = mutate(sys.argv[1])
    if result is None:
        sys.exit(1)
    print(result)
