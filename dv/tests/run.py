#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from dataclasses import dataclass, field, replace
from pathlib import Path

import coverage_report
from coverage_report import ListError, read_rows

OPTION_KEYS = ("model", "gen", "timeout", "random_init", "more")
DEFAULT_TIMEOUT = 300

# Loops of up to 72 passes are unrolled, above Verilator's 64, so that the
# count of ones over each 66-bit block in the delimiter search becomes straight
# code. As a loop it took about a sixth of the run time of a top-level test.
VERILATOR_FLAGS = [
    "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique", "--unroll-count", "72", "-Wno-fatal",
]
# Generated code is split into small functions and files, which the compiler
# handles far faster than a few large ones. The test sequence of a top-level
# bench is one coroutine that cannot be split, because Verilator inlines every
# task it calls, and its file is compiled without optimisation. At -Os that
# file alone took more than 11 minutes of compiler time. It only runs between
# clock waits, so this costs little run time.
SPLIT_FLAGS = ["--output-split", "20000", "--output-split-cfuncs", "5000", "--output-groups", "0"]
COLD_LINES = 100000
BUILD_TIMEOUT = 3600

# The time limits of the list are set for the simulator, and a run under
# Verilator with coverage takes several times as long
VERILATOR_TIME_FACTOR = 6

SIM_CODES = {
    1: ("FAIL", "the test failed"),
    2: ("ERROR", "the testbench did not build"),
    3: ("ERROR", "the run ended without $finish or crashed"),
    4: ("ERROR", "timed out"),
}


@dataclass
class Test:
    name: str
    top: str
    filelist: str
    seeds: list
    models: list = field(default_factory=list)
    generator: list = field(default_factory=list)
    timeout: int = DEFAULT_TIMEOUT
    random_init: str = ""
    more: list = field(default_factory=list)  # seeds run by make test-more and by --only, not by make test
    plusargs: list = field(default_factory=list)
    inputs: Path = None  # an earlier run's generated inputs, one seed<N> folder a seed


@dataclass
class Outcome:
    status: str
    reason: str = ""
    log: Path = None
    results: list = field(default_factory=list)
    seconds: float = 0.0
    not_run: bool = False  # did not build or start, which a known failure does not excuse


# LISTS


def parse_seeds(text, where):
    try:
        seeds = [int(word) for word in text.split(",")]
    except ValueError:
        raise ListError(f"{where}: seeds must be integers, got '{text}'")
    if min(seeds) < 1:
        raise ListError(f"{where}: seeds must be 1 or more")
    return seeds


def parse_tests(path):
    tests = {}
    for where, words in read_rows(path):
        if len(words) < 4:
            raise ListError(f"{where}: expected name, top, file list and seeds")
        test = Test(*words[:3], parse_seeds(words[3], where))
        if test.name in tests:
            raise ListError(f"{where}: test {test.name} is listed twice")
        for word in words[4:]:
            key, _, value = word.partition("=")
            if word.startswith("+"):
                test.plusargs.append(word)
            elif key == "model" and value:
                test.models += value.split(",")
            elif key == "gen" and value:
                test.generator = value.split(",")
            elif key == "timeout" and value.isdigit():
                test.timeout = int(value)
            elif key == "random_init" and value:
                test.random_init = value
            elif key == "more" and value:
                test.more = parse_seeds(value, where)
            else:
                raise ListError(f"{where}: cannot read '{word}' (options: {', '.join(OPTION_KEYS)}, +plusarg)")
        tests[test.name] = test
    return tests


def parse_known(path, tests):
    known = {}
    for where, words in read_rows(path):
        if len(words) < 2:
            raise ListError(f"{where}: a known failure needs a reason")
        if words[0] not in tests:
            raise ListError(f"{where}: {words[0]} is not in the test list")
        known[words[0]] = " ".join(words[1:])
    return known


def parse_coverage_list(path, tests):
    """Tests of the coverage list, each with the seeds it runs on under Verilator."""
    chosen = {}
    for where, words in read_rows(path):
        if len(words) != 2:
            raise ListError(f"{where}: expected a test name and its seeds")
        if words[0] not in tests:
            raise ListError(f"{where}: {words[0]} is not in the test list")
        if words[0] in chosen:
            raise ListError(f"{where}: {words[0]} is listed twice")
        test = tests[words[0]]
        chosen[test.name] = Test(**dict(vars(test), seeds=parse_seeds(words[1], where)))
    return chosen


