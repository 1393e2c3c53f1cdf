#!/usr/bin/env python3
# ============================================================================
# run.py : line and branch coverage of the listed tests
# ============================================================================

import argparse
import heapq
import json
import os
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
import run_tests  # noqa: E402
import points  # noqa: E402

VERILATOR_FLAGS = ['--binary', '--timing', '--assert', '--coverage-line', '--coverage-user',
                   '-Wno-fatal', '-Wno-lint', '-Wno-style', '-Wno-WIDTH']
BUILD_THREADS = 4
LARGE_FILES_MK = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'large_files.mk')


# ----------------------------------------------------------------------------
# Processes
# ----------------------------------------------------------------------------
# Runs a command into a log and returns its exit code and the processor time
# of it and its children, or exit -1 past the timeout.
def run_logged(command, log_path, timeout=None, env=None):
    start = time.monotonic()
    with open(log_path, 'w') as log:
        log.write(' '.join(command) + '\n')
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env)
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
# Testbenches and tests
# ----------------------------------------------------------------------------
def bench_name(test):
    stem = os.path.splitext(os.path.basename(test['files']))[0]
    return test['top'] if stem == 'files' else f'{test["top"]}.{stem}'


def run_args(test):
    # A random start state covers the whole model in Verilator, not one module
    words = [f'+verilator+seed+{test["seed"]}']
    for word in test['args']:
        if word.startswith('@random_init='):
            words.append('+verilator+rand+reset+2')
        elif word.startswith('@'):
            sys.exit(f'{test["list"]}: {test["name"]}: unknown directive {word}')
        else:
            words.append(word)
    return words


