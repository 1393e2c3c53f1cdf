#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the listed simulation tests
# ============================================================================

import argparse
import fcntl
import glob
import heapq
import json
import os
import re
import subprocess
import sys
import tempfile
import threading
import time

COSTS_TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'costs.tsv')
QUIET_CORES = 8

# Slots of one simulator run, and whether each run is bound to one processor
# of its own, both set by the make include of the team's tools
SIM_SLOTS = max(1, int(os.environ.get('SIM_SLOTS', '1')))
SIM_ONE_CPU = os.environ.get('SIM_ONE_CPU', '') not in ('', '0')

# Lock files of the processors bound to simulator runs, shared by every
# runner on the machine
PIN_DIR = os.path.join(tempfile.gettempdir(), 'hsd_cpu_pins')

# A guard against hangs only, well above the longest job on a loaded machine.
# The cycle watchdogs of the testbenches end a stuck test first.
WALL_LIMIT = 3600


# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------
def read_lists(patterns):
    tests = []
    for pattern in patterns:
        for path in sorted(glob.glob(pattern, recursive=True)):
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    line = line.strip()
                    if not line or line.startswith('#'):
                        continue
                    words = line.split()
                    if len(words) < 4 or not words[3].isdigit():
                        sys.exit(f'{path}:{number}: malformed test line')
                    tests.append({'name': words[0], 'files': words[1], 'top': words[2],
                                  'seed': words[3], 'args': words[4:], 'list': path})
    return tests


# Rows of a table of shorter windows: a test name, then plusargs that
# replace those of the same name in its list line or are added to it
def read_shorter(path, tests):
    names = {t['name'] for t in tests}
    shorter = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith('#'):
                continue
            if len(words) < 2 or not all(word.startswith('+') for word in words[1:]):
                sys.exit(f'{path}:{number}: malformed row')
            if words[0] not in names:
                sys.exit(f'{path}:{number}: no test {words[0]} in the lists')
            shorter[words[0]] = words[1:]
    return shorter


def plusarg_name(word):
    return word.split('=', 1)[0]


def shorten(test, plusargs):
    replaced = {plusarg_name(word) for word in plusargs}
    test['args'] = ([word for word in test['args'] if plusarg_name(word) not in replaced] +
                    plusargs)


# Applies each table in turn, so that a later table overrides an earlier one
def apply_shorter(paths, tests):
    shortened = {}
    for path in paths:
        rows = read_shorter(path, tests)
        for test in tests:
            if test['name'] in rows:
                shorten(test, rows[test['name']])
                shortened.setdefault(test['name'], []).append(path)
    return shortened


def read_known(path):
    # Rows of the known-issues table that name a test start with it in literals
    known = set()
    with open(path) as handle:
        for line in handle:
            match = re.match(r'``([A-Za-z0-9_.-]+)``\s', line)
            if match:
                known.add(match.group(1))
    return known


def bench_name(test):
    stem = os.path.splitext(os.path.basename(test['files']))[0]
    return test['top'] if stem == 'files' else f'{test["top"]}.{stem}'


def expand_args(test):
    # @random_init=MODULE starts MODULE from random register state
    words = []
    for word in test['args']:
        if word.startswith('@random_init='):
            template = os.environ.get('SIM_RANDOM_INIT')
            if not template:
                sys.exit('SIM_RANDOM_INIT is not set')
            words.append(template.format(seed=test['seed'], module=word.split('=', 1)[1]))
        else:
            words.append(word)
    return ' '.join(words)


# ----------------------------------------------------------------------------
# Processes
# ----------------------------------------------------------------------------
# A processor of this process's set that no other simulator run holds, as
# (processor, open lock file), or (None, None) when every one is held or no
# lock file can be opened. The lock is let go when its file is closed, or
# when the process ends.
def take_cpu():
    for cpu in sorted(os.sched_getaffinity(0)):
        try:
            os.makedirs(PIN_DIR, exist_ok=True)
            handle = os.open(os.path.join(PIN_DIR, f'{cpu}.lock'), os.O_CREAT | os.O_RDWR, 0o666)
        except OSError:
            continue
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            return cpu, handle
        except OSError:
            os.close(handle)
    return None, None


