#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "gl"))
import inline_cells  # noqa: E402

CELLS = "platforms/asap7/verilog/stdcell"
CELL_MODELS = ("asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v")
LIBS = pathlib.Path(os.environ.get("FLOW_HOME", "/")) / "platforms/asap7/lib/NLDM"
FAMILIES = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
CLOCK_NS = 2.5  # clock period of the top-level testbench
UNITS = {"s": 1e9, "ms": 1e6, "us": 1e3, "ns": 1.0, "ps": 1e-3}

# The netlist turns into long straight-line functions, which are split to keep gcc's
# memory down.
VERILATOR_FLAGS = run_tests.VERILATOR_FLAGS + [
    "--timescale", "1ns/1ps", "--output-split-cfuncs", "20000", "-CFLAGS", "-O1"]

# Icarus reports the specify paths of the sequential cells that it cannot model. They
# carry zero delay, so losing them changes nothing.
ICARUS_HARMLESS = re.compile(r"sorry: ifnone with an edge-sensitive path is not supported")
ICARUS_PORT_WIDTH = re.compile(r"warning: Port .* expects \d+ bit")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
INSTANCE = re.compile(r"^\s+\\?(\S+)\s+\S+\s*\(")


MEMORY_LIMIT = None  # bytes of address space for each step, or None

# Peak memory per elaborated cell, measured on unit netlists with the copies of the cell models
COMPILE_KB_PER_CELL = 10.0
SIM_KB_PER_CELL = 4.0

# The same with the combinational cells written in place, for those cells and for the flops
# that stay instances of the platform models, fitted to the runs of both whole-block netlists
COMPILE_KB_PER_INLINED_CELL = 5.6
COMPILE_KB_PER_PLACED_CELL = 20.0
SIM_KB_PER_CELL_INLINED = 2.3

# A few rows with small and table coefficients, answered after 16 cycles. A run of the whole
# block in Icarus took about 0.7 s per cycle with its image load, so the cases are kept this small. The full build's
# case runs the checker in the standard domain and fails it first on row 2, so that the check
# row it reports is not the 0 of a record without a failure.
CASE_KNOBS = ("--seed 12 --knob lat_min0=16 --knob lat_max0=16 --knob lat_min1=16 --knob lat_max1=16 "
              "--knob reorder=0 --knob interleave=0")
CASES = {
    "lite": f"file --file dv/tests/cases/tiny_montgomery.txt {CASE_KNOBS}",
    "full": f"file --file dv/tests/cases/tiny_check_standard.txt {CASE_KNOBS}",
    "ntt_test": "sizes --cfg test --ks 5 --vectors 2 --seed 600",
}

# Top module, testbench and case scripts of each build. The NTT engine's case is a forward
# transform of two vectors of 32 elements, one tile, checked against its galois results.
BENCHES = {
    "full": ("ksv_top_syn", "ksv_gl_tb", "build_case.py", "case_to_gl.py", "expect.txt"),
    "lite": ("ksv_top_syn", "ksv_gl_tb", "build_case.py", "case_to_gl.py", "expect.txt"),
    "ntt_test": ("ksv_ntt_top_syn", "ksv_ntt_gl_tb", "build_ntt_case.py", "ntt_case_to_gl.py", "case.txt"),
}
CASE_SUMMARY = {
    "ksv_gl_tb": r"^(\d+ of \d+ APB operations, .* cycles after reset, 0 errors)$",
    "ksv_ntt_gl_tb": r"^(\d+ of \d+ APB operations, .* (\d+) of \2 result lines match galois, \d+ cycles after reset, 0 errors)$",
}


def available_gb():
    with open("/proc/meminfo") as f:
        for line in f:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    return 0.0


def limit_memory():
    if MEMORY_LIMIT:
        resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))


def run(cmd, log, timeout=None, env=None):
    """Run a command with its output in log. Returns exit code (None on time-out), wall seconds,
    CPU seconds and peak resident MB of the largest process in the tree."""
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(map(str, cmd)) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, env=env,
                                stdin=subprocess.DEVNULL, start_new_session=True, preexec_fn=limit_memory)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()

        # Each step runs in its own session, so a stopped runner must end the step itself.
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        except BaseException:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            raise
        finally:
            if timer:
                timer.cancel()
    code = None if expired.is_set() else os.waitstatus_to_exitcode(status)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024