class Runner:
    def __init__(self, options, tests):
        self.options = options
        self.tests = tests
        self.out = os.path.abspath(options.out)
        self.lock = threading.Lock()
        self.results = {}
        self.builds = {}
        self.durations = {}
        self.cpu = {}
        path = os.path.join(self.out, 'durations.json')
        if os.path.exists(path):
            with open(path) as handle:
                self.durations = json.load(handle)

    def build(self, bench, test, threads):
        bench_dir = os.path.join(self.out, 'benches', bench)
        os.makedirs(bench_dir, exist_ok=True)
        dpi = os.path.abspath(self.options.dpi)
        command = (['verilator'] + VERILATOR_FLAGS +
                   ['--top-module', test['top'], '-f', test['files'],
                    '-Mdir', os.path.join(bench_dir, 'obj'), '-o', 'sim',
                    '-j', str(threads),
                    '-LDFLAGS', f'{dpi} -Wl,-rpath,{os.path.dirname(dpi)} -lz'])
        log_path = os.path.join(bench_dir, 'build.log')
        start = time.monotonic()
        env = dict(os.environ, MAKEFILES=LARGE_FILES_MK)
        code, cpu = run_logged(command, log_path, env=env)
        elapsed = time.monotonic() - start
        binary = os.path.join(bench_dir, 'obj', 'sim')
        ok = code == 0 and os.path.exists(binary)
        with self.lock:
            self.builds[bench] = (ok, elapsed, log_path)
            self.cpu['build:' + bench] = (cpu, threads)
        print(f'{"BUILT" if ok else "BUILD FAILED":20s} {bench:40s} {elapsed:7.1f} s'
              f'{"" if ok else "  [" + log_path + "]"}', flush=True)
        return ok, binary

    def run(self, test, binary):
        data_path = os.path.join(self.out, 'tests', test['name'] + '.dat')
        log_path = os.path.join(self.out, 'tests', test['name'] + '.log')
        if os.path.exists(data_path):
            os.remove(data_path)
        command = [binary] + run_args(test) + [f'+verilator+coverage+file+{data_path}']
        start = time.monotonic()
        reason = None
        code, cpu = run_logged(command, log_path, self.options.timeout)
        if code == -1:
            reason = f'wall-clock limit of {self.options.timeout} s'
        elapsed = time.monotonic() - start
        with self.lock:
            self.cpu[test['name']] = (cpu, 1)
        with open(log_path, errors='replace') as log:
            text = log.read()
        passed = code == 0 and re.search(r'^TEST PASSED', text, re.M) is not None
        if not passed and reason is None:
            reason = f'exit {code}' if code != 0 else 'no TEST PASSED line'
        if passed and not os.path.exists(data_path):
            passed = False
            reason = 'no coverage data written'
        self.record(test, passed, reason, elapsed, log_path)

    def record(self, test, passed, reason, elapsed, log_path):
        with self.lock:
            self.results[test['name']] = (passed, reason, elapsed, log_path)
            self.durations[test['name']] = elapsed
        status = 'PASS' if passed else 'FAIL'
        detail = '' if passed else f'  [{reason}; {log_path}]'
        print(f'{status:20s} {test["name"]:40s} {elapsed:7.1f} s{detail}', flush=True)

    def go(self):
        os.makedirs(os.path.join(self.out, 'tests'), exist_ok=True)
        benches = {}
        for test in self.tests:
            benches.setdefault(bench_name(test), []).append(test)

        # Longest first: a bench's build ranks by the longest path through it
        def test_cost(test):
            return self.durations.get(test['name'], 300.0 if 'dv/top/' in test['list'] else 60.0)

        def build_cost(bench):
            return self.durations.get('build:' + bench, 300.0 if bench == 'tb_top' else 100.0)

        scheduler = Scheduler(self.options.jobs)

        def build_then_queue(bench):
            members = benches[bench]
            ok, binary = self.build(bench, members[0], scheduler.slots_of_build)
            for test in members:
                if ok:
                    scheduler.submit(test_cost(test), 1, lambda t=test: self.run(t, binary))
                else:
                    self.record(test, False, 'testbench failed to build', 0.0,
                                self.builds[bench][2])

        for bench in benches:
            priority = build_cost(bench) + max(test_cost(t) for t in benches[bench])
            scheduler.submit(priority, scheduler.slots_of_build,
                             lambda b=bench: build_then_queue(b))

        start = time.monotonic()
        scheduler.run()
        wall = time.monotonic() - start
        for bench, (ok, elapsed, _) in self.builds.items():
            self.durations['build:' + bench] = elapsed
        with open(os.path.join(self.out, 'durations.json'), 'w') as handle:
            json.dump(self.durations, handle, indent=1, sort_keys=True)
        return wall


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
# Jobs start by priority when their slots are free. A build takes several
# slots, as many as the compiler threads it runs.
class Scheduler:
    def __init__(self, slots):
        self.slots = max(1, slots)
        self.slots_of_build = min(BUILD_THREADS, self.slots)
        self.free = self.slots
        self.running = 0
        self.order = 0
        self.ready = []
        self.errors = []
        self.cond = threading.Condition()

    def submit(self, priority, slots, job):
        with self.cond:
            heapq.heappush(self.ready, (-priority, self.order, min(slots, self.slots), job))
            self.order += 1
            self.cond.notify_all()

    def run(self):
        threads = []
        with self.cond:
            while self.ready or self.running:
                if self.ready and self.ready[0][2] <= self.free:
                    _, _, slots, job = heapq.heappop(self.ready)
                    self.free -= slots
                    self.running += 1
                    thread = threading.Thread(target=self.start, args=(slots, job))
                    thread.start()
                    threads.append(thread)
                else:
                    self.cond.wait()
        for thread in threads:
            thread.join()
        if self.errors:
            raise self.errors[0]

    def start(self, slots, job):
        try:
            job()
        except Exception as error:  # reported after every job has ended
            with self.cond:
                self.errors.append(error)
        finally:
            with self.cond:
                self.free += slots
                self.running -= 1
                self.cond.notify_all()


