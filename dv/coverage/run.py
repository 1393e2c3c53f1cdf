#!/usr/bin/env python3
# ============================================================================
# run.py : line and branch coverage of the listed tests
# ============================================================================

import argparse
import os
import re
import shlex
import shutil
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
import run_tests  # noqa: E402
import points  # noqa: E402

VERILATOR_FLAGS = ['--cc', '--exe', '--main', '--timing', '--assert', '--coverage-line',
                   '--coverage-user', '-Wno-fatal', '-Wno-lint', '-Wno-style', '-Wno-WIDTH']
BUILD_SPEEDUP = 2

# Loops are unrolled up to 3,000 statements in place of Verilator's default
# limit. The bonded aligner's testbench calls the LFSR functions of hsd_pkg
# in a loop over its 36 lanes, and that loop unrolled whole, with the bit
# loops of the functions inside it, gave 162 MB of C++.
UNROLL_FLAGS = ['--unroll-stmts', '3000']

# Flags of single testbenches. Verilator inlines every task of
# tb_hsd_dll_ctl into one coroutine of about 90 MB of C++, and its gate
# optimizer walks that coroutine again for each signal that it substitutes
# there. That took 1,225 s of the 1,250 s of verilating, where the other
# passes take about 25 s, so the gate optimizer is turned off there.
BENCH_FLAGS = {'tb_hsd_dll_ctl': ['-fno-gate']}

# Testbench code gets no line or branch points, because the report counts
# only those of rtl/
CONTROL_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'testbench.vlt')

LARGE_FILES_MK = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'large_files.mk')