def figures(wall, cpu, mb):
    return f"wall {wall:.0f} s, cpu {cpu:.0f} s, peak {mb:.0f} MB"


def tail(log, lines=15):
    for line in log.read_text(errors="replace").splitlines()[-lines:]:
        print(f"    {line}")


def prepare_netlist(netlist, copy, cells):
    """Count the cells, macros and children of every module of the netlist, and write a copy
    for Icarus without its attribute lines and with every instance of a cell in cells written
    in place. Returns the modules, the attribute lines removed and the instances written in
    place by cell."""
    modules = {}
    name = None
    removed = 0
    inlined = {}
    with open(netlist, errors="replace") as src, open(copy, "w") as dst:
        for line in src:
            # Yosys gives every attribute a line of its own. Icarus copies each one into every
            # elaborated instance of its module, and acts on none but its own ivl_ attributes.
            if ATTRIBUTE.match(line) and "ivl_" not in line:
                removed += 1
                continue
            if name is None:
                dst.write(line)
                match = re.match(r"module\s+(\\\S+|\w+)", line)
                if match:
                    name = match.group(1).lstrip("\\")
                    modules[name] = [0, 0, []]
                continue
            if line.startswith("endmodule"):
                dst.write(line)
                name = None
                continue
            match = INSTANCE.match(line)
            if match:
                kind = match.group(1)
                entry = modules[name]
                if kind.endswith("_ASAP7_75t_R"):
                    entry[0] += 1
                elif re.match(r"fake(?:ram|regfile)", kind):
                    entry[1] += 1
                entry[2].append(kind)
                if kind in cells:
                    header = inline_cells.INSTANCE.match(line)
                    if not header or header.group(2) != kind:
                        raise inline_cells.Unparsed(f"unparsed instance line {line.strip()!r}")
                    connections = inline_cells.ports(header.group(3), src)
                    dst.write("\n".join(inline_cells.render(cells[kind], header.group(3), connections,
                                                            header.group(1))) + "\n")
                    inlined[kind] = inlined.get(kind, 0) + 1
                    continue
            dst.write(line)
    return modules, removed, inlined


def icarus_compile(args, env, out):
    vvp = out / "gl.vvp"
    log = out / "gl_compile.log"
    vvp.unlink(missing_ok=True)
    bench = BENCHES[args.build][1]
    cmd = ["iverilog", "-g2012", "-DKSV_GATE_LEVEL", "-o", vvp, "-s", bench, "-c", "dv/gl/netlist.f",
           f"dv/gl/{bench}.sv"]
    code, wall, cpu, mb = run(cmd, log, env=env)
    text = log.read_text(errors="replace").splitlines()[1:]
    widths = [line for line in text if ICARUS_PORT_WIDTH.search(line)]
    others = [line for line in text if line.strip() and not ICARUS_HARMLESS.search(line)]
    print(f"gl {args.build}: Icarus compile of both checks ({figures(wall, cpu, mb)})", flush=True)
    if code != 0 or widths or not vvp.is_file():
        why = f"exit {code}" if code != 0 else "found port width mismatches" if widths else "wrote no image"
        print(f"FAIL gl {args.build}: Icarus compile {why}, see {log}")
        for line in (widths or others)[:15]:
            print(f"    {line}")
        return None
    for line in others[:10]:
        print(f"    {line}")
    return vvp


def simulate(check, args, out, vvp, plusargs, summary_pattern, why_missing):
    log = out / f"{check}.log"
    if vvp is None:
        print(f"FAIL gl {check} {args.build}: not run, because the Icarus image was not built")
        return False
    code, wall, cpu, mb = run(["vvp", "-n", vvp, *plusargs], log, timeout=args.timeout)
    text = log.read_text(errors="replace")
    summary = re.search(summary_pattern, text, re.M)
    ok = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text and summary
    why = "time-out" if code is None else f"exit {code}" if code else why_missing
    print(f"{'PASS' if ok else 'FAIL'} gl {check} {args.build}: {summary.group(1) if summary else why} "
          f"({figures(wall, cpu, mb)}, see {log})", flush=True)
    if not ok:
        tail(log)
    return bool(ok)


