"""Layout of every unit of the list, a few at a time, going on where the last call stopped."""
import argparse
import glob
import os
import re
import signal
import subprocess
import sys
import threading
import time

# A unit of about 60,000 cells routes in about 18 GB when it runs alone, so
# a larger unit is laid out by its submodules. The 40,000-cell figure of the
# flow decides only whether the whole block is laid out at once.
CELL_LIMIT = 65000
POLL_SECONDS = 20


def log(message):
    print(time.strftime("%Y-%m-%d %H:%M:%S"), message, flush=True)


# LIST
def parse_list(path):
    """Units in order, each with the flow settings of its first and optional second attempt."""
    units = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split("|")
            head = fields[0].split()
            attempts = [head[1:]] + [field.split() for field in fields[1:]]
            if len(attempts) > 2:
                sys.exit(f"{path}:{number}: more than two attempts")
            for settings in attempts:
                for setting in settings:
                    if not re.fullmatch(r"[A-Z_][A-Z0-9_]*=\S+", setting):
                        sys.exit(f"{path}:{number}: not a NAME=VALUE setting: {setting}")
            units.append((head[0], attempts))
    if not units:
        sys.exit(f"{path}: no unit")
    return units


def unit_tag(unit, attempt):
    tag = unit.replace(".", "_").replace("[", "_").replace("]", "")
    return tag if attempt == 1 else f"{tag}_a{attempt}"


def read_state(work):
    path = os.path.join(work, "state.txt")
    if not os.path.exists(path):
        return ""
    with open(path) as handle:
        return handle.read().strip()


def write_state(work, state):
    with open(os.path.join(work, "state.txt"), "w") as handle:
        handle.write(state + "\n")


def finished(work):
    """met, missed or failed once the attempt has ended, else empty."""
    state = read_state(work)
    if state.startswith("failed"):
        return "failed"
    if os.path.exists(os.path.join(work, "report.txt")):
        with open(os.path.join(work, "report.txt")) as handle:
            return handle.read().split("\n")[1].split("\t")[-1]
    return ""


# MEMORY
def available_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1048576
    sys.exit("/proc/meminfo: no MemAvailable")


def tree_gb(root):
    """Resident memory of a process and every process below it."""
    children = {}
    rss = {}
    for stat in glob.glob("/proc/[0-9]*/stat"):
        try:
            with open(stat) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        pid = int(stat.split("/")[2])
        children.setdefault(int(fields[1]), []).append(pid)
        rss[pid] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
    total = 0
    stack = [root]
    while stack:
        pid = stack.pop()
        total += rss.get(pid, 0)
        stack.extend(children.get(pid, []))
    return total / 2**30


def estimate_gb(cells, side):
    # The detailed router takes most, about 1 GB per 2,000 um2 of a pin-bound
    # die (10 GB at 148 um with 4,300 cells) and 1 GB per 3,000 cells (the
    # tag table's 35,700 cells passed 8 GB early in detailed routing).
    return 1.0 + max(cells / 3000, side * side / 2000)


def die_side(work, settings):
    values = dict(setting.split("=", 1) for setting in settings)
    output = subprocess.run([sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "pnr_size.py"),
                             os.path.join(work, "synth", "netlist.v"), os.path.join(work, "synth", "stat.txt"),
                             values.get("PNR_UTIL", "0.40"), values.get("PNR_PIN_LAYERS", "1")],
                            check=True, capture_output=True, text=True).stdout
    match = re.search(r"^DIE_AREA=0 0 (\d+) \d+$", output, re.M)
    if not match:
        raise ValueError(f"pnr_size.py gave no die: {output}")
    return int(match.group(1))


def synth_cells(work):
    path = os.path.join(work, "synth", "stat.txt")
    with open(path) as handle:
        match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", handle.read(), re.M)
    if not match:
        raise ValueError(f"{path}: no cell count")
    return int(match.group(1))


# STEPS
def failed_step(work, tag):
    """Name and first error of the step at which an attempt stopped."""
    if not os.path.exists(os.path.join(work, "synth", "done")):
        return "synthesis"
    if not os.path.exists(os.path.join(work, "size.txt")) or os.path.getsize(os.path.join(work, "size.txt")) == 0:
        return "size"
    logs = os.path.join(work, "logs", "asap7", tag, "base")
    if not os.path.exists(os.path.join(work, "results", "asap7", tag, "base", "6_final.odb")):
        steps = [path for path in glob.glob(os.path.join(logs, "*.log")) if "pnr_sta" not in path]
        if not steps:
            return "flow (no step log)"
        last = max(steps, key=os.path.getmtime)
        with open(last, errors="replace") as handle:
            text = handle.read()
        error = re.search(r"\[ERROR ([A-Z]+-\d+)\]", text)
        step = os.path.basename(last)[:-4].replace(".tmp", "")
        if "terminated by signal 9" in text:
            return f"{step} killed (out of memory)"
        return f"{step} {error.group(1)}" if error else step
    if not os.path.exists(os.path.join(logs, "pnr_sta.log")):
        return "sta"
    return "report"


