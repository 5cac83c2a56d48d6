#!/usr/bin/env python3
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
TESTS = Path("dv/tests/tests.txt")
SEED = "batna-olt mutants"

# A line is control logic when it holds a condition (if, case, ?:) or assigns a
# signal whose name has one of these words between underscores. Every other
# logic line is datapath.
CONTROL_WORDS = "state|valid|ready|en|busy|done|start|last|count|cnt|ptr|sel|err|flag|req|ack|irq|hold|lock|phase"
CONTROL_NAME = re.compile(rf"(^|_)({CONTROL_WORDS})(_|$)")
CONDITION = re.compile(r"\bif\s*\(|\bcase[zx]?\s*\(|\?")
# Reset tests are left out too, because every test kills a fault in them.
SKIP = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|parameter|localparam|typedef|input|output|inout|import|module|"
    r"function|task|genvar|for)\b|^\s*`|\b(assert|assume|cover|property|sequence)\b|\|->|\|=>|##|\$(past|rose|fell|stable)|"
    r"\bif\s*\(\s*!\s*i_\w*rst\w*_n\s*\)|\bif\s*\(\s*!\s*i_presetn\s*\)"
)
TARGET = re.compile(r"(?:[\w.]+(?:\[[^\]]*\])*|\{[^}]*\})\s*$")


# FAULT OPERATORS
def literal_off_by_one(match):
    if match.group("plain"):
        return str(int(match.group("plain")) + 1)
    width, base, digits = int(match.group("width")), match.group("base"), match.group("digits")
    radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
    try:
        value = int(digits.replace("_", ""), radix)
    except ValueError:
        return match.group(0)
    value = value + 1 if value + 1 < 2**width else value - 1
    return f"{width}'{base}" + {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]


def shifted_index(match):
    index = int(match.group(1))
    return f"[{index - 1 if index else 1}]"


OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<\-=])<(?![<=])", "<="),
    ("le_to_lt", r"<=", "<"),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge_to_gt", r">=", ">"),
    ("add_to_sub", r"(?<=[\w)\]\s])\+(?![+:])", "-"),
    ("sub_to_add", r"(?<=[\w)\]\s])-(?![-:>])", "+"),
    ("and_to_or", r"(?<!&)&(?!&)", "|"),
    ("or_to_and", r"(?<!\|)\|(?![|\-=])", "&"),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    (
        "constant_off_by_one",
        r"(?P<width>\d+)'(?P<base>[dDhHbB])(?P<digits>[0-9a-fA-F_]+)|(?<![\w'.$\[:])(?P<plain>\d+)(?![\w'.:\]])",
        literal_off_by_one,
    ),
    ("condition_inverted", r"\bif\s*\(", None),
    ("index_shifted", r"(?<=\w)\[(\d+)\]", shifted_index),
]


# Target and operator of an assignment, at bracket depth 0
def assignment(code):
    depth = 0
    for position, char in enumerate(code):
        depth += 1 if char in "([{" else -1 if char in ")]}" else 0
        if depth or char not in "<=":
            continue
        before, after = code[position - 1 : position], code[position + 1 : position + 2]
        if char == "<" and after == "=" and before != "<":
            end = position + 2
        elif char == "=" and after != "=" and before not in "=!<>":
            end = position + 1
        else:
            continue
        target = TARGET.search(code[:position])
        return (target.start() if target else position), end
    return None


def invert_condition(code, start):
    depth = 0
    open_at = code.index("(", start)
    for position in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return code[: open_at + 1] + "!(" + code[open_at + 1 : position] + "))" + code[position + 1 :]
    return None


def mutate(line, name):
    code, mark, comment = line.partition("//")
    _, pattern, replacement = next(operator for operator in OPERATORS if operator[0] == name)
    guarded = assignment(code) or (0, 0)
    for match in re.finditer(pattern, code):
        if match.start() < guarded[1] and match.end() > guarded[0]:
            continue
        if name == "condition_inverted":
            new = invert_condition(code, match.start())
        else:
            text = replacement(match) if callable(replacement) else replacement
            new = code[: match.start()] + text + code[match.end() :]
        if new and new != code:
            return new + mark + comment
    return None