def xreset(args, out, vvp):
    return simulate("xreset", args, out, vvp, ["+xreset", f"+cycles={args.cycles}"],
                    r"^(\d+ control outputs checked .*)$", "no summary line in the log")


def case_files(args, out):
    """Write the files of the case test, or return None."""
    _, _, generator, converter, marker = BENCHES[args.build]
    case_dir = pathlib.Path(args.case_dir).resolve() if args.case_dir else out / "case"
    files = out / "case_gl"
    shutil.rmtree(files, ignore_errors=True)
    if args.case_dir:
        print(f"gl case {args.build}: case folder {case_dir}", flush=True)
    else:
        shutil.rmtree(case_dir, ignore_errors=True)
        gen = [sys.executable, f"dv/gen/{generator}", *shlex.split(args.case), "--out", case_dir]
        code, _, _, _ = run(gen, out / "case_gen.log")
        if code != 0:
            print(f"FAIL gl case {args.build}: case generation failed, see {out / 'case_gen.log'}")
            return None
        print(f"gl case {args.build}: {generator} {args.case}", flush=True)
    if not (case_dir / marker).is_file():
        print(f"FAIL gl case {args.build}: {case_dir} holds no {marker}")
        return None
    conv = [sys.executable, f"dv/gl/{converter}", case_dir, "--out", files]
    conv += [] if args.build == "ntt_test" else ["--build", args.build]
    code, _, _, _ = run(conv, out / "case_conv.log")
    if code != 0:
        print(f"FAIL gl case {args.build}: case conversion failed, see {out / 'case_conv.log'}")
        tail(out / "case_conv.log")
        return None
    tail(out / "case_conv.log", 1)
    return files


def case(args, out, vvp, files):
    if files is None:
        return False
    return simulate("case", args, out, vvp, [f"+case_dir={files}"], CASE_SUMMARY[BENCHES[args.build][1]],
                    "no summary line with 0 errors in the log")


def liberty_files():
    libs = [next(LIBS.glob(f"asap7sc7p5t_{family}_RVT_TT_nldm_*.lib*"), None) for family in FAMILIES]
    return None if None in libs else libs


def check_cells(args, out, models, used):
    """Compare every combinational cell that the netlist uses, written in place, with its
    platform model over all input combinations, in a small Icarus run of its own."""
    bench = out / "cell_check.v"
    inline_cells.write_check(bench, args.templates, used)
    vvp = out / "cell_check.vvp"
    vvp.unlink(missing_ok=True)
    files = [models / name for name in CELL_MODELS]
    code, wall, cpu, mb = run(["iverilog", "-g2012", "-o", vvp, "-s", "ksv_gl_cell_check", bench, *files],
                              out / "cell_check_compile.log")
    if code != 0 or not vvp.is_file():
        print(f"FAIL gl cells {args.build}: compile of the cell comparison failed, see {out / 'cell_check_compile.log'}")
        tail(out / "cell_check_compile.log")
        return False
    log = out / "cell_check.log"
    code, wall, cpu, mb = run(["vvp", "-n", vvp], log, timeout=args.timeout)
    text = log.read_text(errors="replace")
    summary = re.search(r"^(\d+ cell types compared over \d+ 0/1 and \d+ X or Z input combinations, (\d+) differences)$",
                        text, re.M)
    ok = (code == 0 and summary is not None and summary.group(2) == "0" and int(summary.group(1).split()[0]) == len(used)
          and "TEST PASSED" in text and "TEST FAILED" not in text)
    why = "time-out" if code is None else f"exit {code}" if code else "no summary line in the log"
    print(f"{'PASS' if ok else 'FAIL'} gl cells {args.build}: {summary.group(1) if summary else why} "
          f"({figures(wall, cpu, mb)}, see {log})", flush=True)
    if not ok:
        tail(log)
    return ok


