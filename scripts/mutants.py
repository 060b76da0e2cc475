#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run each against its test."""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
# rows that left the table, with the reason in the waiver column; their ids
# and lines are never drawn again
RETIRED = "dv/mutants/retired.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# fixed operator list: (pattern, replacement), tried on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r">=", ">"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
]

# every draw starts shuf from this seed, so a draw is repeatable
DRAW_SEED = 7

# a wall-clock time-out is no kill; the testbenches' cycle watchdogs are
TIMEOUT_S = 1200
# file list the lint elaborates every mutant with
LINT_LIST = "rtl/tdy_rc.f"

# A test named top:NAME runs the top-level test NAME on a full model of the copy
TOP_PREFIX = "top:"

# A row shown equivalent names its eqy file, or its sby file for a proof under
# input assumptions, in the waiver column and does not count as a waiver
EQUIVALENT = re.compile(r"^equivalent: .*\((dv/mutants/[\w.]+\.(?:eqy|sby))\)\s*$")

# A unit run stops at the first line that reports a failed check. A unit whose
# passing run prints such a line is run to its end instead. Verilator's %Error
# lines are left out, because a model that does not build prints them too, and
# a failed assertion ends the run at once anyway.
FAIL_LINE = re.compile(r"^(\[\d+\] )?(FAIL\b|ERROR\b)", re.MULTILINE)
# A mutant's run is cut at this many times the cycles of the unit's passing
# run, so that a hang ends at the watchdog within seconds.
CYCLE_MARGIN = 4
CYCLES_LINE = re.compile(r"^watchdog: (\d+) cycles", re.MULTILINE)
# A top-level row's cycle limit is set the same way from its test's passing run
TOP_PASS = re.compile(r"^PASS \S+ at cycle (\d+)", re.MULTILINE)
POLL_S = 0.5

FIRST_VARIANT = {"common": "flops", "ord_tx": "flops", "tag_cpl": "flops", "axi_out": "flops",
                 "ctl": "full"}

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|grant|sop|eop|ok)\b")
SKIP = re.compile(r"^\s*(//|module|endmodule|import|parameter|localparam|input|output|typedef|`|assert|cover|assume|\$)")


RETIRED_NOTE = ("# Mutant rows that left dv/mutants/mutants.tsv because their line is gone or they do"
                " not build, written by scripts/mutants.py retire.\n")

NOTE = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies to a"
        " copy of the RTL, never to the product, and runs against the named unit test.\n")


def read_table(path=TABLE):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows, path=TABLE, note=None):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write(NOTE if note is None else note)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutable(text):
    """Operators that change this line, in list order."""
    code = text.split("//")[0]
    if SKIP.match(code) or not code.strip():
        return []
    if "ifndef SYNTHESIS" in code or "assert property" in code:
        return []
    # elaboration-time checks change no logic
    if re.search(r"\$(error|fatal|warning)|begin\s*:\s*g_\w*(err|check)", code):
        return []
    return [(pat, rep) for pat, rep in OPERATORS if re.search(pat, code)]


def logic_lines(path):
    """Line numbers outside the assertion section that an operator can change."""
    result = []
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            if re.match(r"^\s*`ifndef SYNTHESIS", text):
                in_assertions = True
            if in_assertions:
                if re.match(r"^\s*`endif", text):
                    in_assertions = False
                continue
            if mutable(text):
                result.append((number, text.rstrip("\n")))
    return result


def shuf(items, count, seed):
    """Draw with coreutils shuf, seeded, so a draw is repeatable."""
    if not items:
        return []
    source = f"/tmp/tdy_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    proc = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def follow(row):
    """Current line number of a row. A line moved by an edit above it is
    followed while its text is unique in the file."""
    if not os.path.exists(row["file"]):
        return None
    with open(row["file"]) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old"]:
        return index + 1
    matches = [number for number, text in enumerate(lines) if text == row["old"]]
    return matches[0] + 1 if len(matches) == 1 else None


