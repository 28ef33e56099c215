#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed in dv/**/tests.txt.

A manifest holds two kinds of line:
  build <name> top=<module> files=<file list> [define=<NAME[=VALUE]>]... [pre=<command>]
  test  <name> build=<build name> [timeout=<seconds>] [gen=<command>] [+plusarg]...
A gen command runs before the simulation with {dir} replaced by the test's
own folder, which the simulation gets as +test_dir=<folder>.
A test passes when its simulation exits 0 and prints "TEST PASSED".
Tests named in the README's "Known issues" list are reported but do not
fail the run.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-CFLAGS", "-O1", "--output-split", "20000",
]


def parse_manifests():
    builds, tests = {}, []
    for manifest in sorted((ROOT / "dv").rglob("tests.txt")):
        for lineno, line in enumerate(manifest.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            kind, name, rest = words[0], words[1], words[2:]
            where = f"{manifest.relative_to(ROOT)}:{lineno}"
            if kind == "build":
                opts = {"defines": [], "pre": None, "where": where, "dir": manifest.parent}
                for word in rest:
                    key, _, value = word.partition("=")
                    if key == "define":
                        opts["defines"].append(value)
                    else:
                        opts[key] = value
                if "top" not in opts or "files" not in opts:
                    sys.exit(f"{where}: build needs top= and files=")
                if name in builds:
                    sys.exit(f"{where}: build {name} defined twice")
                builds[name] = opts
            elif kind == "test":
                opts = {"plusargs": [], "timeout": 900, "where": where}
                for word in rest:
                    if word.startswith("+"):
                        opts["plusargs"].append(word)
                    else:
                        key, _, value = word.partition("=")
                        opts[key] = value
                if "build" not in opts:
                    sys.exit(f"{where}: test needs build=")
                tests.append((name, opts))
            else:
                sys.exit(f"{where}: unknown line kind {kind!r}")
    names = [t[0] for t in tests]
    dups = {n for n in names if names.count(n) > 1}
    if dups:
        sys.exit(f"duplicate test names: {sorted(dups)}")
    for name, opts in tests:
        if opts["build"] not in builds:
            sys.exit(f"{opts['where']}: unknown build {opts['build']}")
    return builds, tests


def known_issues():
    """Test names in backticks, before the colon, that open a bullet of the README's known-issues list."""
    readme = (ROOT / "README.md").read_text()
    match = re.search(r"^## Known issues\s*$(.*?)(?=^## |\Z)", readme, re.M | re.S)
    if not match:
        sys.exit("README.md has no '## Known issues' section")
    names = set()
    for lead in re.findall(r"^- ((?:`[A-Za-z0-9_]+`(?:, )?)+):", match.group(1), re.M):
        names.update(re.findall(r"`([A-Za-z0-9_]+)`", lead))
    return names


def compile_build(name, opts, jobs):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "compile.log"
    if opts["pre"]:
        pre = subprocess.run(opts["pre"], shell=True, cwd=ROOT, capture_output=True, text=True)
        if pre.returncode != 0:
            log.write_text(pre.stdout + pre.stderr)
            return name, False, f"pre-build step failed, see {log.relative_to(ROOT)}"
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "--top-module", opts["top"],
           "-Mdir", str(out / "obj"), "-o", "sim", "-f", str(ROOT / opts["files"])]
    cmd += [f"-D{d}" for d in opts["defines"]]
    # Reuse a binary built by the same command after the newest source change
    stamp = out / "stamp.txt"
    binary = out / "obj" / "sim"
    newest = max(f.stat().st_mtime for d in ("rtl", "dv", "formal") for f in (ROOT / d).rglob("*") if f.is_file())
    if (binary.exists() and stamp.exists() and stamp.read_text() == " ".join(cmd)
            and binary.stat().st_mtime > newest):
        return name, True, "up to date"
    start = time.time()
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log.write_text(" ".join(cmd) + "\n" + result.stdout + result.stderr)
    ok = result.returncode == 0 and binary.exists()
    if ok:
        stamp.write_text(" ".join(cmd))
    return name, ok, f"{time.time() - start:.0f} s"


def run_test(name, opts, seed):
    build = BUILD / opts["build"]
    log = build / f"{name}.log"
    test_dir = BUILD / "tests" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    cmd = [str(build / "obj" / "sim"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           f"+test={name}", f"+test_dir={test_dir}", *opts["plusargs"]]
    start = time.time()
    if "gen" in opts:
        gen = subprocess.run(opts["gen"].replace("{dir}", str(test_dir)), shell=True, cwd=ROOT,
                             capture_output=True, text=True)
        if gen.returncode != 0:
            log.write_text(opts["gen"] + "\n" + gen.stdout + gen.stderr)
            return name, False, "input generation failed", time.time() - start, log
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                timeout=int(opts["timeout"]))
        text = result.stdout + result.stderr
        ok = result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        why = "" if ok else f"exit {result.returncode}"
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        ok, why = False, f"wall-clock time-out after {opts['timeout']} s"
    log.write_text(" ".join(cmd) + "\n" + text)
    return name, ok, why, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-k", "--filter", default="", help="run tests whose name or build contains this")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    builds, tests = parse_manifests()
    known = known_issues()
    selected = [(n, o) for n, o in tests if args.filter in n or args.filter in o["build"]]
    if args.list:
        for name, opts in selected:
            print(f"{name:40s} {opts['build']}")
        return 0
    if not selected:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    needed = sorted({o["build"] for _, o in selected})
    build_ok = {}
    per_build_jobs = max(1, args.jobs // max(1, min(len(needed), args.jobs)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(len(needed), args.jobs)) as pool:
        for name, ok, note in pool.map(lambda b: compile_build(b, builds[b], per_build_jobs), needed):
            build_ok[name] = ok
            print(f"{'BUILT' if ok else 'BUILD-FAIL':10s} {name} ({note})", flush=True)

    passed = failed = known_failed = 0
    runnable = [(n, o) for n, o in selected if build_ok[o["build"]]]
    for name, opts in selected:
        if not build_ok[opts["build"]]:
            if name in known:
                known_failed += 1
                print(f"KNOWN      {name} (build failed, listed in known issues)")
            else:
                failed += 1
                print(f"FAIL       {name} (build {opts['build']} failed, "
                      f"see build/sim/{opts['build']}/compile.log)")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, n, o, args.seed) for n, o in runnable]
        for future in concurrent.futures.as_completed(futures):
            name, ok, why, secs, log = future.result()
            rel = log.relative_to(ROOT)
            if ok:
                passed += 1
                tag = "PASS (listed in known issues)" if name in known else "PASS"
                print(f"{tag:10s} {name} ({secs:.0f} s)", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN      {name} ({why}, listed in known issues, see {rel})", flush=True)
            else:
                failed += 1
                print(f"FAIL       {name} ({why}, see {rel})", flush=True)
                for line in log.read_text().splitlines()[-15:]:
                    print(f"    {line}")

    print(f"known issues: {known_failed} listed tests failed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