def top(args, env, out):
    builds, tests = run_tests.parse_manifests()
    opts = dict(tests).get(args.test)
    if opts is None:
        print(f"FAIL gl top {args.build}: no test {args.test} in the manifests")
        return False
    if builds[opts["build"]]["defines"] != (["KSV_LITE"] if args.build == "lite" else []):
        print(f"FAIL gl top {args.build}: test {args.test} belongs to build {opts['build']}")
        return False

    cells = out / "asap7_cells.v"
    libs = liberty_files()
    if libs is None:
        print(f"FAIL gl top {args.build}: a TT Liberty file of {', '.join(FAMILIES)} is missing in {LIBS}")
        return False
    code, _, _, _ = run([sys.executable, "dv/gl/lib_models.py", cells, *libs], out / "cells.log")
    if code != 0:
        print(f"FAIL gl top {args.build}: cell models not written, see {out / 'cells.log'}")
        return False
    env = dict(env, KSV_GL_CELLS=str(cells))

    obj = out / "obj"
    log = out / "top_compile.log"
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", "ksv_tb_top", "-Mdir", obj, "-o", "sim",
           "-f", "dv/gl/top.f", "-DKSV_GATE_LEVEL", "-j", str(args.jobs)]
    if args.blocks:
        config = out / "hier_blocks.vlt"
        config.write_text("`verilator_config\n" + "".join(f'hier_block -module "{m}"\n' for m in args.blocks))
        cmd += ["--hierarchical", config]
    if args.build == "lite":
        cmd.append("-DKSV_LITE")
    shutil.rmtree(obj, ignore_errors=True)
    code, wall, cpu, mb = run(cmd, log, env=env)
    ok = code == 0 and (obj / "sim").exists()
    print(f"{'' if ok else 'FAIL '}gl top {args.build}: Verilator build "
          f"{'' if ok else 'exit ' + str(code) + ' '}({figures(wall, cpu, mb)}, see {log})", flush=True)
    if not ok:
        tail(log)
        return False

    test_dir = out / args.test
    shutil.rmtree(test_dir, ignore_errors=True)
    test_dir.mkdir(parents=True)
    log = out / f"{args.test}.log"
    if "gen" in opts:
        gen = shlex.split(opts["gen"].replace("{dir}", str(test_dir)))
        code, _, _, _ = run(gen, out / f"{args.test}_gen.log")
        if code != 0:
            print(f"FAIL gl top {args.build}: input generation of {args.test} failed, see {out / (args.test + '_gen.log')}")
            return False
    seed = run_tests.test_seed(args.test)
    cmd = [obj / "sim", f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+test={args.test}",
           f"+test_dir={test_dir}", *opts["plusargs"]]
    code, wall, cpu, mb = run(cmd, log, timeout=args.timeout)
    text = log.read_text(errors="replace")
    ok = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    end = re.search(r"\$finish at ([\d.]+)(s|ms|us|ns|ps)", text)
    cycles = f", {float(end.group(1)) * UNITS[end.group(2)] / CLOCK_NS:.0f} cycles" if end else ""
    why = "" if ok else ("time-out, " if code is None else f"exit {code}, ")
    print(f"{'PASS' if ok else 'FAIL'} gl top {args.build}: {args.test} seed {seed}{cycles} "
          f"({why}{figures(wall, cpu, mb)}, see {log})", flush=True)
    if not ok:
        tail(log)
    return ok