class Runner:
    def __init__(self, args):
        self.args = args
        self.units = parse_list(args.list)
        self.lock = threading.Lock()
        self.running = {}  # tag -> [process, estimate, flow started]
        self.external = list(args.external)
        self.stopping = False

    def command(self, target, unit, attempt, settings):
        tag = unit_tag(unit, attempt)
        # PNR_ settings are the Makefile's own (die and pins), RUN_MINUTES is
        # the runner's, the rest go to the flow
        settings = [setting for setting in settings if not setting.startswith("RUN_MINUTES=")]
        own = [setting for setting in settings if setting.startswith("PNR_")]
        flow = [setting for setting in settings if not setting.startswith("PNR_")]
        return ["make", "--no-print-directory", target, f"PNR_UNIT={unit}", f"PNR_ATTEMPT={attempt}",
                f"PNR_TAG={tag}", f"PNR_ROOT={self.args.root}", f"PNR_CORES={self.args.cores}",
                f"PNR_SETTINGS={' '.join(flow)}"] + own

    def left_seconds(self):
        """Seconds until the deadline of the session, or None without one."""
        return None if self.args.deadline is None else self.args.deadline - time.time()

    def run(self, tag, command, log_path, timeout):
        with open(log_path, "a") as out:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            with self.lock:
                self.running[tag][0] = process
            try:
                return process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                return None

    def reserved_gb(self):
        total = 0.0
        for process, estimate, started in self.running.values():
            measured = tree_gb(process.pid) if process else 0.0
            if not started and process and process.poll() is not None:
                continue  # synthesized and waiting for memory, so it holds none
            total += max(estimate, measured)
        for pid in self.external:
            total += max(2.0, tree_gb(pid))
        return total

    def busy(self):
        self.external = [pid for pid in self.external if os.path.exists(f"/proc/{pid}")]
        return len(self.running) + len(self.external)

    def wait_memory(self, tag, estimate):
        """Waits until the unit fits in the budget beside the units already running."""
        while not self.stopping:
            with self.lock:
                others = self.reserved_gb()  # this unit, synthesized and waiting, is not counted
                alone = not self.external and not any(
                    started for other, (_process, _estimate, started) in self.running.items() if other != tag)
                fits = others + estimate <= self.args.memory and available_gb() >= min(estimate, 4.0) + 1.0
                # Alone, a unit still waits for the memory that other work on
                # the machine holds, because the kernel would end it in routing.
                if fits or (alone and available_gb() >= min(estimate, 20.0)):
                    self.running[tag][1:] = [estimate, True]
                    return True
            time.sleep(POLL_SECONDS)
        return False

    def attempt(self, unit, attempt, settings):
        tag = unit_tag(unit, attempt)
        minutes_limit = int(dict(setting.split("=", 1) for setting in settings).get("RUN_MINUTES", self.args.timeout))
        work = os.path.join(self.args.root, tag)
        os.makedirs(work, exist_ok=True)
        log_path = os.path.join(work, "run.log")
        write_state(work, "running")
        start = time.time()
        log(f"start {unit} attempt {attempt} {' '.join(settings)}")

        # No step runs past the deadline of the session, which ends every
        # process; an attempt stopped there is no attempt and resumes later.
        left = self.left_seconds()
        synth_limit = 3 * 3600 if left is None else min(3 * 3600, left)
        code = self.run(tag, self.command("pnr-synth", unit, attempt, settings), log_path, synth_limit)
        if code is None and left is not None and synth_limit == left:
            write_state(work, "stopped at the deadline in synthesis, resumes")
            log(f"stop {unit} attempt {attempt}: deadline reached in synthesis")
            return
        if code == 0:
            try:
                cells = synth_cells(work)
            except ValueError as error:
                write_state(work, f"failed synthesis {error}")
                return
            if cells > CELL_LIMIT:
                write_state(work, f"failed size {cells} cells after synthesis, past {CELL_LIMIT}")
                log(f"end {unit} attempt {attempt}: {cells} cells, laid out by its submodules")
                return
            estimate = estimate_gb(cells, die_side(work, settings))
            log(f"{unit} attempt {attempt}: {cells} cells, memory estimate {estimate:.1f} GB")
            write_state(work, f"waiting for {estimate:.1f} GB")
            if not self.wait_memory(tag, estimate):
                return
            write_state(work, "running")
            remaining = max(minutes_limit * 60 - (time.time() - start), 60)
            left = self.left_seconds()
            at_deadline = left is not None and left < remaining
            code = self.run(tag, self.command("pnr-resume", unit, attempt, settings), log_path,
                            max(left, 1) if at_deadline else remaining)
            if code is None and at_deadline:
                write_state(work, "stopped at the deadline, resumes")
                log(f"stop {unit} attempt {attempt}: deadline reached")
                return
        if self.stopping:
            return
        minutes = (time.time() - start) / 60
        if code is None:
            write_state(work, f"failed {failed_step(work, tag)} time-out after {minutes_limit} min")
        elif os.path.exists(os.path.join(work, "report.txt")):
            write_state(work, finished(work))
        else:
            write_state(work, f"failed {failed_step(work, tag)}")
        log(f"end {unit} attempt {attempt} after {minutes:.0f} min: {read_state(work)}")

    def worker(self, unit, attempt, settings):
        tag = unit_tag(unit, attempt)
        try:
            self.attempt(unit, attempt, settings)
        except Exception as error:  # recorded, so the list goes on
            write_state(os.path.join(self.args.root, tag), f"failed runner {type(error).__name__}: {error}")
            log(f"end {unit} attempt {attempt}: runner error {error}")
        finally:
            with self.lock:
                del self.running[tag]

    def next_attempt(self):
        """Attempts in list order, a unit's second as soon as its first has missed or failed."""
        try:
            self.units = parse_list(self.args.list)  # the list may be edited while the runner goes on
        except SystemExit as error:
            log(f"list not read again: {error}")
        for unit, attempts in self.units:
            for attempt in (1, 2):
                if attempt > len(attempts):
                    continue
                tag = unit_tag(unit, attempt)
                if tag in self.running:
                    continue
                if attempt == 2 and finished(os.path.join(self.args.root, unit_tag(unit, 1))) not in ("missed", "failed"):
                    continue
                if finished(os.path.join(self.args.root, tag)):
                    continue
                return unit, attempt, attempts[attempt - 1]
        return None

    def stop(self, *_):
        self.stopping = True
        with self.lock:
            for process, _estimate, _started in self.running.values():
                if process and process.poll() is None:
                    os.killpg(process.pid, signal.SIGTERM)
        log("stopped; the units that were running go on at the next call")
        os._exit(1)

    def main(self):
        signal.signal(signal.SIGTERM, self.stop)
        signal.signal(signal.SIGINT, self.stop)
        log(f"list {self.args.list}: {len(self.units)} units, {self.args.runs} at a time, "
            f"{self.args.cores} cores each, {self.args.memory} GB")
        while True:
            left = self.left_seconds()
            if left is not None and left < self.args.min_start * 60:
                if not self.running:
                    break
                time.sleep(POLL_SECONDS)
                continue
            with self.lock:
                work = self.next_attempt()
                free = self.busy() < self.args.runs
                if work and free:
                    unit, attempt, settings = work
                    self.running[unit_tag(unit, attempt)] = [None, 2.0, False]
                    threading.Thread(target=self.worker, args=work, daemon=True).start()
                    continue
                if not work and not self.running:
                    break
            time.sleep(POLL_SECONDS)
        log("list done" if self.left_seconds() is None or self.left_seconds() >= self.args.min_start * 60
            else "deadline near: no attempt starts")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", type=int, default=2)
    parser.add_argument("--cores", type=int, default=2)
    parser.add_argument("--memory", type=float, default=12.0, help="GB for every unit running at once")
    parser.add_argument("--timeout", type=int, default=180, help="minutes for one attempt")
    parser.add_argument("--deadline", type=float, default=None,
                        help="epoch seconds at which every step stops, because the session ends then")
    parser.add_argument("--min-start", type=int, default=20,
                        help="minutes before the deadline after which no attempt starts")
    parser.add_argument("--external", type=int, action="append", default=[],
                        help="pid of a layout started outside the list, which takes a run and its memory")
    Runner(parser.parse_args()).main()


if __name__ == "__main__":
    main()