def faults(line):
    return [name for name, _, _ in OPERATORS if mutate(line, name)]


# CANDIDATE LINES
def candidates(unit, taken):
    files = sorted(path for path in Path("rtl").glob("*.sv") if path.stem == unit or path.stem.startswith(unit + "_"))
    if not files:
        sys.exit(f"draw: no RTL files for {unit}")
    found = {"control": [], "data": []}
    for file in files:
        in_comment = in_assertions = False
        for number, raw in enumerate(file.read_text().splitlines(), 1):
            code = raw.split("//", 1)[0]
            if re.match(r"\s*//\s*ASSERTIONS", raw):
                in_assertions = True
            if re.match(r"\s*endmodule", raw):
                in_assertions = False
            if in_comment:
                in_comment = "*/" not in raw
                continue
            if "/*" in code:
                in_comment = "*/" not in code.split("/*", 1)[1]
                continue
            if in_assertions or "\t" in raw or SKIP.search(code) or (str(file), number) in taken:
                continue

            span = assignment(code)
            condition = CONDITION.search(code)
            if not (span or condition) or not faults(raw.strip()):
                continue
            names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", code[span[0] : span[1]])) if span else []
            control = condition or any(CONTROL_NAME.search(name) for name in names)
            found["control" if control else "data"].append(f"{file}\t{number}")
    return found


def shuffle(items, count, seed):
    if not items or count <= 0:
        return []
    with tempfile.NamedTemporaryFile(prefix="draw") as source:
        block = seed.encode()
        for _ in range(1 << 14):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.splitlines()


def main():
    if len(sys.argv) not in (3, 4) or not sys.argv[2].isdigit():
        sys.exit("usage: dv/mutants/draw.py UNIT COUNT [TEST]")
    unit, count = sys.argv[1], int(sys.argv[2])
    names = [line.split()[0] for line in TESTS.read_text().splitlines() if line.split() and not line.startswith("#")]
    short = unit.removeprefix("bat_")
    test = sys.argv[3] if len(sys.argv) == 4 else next((name for name in names if name.startswith(short)), None)
    if test not in names:
        sys.exit(f"draw: name the test that must kill the mutants of {unit}; it must be in {TESTS}")

    rows = [line.split("\t") for line in TABLE.read_text().splitlines() if line and not line.startswith(("#", "id\t"))]
    taken = {(row[2], int(row[3])) for row in rows}
    classes = [row[4] for row in rows]
    found = candidates(unit, taken)

    # The odd mutant goes to whichever class the table holds fewer of.
    control = count // 2 + (count % 2 if classes.count("control") <= classes.count("data") else 0)
    seed = f"{SEED}:{unit}:{len(rows)}"
    drawn = [(place, "control") for place in shuffle(found["control"], control, seed + ":control")]
    drawn += [(place, "data") for place in shuffle(found["data"], count - len(drawn), seed + ":data")]
    spare = [place for place in found["control"] if place not in {place for place, _ in drawn}]
    drawn += [(place, "control") for place in shuffle(spare, count - len(drawn), seed + ":spare")]
    if len(drawn) < count:
        sys.exit(f"draw: {unit} has only {len(drawn)} lines left to mutate")

    next_id = max((int(row[0]) for row in rows), default=0) + 1
    with TABLE.open("a") as table:
        for index, (place, kind) in enumerate(drawn):
            file, number = place.split("\t")
            old = Path(file).read_text().splitlines()[int(number) - 1].strip()
            fault = shuffle(faults(old), 1, f"{seed}:{place}")[0]
            row = [str(next_id + index), unit, file, number, kind, old, mutate(old, fault), test]
            table.write("\t".join(row) + "\n")
            print("\t".join(row))


if __name__ == "__main__":
    main()
