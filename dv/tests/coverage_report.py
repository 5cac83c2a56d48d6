import fnmatch
import os
import re
import shutil
import subprocess
from pathlib import Path

TESTS = Path("dv/tests/tests.txt")
KNOWN = Path("dv/tests/known_fail.txt")
COVERAGE_LIST = Path("dv/tests/coverage.txt")
EXCLUDE = Path("dv/tests/coverage_exclude.txt")
PLAN = Path("doc/test_plan.rst")
SHIPPED = ["rtl/bat_olt_min.f", "rtl/bat_olt_dba.f", "rtl/bat_olt.f"]
TARGET = 90.0
# Units held to the target on their own, each its top file and the files of
# its submodules (the files whose names extend its own)
UNIT_TARGETS = ["bat_us1g_pcs", "bat_us1g_fec", "bat_us1g_mac", "bat_us_mac_merge", "bat_us_sync_arm",
                "bat_us_sync", "bat_us_mac", "bat_grant", "bat_dba", "bat_disc", "bat_regs", "bat_stats",
                "bat_ds_mac"]


class ListError(Exception):
    pass


def read_rows(path):
    """Words of each line that is not blank or a comment, with its place."""
    if not path.is_file():
        raise ListError(f"{path} is missing")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        words = text.split("#", 1)[0].split()
        if words:
            yield f"{path}:{number}", words


# SOURCES


def listed_sources(filelist, seen):
    """Adds the sources of a file list and of the lists it includes with -f."""
    if not Path(filelist).is_file():
        raise ListError(f"{filelist} is missing")
    words = Path(filelist).read_text().split()
    for index, word in enumerate(words):
        if word in ("-f", "-F") and index + 1 < len(words):
            listed_sources(words[index + 1], seen)
        elif word.endswith((".sv", ".v")):
            seen[os.path.normpath(word)] = True
    return seen


def read_info(path):
    """Hits of each line and branch of each file in an lcov file, the best of every run."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        key, _, value = line.partition(":")
        if key == "SF":
            current = files.setdefault(os.path.relpath(value), {"lines": {}, "branches": {}})
        elif key == "DA":
            number, count = value.split(",")[:2]
            current["lines"][number] = max(current["lines"].get(number, 0), int(count))
        elif key == "BRDA":
            number, block, branch, count = value.split(",")
            place = (number, block, branch)
            current["branches"][place] = max(current["branches"].get(place, 0), 0 if count == "-" else int(count))
    return files


# EXCLUSIONS
# Rows of FILE:LINE "TEXT" REASON. TEXT must match the line, so an edit that
# moves the line is caught.


def parse_exclusions(path):
    if not path.is_file():
        raise ListError(f"{path} is missing")
    exclusions = {}
    row = re.compile(r'^(\S+):(\d+)\s+"(.*)"\s+(\S.*)$')
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = row.match(text)
        if not match:
            raise ListError(f'{path}:{number}: expected FILE:LINE "TEXT" REASON')
        name, line_number, line, _ = match.groups()
        exclusions[(name, line_number)] = (line, f"{path}:{number}")
    return exclusions


def check_exclusions(exclusions, files):
    problems = []
    for (name, number), (line, where) in sorted(exclusions.items()):
        source = Path(name)
        lines = source.read_text().splitlines() if source.is_file() else []
        if int(number) > len(lines) or lines[int(number) - 1].strip() != line:
            moved = [str(index) for index, text in enumerate(lines, 1) if text.strip() == line]
            hint = f" (the text is now at line {', '.join(moved)})" if moved else ""
            problems.append(f"{where}: {name}:{number} no longer reads \"{line}\"{hint}")
        elif number not in files.get(name, {}).get("lines", {}):
            problems.append(f"{where}: {name}:{number} has no coverage point")
        elif files[name]["lines"][number] or any(
                count for place, count in files[name]["branches"].items() if place[0] == number):
            problems.append(f"{where}: {name}:{number} is excluded but was hit")
    return problems


# TEST PLAN


def list_tables(path):
    """Rows of every list-table of an RST file, each row a list of its cells' text."""
    tables = []
    rows = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is None:
            continue
        elif stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and line.startswith("       "):
            rows[-1][-1] += " " + stripped
        elif stripped and not line.startswith(" "):
            rows = None
    return tables


def plan_names(cell):
    """Names and patterns of a plan cell: literal names, globs, and ranges such as A0 to A4."""
    names = re.findall(r"``([^`]+)``", cell)
    if len(names) == 2 and " to " in cell:
        first = re.match(r"(.*?)(\d+)$", names[0])
        last = re.match(r"(.*?)(\d+)$", names[1])
        if first and last and first.group(1) == last.group(1):
            return [f"{first.group(1)}{n}" for n in range(int(first.group(2)), int(last.group(2)) + 1)]
    return names


