#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the listed simulation tests
# ============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time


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


def read_known(path):
    # Rows of the known-issues table that name a test start with it in literals
    known = set()
    with open(path) as handle:
        for line in handle:
            match = re.match(r'``([A-Za-z0-9_.-]+)``\s', line)
            if match:
                known.add(match.group(1))
    return known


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


def run_one(test, template, dpi, out_dir, timeout):
    command = template.format(files=test['files'], top=test['top'], seed=test['seed'],
                              dpi=dpi, args=expand_args(test))
    log_path = os.path.join(out_dir, test['name'] + '.log')
    start = time.monotonic()
    try:
        with open(log_path, 'w') as log:
            log.write(command + '\n')
            log.flush()
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
        reason = None
    except subprocess.TimeoutExpired:
        code = -1
        reason = f'wall-clock limit of {timeout} s'
    elapsed = time.monotonic() - start
    with open(log_path, errors='replace') as log:
        text = log.read()
    passed = code == 0 and re.search(r'^TEST PASSED', text, re.M) is not None
    if not passed and reason is None:
        reason = f'exit {code}' if code != 0 else 'no TEST PASSED line'
    results = re.findall(r'^RESULT .*$', text, re.M)
    return test, passed, reason, elapsed, results, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--lists', nargs='+', required=True)
    parser.add_argument('--known', default='doc/known_issues.rst')
    parser.add_argument('--out', default='build/tests')
    parser.add_argument('--dpi', required=True)
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--only', default=None, help='regular expression on test names')
    options = parser.parse_args()

    template = os.environ.get('SIM_CMD')
    if not template:
        sys.exit('SIM_CMD is not set')
    tests = read_lists(options.lists)
    if options.only:
        tests = [t for t in tests if re.search(options.only, t['name'])]
    if not tests:
        sys.exit('no tests found')
    names = [t['name'] for t in tests]
    if len(names) != len(set(names)):
        sys.exit('test names are not unique')
    known = read_known(options.known)
    os.makedirs(options.out, exist_ok=True)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, t, template, options.dpi, options.out, options.timeout)
                   for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, reason, elapsed, results, log_path = future.result()
            if ok:
                passed += 1
                status = 'PASS'
            elif test['name'] in known:
                known_failed += 1
                status = 'FAIL (known issue)'
            else:
                failed += 1
                status = 'FAIL'
            detail = '' if ok else f'  [{reason}; {log_path}]'
            print(f'{status:20s} {test["name"]:40s} {elapsed:7.1f} s{detail}', flush=True)
            for line in results:
                print(f'{"":20s} {line}')

    print(f'known issues among the failures: {known_failed}')
    print(f'{passed} passed, {failed + known_failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