def missing_inputs(test):
    needed = [test.filelist] + test.models + test.generator[:1]
    return [name for name in needed if not Path(name).is_file()]


# RUNNING


def run_logged(command, log, timeout):
    """Runs a command into its log; returns its exit code, or None when it timed out."""
    command = [str(word) for word in command]
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n\n")
        out.flush()
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def fresh(folder):
    folder = folder.resolve()
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    return folder


def short_name(top, *words):
    return f"{top}-{hashlib.sha1(' '.join(words).encode()).hexdigest()[:8]}"


def result_lines(log):
    with open(log, errors="replace") as text:
        return [line.rstrip() for line in text if line.startswith("RESULT:")]


# The simulator writes only sim.log and sim.exit into a seed folder, so every
# other file there came from the generator
def copy_inputs(source, folder):
    files = [path for path in source.glob("*") if path.is_file() and path.name not in ("sim.log", "sim.exit")]
    if not files:
        return Outcome("ERROR", f"no generated inputs in {source}", not_run=True)
    for path in files:
        shutil.copy2(path, folder / path.name)
    return None


def run_generator(test, seed, folder):
    """Writes the inputs of one run; returns an outcome only when that failed."""
    if not test.generator:
        return None
    if test.inputs:
        return copy_inputs(test.inputs / f"seed{seed}", folder)
    log = folder / "gen.log"
    command = [sys.executable, test.generator[0], "--out", folder, "--seed", seed] + test.generator[1:]
    code = run_logged(command, log, test.timeout)
    if code == 0:
        return None
    reason = f"timed out after {test.timeout} s" if code is None else f"exit {code}"
    return Outcome("ERROR", f"generator {reason}", log, not_run=True)


def run_pool(jobs, count):
    """Runs (job, runs) pairs on count workers. A job returns its outcomes by
    (name, seed) and the jobs that follow it, and a job that raises fails its runs."""
    def guarded(job, runs):
        try:
            return job()
        except Exception as error:
            return {(test.name, seed): Outcome("ERROR", f"runner error: {error}") for test, seed in runs}, []

    outcomes = {}
    with ThreadPoolExecutor(count) as pool:
        pending = {pool.submit(guarded, *job) for job in jobs}
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                found, more = future.result()
                outcomes.update(found)
                pending |= {pool.submit(guarded, *job) for job in more}
    return outcomes


# SIMULATOR
# The runs of a testbench without a C model go to the simulator in one batch,
# which compiles the testbench once for all of them, after the generators of
# every run have written its inputs. A testbench with C sources is compiled
# for every run anyway, so each of its runs is a batch of its own.


class Batch:
    def __init__(self, options, runs):
        self.options = options
        self.runs = runs
        self.left = len(runs)
        self.outcomes = {}
        self.lock = threading.Lock()

    def folder(self, test, seed):
        return self.options.build / "test" / test.name / f"seed{seed}"

    def prepare(self, test, seed):
        """Writes the inputs of one run; the last run to be ready hands on the batch."""
        try:
            failed = run_generator(test, seed, fresh(self.folder(test, seed)))
        except Exception as error:
            failed = Outcome("ERROR", f"runner error: {error}", not_run=True)
        with self.lock:
            if failed:
                self.outcomes[(test.name, seed)] = failed
            self.left -= 1
            ready = self.left == 0
        return {}, [(self.simulate, self.runs)] if ready else []

    def simulate(self):
        rows = [(test, seed) for test, seed in self.runs if (test.name, seed) not in self.outcomes]
        if not rows:
            return self.outcomes, []
        first = rows[0][0]
        folder = fresh(self.options.build / "batch" / short_name(first.top, *(f"{t.name}:{s}" for t, s in rows)))
        lines = []
        for test, seed in rows:
            path = self.folder(test, seed)
            lines.append(" ".join([str(path), str(seed)] + test.plusargs + [f"+seed={seed}", f"+data_dir={path}\n"]))
        (folder / "runs.txt").write_text("".join(lines))

        command = [self.options.sim, "--batch", folder, "--jobs", 1, "--timeout", first.timeout,
                   "-f", first.filelist, "--top", first.top]
        if first.random_init:
            command += ["--random-init", first.random_init]
        start = time.monotonic()
        code = run_logged(command + first.models, folder / "wrapper.log", (first.timeout + 60) * len(rows))
        seconds = (time.monotonic() - start) / len(rows)

        for test, seed in rows:
            log = self.folder(test, seed) / "sim.log"
            exit_file = self.folder(test, seed) / "sim.exit"
            text = exit_file.read_text().strip() if exit_file.is_file() else ""
            if not text.isdigit():
                reason = "the batch timed out" if code is None else f"no result from the simulator (exit {code})"
                outcome = Outcome("ERROR", reason, folder / "wrapper.log")
            elif text == "0":
                outcome = Outcome("PASS", log=log, results=result_lines(log))
            else:
                status, reason = SIM_CODES.get(int(text), ("ERROR", f"exit {text}"))
                outcome = Outcome(status, reason, log, result_lines(log), not_run=text == "2")
            outcome.seconds = seconds
            self.outcomes[(test.name, seed)] = outcome
        return self.outcomes, []


