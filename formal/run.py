#!/usr/bin/env python3
# ============================================================================
# run.py : runs the proof jobs in parallel with a time limit
# ============================================================================

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'dv'))
import run_tests  # noqa: E402


def read_options(path, task):
    # Mode, depth and engine of one task, from the [options] and [engines]
    # sections, where a line may be limited to tasks by a "task:" prefix
    settings = {'mode': None, 'depth': None, 'engine': None}
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith('#'):
                continue
            match = re.match(r'^\[(\w+)\]$', line)
            if match:
                section = match.group(1)
                continue
            match = re.match(r'^([\w~ ]+):\s*(.*)$', line)
            if match and section in ('options', 'engines'):
                names = match.group(1).split()
                chosen = any(task == n or (n.startswith('~') and task != n[1:]) for n in names)
                if not chosen:
                    continue
                line = match.group(2)
            words = line.split()
            if section == 'options' and words[0] in ('mode', 'depth'):
                settings[words[0]] = words[1]
            elif section == 'engines' and settings['engine'] is None:
                settings['engine'] = ' '.join(words)
    return settings


def describe(settings):
    engine = settings['engine']
    depth = settings['depth'] or '20'
    if settings['mode'] == 'prove':
        if engine.startswith('smtbmc'):
            return f'{engine}, k-induction to depth {depth}'
        return f'{engine}, unbounded'
    if settings['mode'] == 'bmc':
        return f'{engine}, bounded to depth {depth}'
    return f'{engine}, {settings["mode"]} to depth {depth}'


# A proof by smtbmc runs the base case and the induction step at once, each
# in its own process with its own solver, so it takes two slots.
def slots_of(job, folder):
    name, _, task = job.partition(':')
    sby_file = os.path.join(folder, name + '.sby')
    if not os.path.exists(sby_file):
        return 1
    settings = read_options(sby_file, task)
    proof = settings['mode'] == 'prove' and (settings['engine'] or '').startswith('smtbmc')
    return 2 if proof else 1


def run_job(job, folder, out, limit):
    name, _, task = job.partition(':')
    sby_file = os.path.join(folder, name + '.sby')
    label = job.replace(':', '_')
    work = os.path.join(out, label)
    log_path = os.path.join(out, label + '.log')
    if not os.path.exists(sby_file):
        return job, 'FAIL', 0.0, 0.0, f'no file {sby_file}', log_path
    settings = read_options(sby_file, task)
    command = ['sby', '-f', '-d', work, name + '.sby'] + ([task] if task else [])

    # The job runs in a session of its own, so that the solvers it starts
    # are stopped with it at the limit
    start = time.monotonic()
    code = None
    with open(log_path, 'w') as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() - start > limit:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.1)
        process.returncode = -1 if code is None else code
    elapsed = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime

    with open(log_path, errors='replace') as log:
        text = log.read()
    done = re.findall(r'DONE \((\w+), rc=(\d+)\)', text)
    if code is None:
        verdict = f'FAIL (stopped after {limit} s)'
    elif code == 0 and done and done[-1] == ('PASS', '0'):
        verdict = 'PASS'
    else:
        verdict = f'FAIL ({done[-1][0] if done else "no result"}, exit {code})'
    return job, verdict, elapsed, cpu, describe(settings), log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('jobs', nargs='+', help='FILE or FILE:TASK of the .sby files')
    parser.add_argument('--folder', default='formal')
    parser.add_argument('--out', default='build/formal')
    parser.add_argument('--parallel', type=int, default=2)
    parser.add_argument('--limit', type=int, default=300)
    options = parser.parse_args()

    out = os.path.abspath(options.out)
    os.makedirs(out, exist_ok=True)
    record_path = os.path.join(out, 'cpu.json')
    costs = run_tests.Costs('proof', record_path)
    priority = {job: costs.known.get(job, max(costs.known.values(), default=0.0))
                for job in options.jobs}
    slots = {job: slots_of(job, options.folder) for job in options.jobs}
    lock = threading.Lock()
    cpu = {}
    failed = []

    def run(job):
        job, verdict, elapsed, seconds, how, log_path = run_job(job, options.folder, out,
                                                                options.limit)
        with lock:
            cpu[job] = seconds
            run_tests.write_record(record_path, job, seconds)
            if verdict != 'PASS':
                failed.append(job)
            print(f'{verdict:12s} {job:20s} {elapsed:6.1f} s {seconds:6.1f} s cpu  {how}  '
                  f'({os.path.relpath(log_path)})', flush=True)

    # Longest first
    scheduler = run_tests.Scheduler(options.parallel, out)
    for job in options.jobs:
        scheduler.submit(priority[job], lambda j=job: run(j), slots[job])
    start = time.monotonic()
    scheduler.run()
    wall = time.monotonic() - start

    # The induction step often ends long before the base case, so a proof is
    # taken to last its whole processor time on its two slots
    quiet = run_tests.estimate_wall([(priority[job], (job, slots[job], cpu[job], []))
                                     for job in options.jobs])
    print(f'proofs: {len(options.jobs) - len(failed)} passed, {len(failed)} failed, '
          f'{wall:.0f} s wall time, {sum(cpu.values()):.0f} s of processor time')
    print(f'estimated wall time on {run_tests.QUIET_CORES} quiet cores: {quiet:.0f} s')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