# ----------------------------------------------------------------------------
# Testbenches and tests
# ----------------------------------------------------------------------------
# Rows of the table of chosen tests: a regular expression that must match
# whole test names, then the reason. A row that matches no listed test
# stops the run, so that a renamed test is never dropped unseen.
def read_subset(path, tests):
    chosen = set()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith('#'):
                continue
            fields = [field.strip() for field in line.rstrip('\n').split('\t') if field.strip()]
            if len(fields) != 2 or len(fields[1].split()) < 3:
                sys.exit(f'{path}:{number}: malformed row, a pattern and a reason are needed')
            try:
                pattern = re.compile(fields[0])
            except re.error as error:
                sys.exit(f'{path}:{number}: {error}')
            matched = {t['name'] for t in tests if pattern.fullmatch(t['name'])}
            if not matched:
                sys.exit(f'{path}:{number}: {fields[0]} matches no test in the lists')
            chosen |= matched
    return [t for t in tests if t['name'] in chosen]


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
        self.cpu = {}
        self.record_path = os.path.join(self.out, 'cpu.json')
        self.costs = run_tests.Costs('verilator', self.record_path,
                                     run_tests.Costs('simulator', None))
        self.jobs = []

    # Verilator's own build step would give make a fixed -j, so make is called
    # here instead and takes its compile slots from the job server.
    def build(self, bench, test, env):
        bench_dir = os.path.join(self.out, 'benches', bench)
        obj_dir = os.path.join(bench_dir, 'obj')
        fresh = not os.path.exists(obj_dir)
        os.makedirs(bench_dir, exist_ok=True)
        dpi = os.path.abspath(self.options.dpi)
        verilate = (['verilator'] + VERILATOR_FLAGS + UNROLL_FLAGS + BENCH_FLAGS.get(bench, []) +
                    [CONTROL_FILE, '--top-module', test['top'], '-f', test['files'],
                     '-Mdir', obj_dir,
                     '-o', 'sim', '-LDFLAGS', f'{dpi} -Wl,-rpath,{os.path.dirname(dpi)} -lz'])
        make = ['make', '-C', obj_dir, '-f', f'V{test["top"]}.mk']
        steps = [shlex.join(verilate)]
        runtime = self.shared_runtime()
        if runtime:
            steps.append(shlex.join(['cp'] + runtime + [obj_dir]))
        steps.append(shlex.join(make))
        command = ' && '.join(steps)
        log_path = os.path.join(bench_dir, 'build.log')
        start = time.monotonic()
        env = dict(env, MAKEFILES=LARGE_FILES_MK)
        code, cpu = run_tests.run_logged(command, log_path, env=env)
        elapsed = time.monotonic() - start
        binary = os.path.join(obj_dir, 'sim')
        ok = code == 0 and os.path.exists(binary)
        if ok:
            self.keep_runtime(obj_dir)
        with self.lock:
            self.builds[bench] = (ok, elapsed, log_path)
            self.cpu['build:' + bench] = cpu
            # A build over an earlier one compiles only what changed, so it
            # leaves the record of a full build as it was
            if fresh:
                run_tests.write_record(self.record_path, 'build:' + bench, cpu)
        print(f'{"BUILT" if ok else "BUILD FAILED":20s} {bench:40s} {elapsed:7.1f} s '
              f'{cpu:7.1f} s cpu{"" if ok else "  [" + log_path + "]"}', flush=True)
        return ok, binary

    # Verilator's runtime library is compiled in every build with the same
    # flags, because every testbench is verilated with VERILATOR_FLAGS alone.
    # The objects and dependency files of the first build are kept, and later
    # builds copy them in after verilating. The copies must be newer than the
    # generated makefile, on which every object depends, so their times are
    # not kept.
    def runtime_dir(self):
        return os.path.join(self.out, 'runtime')

    def shared_runtime(self):
        with self.lock:
            folder = self.runtime_dir()
            if not os.path.isdir(folder):
                return []
            return sorted(os.path.join(folder, name) for name in os.listdir(folder))

    def keep_runtime(self, obj_dir):
        with self.lock:
            folder = self.runtime_dir()
            if os.path.isdir(folder):
                return
            names = [name for name in os.listdir(obj_dir)
                     if name.startswith('verilated') and name.endswith(('.o', '.d'))]
            if not names:
                return
            staging = folder + '.tmp'
            shutil.rmtree(staging, ignore_errors=True)
            os.makedirs(staging)
            for name in names:
                shutil.copy2(os.path.join(obj_dir, name), staging)
            os.rename(staging, folder)

    def run(self, test, binary):
        data_path = os.path.join(self.out, 'tests', test['name'] + '.dat')
        log_path = os.path.join(self.out, 'tests', test['name'] + '.log')
        if os.path.exists(data_path):
            os.remove(data_path)
        command = [binary] + run_args(test) + [f'+verilator+coverage+file+{data_path}']
        start = time.monotonic()
        reason = None
        code, cpu = run_tests.run_logged(command, log_path, self.options.timeout)
        if code == -1:
            reason = f'wall-clock limit of {self.options.timeout} s'
        elapsed = time.monotonic() - start
        with self.lock:
            self.cpu[test['name']] = cpu
            run_tests.write_record(self.record_path, test['name'], cpu)
        with open(log_path, errors='replace') as log:
            text = log.read()
        passed = code == 0 and re.search(r'^TEST PASSED', text, re.M) is not None
        if not passed and reason is None:
            reason = f'exit {code}' if code != 0 else 'no TEST PASSED line'
        if passed and not os.path.exists(data_path):
            passed = False
            reason = 'no coverage data written'
        self.record(test, passed, reason, elapsed, log_path, cpu)

    def record(self, test, passed, reason, elapsed, log_path, cpu=0.0):
        with self.lock:
            self.results[test['name']] = (passed, reason, elapsed, log_path)
        status = 'PASS' if passed else 'FAIL'
        detail = '' if passed else f'  [{reason}; {log_path}]'
        print(f'{status:20s} {test["name"]:40s} {elapsed:7.1f} s {cpu:7.1f} s cpu{detail}',
              flush=True)

    def go(self):
        os.makedirs(os.path.join(self.out, 'tests'), exist_ok=True)
        shutil.rmtree(self.runtime_dir(), ignore_errors=True)
        benches = {}
        for test in self.tests:
            benches.setdefault(run_tests.bench_name(test), []).append(test)

        # Longest first: a build ranks by the longest path through it
        def test_cost(test):
            return self.costs.of(test['name'], run_tests.bench_name(test), self.tests)

        builds_known = [value for key, value in self.costs.known.items()
                        if key.startswith('build:')]

        def build_cost(bench):
            return self.costs.known.get('build:' + bench, max(builds_known, default=0.0))

        scheduler = run_tests.Scheduler(self.options.jobs, self.out)

        def build_then_queue(bench):
            members = benches[bench]
            ok, binary = self.build(bench, members[0], scheduler.env)
            for test in members:
                if ok:
                    scheduler.submit(test_cost(test), lambda t=test: self.run(t, binary))
                else:
                    self.record(test, False, 'testbench failed to build', 0.0,
                                self.builds[bench][2])

        for bench, members in benches.items():
            priority = build_cost(bench) / BUILD_SPEEDUP + max(test_cost(t) for t in members)
            self.jobs.append((bench, priority, members))
            scheduler.submit(priority, lambda b=bench: build_then_queue(b))
        if self.costs.missing:
            print(f'{len(self.costs.missing)} tests have no recorded processor time in '
                  f'Verilator and are ordered by their time in the simulator, or else as the '
                  f'longest of their testbench', flush=True)

        start = time.monotonic()
        scheduler.run()
        wall = time.monotonic() - start
        return wall

    # The same schedule on quiet cores, with each build on BUILD_SPEEDUP
    # slots for that fraction of its processor time
    def estimate(self):
        jobs = []
        for bench, priority, members in self.jobs:
            if 'build:' + bench not in self.cpu:
                return None
            followers = [(self.costs.of(t['name'], bench, self.tests),
                          (t['name'], 1, self.cpu[t['name']], []))
                         for t in members if t['name'] in self.cpu]
            seconds = self.cpu['build:' + bench] / BUILD_SPEEDUP
            jobs.append((priority, (bench, BUILD_SPEEDUP, seconds, followers)))
        return run_tests.estimate_wall(jobs)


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
    parser.add_argument('--timeout', type=int, default=run_tests.WALL_LIMIT)
    parser.add_argument('--only', default=None, help='regular expression on test names')
    parser.add_argument('--exclusions', default='dv/coverage/exclusions.tsv')
    parser.add_argument('--cover-points', default='dv/coverage/cover_points.tsv')
    parser.add_argument('--shorter', nargs='*',
                        default=['dv/top/shorter.tsv', 'dv/coverage/shorter.tsv'],
                        help='tables of shorter windows, applied in order')
    parser.add_argument('--subset', default=None,
                        help='table of the tests that the run takes from the lists')
    parser.add_argument('--min-line', type=float, default=90.0)
    parser.add_argument('--min-branch', type=float, default=90.0)
    parser.add_argument('--report-only', action='store_true',
                        help='report from the data of the last run')
    options = parser.parse_args()

    tests = run_tests.read_lists(options.lists)
    names = [t['name'] for t in tests]
    if len(names) != len(set(names)):
        sys.exit('test names are not unique')
    shortened = run_tests.apply_shorter(options.shorter, tests)
    if options.subset:
        tests = read_subset(options.subset, tests)
        print(f'{len(tests)} of {len(names)} listed tests chosen by {options.subset}',
              flush=True)
    if options.only:
        tests = [t for t in tests if re.search(options.only, t['name'])]
    if not tests:
        sys.exit('no tests found')
    known = run_tests.read_known(options.known)
    selected = [t['name'] for t in tests if t['name'] in shortened]
    if selected:
        print(f'shorter windows from {" ".join(options.shorter)}: {" ".join(selected)}',
              flush=True)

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
                           partial=options.only is not None,
                           run_names={t['name'] for t in tests})

    if not options.report_only:
        processor = sum(runner.cpu.values())
        print(f'coverage run: {len(tests)} tests on {options.jobs} jobs in {wall:.0f} s wall time, '
              f'{processor:.0f} s of processor time')
        quiet = runner.estimate()
        if quiet is not None:
            print(f'estimated wall time on {run_tests.QUIET_CORES} quiet cores: {quiet:.0f} s')
    if known_failed:
        print(f'failed, listed as known issues: {" ".join(sorted(known_failed))}')
    if failed:
        print(f'FAILED: {" ".join(sorted(failed))}')
        status = 1
    print(f'report: {report_path}')
    return status


if __name__ == '__main__':
    sys.exit(main())