def read_plan(path):
    """Cover points of the plan, the unreachable ones with their reasons, and
    the tests left out of the coverage list with theirs."""
    listed, unreachable, left_out = [], {}, {}
    for rows in list_tables(path):
        header = [cell.strip().lower() for cell in rows[0]] if rows else []
        for row in rows[1:]:
            reason = row[1].strip() if len(row) > 1 else ""
            if header[:2] == ["cover point", "bound to"]:
                listed += plan_names(row[0])
            elif header == ["cover point", "reason"]:
                unreachable.update((name, reason) for name in plan_names(row[0]))
            elif header == ["tests left out", "reason"]:
                left_out.update((name, reason) for name in plan_names(row[0]))
    return listed, unreachable, left_out


def cover_points(data):
    """Hits of each cover property by its label, with the tests that hit it and its bind instances."""
    record = re.compile(r"^C '(.*)' (\d+)$")
    points = {}
    for path in data:
        test = Path(path).parent.parent.name
        for text in open(path, errors="replace"):
            match = record.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            hierarchy = fields.get("h", "").split(".")
            entry = points.setdefault(hierarchy[-1], [0, set(), set()])
            entry[0] += int(match.group(2))
            if int(match.group(2)):
                entry[1].add(test)
            if len(hierarchy) > 1:
                entry[2].add(hierarchy[-2].split("*")[-1])
    return points


def check_points(points, listed, unreachable):
    problems = []
    for name in sorted(points):
        if not any(fnmatch.fnmatchcase(name, pattern) for pattern in listed):
            problems.append(f"cover point {name} is not in the test plan")
    for pattern in listed:
        if not any(fnmatch.fnmatchcase(name, pattern) for name in points):
            problems.append(f"the test plan lists {pattern}, which no testbench compiles")
    for name, reason in sorted(unreachable.items()):
        if not reason:
            problems.append(f"unreachable cover point {name} has no reason in the test plan")
        if name in points and points[name][0]:
            problems.append(f"cover point {name} is listed as unreachable but was hit")
    for name, (hits, _, _) in sorted(points.items()):
        if not hits and name not in unreachable:
            problems.append(f"cover point {name} was not hit")
    if not points:
        problems.append("no cover point was compiled in")
    return problems


def check_left_out(chosen, tests, left_out):
    """Every test of the list is in the coverage list or left out with a reason, never both."""
    problems = []
    for test in tests:
        named = [pattern for pattern in left_out if fnmatch.fnmatchcase(test.name, pattern)]
        if test.name in chosen and named:
            problems.append(f"{test.name} is in {COVERAGE_LIST} and left out in {PLAN}")
        elif test.name not in chosen and not named:
            problems.append(f"{test.name} is left out of {COVERAGE_LIST} with no reason in {PLAN}")
        elif named and not left_out[named[0]]:
            problems.append(f"{test.name} is left out in {PLAN} with no reason")
    return problems


# REPORT


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(files, names, exclusions=None):
    """Lines hit, lines, branches hit and branches over the named files."""
    counts = [0, 0, 0, 0]
    for name in names:
        lines = files[name]["lines"]
        branches = files[name]["branches"]
        if exclusions:
            lines = {number: count for number, count in lines.items() if (name, number) not in exclusions}
            branches = {place: count for place, count in branches.items() if (name, place[0]) not in exclusions}
        found = [sum(1 for count in lines.values() if count), len(lines),
                 sum(1 for count in branches.values() if count), len(branches)]
        counts = [total + count for total, count in zip(counts, found)]
    return counts


def unit_files(unit, names):
    return [name for name in names if Path(name).stem == unit or Path(name).stem.startswith(unit + "_")]


def units_of(names):
    """Each file under the shortest file name that its own name extends."""
    stems = {Path(name).stem for name in names}
    units = {}
    for name in names:
        stem = Path(name).stem
        parents = [other for other in stems if stem == other or stem.startswith(other + "_")]
        units.setdefault(min(parents, key=len), []).append(name)
    return units