def draw(args):
    missing = [path for path in args.files if not os.path.isfile(path)]
    if missing:
        print("no such file: " + " ".join(missing))
        return 1
    rows = read_table()
    # moved lines are renumbered, so a drawn line is never taken twice
    for row in rows:
        number = follow(row)
        if number is not None:
            row["line"] = str(number)
    retired = read_table(RETIRED)
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows + retired}
    next_id = max([int(row["id"]) for row in rows + retired] or [0]) + 1
    control, data = [], []
    for path in args.files:
        for number, text in logic_lines(path):
            if (path, str(number)) in taken or (path, text) in taken_text:
                continue
            key = f"{path}:{number}"
            (control if CONTROL_WORDS.search(text) else data).append(key)
    half = (args.count + 1) // 2
    picked = [(key, "control") for key in shuf(control, half, args.seed)]
    picked += [(key, "data") for key in shuf(data, args.count - len(picked), args.seed + 1)]
    for index, (key, kind) in enumerate(picked):
        path, number = key.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        options = mutable(text)
        pattern, replacement = options[(args.seed + index) % len(options)]
        code, sep, comment = text.partition("//")
        new = re.sub(pattern, replacement, code, count=1) + sep + comment
        rows.append({
            "id": str(next_id), "unit": args.unit, "file": path, "line": number,
            "kind": kind, "old": text, "new": new, "test": args.test, "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} rows for {args.unit}")
    return 0


def apply(row, workdir, folders):
    """Copy the tree's folders into workdir and plant the row's fault there.
    Returns False when the row's line is gone."""
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    for folder in folders:
        shutil.copytree(folder, os.path.join(workdir, folder))
    for name in ("Makefile",):
        if os.path.exists(name):
            shutil.copy(name, workdir)
    number = follow(row)
    if number is None:
        shutil.rmtree(workdir, ignore_errors=True)
        return False
    path = os.path.join(workdir, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def elaborates(workdir):
    """The project's lint elaborates the copy with slang; a mutant it rejects
    (an index past the end of an array, say) does not build."""
    ran = subprocess.run(["slang", "-q", "-F", LINT_LIST, "--top", "tdy_rc"], cwd=workdir,
                         capture_output=True, text=True)
    if ran.returncode != 0:
        with open(workdir + ".slang.log", "w") as handle:
            handle.write(ran.stdout + ran.stderr)
    return ran.returncode == 0


def equivalence_file(row):
    """The eqy file of a row shown equivalent, or None."""
    match = EQUIVALENT.match(row["waiver"])
    return match.group(1) if match else None


def run_eqy(row, workdir):
    """Prove the mutant equivalent to the original with the row's eqy or sby
    file. The file reads the original RTL from gold/ and the mutant from rtl/."""
    shutil.copytree("rtl", os.path.join(workdir, "gold", "rtl"))
    source = equivalence_file(row)
    if not os.path.exists(source):
        return "no-eqy-file"
    tool = "sby" if source.endswith(".sby") else "eqy"
    shutil.copy(source, os.path.join(workdir, "check." + tool))
    try:
        ran = subprocess.run([tool, "-f", "-d", tool, "check." + tool], cwd=workdir,
                             capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout"
    if ran.returncode == 0 and "DONE (PASS" in ran.stdout:
        return "equivalent"
    with open(workdir + ".eqy.log", "w") as handle:
        handle.write(ran.stdout + ran.stderr)
    return "not-equivalent"


def top_profile(gold_top, test):
    """Whether the test's passing run on the tree's own full model is free of
    failure lines, and the cycles it took, from that run's log."""
    path = os.path.join(gold_top, test + ".log") if gold_top else ""
    if not os.path.exists(path):
        return False, None
    with open(path, errors="replace") as handle:
        text = handle.read()
    match = TOP_PASS.search(text)
    return not FAIL_LINE.search(text), int(match.group(1)) if match else None


def run_top_test(row, workdir, build_jobs, gold_top):
    """Build the full top-level model of the copy and run the row's named test."""
    test = row["test"][len(TOP_PREFIX):]
    env = dict(os.environ, CCACHE_BASEDIR=workdir)
    # A one-line change reorders the model's root class, which nearly every C++
    # file includes, so the cache rarely serves it. The model is built at -O0
    # without coverage, which compiles in about 40 % of the time, and in the
    # large files of the tree's own model. Its compile jobs come from make's
    # job server unless build_jobs is given.
    command = ["make", "-C", workdir, "TB_OPT=-O0", "TB_COV_VFLAGS=", "build/tb/full/Vtb"]
    if build_jobs:
        env.pop("MAKEFLAGS", None)
        command.insert(3, f"JOBS={build_jobs}")
    built = subprocess.run(command, capture_output=True, text=True, env=env)
    model = os.path.join(workdir, "build", "tb", "full", "Vtb")
    if built.returncode != 0 or not os.path.exists(model):
        with open(workdir + ".log", "w") as handle:
            handle.write(built.stdout + built.stderr)
        return "no-build"
    stop_early, cycles = top_profile(gold_top, test)
    limit = [f"+maxcycles={CYCLE_MARGIN * cycles}"] if cycles else []
    # Every ERROR line of the testbench is a failed check, after which the test
    # can only end in FAIL, so the run stops at the first one unless the
    # test's passing run prints such lines too.
    env.pop("MAKEFLAGS", None)
    status = watch([model, f"+test={test}", "+seed=1", "+verilator+rand+reset+2", "+verilator+seed+1"] + limit,
                   env, None, workdir + ".test.log", stop_early, cwd=workdir)
    if status in ("failed", "timeout"):
        return "killed" if status == "failed" else status
    return "killed" if status != 0 else "survived"


def unit_outputs(folder):
    """Every output a unit run leaves: the script's own and each model's."""
    return glob.glob(os.path.join(folder, "*.out")) + glob.glob(os.path.join(folder, "**", "*.run"),
                                                              recursive=True)


def gold_profile(gold, test):
    """Whether the unit's passing run is free of failure lines, and the most
    cycles its watchdog counted, from the outputs of the unit step."""
    texts = []
    for path in [os.path.join(gold, test + ".out")] + unit_outputs(os.path.join(gold, test)):
        if not os.path.exists(path):
            continue
        with open(path, errors="replace") as handle:
            texts.append(handle.read())
    if not texts:
        return False, None
    text = "\n".join(texts)
    cycles = [int(count) for count in CYCLES_LINE.findall(text)]
    return not FAIL_LINE.search(text), max(cycles) if cycles else None


def watch(command, env, folder, log, stop_early, cwd=None):
    """Run a unit script or a model and return its exit status, "failed" at the
    first failure line in its log or, for a unit, any of its outputs when
    stop_early, or "timeout"."""
    with open(log, "w") as out:
        proc = subprocess.Popen(["stdbuf", "-oL"] + command, stdout=out, stderr=subprocess.STDOUT,
                                env=env, cwd=cwd, start_new_session=True)
    offsets = {}
    deadline = time.monotonic() + TIMEOUT_S

    def stop():
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        proc.wait()

    def failure_seen():
        for path in [log] + (unit_outputs(folder) if folder else []):
            with open(path, "rb") as handle:
                handle.seek(offsets.get(path, 0))
                data = handle.read()
            # only whole lines are searched, the rest waits for the next poll
            whole = data[:data.rfind(b"\n") + 1]
            offsets[path] = offsets.get(path, 0) + len(whole)
            if FAIL_LINE.search(whole.decode(errors="replace")):
                return True
        return False

    while True:
        status = proc.poll()
        if stop_early and failure_seen():
            stop()
            return "failed"
        if status is not None:
            return status
        if time.monotonic() > deadline:
            stop()
            return "timeout"
        time.sleep(POLL_S)


def run_unit(row, workdir, build_jobs, full, profile, no_cov):
    """Run the row's unit test on the copy: one build variant and one seed
    first, every variant and seed of the script when full is set. The profile
    is the unit's gold_profile."""
    script = os.path.join(workdir, "dv", "unit", row["test"], "run.sh")
    folder = os.path.join(os.path.abspath(workdir), "build", "unit", row["test"])
    # Only the models that contain the mutated file are built, with the unit
    # step's flags, so the compiler cache serves every C++ file that the fault
    # leaves alone. JOBS stays empty as in the unit step, because Verilator's
    # -j N also joins the model's C++ files into N files, and a joined file
    # that holds the fault misses the cache as a whole.
    # A unit row compiles outside make's job server, because a run stopped at
    # its first failure is killed with its process group, and a compile killed
    # that way never hands its job token back. It compiles one file at a time
    # unless build_jobs is given.
    env = dict(os.environ, BUILD_DIR=folder, JOBS="", MUTATED=row["file"])
    env.pop("MAKEFLAGS", None)
    if build_jobs:
        env["MAKEFLAGS"] = f"-j{build_jobs}"
    if row["test"] in no_cov:
        env.update(UNIT_VFLAGS="", UNIT_COV="")
    stop_early, cycles = profile
    if cycles:
        env["UNIT_PLUSARGS"] = f"+max_cycles={CYCLE_MARGIN * cycles}"
    if not full:
        env["SEEDS"] = "1"
        if FIRST_VARIANT.get(row["test"]):
            env["VARIANTS"] = FIRST_VARIANT[row["test"]]
    os.makedirs(folder, exist_ok=True)
    status = watch(["bash", script, folder], env, folder, workdir + ".unit.log", stop_early)
    if status in ("failed", "timeout"):
        return "killed" if status == "failed" else status
    # the unit scripts exit 2 when the model does not build
    if status == 2:
        return "no-build"
    return "killed" if status != 0 else "survived"


def retire(args):
    rows = read_table()
    leaving = [row for row in rows if row["id"] in args.ids.split(",")]
    if len(leaving) != len(args.ids.split(",")):
        print("no such row")
        return 1
    for row in leaving:
        row["waiver"] = args.reason
    write_table([row for row in rows if row not in leaving])
    write_table(read_table(RETIRED) + leaving, RETIRED, RETIRED_NOTE)
    print(f"retired {len(leaving)} rows")
    return 0


def run_one(row, build, build_jobs, profile, no_cov, gold_top):
    workdir = os.path.abspath(os.path.join(build, f"m{row['id']}"))
    top = row["test"].startswith(TOP_PREFIX)
    if equivalence_file(row):
        folders = ("rtl", "dv/mutants")
    elif top:
        folders = ("rtl", "dv", "include")
    else:
        folders = ("rtl", "dv/unit", "include")
    if not apply(row, workdir, folders):
        return row, "line-gone"
    if not elaborates(workdir):
        verdict = "no-build"
    elif equivalence_file(row):
        verdict = run_eqy(row, workdir)
    elif top:
        verdict = run_top_test(row, workdir, build_jobs, gold_top)
    else:
        verdict = run_unit(row, workdir, build_jobs, False, profile, no_cov)
        # A survivor of the short run gets the unit test's every variant and seed
        if verdict == "survived":
            verdict = run_unit(row, workdir, build_jobs, True, profile, no_cov)
    shutil.rmtree(workdir, ignore_errors=True)
    return row, verdict


def chosen_rows(rows, args):
    if args.ids:
        wanted = set(args.ids.split(","))
        return [row for row in rows if row["id"] in wanted]
    active = set(args.tests.split(",")) if args.tests else None
    return [row for row in rows if active is None or row["test"] in active]


def run(args):
    rows = read_table()
    chosen = chosen_rows(rows, args)
    if not chosen:
        print("no mutant rows to run")
        return 1
    os.makedirs(args.build, exist_ok=True)
    global TIMEOUT_S
    TIMEOUT_S = args.timeout
    results = []
    no_cov = set(args.no_cov.split())
    # each unit's passing outputs are read once
    profiles = {}
    if args.gold:
        for test in sorted({row["test"] for row in chosen if not row["test"].startswith(TOP_PREFIX)}):
            profiles[test] = stop_early, cycles = gold_profile(args.gold, test)
            print(f"{test}: {'stops at the first failure' if stop_early else 'runs to its end'},"
                  f" cycle limit {CYCLE_MARGIN * cycles if cycles else 'of the testbench'}")
    if args.gold_top:
        for test in sorted({row["test"] for row in chosen if row["test"].startswith(TOP_PREFIX)}):
            stop_early, cycles = top_profile(args.gold_top, test[len(TOP_PREFIX):])
            print(f"{test}: {'stops at the first failure' if stop_early else 'runs to its end'},"
                  f" cycle limit {CYCLE_MARGIN * cycles if cycles else 'of the testbench'}")
    # the top-level rows build the largest models, so they start first
    chosen.sort(key=lambda row: not row["test"].startswith(TOP_PREFIX))

    def timed(row):
        started = time.monotonic()
        profile = profiles.get(row["test"], (False, None))
        row, verdict = run_one(row, args.build, args.build_jobs, profile, no_cov, args.gold_top)
        return row, verdict, time.monotonic() - started

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, row) for row in chosen]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            results.append((row, verdict))
            print(f"  {row['id']} {verdict} after {seconds:.0f} s", flush=True)
    results.sort(key=lambda item: int(item[0]["id"]))
    counts = {}
    failed = False
    still_open = 0
    known_open = set(re.split(r"[,\s]+", args.known_open.strip())) - {""}
    for row, verdict in results:
        waived = bool(row["waiver"]) and not equivalence_file(row)
        note = f" (waived: {row['waiver']})" if waived and verdict == "survived" else ""
        closed = verdict in ("killed", "equivalent") or (waived and verdict == "survived")
        if row["id"] in known_open:
            note += " (known open row, listed in the README)" if not closed else \
                " (known open row closed: take it off MUTANTS_OPEN)"
        print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']:<5} {verdict}{note}")
        counts[verdict] = counts.get(verdict, 0) + 1
        if not closed and row["id"] in known_open:
            still_open += 1
        elif not closed:
            failed = True
    waivers = [row["id"] for row in rows if row["waiver"] and not equivalence_file(row)]
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers ({','.join(waivers)}), at most 2 allowed")
        failed = True
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    # A waived survivor is reported as skipped, a survivor of MUTANTS_OPEN as known open,
    # every other survivor as failed
    passed = counts.get("killed", 0) + counts.get("equivalent", 0)
    skipped = sum(1 for row, verdict in results
                  if verdict == "survived" and row["waiver"] and not equivalence_file(row))
    print(f"{passed} passed, {len(results) - passed - skipped - still_open} failed, {skipped} skipped,"
          f" {still_open} known open")
    return 1 if failed else 0


def make_list(name):
    """A variable of the Makefile, split into words."""
    ran = subprocess.run(["make", "--no-print-directory", "--eval", f"print-list: ; @echo $({name})",
                          "print-list"], capture_output=True, text=True, check=True)
    return ran.stdout.split()


def run_top_one(row, build, jobs, tests, known, cache):
    """Build one full top-level model with the row's fault and run the
    top-level suite on it, stopping at the first failure of a test that is
    not a known failure."""
    workdir = os.path.abspath(os.path.join(build, f"m{row['id']}"))
    log = os.path.join(os.path.abspath(build), f"m{row['id']}.log")
    if not apply(row, workdir, ("rtl", "dv", "include")):
        return "line-gone", ""
    if not elaborates(workdir):
        shutil.rmtree(workdir, ignore_errors=True)
        return "no-build", ""
    # sharing the compiler cache of the tree's own build
    env = dict(os.environ, CCACHE_DIR=cache, CCACHE_BASEDIR=workdir)
    env.pop("MAKEFLAGS", None)
    built = subprocess.run(["make", "-C", workdir, f"JOBS={jobs}", "build/tb/full/Vtb"],
                           capture_output=True, text=True, env=env)
    model = os.path.join(workdir, "build", "tb", "full", "Vtb")
    with open(log, "w") as handle:
        handle.write(built.stdout + built.stderr)
    if built.returncode != 0 or not os.path.exists(model):
        shutil.rmtree(workdir, ignore_errors=True)
        return "no-build", ""

    def one(test):
        try:
            ran = subprocess.run([model, f"+test={test}", "+seed=1", "+verilator+rand+reset+2",
                                  "+verilator+seed+1"], capture_output=True, text=True,
                                 cwd=workdir, timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return test, "timeout"
        return test, "pass" if ran.returncode == 0 else "fail"

    failing = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # the model is the full build, so known failures listed for it count too
        futures = [pool.submit(one, test) for test in tests if test not in known and f"full/{test}" not in known]
        for future in concurrent.futures.as_completed(futures):
            if future.cancelled():
                continue
            test, result = future.result()
            with open(log, "a") as handle:
                handle.write(f"{result} {test}\n")
            if result == "fail":
                failing.append(test)
                for other in futures:
                    other.cancel()
            elif result == "timeout":
                failing.append(test + "(time-out)")
    shutil.rmtree(workdir, ignore_errors=True)
    real = [test for test in failing if not test.endswith("(time-out)")]
    if real:
        return "killed", real[0]
    return ("timeout" if failing else "survived"), ""


def run_top(args):
    rows = read_table()
    if args.ids:
        wanted = args.ids.split(",")
        chosen = [row for row in rows if row["id"] in wanted]
    else:
        # the first row of every unit
        chosen, seen = [], set()
        for row in sorted(rows, key=lambda item: int(item["id"])):
            if row["unit"] not in seen:
                seen.add(row["unit"])
                chosen.append(row)
    if not chosen:
        print("no mutant rows to run")
        return 1
    os.makedirs(args.build, exist_ok=True)
    # the known failures of the top-level suite are left out, as in tb-test
    tests = make_list("TB_TESTS")
    known = set(make_list("TB_KNOWN_FAIL"))
    killed, other = [], []
    for row in chosen:
        verdict, test = run_top_one(row, args.build, args.jobs, tests, known,
                                    os.path.abspath(args.cache))
        print(f"{row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']:<5} {verdict}"
              + (f" by {test}" if test else ""), flush=True)
        (killed if verdict == "killed" else other).append(row["id"])
    print(f"{len(chosen)} rows, {len(killed)} killed by the top-level suite, {len(other)} not:"
          f" {','.join(other) or 'none'}")
    return 1 if other else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True, help="unit test, or top:NAME for a top-level test")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=DRAW_SEED)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--tests", default="")
    run_parser.add_argument("--known-open", default="",
                            help="rows that survive or are not yet closed, reported without failing the run")
    run_parser.add_argument("--ids", default="", help="rows to run, every row if empty")
    run_parser.add_argument("--timeout", type=int, default=TIMEOUT_S,
                            help="wall-clock seconds per test run, raised on a loaded machine")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="mutants at once")
    run_parser.add_argument("--build-jobs", default="",
                            help="compile jobs per mutant; empty compiles a unit row one file at a time"
                            " and a top-level row from make's job server")
    run_parser.add_argument("--gold", default="",
                            help="build folder of the unit step, whose outputs set the early stop and cycle limit")
    run_parser.add_argument("--no-cov", default="", help="unit tests built without coverage")
    run_parser.add_argument("--gold-top", default="",
                            help="folder of the full model's test logs, whose cycle counts set the top-level rows' limits")
    retire_parser = sub.add_parser("retire", help="move rows whose line is gone or that do not build")
    retire_parser.add_argument("--ids", required=True)
    retire_parser.add_argument("--reason", required=True, choices=["line-gone", "no-build"])
    top_parser = sub.add_parser("top")
    top_parser.add_argument("--build", default="build/mutants_top")
    top_parser.add_argument("--ids", default="", help="rows to run, the first row of every unit if empty")
    top_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="make jobs per mutant")
    top_parser.add_argument("--cache", default="build/ccache")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "top":
        return run_top(args)
    if args.command == "retire":
        return retire(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