# Runs a command into a log and returns its exit code, or -1 past the
# timeout, with the processor time of the command and its children. A
# simulator run (sim) is bound to a free processor when SIM_ONE_CPU is set,
# and runs unbound when none is free.
def run_logged(command, log_path, timeout=None, env=None, cwd=None, sim=False):
    shell = isinstance(command, str)
    cpu, pin = take_cpu() if sim and SIM_ONE_CPU else (None, None)
    try:
        return run_pinned(command, shell, cpu, log_path, timeout, env, cwd)
    finally:
        if pin is not None:
            os.close(pin)


def run_pinned(command, shell, cpu, log_path, timeout, env, cwd):
    start = time.monotonic()
    bind = None if cpu is None else (lambda: os.sched_setaffinity(0, {cpu}))
    with open(log_path, 'w') as log:
        log.write((command if shell else ' '.join(command)) + '\n')
        log.flush()
        process = subprocess.Popen(command, shell=shell, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, cwd=cwd, preexec_fn=bind)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if timeout is not None and time.monotonic() - start > timeout:
                process.kill()
                pid, status, usage = os.wait4(process.pid, 0)
                process.returncode = -1
                return -1, usage.ru_utime + usage.ru_stime
            time.sleep(0.1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


# ----------------------------------------------------------------------------
# Costs and schedule
# ----------------------------------------------------------------------------
# Processor seconds of each job of one kind, from the record of the last run
# in the output folder over the committed table. A test with neither takes
# its time from the proxy (the simulator's run of it, for Verilator's), or
# else the longest of its testbench, so that a new long test never starts
# last.
class Costs:
    def __init__(self, kind, record_path, proxy=None):
        self.known = {}
        if os.path.exists(COSTS_TABLE):
            with open(COSTS_TABLE) as handle:
                for line in handle:
                    words = line.split()
                    if words and not words[0].startswith('#') and words[0] == kind:
                        self.known[words[1]] = float(words[2])
        self.known.update(read_record(record_path))
        self.proxy = proxy
        self.missing = set()

    def of(self, name, bench, tests):
        if name in self.known:
            return self.known[name]
        self.missing.add(name)
        if self.proxy and name in self.proxy.known:
            return self.proxy.known[name]
        same = [self.known[t['name']] for t in tests
                if bench_name(t) == bench and t['name'] in self.known]
        tests_known = [value for key, value in self.known.items() if not key.startswith('build:')]
        return max(same or tests_known or [0.0])


def read_record(path):
    if path and os.path.exists(path):
        with open(path) as handle:
            return json.load(handle)
    return {}


# Called as each job ends, so that a run that is stopped keeps its record
def write_record(path, name, seconds):
    record = read_record(path)
    record[name] = round(seconds, 1)
    with open(path + '.tmp', 'w') as handle:
        json.dump(record, handle, indent=1, sort_keys=True)
    os.replace(path + '.tmp', path)


# Followers that become ready only once count jobs have ended, as the tests
# of make formal wait for the last of its proofs
class Barrier:
    def __init__(self, count, followers):
        self.count = count
        self.followers = followers


def followers_of(followers):
    return followers.followers if isinstance(followers, Barrier) else followers


# Replays a run on quiet cores, with every job lasting its processor time,
# which leaves out how far a loaded machine stretches the wall time. Each job
# is (name, slots, seconds, followers), and its followers (a list, or a
# Barrier shared by several jobs) become ready when it ends. Jobs start by
# priority, the highest first.
def estimate_wall(jobs, slots=QUIET_CORES):
    ready = [(-priority, order, job) for order, (priority, job) in enumerate(jobs)]
    heapq.heapify(ready)
    order = len(ready)
    waiting = {id(job[3]): job[3].count for _, job in jobs if isinstance(job[3], Barrier)}
    now = 0.0
    free = slots
    running = []
    while ready or running:
        while ready and min(ready[0][2][1], slots) <= free:
            _, _, (name, need, seconds, followers) = heapq.heappop(ready)
            need = min(need, slots)
            free -= need
            heapq.heappush(running, (now + seconds, order, need, followers))
            order += 1
        end, _, need, followers = heapq.heappop(running)
        now = end
        free += need
        if isinstance(followers, Barrier):
            waiting[id(followers)] -= 1
            if waiting[id(followers)]:
                continue
        for priority, job in followers_of(followers):
            heapq.heappush(ready, (-priority, order, job))
            order += 1
    return now


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
# Under make -j a runner takes its slots beyond the first from make's job
# server, so that the targets of make ci share the cores. Run alone, it
# serves its own slots the same way, from a named pipe in its output folder.
# Child makes (Verilator's builds) join the same server through MAKEFLAGS.
class JobServer:
    def __init__(self, slots, folder):
        self.tokens = []
        self.own = None
        self.fd = None
        self.env = {}
        if slots < 2:
            return
        auth = [word.split('=', 1)[1] for word in os.environ.get('MAKEFLAGS', '').split()
                if word.startswith('--jobserver-auth=')]
        if auth and auth[-1].startswith('fifo:'):
            path = auth[-1][len('fifo:'):]
        else:
            self.own = path = os.path.join(os.path.abspath(folder), 'jobserver.fifo')
            if os.path.exists(path):
                os.remove(path)
            os.mkfifo(path)
            self.env = {'MAKEFLAGS': f'-j{slots} --jobserver-auth=fifo:{path}'}
        self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        if self.own:
            os.write(self.fd, b'+' * (slots - 1))

    def take(self):
        if self.fd is None:
            return False
        try:
            token = os.read(self.fd, 1)
        except BlockingIOError:
            return False
        self.tokens.append(token)
        return True

    def give(self):
        os.write(self.fd, self.tokens.pop())

    def close(self):
        while self.tokens:
            self.give()
        if self.fd is not None:
            os.close(self.fd)
        if self.own:
            os.remove(self.own)


# Jobs start by priority, the highest first, each on as many slots as the
# threads and processes it runs. A slot is given back to the server as its
# job ends, and none is taken for a short pause after that, so that the other
# runners of make ci get their turn. A job that waits for slots keeps the
# ones it has, and a smaller job runs in them only while the runner has
# nothing else running. With nothing running for STALL seconds, the first
# job starts on the slots that the runner holds. Two runners that each hold
# one of two slots and wait for a second would otherwise wait for ever, as
# make ci did on two cores with two slots for every simulator run.
class Scheduler:
    PAUSE = 0.05
    STALL = 5.0

    def __init__(self, slots, folder):
        self.slots = max(1, slots)
        self.server = JobServer(self.slots, folder)
        self.env = dict(os.environ, **self.server.env)
        self.free = 1
        self.running = 0
        self.order = 0
        self.ready = []
        self.errors = []
        self.resume = 0.0
        self.last_end = time.monotonic()
        self.cond = threading.Condition()

    def submit(self, priority, job, slots=1):
        with self.cond:
            need = min(max(1, slots), self.slots)
            heapq.heappush(self.ready, (-priority, self.order, need, job))
            self.order += 1
            self.cond.notify_all()

    def next_job(self):
        if self.ready[0][2] <= self.free:
            return self.ready[0]
        if self.running:
            return None
        entry = next((entry for entry in sorted(self.ready) if entry[2] <= self.free), None)
        if entry is None and time.monotonic() - self.last_end >= self.STALL:
            entry = self.ready[0]
        return entry

    def run(self):
        threads = []
        try:
            with self.cond:
                while self.ready or self.running:
                    entry = self.next_job() if self.ready else None
                    if (self.ready and self.ready[0][2] > self.free
                            and len(self.server.tokens) < self.slots - 1
                            and time.monotonic() >= self.resume and self.server.take()):
                        self.free += 1
                    elif entry is not None:
                        self.ready.remove(entry)
                        heapq.heapify(self.ready)
                        _, _, need, job = entry
                        need = min(need, self.free)
                        self.free -= need
                        self.running += 1
                        thread = threading.Thread(target=self.start, args=(job, need))
                        thread.start()
                        threads.append(thread)
                    else:
                        self.cond.wait(self.PAUSE if self.ready else None)
        finally:
            for thread in threads:
                thread.join()
            self.server.close()
        if self.errors:
            raise self.errors[0]

    def start(self, job, need):
        try:
            job()
        except BaseException as error:  # raised again once every job has ended
            with self.cond:
                self.errors.append(error)
        finally:
            with self.cond:
                self.running -= 1
                self.last_end = time.monotonic()
                for _ in range(need):
                    if self.server.tokens:
                        self.server.give()
                        self.resume = time.monotonic() + self.PAUSE
                    else:
                        self.free += 1
                self.cond.notify_all()


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def run_one(test, template, dpi, out_dir, timeout):
    command = template.format(files=test['files'], top=test['top'], seed=test['seed'],
                              dpi=dpi, args=expand_args(test))
    log_path = os.path.join(out_dir, test['name'] + '.log')
    start = time.monotonic()
    code, cpu = run_logged(command, log_path, timeout, sim=True)
    reason = f'wall-clock limit of {timeout} s' if code == -1 else None
    elapsed = time.monotonic() - start
    with open(log_path, errors='replace') as log:
        text = log.read()
    passed = code == 0 and re.search(r'^TEST PASSED', text, re.M) is not None
    if not passed and reason is None:
        reason = f'exit {code}' if code != 0 else 'no TEST PASSED line'
    results = re.findall(r'^RESULT .*$', text, re.M)
    return passed, reason, elapsed, cpu, results, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--lists', nargs='+', required=True)
    parser.add_argument('--known', default='doc/known_issues.rst')
    parser.add_argument('--out', default='build/tests')
    parser.add_argument('--dpi', required=True)
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--timeout', type=int, default=WALL_LIMIT)
    parser.add_argument('--only', default=None, help='regular expression on test names')
    parser.add_argument('--shorter', nargs='*', default=[],
                        help='tables of shorter windows, applied in order')
    options = parser.parse_args()

    template = os.environ.get('SIM_CMD')
    if not template:
        sys.exit('SIM_CMD is not set')
    tests = read_lists(options.lists)
    shortened = apply_shorter(options.shorter, tests)
    if options.only:
        tests = [t for t in tests if re.search(options.only, t['name'])]
    if not tests:
        sys.exit('no tests found')
    names = [t['name'] for t in tests]
    if len(names) != len(set(names)):
        sys.exit('test names are not unique')
    known = read_known(options.known)
    selected = [t['name'] for t in tests if t['name'] in shortened]
    if selected:
        print(f'shorter windows from {" ".join(options.shorter)}: {" ".join(selected)}',
              flush=True)
    os.makedirs(options.out, exist_ok=True)
    record_path = os.path.join(options.out, 'cpu.json')

    # Longest first
    costs = Costs('simulator', record_path)
    priority = {t['name']: costs.of(t['name'], bench_name(t), tests) for t in tests}
    if costs.missing:
        print(f'{len(costs.missing)} tests have no recorded processor time and are '
              f'taken as the longest of their testbench', flush=True)

    lock = threading.Lock()
    counts = {'passed': 0, 'failed': 0, 'known': 0}
    cpu = {}

    def job(test):
        ok, reason, elapsed, seconds, results, log_path = run_one(
            test, template, options.dpi, options.out, options.timeout)
        with lock:
            cpu[test['name']] = seconds
            write_record(record_path, test['name'], seconds)
            if ok:
                counts['passed'] += 1
                status = 'PASS'
            elif test['name'] in known:
                counts['known'] += 1
                status = 'FAIL (known issue)'
            else:
                counts['failed'] += 1
                status = 'FAIL'
            detail = '' if ok else f'  [{reason}; {log_path}]'
            print(f'{status:20s} {test["name"]:40s} {elapsed:7.1f} s {seconds:7.1f} s cpu'
                  f'{detail}', flush=True)
            for line in results:
                print(f'{"":20s} {line}')

    scheduler = Scheduler(options.jobs, options.out)
    for test in tests:
        scheduler.submit(priority[test['name']], lambda t=test: job(t), SIM_SLOTS)
    start = time.monotonic()
    scheduler.run()
    wall = time.monotonic() - start

    quiet = estimate_wall([(priority[t['name']], (t['name'], SIM_SLOTS, cpu[t['name']], []))
                           for t in tests])
    print(f'test run: {len(tests)} tests on {options.jobs} jobs in {wall:.0f} s wall time, '
          f'{sum(cpu.values()):.0f} s of processor time')
    print(f'estimated wall time on {QUIET_CORES} quiet cores: {quiet:.0f} s')
    print(f'known issues among the failures: {counts["known"]}')
    print(f'{counts["passed"]} passed, {counts["failed"] + counts["known"]} failed')
    return 1 if counts['failed'] else 0


if __name__ == '__main__':
    sys.exit(main())