# ----------------------------------------------------------------------------
# Wall time on a quiet machine
# ----------------------------------------------------------------------------
# Replays the schedule with each job lasting its processor time, a build
# counted at half its processor time for its parallel compile. A loaded
# machine stretches the measured wall time, which this leaves out.
def estimate_wall(cpu, tests, slots):
    benches = {}
    for test in tests:
        benches.setdefault(bench_name(test), []).append(test['name'])
    build_slots = min(BUILD_THREADS, slots)
    ready = []
    for bench, names in benches.items():
        if 'build:' + bench not in cpu:
            return None
        length = cpu['build:' + bench][0] / 2
        longest = max((cpu[n][0] for n in names if n in cpu), default=0.0)
        heapq.heappush(ready, (-(length + longest), bench, build_slots, length))
    now = 0.0
    free = slots
    running = []
    while ready or running:
        while ready and ready[0][2] <= free:
            _, name, need, length = heapq.heappop(ready)
            free -= need
            heapq.heappush(running, (now + length, name, need))
        end, name, need = heapq.heappop(running)
        now = end
        free += need
        for test in benches.get(name, []):
            if test in cpu:
                heapq.heappush(ready, (-cpu[test][0], test, 1, cpu[test][0]))
    return now


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--lists', nargs='+', required=True)
    parser.add_argument('--top-list', default='dv/top/tests.list')
    parser.add_argument('--known', default='doc/known_issues.rst')
    parser.add_argument('--out', default='build/coverage')
    parser.add_argument('--dpi', required=True)
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--only', default=None, help='regular expression on test names')
    parser.add_argument('--exclusions', default='dv/coverage/exclusions.tsv')
    parser.add_argument('--cover-points', default='dv/coverage/cover_points.tsv')
    parser.add_argument('--min-line', type=float, default=90.0)
    parser.add_argument('--min-branch', type=float, default=90.0)
    parser.add_argument('--report-only', action='store_true',
                        help='report from the data of the last run')
    options = parser.parse_args()

    tests = run_tests.read_lists(options.lists)
    if options.only:
        tests = [t for t in tests if re.search(options.only, t['name'])]
    if not tests:
        sys.exit('no tests found')
    names = [t['name'] for t in tests]
    if len(names) != len(set(names)):
        sys.exit('test names are not unique')
    known = run_tests.read_known(options.known)

    runner = Runner(options, tests)
    failed = []
    known_failed = []
    if options.report_only:
        wall = 0.0
    else:
        wall = runner.go()
        for test in tests:
            if not runner.results[test['name']][0]:
                (known_failed if test['name'] in known else failed).append(test['name'])

    data_files = [os.path.join(runner.out, 'tests', t['name'] + '.dat') for t in tests]
    missing = [t['name'] for t in tests if t['name'] not in known and
               not os.path.exists(os.path.join(runner.out, 'tests', t['name'] + '.dat'))]
    if options.report_only and missing:
        print(f'FAILED: no coverage data from {len(missing)} tests: {" ".join(missing)}')
        return 1
    data_files = [path for path in data_files if os.path.exists(path)]
    top_list = os.path.normpath(options.top_list)
    top_files = [os.path.join(runner.out, 'tests', t['name'] + '.dat') for t in tests
                 if os.path.normpath(t['list']) == top_list]
    top_files = [path for path in top_files if os.path.exists(path)]

    report_path = os.path.join(runner.out, 'report.txt')
    status = points.report(data_files, top_files, options, report_path,
                           partial=options.only is not None)

    if not options.report_only:
        processor = sum(value[0] for value in runner.cpu.values())
        print(f'coverage run: {len(tests)} tests on {options.jobs} jobs in {wall:.0f} s wall time, '
              f'{processor:.0f} s of processor time')
        quiet = estimate_wall(runner.cpu, tests, 8)
        if quiet is not None:
            print(f'estimated wall time on 8 quiet cores: {quiet:.0f} s')
    if known_failed:
        print(f'failed, listed as known issues: {" ".join(sorted(known_failed))}')
    if failed:
        print(f'FAILED: {" ".join(sorted(failed))}')
        status = 1
    print(f'report: {report_path}')
    return status


if __name__ == '__main__':
    sys.exit(main())
