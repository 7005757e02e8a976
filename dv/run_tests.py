#!/usr/bin/env python3
"""Builds each image of the test list once and runs its tests in parallel."""
import argparse
import concurrent.futures
import contextlib
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import time

NAME = re.compile(r"^[A-Za-z0-9_.-]+$")
ERROR_TEXT = re.compile(
    r"^\s*(ERROR|FATAL)\b|^%(Error|Fatal)|Assertion failed|\bFAIL\b")


class Test:
    def __init__(self, name, filelist, top, plusargs, xfail, timeout, line):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.plusargs = plusargs
        self.xfail = xfail
        self.timeout = timeout
        self.line = line
        self.expected = None
        self.seed = 1
        for arg in plusargs:
            match = re.match(r"^\+seed=(\d+)$", arg)
            if match:
                self.seed = int(match.group(1))


def read_list(path):
    tests = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            where = f"{path}:{number}"
            if len(words) < 3:
                errors.append(f"{where}: expected name, filelist and top")
                continue
            name, filelist, top = words[:3]
            plusargs = []
            xfail = None
            timeout = None
            for word in words[3:]:
                if word.startswith("+"):
                    plusargs.append(word)
                elif word.startswith("xfail=") and len(word) > 6:
                    xfail = word[6:]
                elif re.match(r"^timeout=\d+$", word):
                    timeout = int(word[8:])
                else:
                    errors.append(f"{where}: unknown word {word}")
            if not NAME.match(name):
                errors.append(f"{where}: bad test name {name}")
            if any(test.name == name for test in tests):
                errors.append(f"{where}: test {name} listed twice")
            tests.append(Test(name, filelist, top, plusargs, xfail, timeout,
                              number))
    return tests, errors


def read_expected(path, scope, tests):
    """Returns the tests that the list of expected misses gives as failing in one scope.

    An entry reads "<target>  test  <name>  <reason>". Other entries belong to the coverage
    check and are skipped here."""
    entries = {}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split(None, 3)
            if len(words) < 2 or words[0].startswith("#") or words[1] != "test":
                continue
            where = f"{path}:{number}"
            if len(words) < 4:
                errors.append(f"{where}: expected target, test, name and reason")
                continue
            target, _, name, reason = words
            if target != scope:
                continue
            if not any(test.name == name for test in tests):
                errors.append(f"{where}: no test named {name}")
            elif name in entries:
                errors.append(f"{where}: {name} is listed twice for {scope}")
            else:
                entries[name] = reason.strip()
    return entries, errors