def check(build, chosen, tests, partial=False):
    """Merges the coverage of the runs of the chosen tests, prints the summary
    and returns whether every check passed. A partial check is of a few
    tests, and only prints."""
    folder = build / "coverage"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    runs = [build / "verilator" / "test" / test.name / f"seed{seed}" for test in chosen for seed in test.seeds]
    data = sorted(str(run / "coverage.dat") for run in runs if (run / "coverage.dat").is_file())
    if not data:
        print("coverage: no run wrote coverage data")
        return False
    info = folder / "coverage.info"
    log = folder / "verilator_coverage.log"
    command = ["verilator_coverage", "--write-info", info, "--annotate", folder / "annotated", "--annotate-all"]
    with open(log, "w") as out:
        code = subprocess.run([str(word) for word in command + data], stdout=out, stderr=subprocess.STDOUT).returncode
    if code != 0:
        print(f"coverage: verilator_coverage exit {code}, see {log}")
        return False

    files = read_info(info)
    try:
        exclusions = parse_exclusions(EXCLUDE)
        shipped = {}
        for filelist in SHIPPED:
            listed_sources(filelist, shipped)
        compiled = {}
        for filelist in dict.fromkeys(test.filelist for test in chosen):
            listed_sources(filelist, compiled)
        listed, unreachable, left_out = read_plan(PLAN)
    except ListError as error:
        print(f"coverage: {error}")
        return False
    # A partial run compiles only some files, so only their exclusions are checked
    problems = check_exclusions({key: row for key, row in exclusions.items() if key[0] in files or not partial},
                                files)
    if not partial:
        problems += check_left_out({test.name for test in chosen}, tests, left_out)
    if not listed:
        problems.append(f"{PLAN} lists no cover point")

    # A package or a file of bare instances has no coverage point, so it has
    # no data although a testbench compiles it
    counted = [name for name in shipped if name in files]
    if not partial:
        problems += [f"{name} is shipped but no testbench of the coverage list compiles it"
                     for name in shipped if name not in compiled]
    text = [f"coverage data from {len(data)} of {len(runs)} runs (a failing run writes none)",
            f"shipped RTL of {', '.join(SHIPPED)}, each file counted once; branches are the arms of each if, "
            "case and conditional that Verilator's line coverage records", "",
            f"{'file':40} {'lines':17} {'branches':17}"]
    for name, counts in [(name, figures(files, [name], exclusions)) for name in counted] + [
            ("total", figures(files, counted, exclusions)), ("total without exclusions", figures(files, counted))]:
        text.append(f"{name:40} {percent(*counts[:2]):6.1f}% {counts[0]:4}/{counts[1]:<4} "
                    f"{percent(*counts[2:]):6.1f}% {counts[2]:4}/{counts[3]:<4}")
    text.append(f"{len(exclusions)} lines excluded by {EXCLUDE}")

    # Units, a unit being its top file and its submodules' files
    text += ["", f"{'unit':40} {'lines':17} {'branches':17}"]
    units = units_of(counted)
    rows = [(unit, sorted(units[unit])) for unit in sorted(units) if len(units[unit]) > 1]
    rows += [(unit, unit_files(unit, counted)) for unit in UNIT_TARGETS if unit not in dict(rows)]
    for unit, names in sorted(rows):
        if not names:
            continue
        counts = figures(files, names, exclusions)
        mark = " *" if unit in UNIT_TARGETS else ""
        text.append(f"{unit:40} {percent(*counts[:2]):6.1f}% {counts[0]:4}/{counts[1]:<4} "
                    f"{percent(*counts[2:]):6.1f}% {counts[2]:4}/{counts[3]:<4}{mark}")
    text.append(f"* held to {TARGET:.0f}% on its own, after exclusions")
    for unit in UNIT_TARGETS:
        names = unit_files(unit, counted)
        if not names:
            if not partial:
                problems.append(f"unit {unit} has no coverage data")
            continue
        counts = figures(files, names, exclusions)
        for kind, hit, total in (("line", *counts[:2]), ("branch", *counts[2:])):
            if percent(hit, total) < TARGET:
                problems.append(f"unit {unit}: {kind} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
    pointless = [name for name in shipped if name in compiled and name not in files]
    if pointless:
        text.append(f"compiled, with no coverage point: {' '.join(pointless)}")

    points = cover_points(data)
    if not partial:
        problems += check_points(points, listed, unreachable)
    text += ["", f"{'cover point':36} {'bound in':24} {'hits':>9}  tests"]
    for name, (hits, hit_by, instances) in sorted(points.items()):
        note = " (unreachable in the plan)" if name in unreachable else ""
        text.append(f"{name:36} {','.join(sorted(instances)):24} {hits:9}  {' '.join(sorted(hit_by))}{note}")
    reached = sum(1 for hits, _, _ in points.values() if hits)
    text.append(f"cover points: {reached} of {len(points)} hit, "
                f"{sum(1 for name in unreachable if name in points)} unreachable in the plan")

    kept = figures(files, counted, exclusions)
    raw = figures(files, counted)
    for name, hit, total in (("line", *kept[:2]), ("branch", *kept[2:])):
        if percent(hit, total) < TARGET:
            problems.append(f"{name} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
    text += [""] + problems + [
        f"coverage: lines {percent(*kept[:2]):.1f}%, branches {percent(*kept[2:]):.1f}% after exclusions "
        f"({percent(*raw[:2]):.1f}% and {percent(*raw[2:]):.1f}% before) against {TARGET:.0f}%, "
        f"{reached} of {len(points)} cover points hit: {'NOT MET' if problems else 'met'}"]
    if partial:
        text.append("partial: a few tests only, so the figures are not checked against the target")
    (folder / "summary.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    print(f"coverage: annotated sources in {folder / 'annotated'}, summary in {folder / 'summary.txt'}")
    return not problems
