#!/usr/bin/env python3
"""Draw, apply and run the RTL mutants of the SpMV engine (dv/mutants/mutants.txt) and of the
NTT engine (dv/mutants/ntt_mutants.txt).

  mutants.py candidates [--engine E]   print the logic lines of an engine's units, one "file:line" a line
  mutants.py run [--engine E] [-j N]   apply each mutant to its own copy under build/mutants/ and run its test
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
WORK = ROOT / "build" / "mutants"
UNITS = ["regs", "struct", "coef", "gather", "mont", "small", "acc", "out"]

# Each engine has its own table, and its mutants are named with its own prefix
ENGINES = {
    "spmv": dict(table=ROOT / "dv" / "mutants" / "mutants.txt", prefix="m"),
    "ntt": dict(table=ROOT / "dv" / "mutants" / "ntt_mutants.txt", prefix="n"),
}

# Lines that hold no logic of their own
DECLARATION = re.compile(
    r"^(logic|wire|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|import|"
    r"module|endmodule|function|endfunction|package|endpackage|struct|enum|[A-Za-z_]\w*_t\b)")
LOGIC = re.compile(r"=|\?|\bif\s*\(|\bcase\s*\(|\breturn\b|^(&&|\|\||[-+&|^])")


def unit_files(engine):
    if engine == "ntt":
        # The synthesis wrapper only flattens ports, and no simulation test runs it
        files = [path for path in sorted((ROOT / "rtl").glob("ksv_ntt_*.sv"))
                 if path.name != "ksv_ntt_top_syn.sv"]
        return files + [ROOT / "rtl" / "ksv_modsub.sv"]
    files = []
    for unit in UNITS:
        files += sorted((ROOT / "rtl").glob(f"ksv_{unit}*.sv"))
    files.append(ROOT / "rtl" / "ksv_modadd.sv")
    return files


def logic_lines(path):
    """Line numbers outside port lists, assertion blocks and declarations that carry logic."""
    lines = path.read_text().splitlines()
    in_ports = in_assert = in_comment = False
    for number, text in enumerate(lines, 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].strip()
        if code.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            in_assert = not code.startswith("`endif")
            continue
        if code.startswith("module "):
            in_ports = True
        if in_ports:
            in_ports = not code.endswith(");")
            continue
        if (not code or code.startswith(("`", ".")) or DECLARATION.match(code)
                or re.search(r"\b(assert|assume|cover)\b", code)
                or re.match(r"[A-Z]\w*\s*=[^=].*,?$", code) and not code.endswith(";")):
            continue
        if LOGIC.search(code):
            yield number


def candidates(engine):
    for path in unit_files(engine):
        for number in logic_lines(path):
            print(f"{path.relative_to(ROOT)}:{number}")
    return 0


# TABLE
ROW = re.compile(r"^\| (\d+) \| (ksv_\w+) \| (\S+) \| (\d+) \| (control|datapath) \| `(.+?)` \| `(.*?)` \| (\w+) \| (.+?) \|$")


def read_table(engine):
    table = ENGINES[engine]["table"]
    mutants = []
    for number, line in enumerate(table.read_text().splitlines(), 1):
        if not line.startswith("| ") or line.startswith(("| id ", "|--", "| --")):
            continue
        match = ROW.match(line)
        if not match:
            sys.exit(f"{table.relative_to(ROOT)}:{number}: row not understood")
        ident, unit, file, line_no, kind, old, new, test, result = match.groups()
        mutants.append(dict(id=ident, name=ENGINES[engine]["prefix"] + ident, engine=engine, unit=unit,
                            file=file, line=int(line_no), kind=kind, old=old, new=new, test=test,
                            result=result))
    return mutants


# COPIES
def make_copy(name):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "formal", "syn"):
        shutil.copytree(ROOT / item, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy2(ROOT / "README.md", copy / "README.md")
    return copy


def apply(copy, mutant):
    path = copy / mutant["file"]
    text = path.read_text()
    old, new = (mutant[key].replace("\\n", "\n") for key in ("old", "new"))
    count = text.count(old)
    if count != 1:
        raise ValueError(f"old text found {count} times in {mutant['file']}")
    path.write_text(text.replace(old, new))


# RUNS
def run_test(copy, test):
    """Run one test of the copy and name the outcome: pass, kill, unbuilt, timeout or crash."""
    # Every build is compiled at the low C++ optimization, because a mutant runs
    # one short test and the build is most of its time.
    env = dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(WORK / "ccache"), TMPDIR="/tmp")
    result = subprocess.run([sys.executable, "dv/run_tests.py", "-j", "1", "--no-coverage", "--low-opt",
                             "--rerun", test], cwd=copy, env=env, capture_output=True, text=True)
    out = result.stdout + result.stderr
    lines = [line for line in out.splitlines() if re.match(rf"^\S+\s+{re.escape(test)}\b", line)]
    if "BUILD-FAIL" in out:
        return "unbuilt", out
    if len(lines) != 1:
        return "unclear", out
    if lines[0].startswith("PASS"):
        return "pass", out
    if "wall-clock time-out" in lines[0]:
        return "timeout", out
    logs = list((copy / "build" / "sim").glob(f"*/{test}.log"))
    text = logs[0].read_text(errors="replace") if logs else ""
    if re.search(r"exit -\d+", lines[0]):
        return "crash", out
    if re.search(r"TEST FAILED|%Error|%Fatal", text):
        return "kill", out
    return "unclear", out


def run_proof(mutant):
    """Prove an equivalent mutant with the SymbiYosys file its table row names, prove and cover tasks."""
    sby = ROOT / "dv" / "mutants" / f"{mutant['test']}.sby"
    for task in ("prove", "cover"):
        out = WORK / f"{mutant['name']}_{task}"
        result = subprocess.run(["sby", "-f", "-d", str(out), sby.name, task], cwd=sby.parent,
                                env=dict(os.environ, TMPDIR="/tmp"), capture_output=True, text=True)
        (WORK / f"{mutant['name']}_{task}.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0 or "DONE (PASS" not in result.stdout:
            return f"{task} failed"
    return "proved"


def test_builds():
    """Map every test name to its build, as the test runner lists them."""
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--list"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    return dict(line.split()[:2] for line in result.stdout.splitlines() if line.strip())


def keep_log(copy, test, name):
    for log in (copy / "build" / "sim").glob(f"*/{test}.log"):
        shutil.copy2(log, WORK / f"{name}_{test}.log")


def verdict(mutant, outcome):
    if outcome == "kill":
        return "KILLED", True
    if outcome == "proved" and mutant["result"] == "equivalent":
        return "EQUIVALENT", True
    if outcome == "pass" and mutant["result"].startswith("waived"):
        return "WAIVED", True
    if outcome == "pass":
        return "SURVIVED", False
    return outcome.upper(), False


def run(engines, jobs):
    for tool in ("ccache", "sby"):
        if not shutil.which(tool):
            sys.exit(f"{tool} not found")
    mutants = []
    for engine in engines:
        table = read_table(engine)
        control = sum(m["kind"] == "control" for m in table)
        if len(table) != 30 or control != 15:
            sys.exit(f"{len(table)} {engine} mutants in the table with {control} in control logic, 30 and 15 expected")
        waived = [m["name"] for m in table if m["result"].startswith("waived")]
        if len(waived) > 2:
            sys.exit(f"{len(waived)} {engine} mutants waived, at most 2 may be")
        mutants += table
    everything = list(mutants)
    builds = test_builds()
    proofs = [m for m in mutants if m["result"] == "equivalent"]
    mutants = [m for m in mutants if m["result"] != "equivalent"]
    for test in {m["test"] for m in mutants}:
        if test not in builds:
            sys.exit(f"no test named {test}")
    per_build = {}
    for mutant in mutants:
        per_build.setdefault(builds[mutant["test"]], []).append(mutant)

    start = time.time()
    WORK.mkdir(parents=True, exist_ok=True)
    clean = make_copy("clean")

    def clean_run(build):
        results = []
        for test in sorted({m["test"] for m in per_build[build]}):
            begin = time.time()
            outcome, out = run_test(clean, test)
            (WORK / f"clean_{test}.out").write_text(out)
            keep_log(clean, test, "clean")
            results.append((test, outcome, time.time() - begin))
        return build, results

    def mutant_run(mutant):
        begin = time.time()
        name = mutant["name"]
        try:
            copy = make_copy(name)
            apply(copy, mutant)
        except (OSError, ValueError) as exc:
            return mutant, "unapplied", str(exc), 0.0
        if mutant["result"] == "equivalent":
            shutil.rmtree(copy, ignore_errors=True)
            return mutant, run_proof(mutant), "", time.time() - begin
        outcome, out = run_test(copy, mutant["test"])
        (WORK / f"{name}.out").write_text(out)
        keep_log(copy, mutant["test"], name)
        shutil.rmtree(copy, ignore_errors=True)
        return mutant, outcome, "", time.time() - begin

    # Mutants of a build start once its clean run has filled the compiler cache
    bad_clean = []
    failures = 0
    counts = {engine: {} for engine in engines}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        cleans = [pool.submit(clean_run, build) for build in per_build]
        runs = [pool.submit(mutant_run, m) for m in proofs]
        for future in concurrent.futures.as_completed(cleans):
            build, results = future.result()
            for test, outcome, secs in results:
                print(f"{'CLEAN' if outcome == 'pass' else 'CLEAN-FAIL':10s} {test} ({outcome}, {secs:.0f} s)",
                      flush=True)
                if outcome != "pass":
                    bad_clean.append(test)
            runs += [pool.submit(mutant_run, m) for m in per_build[build]]
        for future in concurrent.futures.as_completed(runs):
            mutant, outcome, why, secs = future.result()
            word, ok = verdict(mutant, outcome)
            failures += not ok
            counts[mutant["engine"]][word] = counts[mutant["engine"]].get(word, 0) + 1
            print(f"{word:10s} {mutant['name']} {mutant['unit']:15s} {mutant['kind']:8s} "
                  f"{mutant['file']}:{mutant['line']} {mutant['test']} ({secs:.0f} s)"
                  f"{' ' + why if why else ''}", flush=True)
    for engine in engines:
        total = sum(m["engine"] == engine for m in everything)
        summary = ", ".join(f"{n} {v.lower()}" for v, n in sorted(counts[engine].items()))
        print(f"{engine} mutants: {total}, {summary}")
    print(f"{len(bad_clean)} catching tests failed on the clean tree, {time.time() - start:.0f} s on {jobs} jobs")
    return 1 if failures or bad_clean else 0

if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["candidates", "run"])
    parser.add_argument("--engine", choices=["spmv", "ntt", "all"], default=None,
                        help="spmv by default for candidates, all by default for run")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "candidates":
        if args.engine == "all":
            parser.error("candidates lists one engine")
        sys.exit(candidates(args.engine or "spmv"))
    engines = list(ENGINES) if args.engine in (None, "all") else [args.engine]
    sys.exit(run(engines, args.jobs))