def simulator_jobs(options, tests):
    batches = {}
    for test in tests:
        for seed in test.seeds:
            key = (test.name, seed) if test.models else (test.top, test.filelist, test.random_init, test.timeout)
            batches.setdefault(key, []).append((test, seed))

    # Longest time limits first, so that the long runs do not come last
    jobs = []
    for runs in sorted(batches.values(), key=lambda runs: -runs[0][0].timeout):
        batch = Batch(options, runs)
        jobs += [(lambda test=test, seed=seed, batch=batch: batch.prepare(test, seed), [(test, seed)])
                 for test, seed in runs]
    return jobs


# VERILATOR
# Each testbench (top, file list and C model) is verilated once, and its runs
# join the pool as soon as it is built.


def move_cold_files(classes):
    """Moves the generated files that hold an unsplit function to the list that
    is compiled without optimisation."""
    text = classes.read_text()
    cold = [name for name in re.findall(r"^\s+(\S+) \\$", text.split("VM_CLASSES_SLOW")[0], re.M)
            if sum(1 for _ in open(classes.parent / f"{name}.cpp")) > COLD_LINES]
    for name in cold:
        text = re.sub(rf"^\s+{re.escape(name)} \\\n", "", text, count=1, flags=re.M)
    classes.write_text(text + "".join(f"VM_CLASSES_SLOW += {name}\n" for name in cold))


def build_bench(options, test, runs):
    folder = fresh(options.build / "verilator" / short_name(test.top, test.filelist, *test.models))
    def refuse(reason, log=None):
        return {(member.name, seed): Outcome("ERROR", reason, log, not_run=True) for member, seed in runs}, []

    # The simulator compiles the model as C, so it is built here as C and not
    # by Verilator's C++ compile
    objects = []
    if test.models:
        root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True)
        if root.returncode != 0 or not root.stdout.strip():
            return refuse("cannot run Verilator")
        include = Path(root.stdout.strip()) / "include" / "vltstd"
    for index, source in enumerate(test.models):
        target = folder / f"model{index}_{Path(source).stem}.o"
        log = folder / f"model{index}.log"
        if run_logged(["cc", "-O2", "-std=gnu11", "-I", include, "-c", source, "-o", target], log, 600) != 0:
            return refuse("the C model did not compile", log)
        objects.append(target)

    obj = folder / "obj"
    log = folder / "build.log"
    command = ["verilator", "--cc", "--exe", "--main"] + VERILATOR_FLAGS + SPLIT_FLAGS + [
        "-f", test.filelist, "--top-module", test.top, "-Mdir", obj, "-o", "sim"] + objects
    code = run_logged(command, log, BUILD_TIMEOUT)
    if code != 0:
        return refuse(f"the testbench did not build ({'timed out' if code is None else f'Verilator exit {code}'})", log)
    move_cold_files(obj / f"V{test.top}_classes.mk")

    # The compile of a bench may use every core, because the builds of the
    # others are short and its own runs wait for it
    log = folder / "make.log"
    code = run_logged(["make", "-C", obj, "-f", f"V{test.top}.mk", "-j", options.jobs, "sim"], log, BUILD_TIMEOUT)
    binary = obj / "sim"
    if code != 0 or not binary.is_file():
        return refuse(f"the testbench did not build ({'timed out' if code is None else f'C++ exit {code}'})", log)
    runs = sorted(runs, key=lambda run: -run[0].timeout)
    return {}, [(lambda member=member, seed=seed: run_binary(options, binary, member, seed), [(member, seed)])
                for member, seed in runs]