def run_logged(command, cwd, log_path, timeout):
    """Runs a shell command into a log; returns (exit code, timed out)."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd,
                                   stdin=subprocess.DEVNULL, stdout=log,
                                   stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def image_id(filelist, top):
    stem = os.path.splitext(filelist)[0].replace("/", "_").strip("._")
    return f"{stem}.{top}"


def fill(template, **fields):
    return template.format(**fields)


def build_image(args, key, root):
    filelist, top = key
    folder = os.path.join(args.out, image_id(filelist, top))
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    if not os.path.isfile(os.path.join(root, filelist)):
        return key, f"file list {filelist} missing", log, 0.0
    template = args.heavy_build if filelist in args.heavy else args.build
    command = fill(template, filelist=shlex.quote(filelist),
                   top=shlex.quote(top), image=shlex.quote(folder))
    start = time.monotonic()
    limit = args.heavy_build_timeout if filelist in args.heavy else args.build_timeout
    code, timed_out = run_logged(command, root, log, limit)
    seconds = round(time.monotonic() - start, 1)
    if timed_out:
        return key, f"build timed out after {limit} s", log, seconds
    if code != 0:
        return key, f"did not build (exit {code})", log, seconds
    return key, None, log, seconds


def check_log(test, log_path):
    """Returns (passed, reason, error text seen)."""
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()[1:]
    for line in lines:
        if ERROR_TEXT.search(line):
            return False, line.strip()[:160], True
    names = (re.escape(test.name), re.escape(test.top))
    pass_line = re.compile(r"^\s*PASS\s+(%s|%s)(\s|$)" % names)
    if not any(pass_line.match(line) for line in lines):
        return False, "no PASS line", False
    return True, "", False


def run_test(args, test, root):
    folder = os.path.join(args.out, image_id(test.filelist, test.top))
    log = os.path.join(folder, f"{test.name}.log")
    plusargs = " ".join(shlex.quote(arg) for arg in test.plusargs)
    command = fill(args.run, filelist=shlex.quote(test.filelist),
                   top=shlex.quote(test.top), image=shlex.quote(folder),
                   name=test.name, seed=test.seed, plusargs=plusargs)
    limit = test.timeout or args.timeout
    start = time.monotonic()
    code, timed_out = run_logged(command, root, log, limit)
    seconds = time.monotonic() - start
    result = {"name": test.name, "log": log, "seconds": round(seconds, 1),
              "xfail": test.xfail, "expected": test.expected, "error_text": False}
    if timed_out:
        result.update(status="timeout", reason=f"timed out after {limit} s")
        return result
    passed, reason, error_text = check_log(test, log)
    result["error_text"] = error_text
    if code != 0:
        passed = False
        reason = f"exit {code}" + (f": {reason}" if reason else "")
    result.update(status="pass" if passed else "fail", reason=reason)
    return result


def shown(path):
    return os.path.relpath(path)


def report(result):
    xfail = result["xfail"]
    passed = result["status"] == "pass"
    if result.get("expected"):
        word = "FAIL" if passed else "XFAIL"
        line = f"{word:5} {result['name']}  ({result['seconds']} s)  [expected failure: {result['expected']}]"
        if passed:
            line += "  passed but listed as an expected failure; remove its entry"
        else:
            line += f"  {result['reason']}  see {shown(result['log'])}"
        print(line, flush=True)
        return
    if xfail and passed:
        word = "XPASS"
    elif xfail:
        word = "XFAIL"
    else:
        word = "PASS" if passed else "FAIL"
    line = f"{word:5} {result['name']}  ({result['seconds']} s)"
    if xfail:
        line += f"  [xfail={xfail}]"
    if not passed:
        line += f"  {result['reason']}  see {shown(result['log'])}"
    print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", required=True, help="build command template")
    parser.add_argument("--run", required=True, help="run command template")
    parser.add_argument("--out", required=True, help="folder of images and logs")
    parser.add_argument("--root", default=".", help="folder that file lists count from")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--build-jobs", type=int, help="images built at once, default --jobs")
    parser.add_argument("--heavy", default="", help="file lists whose images are built in a "
                        "lane of their own, beside the other builds")
    parser.add_argument("--heavy-jobs", type=int, default=1, help="heavy images built at once")
    parser.add_argument("--heavy-build", help="build command template of those images, "
                        "default --build")
    parser.add_argument("--heavy-build-timeout", type=int, help="seconds a build of those "
                        "images may take, default --build-timeout")
    parser.add_argument("--expected", help="list of expected misses that may give failing tests")
    parser.add_argument("--scope", help="make target whose entries of --expected apply")
    parser.add_argument("--only", default="", help="names of the tests to run")
    parser.add_argument("--results", help="JSON file of the results")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    args.out = os.path.abspath(args.out)
    args.heavy = set(args.heavy.split())
    args.heavy_build = args.heavy_build or args.build
    args.heavy_build_timeout = args.heavy_build_timeout or args.build_timeout
    tests, errors = read_list(os.path.join(root, args.list))
    if args.expected:
        if not args.scope:
            errors.append("--expected needs --scope")
        else:
            expected, problems = read_expected(args.expected, args.scope, tests)
            errors += problems
            for test in tests:
                test.expected = expected.get(test.name)
    wanted = args.only.replace(",", " ").split()
    for name in wanted:
        if not any(test.name == name for test in tests):
            errors.append(f"no test named {name} in {args.list}")
    if errors:
        for error in errors:
            print("error: " + error, file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    everything = tests
    if wanted:
        tests = [test for test in tests if test.name in wanted]

    # BUILD AND RUN
    # The tests of an image start as soon as it is built. Images with the most
    # tests in the whole list are built first, since the whole-fabric image is
    # also the slowest, and a selection does not change that order.
    listed = {}
    for test in everything:
        key = (test.filelist, test.top)
        listed[key] = listed.get(key, 0) + 1
    images = {}
    for test in tests:
        images.setdefault((test.filelist, test.top), []).append(test)
    order = sorted(images, key=lambda key: -listed[key])
    results = []
    # Without --build-jobs the builds and the runs share one pool of --jobs. Heavy images
    # are built in a pool of their own, so that the other images build and run while they
    # compile.
    with contextlib.ExitStack() as stack:
        pool = stack.enter_context(concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)))
        builder = pool
        if args.build_jobs:
            builder = stack.enter_context(
                concurrent.futures.ThreadPoolExecutor(max(1, args.build_jobs)))
        heavy_builder = builder
        if any(key[0] in args.heavy for key in order):
            heavy_builder = stack.enter_context(
                concurrent.futures.ThreadPoolExecutor(max(1, args.heavy_jobs)))
        pending = {}
        for key in order:
            lane = heavy_builder if key[0] in args.heavy else builder
            pending[lane.submit(build_image, args, key, root)] = None
        while pending:
            done, _ = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                test = pending.pop(job)
                if test is not None:
                    result = job.result()
                    report(result)
                    results.append(result)
                    continue
                key, reason, log, seconds = job.result()
                state = "built" if reason is None else reason
                print(f"image {image_id(*key)}: {state}  ({seconds} s, {shown(log)})", flush=True)
                for test in images[key]:
                    if reason is None:
                        pending[pool.submit(run_test, args, test, root)] = test
                        continue
                    result = {"name": test.name, "status": "build",
                              "reason": reason, "seconds": 0.0,
                              "log": os.path.join(args.out, image_id(*key), "build.log"),
                              "xfail": test.xfail, "expected": test.expected,
                              "error_text": False}
                    report(result)
                    results.append(result)

    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            json.dump(sorted(results, key=lambda item: item["name"]), handle,
                      indent=1)

    # SUMMARY
    awaited = [result for result in results if result.get("expected")]
    plain = [result for result in results if not result["xfail"] and not result.get("expected")]
    marked = [result for result in results if result["xfail"] and not result.get("expected")]
    passed = sum(result["status"] == "pass" for result in plain)
    failed = len(plain) - passed
    met = sum(result["status"] == "pass" for result in awaited)
    if awaited:
        print(f"expected failures of {args.scope}: {len(awaited) - met} failed as listed, "
              f"{met} passed and must leave the list")
    failed += met
    xpassed = [result["name"] for result in marked if result["status"] == "pass"]
    if marked:
        print(f"xfail: {len(marked) - len(xpassed)} failed as expected, "
              f"{len(xpassed)} passed unexpectedly")
    for name in xpassed:
        print(f"NOTE: {name} is marked xfail but passed; drop its marker")
    if not results:
        print("error: ran no test", file=sys.stderr)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
