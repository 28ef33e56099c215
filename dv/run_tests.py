#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed in dv/**/tests.txt.

A manifest holds two kinds of line:
  build <name> top=<module> files=<file list> [define=<NAME[=VALUE]>]... [pre=<command>]
  test  <name> build=<build name> [timeout=<seconds>] [gen=<command>] [+plusarg]...
A gen command runs before the simulation with {dir} replaced by a folder of
its own, whose files are copied into the test's folder. The simulation gets
that folder as +test_dir=<folder>.
A test passes when its simulation exits 0 and prints "TEST PASSED".
Tests named in the README's "Known issues" list are reported but do not
fail the run.
"""

import argparse
import heapq
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
RESULTS = BUILD / "results.json"
COVER_BINDS = sorted((ROOT / "dv" / "cover").glob("*.sv"))

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR", "-Werror-USERFATAL",
    "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "--output-split", "20000",
]

# C++ optimization of the generated model. The unit testbenches put their whole
# stimulus in one initial block, which Verilator turns into a single function
# of 100k lines or more with every task inlined. gcc takes ten times longer
# to compile that at -O1 than at -O0, and the unit tests run for seconds, so
# the unit testbenches are built at -O0. The top-level testbench keeps its
# tasks out of line, so none of its functions is large, and its performance
# tests run six times longer at -O0, so the top builds compile the code that
# runs every cycle and the Verilator runtime at -O1. Their code that runs once
# (constructors, coverage set-up, the settle at time 0) stays at Verilator's
# default of no optimization, because at -O1 gcc spent over ten CPU minutes on
# the coverage set-up function alone. The NTT twiddle, lane and sequencer
# testbenches with the longest tests are built the same way, because there
# the tests run about ten times faster (the lane moduli test at TileLog 12
# took 14 CPU seconds rather than 107) for one to two minutes more of build.
# The RTL and the checks are the same either way.
CXX_OPT = "-O0"
CXX_OPT_HIGH_BUILDS = {"top_full", "top_lite", "ntt_test", "ntt_ship", "ntt_twiddle_t12_w256_l2",
                       "ntt_twiddle_t6_w256_l2", "ntt_twiddle_t6_w64_l2", "ntt_bfly_t12_w256_l2",
                       "ntt_bfly_t12_w256_l1", "ntt_bfly_t12_w64_l2", "ntt_seq_shipped"}
CXX_OPT_HIGH_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Expected seconds for a clean run, used only to start the slowest work first
# when no earlier results exist. Builds and tests not named here sort by
# their manifest timeout.
FIRST = {
    "build:top_full": 400, "build:top_lite": 320, "build:acc": 150, "build:acc_ring8": 120,
    "test:top_full_perf_table_only": 100, "test:top_lite_perf_table_only": 100,
    "test:top_full_perf_mixed": 70, "test:top_lite_perf_mixed": 70, "test:top_full_perf_banded_cache": 35,
}

# Verilator groups the generated C++ into as many files as it has build jobs.
# A large build gets two, so that its largest file compiles beside the rest
# instead of in one group with it. It still holds one job slot, because
# that largest file is most of its time.
BIG_BUILD = 300
BIG_BUILD_JOBS = 2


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
                opts = {"plusargs": [], "timeout": 900, "where": where, "dir": manifest.parent}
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


def test_seed(name):
    """Simulator seed of a test, from the CRC-32 of its name. Zero would ask Verilator for a random seed."""
    return zlib.crc32(name.encode()) % (2**31 - 1) + 1


def ccache_stats():
    """Hits and misses so far, or None without ccache."""
    if "ccache" not in os.environ.get("OBJCACHE", ""):
        return None
    out = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True).stdout
    stats = dict(line.split("\t", 1) for line in out.splitlines() if "\t" in line)
    hits = int(stats.get("direct_cache_hit", 0)) + int(stats.get("preprocessed_cache_hit", 0))
    return hits, int(stats.get("cache_miss", 0))


def build_inputs_time(name, opts):
    """Newest input of a build, from the dependency list Verilator wrote, or None before the first build."""
    deps = BUILD / name / "obj" / f"V{opts['top']}__ver.d"
    if not deps.exists():
        return None
    inputs = deps.read_text().partition(" : ")[2].split()
    try:
        return max(((ROOT / f).stat().st_mtime for f in inputs), default=0.0)
    except OSError:
        return None


def test_inputs_time(opts):
    """Newest file a test's input generation can read: the case builder, the cases and its own folder's scripts."""
    # Python's byte-code caches are written while tests run, so they are no input.
    files = [f for d in ("dv/gen", "dv/tests") for f in (ROOT / d).rglob("*")
             if f.is_file() and "__pycache__" not in f.parts and f.suffix != ".pyc"]
    files += [f for f in pathlib.Path(opts["dir"]).glob("*.py")]
    return max((f.stat().st_mtime for f in files), default=0.0)


def test_signature(opts):
    return " ".join([opts["build"], str(opts["timeout"]), opts.get("gen", ""), *opts["plusargs"]])


def test_current(name, opts, res, builds, coverage=True):
    """Why an earlier result no longer stands for the test as listed now, or None when it does."""
    build = opts["build"]
    binary = BUILD / build / "obj" / "sim"
    if not build_current(build, builds[build], build_command(build, builds[build], coverage)):
        return f"build {build} is out of date"
    if res.get("binary") != binary.stat().st_mtime:
        return f"build {build} was rebuilt after the run"
    if res.get("signature") != test_signature(opts):
        return "its manifest line changed after the run"
    if test_inputs_time(opts) > res.get("started", 0):
        return "its input generator changed after the run"
    return None


def build_current(name, opts, cmd):
    """True when the binary was built by this command, started after every input it read changed."""
    stamp = BUILD / name / "stamp.txt"
    binary = BUILD / name / "obj" / "sim"
    inputs = build_inputs_time(name, opts)
    return (binary.exists() and stamp.exists() and stamp.read_text() == " ".join(cmd)
            and inputs is not None and stamp.stat().st_mtime > inputs)


def run_timed(cmd, log, timeout=None, shell=False, mode="w"):
    """Run a command with its output in log. Returns exit code (None on time-out) and CPU seconds of the whole tree."""
    with open(log, mode) as out:
        out.write((cmd if shell else " ".join(map(str, cmd))) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, shell=shell, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else proc.returncode), cpu


def listed_files(file_list):
    """Source files named by a Verilator file list, following nested -f lists."""
    files = set()
    for line in (ROOT / file_list).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f":
            files |= listed_files(words[1])
        elif len(words) == 1 and not words[0].startswith(("-", "+")):
            files.add(pathlib.Path(words[0]).name)
    return files


def cover_binds(file_list):
    """Bind files under dv/cover whose every bound module is in the build."""
    present = listed_files(file_list)
    chosen = []
    for bind in COVER_BINDS:
        targets = re.findall(r"^bind\s+(\w+)", bind.read_text(), re.M)
        if targets and all(f"{t}.sv" in present for t in targets):
            chosen.append(str(bind.relative_to(ROOT)))
    return chosen


def build_command(name, opts, coverage, low_opt=False):
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    flags += CXX_OPT_HIGH_FLAGS if name in CXX_OPT_HIGH_BUILDS and not low_opt else ["-CFLAGS", CXX_OPT]
    cmd = ["verilator", *flags, "--top-module", opts["top"],
           "-Mdir", str(BUILD / name / "obj"), "-o", "sim", "-f", str(ROOT / opts["files"])]
    cmd += [f"-D{d}" for d in opts["defines"]]
    if coverage:
        cmd += cover_binds(opts["files"])
    return cmd


def trim_build(obj):
    """Delete what only the C++ compile needed: the precompiled headers (about 200 MB a build),
    object files and archives. The binary, the generated sources and the dependency list stay,
    and a rebuild makes the rest again."""
    for pattern in ("*.gch", "*.o", "*.a"):
        for f in obj.glob(pattern):
            f.unlink()


def compile_build(name, opts, jobs, coverage, low_opt):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "compile.log"
    cmd = build_command(name, opts, coverage, low_opt)

    # Reuse a binary built by the same command after its newest input changed.
    # The job count only changes how the C++ is grouped, so it is left out.
    stamp = out / "stamp.txt"
    binary = out / "obj" / "sim"
    if not opts["pre"] and build_current(name, opts, cmd):
        return {"ok": True, "note": "up to date", "wall": 0.0, "cpu": 0.0, "fresh": False, "coverage": coverage}
    stamp.unlink(missing_ok=True)
    start = time.time()
    cpu = 0.0
    if opts["pre"]:
        code, cpu = run_timed(opts["pre"], log, shell=True)
        if code != 0:
            return {"ok": False, "note": f"pre-build step failed, see {log.relative_to(ROOT)}",
                    "wall": time.time() - start, "cpu": cpu, "fresh": True}
    code, more = run_timed(cmd + ["-j", str(jobs)], log, mode="a" if opts["pre"] else "w")
    cpu += more
    ok = code == 0 and binary.exists()
    if ok:
        # The stamp carries the start time, so a source saved during the build makes it stale
        stamp.write_text(" ".join(cmd))
        os.utime(stamp, (start, start))
        trim_build(out / "obj")
    wall = time.time() - start
    return {"ok": ok, "note": f"{wall:.0f} s, cpu {cpu:.0f} s", "wall": wall, "cpu": cpu, "fresh": True,
            "coverage": coverage}


# INPUT GENERATION
# Several tests list the same generation command (the full and lite top-level
# tests share their cases, and many NTT unit tests share one field file). The
# command writes only into its folder and reads no test name, so each distinct
# command runs once per run of this script, in its own folder under
# build/sim/gen, and every test that lists it gets a copy of that folder. The
# folder is private to this process, because the mutant runs start several runs
# of this script in one tree at once and each removes its folder at the end.
GEN = BUILD / "gen" / str(os.getpid())
generated = {}
generated_lock = threading.Lock()


def run_generation(command, folder, log):
    """Run a generation command with {dir} as folder."""
    return run_timed(command.replace("{dir}", str(folder)), log, shell=True)


def generate(command, log):
    """Run a generation command once and return its exit code, CPU seconds (zero when
    reused) and folder."""
    with generated_lock:
        if command not in generated:
            generated[command] = {"lock": threading.Lock(), "result": None,
                                  "folder": GEN / f"{len(generated):03d}_{zlib.crc32(command.encode()):08x}"}
        entry = generated[command]
    with entry["lock"]:
        if entry["result"] is not None:
            code, _, folder, first = entry["result"]
            with open(log, "w") as out:
                out.write(f"{command}\ninput copied from {folder.relative_to(ROOT)}, "
                          f"generated for {first}\n")
            return code, 0.0, folder
        folder = entry["folder"]
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        code, cpu = run_generation(command, folder, log)
        entry["result"] = (code, cpu, folder, log.stem)
        return code, cpu, folder


def run_test(name, opts, seed, coverage):
    build = BUILD / opts["build"]
    log = build / f"{name}.log"
    test_dir = BUILD / "tests" / name
    if test_dir.exists():
        shutil.rmtree(test_dir)
    test_dir.mkdir(parents=True)
    cover_file = test_dir / "coverage.dat"
    cmd = [str(build / "obj" / "sim"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           f"+test={name}", f"+test_dir={test_dir}", *opts["plusargs"]]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{cover_file}")
    start = time.time()
    cpu = 0.0
    if "gen" in opts:
        code, cpu, folder = generate(opts["gen"], log)
        if code != 0:
            return {"ok": False, "why": "input generation failed", "wall": time.time() - start, "cpu": cpu,
                    "started": start}
        shutil.copytree(folder, test_dir, dirs_exist_ok=True)
    code, more = run_timed(cmd, log, timeout=int(opts["timeout"]), mode="a" if "gen" in opts else "w")
    cpu += more
    text = log.read_text(errors="replace")
    if code is None:
        ok, why = False, f"wall-clock time-out after {opts['timeout']} s"
    else:
        ok = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        why = "" if ok else f"exit {code}"
    return {"ok": ok, "why": why, "wall": time.time() - start, "cpu": cpu, "started": start,
            "coverage": str(cover_file.relative_to(ROOT)) if cover_file.exists() else None}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-k", "--filter", action="append", default=[],
                        help="run tests whose name or build contains this (repeatable, any matches)")
    parser.add_argument("-x", "--exclude", action="append", default=[],
                        help="leave out tests whose name or build contains this (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--rerun", metavar="NAME", help="run exactly this test")
    parser.add_argument("--seed", type=int, help="simulator seed for every selected test, instead of the seed from its name")
    parser.add_argument("--no-coverage", action="store_true", help="build without coverage (no data for make coverage)")
    parser.add_argument("--low-opt", action="store_true",
                        help=f"compile every build at {CXX_OPT}, for a run of one short test")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    coverage = not args.no_coverage

    builds, tests = parse_manifests()
    known = known_issues()
    if args.rerun:
        selected = [(n, o) for n, o in tests if n == args.rerun]
    else:
        def hit(patterns, n, o):
            return any(p in n or p in o["build"] for p in patterns)
        selected = [(n, o) for n, o in tests if (not args.filter or hit(args.filter, n, o))
                    and not hit(args.exclude, n, o)]
    seeds = {n: args.seed if args.seed is not None else test_seed(n) for n, _ in selected}
    if args.list:
        for name, opts in selected:
            print(f"{name:40s} {opts['build']:16s} seed {seeds[name]}")
        return 0
    if not selected:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    # The cache lives in build/ so that a run needs no HOME. Paths are hashed
    # relative to the tree, so that the mutant copies share their objects.
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        os.environ["CCACHE_BASEDIR"] = str(ROOT)
        os.environ["CCACHE_NOHASHDIR"] = "1"
    print(f"C++ object cache: {os.environ.get('OBJCACHE') or 'none'}", flush=True)
    cache_before = ccache_stats()

    # Earlier run times, if any, order the work slowest first
    try:
        history = json.loads(RESULTS.read_text())
    except (OSError, ValueError):
        history = {"builds": {}, "tests": {}}

    def expected(kind, name, opts):
        past = history.get(kind + "s", {}).get(name, {})
        if past.get("fresh", True) and past.get("wall"):
            return past["wall"]
        return FIRST.get(f"{kind}:{name}", int(opts.get("timeout", 900)) / 10)

    needed = sorted({o["build"] for _, o in selected})
    tests_of = {b: [(n, o) for n, o in selected if o["build"] == b] for b in needed}
    results = {"builds": {}, "tests": {}}
    lock = threading.Condition()
    ready = []  # heap of (-expected seconds, order, kind, name, build jobs)
    order = iter(range(1 << 30))
    for b in needed:
        guess = expected("build", b, builds[b])
        heapq.heappush(ready, (-guess, next(order), "build", b, BIG_BUILD_JOBS if guess >= BIG_BUILD else 1))
    waiting = len(needed) + len(selected)
    counts = {"passed": 0, "failed": 0, "known": 0}
    run_start = time.time()

    def report_test(name, opts, res):
        binary = BUILD / opts["build"] / "obj" / "sim"
        res.update(build=opts["build"], seed=seeds[name], known=name in known, signature=test_signature(opts),
                   binary=binary.stat().st_mtime if binary.exists() else None)
        results["tests"][name] = res
        rel = f"build/sim/{opts['build']}/{name}.log"
        timing = f"{res['wall']:.0f} s, cpu {res['cpu']:.0f} s, seed {seeds[name]}"
        if res["ok"]:
            counts["passed"] += 1
            tag = "PASS (listed in known issues)" if name in known else "PASS"
            print(f"{tag:10s} {name} ({timing})", flush=True)
            return
        if name in known:
            counts["known"] += 1
            print(f"KNOWN      {name} ({res['why']}, {timing}, listed in known issues, see {rel})", flush=True)
            return
        counts["failed"] += 1
        print(f"FAIL       {name} ({res['why']}, {timing}, see {rel})", flush=True)
        if (BUILD / opts["build"] / f"{name}.log").exists():
            for line in (BUILD / opts["build"] / f"{name}.log").read_text(errors="replace").splitlines()[-15:]:
                print(f"    {line}")
        print(f"    rerun: python3 dv/run_tests.py --rerun {name} --seed {seeds[name]}", flush=True)

    def worker():
        nonlocal waiting
        while True:
            with lock:
                while waiting and not ready:
                    lock.wait()
                if not waiting:
                    return
                _, _, kind, name, jobs = heapq.heappop(ready)
            if kind == "build":
                res = compile_build(name, builds[name], jobs, coverage, args.low_opt)
                with lock:
                    results["builds"][name] = res
                    print(f"{'BUILT' if res['ok'] else 'BUILD-FAIL':10s} {name} ({res['note']})", flush=True)
                    for tname, topts in tests_of[name]:
                        if res["ok"]:
                            heapq.heappush(ready, (-expected("test", tname, topts), next(order), "test", tname, 1))
                        else:
                            waiting -= 1
                            report_test(tname, topts, {"ok": False, "wall": 0.0, "cpu": 0.0,
                                                       "why": f"build {name} failed, see build/sim/{name}/compile.log"})
                    waiting -= 1
                    lock.notify_all()
            else:
                opts = dict(selected)[name]
                res = run_test(name, opts, seeds[name], coverage)
                with lock:
                    report_test(name, opts, res)
                    waiting -= 1
                    lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for t in threads:
        t.start()
    for t in threads:
        t.join()
    shutil.rmtree(GEN, ignore_errors=True)

    # Keep earlier results of tests not run this time, so make coverage can judge them
    merged = {"builds": {**history.get("builds", {}), **results["builds"]},
              "tests": {**history.get("tests", {}), **results["tests"]},
              }
    for name, res in results["builds"].items():
        if res["fresh"]:
            for tname, tres in list(merged["tests"].items()):
                if tres.get("build") == name and tname not in results["tests"]:
                    del merged["tests"][tname]
    BUILD.mkdir(parents=True, exist_ok=True)
    RESULTS.write_text(json.dumps(merged, indent=1, sort_keys=True))

    build_cpu = sum(r["cpu"] for r in results["builds"].values())
    test_cpu = sum(r["cpu"] for r in results["tests"].values())
    print(f"time: wall {time.time() - run_start:.0f} s, build cpu {build_cpu:.0f} s, "
          f"test cpu {test_cpu:.0f} s, {args.jobs} jobs")
    cache_after = ccache_stats()
    if cache_before and cache_after:
        print(f"ccache: {cache_after[0] - cache_before[0]} hits, {cache_after[1] - cache_before[1]} misses")
    print(f"known issues: {counts['known']} listed tests failed")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