def run_binary(options, binary, test, seed):
    folder = fresh(options.build / "verilator" / "test" / test.name / f"seed{seed}")
    start = time.monotonic()
    failed = run_generator(test, seed, folder)
    if failed:
        return {(test.name, seed): failed}, []

    log = folder / "sim.log"
    limit = test.timeout * VERILATOR_TIME_FACTOR
    command = [binary, f"+verilator+seed+{seed}", f"+verilator+coverage+file+{folder / 'coverage.dat'}"]
    if test.random_init:
        command.append("+verilator+rand+reset+2")
    command += test.plusargs + [f"+seed={seed}", f"+data_dir={folder}"]
    code = run_logged(command, log, limit)
    finished = any("Verilog $finish" in line for line in open(log, errors="replace"))
    if code is None:
        outcome = Outcome("ERROR", f"timed out after {limit} s", log)
    elif code == 0 and finished:
        outcome = Outcome("PASS", log=log, results=result_lines(log))
    elif code == 0:
        outcome = Outcome("ERROR", "the run ended without $finish", log)
    else:
        outcome = Outcome("FAIL" if code == 1 else "ERROR", f"exit {code}", log, result_lines(log))
    outcome.seconds = time.monotonic() - start
    return {(test.name, seed): outcome}, []


def verilator_jobs(options, tests):
    benches = {}
    for test in tests:
        benches.setdefault((test.top, test.filelist, *test.models), []).extend((test, seed) for seed in test.seeds)
    ordered = sorted(benches.values(), key=lambda runs: -max(test.timeout for test, _ in runs))
    return [(lambda runs=runs: build_bench(options, runs[0][0], runs), runs) for runs in ordered]


def lint_testbenches(options, tests):
    """Verilator reads each testbench of the list as the coverage build does."""
    benches = dict.fromkeys((test.top, test.filelist) for test in tests)
    folder = fresh(options.build / "lint")

    def lint(top, filelist):
        log = folder / f"{short_name(top, filelist)}.log"
        if not Path(filelist).is_file():
            return f"{filelist} is missing"
        command = ["verilator", "--lint-only"] + VERILATOR_FLAGS + ["-f", filelist, "--top-module", top]
        code = run_logged(command, log, 1800)
        return "" if code == 0 else f"{'timed out' if code is None else f'Verilator exit {code}'} ({log})"

    with ThreadPoolExecutor(options.jobs) as pool:
        problems = {bench: pool.submit(lint, *bench) for bench in benches}
    failed = 0
    for (top, filelist), problem in problems.items():
        problem = problem.result()
        print(f"{'ERROR' if problem else 'PASS':6} {top:28} {filelist} {problem}")
        failed += bool(problem)
    print(f"lint: {len(benches) - failed} of {len(benches)} testbenches read by Verilator")
    return 1 if failed else 0


# REPORT