def main():
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BENCHES), required=True)
    parser.add_argument("--netlist", required=True, help="yosys netlist whose top is ksv_top_syn or, for "
                        "ntt_test, ksv_ntt_top_syn")
    parser.add_argument("--test", help="top-level test to run, by default top_<build>_basic")
    parser.add_argument("--cycles", type=int, default=500, help="cycles after reset that the X test checks")
    parser.add_argument("--only", choices=["xreset", "case", "top"], help="run one of the three checks")
    parser.add_argument("--verilator", action="store_true",
                        help="run the Verilator top-level test after the two Icarus checks")
    parser.add_argument("--case", help="case generator arguments of the Icarus case test, by default those of the build's case")
    parser.add_argument("--case-dir", help="folder written by the case generator to run instead of generating the case")
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="seconds per simulation")
    parser.add_argument("--cells", choices=["liberty", "platform"], default="liberty",
                        help="liberty writes every combinational cell in place from its Liberty function and places "
                             "the platform models of the others, platform places the platform model of every cell")
    parser.add_argument("--flat", action="store_true", help="build the netlist in Verilator without hierarchical blocks")
    parser.add_argument("--memory-limit", type=float, metavar="GB",
                        help="address space limit of each process, so that a step too large fails alone")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="Verilator build jobs")
    args = parser.parse_args()
    if args.verilator and args.only not in (None, "top"):
        parser.error(f"--verilator runs the top-level test, which --only {args.only} leaves out")
    if args.build == "ntt_test" and (args.verilator or args.only == "top"):
        parser.error("the Verilator top-level test runs on the SpMV builds only")
    args.test = args.test or f"top_{args.build}_basic"
    args.case = args.case or CASES[args.build]
    if args.only:
        names = [args.only]
    else:
        names = ["xreset", "case"] + (["top"] if args.verilator else [])
    global MEMORY_LIMIT
    MEMORY_LIMIT = int(args.memory_limit * 2**30) if args.memory_limit else None

    netlist = pathlib.Path(args.netlist).resolve()
    if not netlist.is_file():
        print(f"FAIL gl {args.build}: netlist {args.netlist} not found")
        return 1
    flow = os.environ.get("FLOW_HOME", "")
    stdcell = pathlib.Path(flow) / CELLS
    if not flow or not all((stdcell / name).is_file() for name in (*CELL_MODELS, "empty.v")):
        print(f"FAIL gl {args.build}: FLOW_HOME does not hold the ASAP7 cell models")
        return 1
    tools = ["iverilog", "vvp"] if {"xreset", "case"} & set(names) else []
    tools += ["verilator"] if "top" in names else []
    for tool in tools:
        if not shutil.which(tool):
            print(f"FAIL gl {args.build}: {tool} not on PATH")
            return 1

    out = ROOT / "build" / "gl" / args.build
    out.mkdir(parents=True, exist_ok=True)
    copy = out / "netlist.v"
    args.templates = {}
    if args.cells == "liberty" and {"xreset", "case"} & set(names):
        libs = liberty_files()
        if libs is None:
            print(f"FAIL gl {args.build}: a TT Liberty file of {', '.join(FAMILIES)} is missing in {LIBS}")
            return 1
        args.templates = inline_cells.templates(libs)
    try:
        modules, attributes, inlined = prepare_netlist(netlist, copy, args.templates)
    except inline_cells.Unparsed as error:
        print(f"FAIL gl {args.build}: {netlist}: {error}")
        return 1

    # The shim takes the name ksv_top, so the netlist must not hold a module of that name.
    top_name = BENCHES[args.build][0]
    if top_name not in modules:
        print(f"FAIL gl {args.build}: {netlist} holds no module {top_name}")
        return 1
    if top_name == "ksv_top_syn" and "ksv_top" in modules:
        print(f"FAIL gl {args.build}: {netlist} holds a module ksv_top, which the shim replaces")
        return 1

    # Verilator elaborates every instance of a netlist module on its own, at 20 kB or more
    # per cell, and needs far more for the whole block at once than the machine has.
    # Every module under ksv_top_syn is therefore built once, alone, as a hierarchical block.
    placed = {name: 0 for name in modules}
    for _, _, children in modules.values():
        for child in children:
            if child in placed:
                placed[child] += 1

    def elaborated(name):
        cells, macros, children = modules[name]
        for child in children:
            if child in modules:
                more = elaborated(child)
                cells, macros = cells + more[0], macros + more[1]
        return cells, macros

    cells, macros = elaborated(top_name)
    args.blocks = [] if args.flat else [name for name in modules if name != top_name]
    repeated = [name for name, count in placed.items() if count > 1]
    print(f"gl {args.build}: {netlist}, {sum(m[0] for m in modules.values())} cells and "
          f"{sum(m[1] for m in modules.values())} macros in {len(modules)} modules, {cells} cells and "
          f"{macros} macros elaborated, {len(repeated)} modules placed more than once", flush=True)
    icarus = {"xreset", "case"} & set(names)
    if icarus:
        # Every cell that is not written in place must have a platform model.
        copies = {name: 0 for name in modules}

        def place(name, count):
            copies[name] += count
            for child in modules[name][2]:
                if child in modules:
                    place(child, count)

        place(top_name, 1)
        counts = {}
        for name, (_, _, children) in modules.items():
            for kind in children:
                if kind.endswith("_ASAP7_75t_R"):
                    counts[kind] = counts.get(kind, 0) + copies[name]
        placed_kinds = {kind: count for kind, count in counts.items() if kind not in inlined}
        missing = sorted(set(placed_kinds) - inline_cells.defined(stdcell / name for name in CELL_MODELS))
        if missing:
            print(f"FAIL gl {args.build}: no cell model for {', '.join(missing)}")
            return 1
        if args.cells == "liberty":
            written = sum(counts[kind] for kind in inlined)
            print(f"gl {args.build}: {written} elaborated cells of {len(inlined)} combinational types written in "
                  f"place from their Liberty functions, {cells - written} of {len(placed_kinds)} types placed as "
                  "platform models (" + ", ".join(f"{kind} {count}" for kind, count in sorted(placed_kinds.items()))
                  + ")", flush=True)
            need = (written * COMPILE_KB_PER_INLINED_CELL + (cells - written) * COMPILE_KB_PER_PLACED_CELL) / 2**20
        else:
            need = cells * COMPILE_KB_PER_CELL / 2**20
        free = available_gb()
        sim = cells * (SIM_KB_PER_CELL_INLINED if args.cells == "liberty" else SIM_KB_PER_CELL) / 2**20
        print(f"gl {args.build}: {attributes} attribute lines left out of {copy}. The Icarus compile "
              f"should take about {need:.1f} GB and each simulation {sim:.1f} GB, "
              f"with {free:.1f} GB available now", flush=True)
        if free < need:
            print(f"WARNING gl {args.build}: the Icarus compile may not fit in the memory available")

    # The Verilator build of the lite block ran out of memory on the 24 GB machine, so the
    # default leaves the top-level test out and says so at the start and at the end.
    skipped = None
    if args.only is None and not args.verilator and args.build != "ntt_test":
        skipped = (f"NOT RUN gl top {args.build}: the top-level test in Verilator is left out by default, "
                   f"because its build of the whole block ran out of memory on a 24 GB machine. "
                   f"--verilator (GL_ARGS=--verilator) runs it")
        print(skipped, flush=True)

    # The two Icarus checks share one image, compiled after the case files are written.
    results = {}
    if icarus:
        files = case_files(args, out) if "case" in names else None
        models = ROOT / "build" / "gl" / "cells"
        strip = [sys.executable, "dv/gl/strip_timing.py", models, *(stdcell / name for name in CELL_MODELS)]
        vvp = None
        wanted = "xreset" in names or files is not None
        if wanted and run(strip, out / "cells_strip.log")[0] != 0:
            print(f"FAIL gl {args.build}: the copies of the cell models were not written, see {out / 'cells_strip.log'}")
            tail(out / "cells_strip.log", 3)
        elif wanted and args.cells == "liberty" and not check_cells(args, out, models, set(inlined)):
            print(f"FAIL gl {args.build}: the netlist was not compiled, because the comparison of the cells "
                  f"written in place with the platform models did not pass")
        elif wanted:
            env = dict(os.environ, KSV_GL_NETLIST=str(copy), KSV_GL_MODELS=str(models))
            vvp = icarus_compile(args, env, out)
        if "xreset" in names:
            results["xreset"] = xreset(args, out, vvp)
        if "case" in names:
            results["case"] = case(args, out, vvp, files)
    if "top" in names:
        results["top"] = top(args, dict(os.environ, KSV_GL_NETLIST=str(netlist)), out)

    failed = [name for name, ok in results.items() if not ok]
    print(f"{'FAIL ' if failed else ''}gl {args.build}: {len(results) - len(failed)} of {len(results)} "
          f"checks passed ({', '.join(failed) + ' failed' if failed else ', '.join(results)})", flush=True)
    if skipped:
        print(skipped)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