def report(tests, outcomes, known):
    """Prints a line for each test; returns the count of each status. A known
    failure that did not build or start still fails."""
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    for test in tests:
        runs = [(seed, outcomes.get((test.name, seed), Outcome("ERROR", "no result"))) for seed in test.seeds]
        bad = sorted((outcome.status != "ERROR", seed, outcome) for seed, outcome in runs if outcome.status != "PASS")
        status = bad[0][2].status if bad else "PASS"
        if bad:
            _, seed, outcome = bad[0]
            detail = f"seed {seed}: {outcome.reason} ({outcome.log})"
        else:
            detail = f"seeds {','.join(str(seed) for seed in test.seeds)}, {sum(o.seconds for _, o in runs):.1f} s"
        if test.name in known:
            detail += f"; known failure: {known[test.name]}"
            if any(outcome.not_run for _, _, outcome in bad):
                detail += ", but a known failure must still build and start"
            else:
                status = "XPASS" if status == "PASS" else "XFAIL"
        print(f"{status:6} {test.name:28} {detail}")
        for seed, outcome in runs:
            for line in outcome.results:
                print(f"       {test.name} seed {seed}: {line}")
        counts["FAIL" if status == "ERROR" else status] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--verilator", action="store_true", help="run the test list under Verilator")
    parser.add_argument("--coverage", action="store_true",
                        help="run the coverage list under Verilator and check the coverage")
    parser.add_argument("--lint", action="store_true", help="read each testbench of the list with Verilator")
    parser.add_argument("--only", help="run one test on all its seeds, more= included; exit 0 pass, 1 fail, 2 error")
    parser.add_argument("--more", action="store_true", help="run the seeds of more= as well")
    parser.add_argument("--inputs", type=Path,
                        help="with --only, take each seed's generated inputs from INPUTS/seed<N> of an earlier run")
    parser.add_argument("--first-failure", action="store_true",
                        help="with --only, run the seeds one at a time in order and stop at the first that fails")
    options = parser.parse_args()
    options.jobs = max(1, options.jobs)
    options.build = options.build.resolve()
    options.sim = os.environ.get("SIM", "")
    verilator = options.verilator or options.coverage

    try:
        tests = parse_tests(coverage_report.TESTS)
        known = parse_known(coverage_report.KNOWN, tests)
        chosen = parse_coverage_list(coverage_report.COVERAGE_LIST, tests) if options.coverage else tests
    except ListError as error:
        print(f"test: {error}")
        return 2
    if options.only:
        if options.only not in chosen:
            print(f"test: {options.only} is not in the list")
            return 2
        chosen = {options.only: chosen[options.only]}
    if (options.only or options.more) and not options.coverage:
        chosen = {name: replace(test, seeds=test.seeds + test.more) for name, test in chosen.items()}
    if not chosen:
        print("test: the list holds no test")
        return 2
    if options.lint:
        return lint_testbenches(options, tests.values())
    if not verilator and not os.access(options.sim, os.X_OK):
        print("test: SIM must name the simulator wrapper; run this through make")
        return 2
    if verilator and not shutil.which("verilator"):
        print("test: verilator is not on PATH")
        return 2

    start = time.monotonic()
    outcomes = {}
    runnable = []
    for test in chosen.values():
        missing = missing_inputs(test)
        if missing:
            outcome = Outcome("ERROR", f"missing {' '.join(missing)}", not_run=True)
            outcomes.update({(test.name, seed): outcome for seed in test.seeds})
        else:
            runnable.append(test)
    if options.only and options.inputs:
        runnable[0].inputs = options.inputs.resolve()
    if options.only and options.first_failure and runnable:
        # Seeds one at a time, so a kill needs only the first failing seed
        test = runnable[0]
        for seed in test.seeds:
            single = replace(test, seeds=[seed])
            jobs = verilator_jobs(options, [single]) if verilator else simulator_jobs(options, [single])
            outcomes.update(run_pool(jobs, options.jobs))
            if outcomes.get((test.name, seed), Outcome("ERROR")).status != "PASS":
                break
    else:
        jobs = verilator_jobs(options, runnable) if verilator else simulator_jobs(options, runnable)
        outcomes.update(run_pool(jobs, options.jobs))
    counts = report(chosen.values(), outcomes, known)
    if options.only:
        seeds = chosen[options.only].seeds
        if options.first_failure:
            seeds = [seed for seed in seeds if (options.only, seed) in outcomes]
        statuses = {outcomes.get((options.only, seed), Outcome("ERROR")).status for seed in seeds}
        return 2 if "ERROR" in statuses else 1 if "FAIL" in statuses else 0

    covered = True
    if options.coverage:
        covered = coverage_report.check(options.build, chosen.values(), tests.values())
    minutes = (time.monotonic() - start) / 60
    print(f"known failures: {counts['XFAIL']} failed, {counts['XPASS']} passed")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed in {minutes:.1f} minutes")
    return 0 if counts["FAIL"] == 0 and covered else 1


if __name__ == "__main__":
    sys.exit(main())
