#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "elab"
OUT = ROOT / "build" / "elab" / "stops"
TOOL_TIMEOUT = 600

FILE_LISTS = {"spmv": "rtl/ksv_full.f", "ntt": "rtl/ksv_ntt.f"}
STOP_TOKEN = re.compile(r"\$(fatal|error|stop)\b")

# CASES
# The stop of a case is the first $fatal, $error or $stop after its anchor.
# slang evaluates the stops of generate blocks, but a check in an initial
# block acts only in a simulation, so those cases share one Verilator model
# that is run to time 0.
SLANG_CASES = [
    # name, wrapper, list, parameter, illegal, legal, file, anchor, message
    ("coef_lines", "stop_coef_lines", "spmv", "CoefLines", 12, 8,
     "ksv_coef.sv", "gen_bad_lines",
     "CoefLines is 12, legal values are 4 times a power of two from 2 to 4096"),
    ("coef_fills", "stop_coef_fills", "spmv", "NumFills", 17, 16,
     "ksv_coef.sv", "gen_bad_fills",
     "NumFills is 17, legal values are 1 to 16"),
    ("coef_width", "stop_coef_width", "spmv", "ElemWidth", 31, 32,
     "ksv_coef.sv", "gen_bad_width",
     "ElemWidth is 31 with a 512-bit beat, legal widths are 32 to 256 in a power-of-two beat"),
    ("gather_beat", "stop_gather_beat", "spmv", "BeatBits", 384, 512,
     "ksv_gather.sv", "gen_bad_beat",
     "a beat of 384 bits does not hold two elements of 64 bits"),
    ("mont_width", "stop_mont_width", "spmv", "ElemWidth", 40, 48,
     "ksv_mont.sv", "gen_width_check",
     "ksv_mont: ElemWidth must be a multiple of 16 and at least 32"),
    ("out_stream_width", "stop_out_stream_width", "spmv", "ElemWidth", 257, 256,
     "ksv_out_stream.sv", "gen_width_check",
     "ksv_out_stream: ElemWidth must not exceed the TDATA width"),
    ("ram_1rw_flops", "stop_ram_1rw_flops", "spmv", "FlopMaxBits", 4097, 4096,
     "ksv_ram_1rw.sv", "gen_flop_limit",
     "FlopMaxBits is above the 4,096 bits that the flow builds from flops"),
    ("ram_1r1w_flops", "stop_ram_1r1w_flops", "spmv", "FlopMaxBits", 4097, 4096,
     "ksv_ram_1r1w.sv", "gen_flop_limit",
     "FlopMaxBits is above the 4,096 bits that the flow builds from flops"),
    ("struct_bursts", "stop_struct_bursts", "spmv", "StructBursts", 32, 16,
     "ksv_struct.sv", "gen_bad_bursts",
     "StructBursts is 32, legal values are 8 to 16 in powers of two"),
    ("struct_beat", "stop_struct_beat", "spmv", "BeatBits", 1024, 512,
     "ksv_struct.sv", "gen_bad_beat",
     "R data is 1024 bits, legal widths are 128 to 512 in powers of two"),
    ("ntt_bfly_lanes", "stop_ntt_bfly_lanes", "ntt", "NumLanes", 3, 2,
     "ksv_ntt_bfly.sv", "gen_lanes_check",
     "ksv_ntt_bfly: NumLanes must be 1 or 2"),
    ("ntt_bfly_latency", "stop_ntt_bfly_latency", "ntt", None, None, None,
     "ksv_ntt_bfly.sv", "gen_latency_check",
     "ksv_ntt_bfly: the twiddle must arrive with the difference"),
    ("ntt_load_tile_log", "stop_ntt_load_tile_log", "ntt", "TileLog", 16, 15,
     "ksv_ntt_load.sv", "gen_cfg_check",
     "ksv_ntt_load: unsupported ElemWidth or TileLog"),
    ("ntt_store_tile_log", "stop_ntt_store_tile_log", "ntt", "TileLog", 16, 15,
     "ksv_ntt_store.sv", "gen_cfg_check",
     "ksv_ntt_store: unsupported ElemWidth or TileLog"),
    ("ntt_seq_tile_log", "stop_ntt_seq_tile_log", "ntt", "TileLog", 16, 15,
     "ksv_ntt_seq.sv", "gen_bad_tile_log",
     "TileLog must lie from 3 to 15"),
    ("ntt_seq_passes", "stop_ntt_seq_passes", "ntt", "MaxLog", 45, 44,
     "ksv_ntt_seq.sv", "gen_bad_max_log",
     "MaxLog 45 needs more than 4 passes"),
    ("ntt_seq_log_bits", "stop_ntt_seq_log_bits", "ntt", "MaxLog", 64, 63,
     "ksv_ntt_seq.sv", "gen_bad_log_bits",
     "MaxLog does not fit the log_n field"),
    ("ntt_tile_log", "stop_ntt_tile_log", "ntt", "TileLog", 16, 15,
     "ksv_ntt_tile.sv", "gen_tile_log_check",
     "ksv_ntt_tile: TileLog must be 3 to MaxTileLog"),
    ("ntt_twiddle_slots", "stop_ntt_twiddle_slots", "ntt", "MaxLog", 60, 59,
     "ksv_ntt_twiddle.sv", "gen_slot_check",
     "ksv_ntt_twiddle: MaxLog + RingLog must stay below 64 power slots"),
]

# The latency check of ksv_ntt_bfly compares package constants, so no
# parameter reaches it. Its wrapper is built against a copy of the package
# with the twiddle read latency changed, and against the package itself.
PACKAGE_PATCH = ("ntt_bfly_latency", "rtl/ksv_ntt_pkg.sv",
                 "localparam int unsigned TwiddleReadLatency = 2;",
                 "localparam int unsigned TwiddleReadLatency = 3;")

# Every MaxLog of 64 or more also needs more than four passes at any legal
# TileLog, so the log_n stop never fires alone, and its neighbour still
# stops on the pass count.
LEGAL_ERRORS = {
    "ntt_seq_log_bits": [("ksv_ntt_seq.sv", "gen_bad_max_log", "MaxLog 63 needs more than 4 passes")],
}

VERILATOR_CASES = [
    ("acc_lanes_count", "stop_acc_lanes_count", "Lanes", 2, 4,
     "ksv_acc_lanes.sv", "assert (Lanes >= 4",
     "ksv_acc_lanes needs a power-of-two lane count of at least the loop latency"),
    ("acc_lanes_slots", "stop_acc_lanes_slots", "Slots", 3, 4,
     "ksv_acc_lanes.sv", "assert (Slots >= Lanes)",
     "ksv_acc_lanes needs at least as many slots as lanes"),
    ("acc_rows_ring", "stop_acc_rows_ring", "Slots", 12, 16,
     "ksv_acc_rows.sv", "assert (Slots >= 2",
     "ksv_acc_rows needs a power-of-two ring of at least two slots"),
    ("coef_lines_time0", "stop_coef_lines", "CoefLines", 12, 8,
     "ksv_coef.sv", "assert (lines_legal(",
     "CoefLines is 12, which is not legal"),
    ("coef_fills_time0", "stop_coef_fills", "NumFills", 17, 16,
     "ksv_coef.sv", "assert (NumFills >= 1",
     "NumFills is 17, which is not legal"),
    ("coef_width_time0", "stop_coef_width", "ElemWidth", 31, 32,
     "ksv_coef.sv", "assert (elem_legal(",
     "ElemWidth 31 with a 512-bit beat is not legal"),
    ("gather_beat_time0", "stop_gather_beat", "BeatBits", 384, 512,
     "ksv_gather.sv", "assert (BeatBits >= 2 * SlotWidth",
     "a beat of 384 bits does not hold two elements of 64 bits"),
    ("modadd_width", "stop_modadd_width", "Width", 1, 2,
     "ksv_modadd.sv", "assert (Width >= 2)",
     "ksv_modadd needs Width of at least 2"),
    ("modsub_width", "stop_modsub_width", "Width", 1, 2,
     "ksv_modsub.sv", "assert (Width >= 2)",
     "ksv_modsub needs Width of at least 2"),
    ("regs_queue", "stop_regs_queue", "JobDepth", 16, 15,
     "ksv_regs.sv", "assert (JobDepth < (1 << QueueCountBits)",
     "queue depth does not fit STATUS"),
    ("regs_contexts", "stop_regs_contexts", "NumContexts", 5, 4,
     "ksv_regs.sv", "assert (NumContexts <= (1 << CtxIdxBits))",
     "context index does not fit the descriptor"),
    ("ntt_regs_queue", "stop_ntt_regs_queue", "JobDepth", 16, 15,
     "ksv_ntt_regs.sv", "assert (JobDepth < (1 << QueueCountBits))",
     "queue depth does not fit STATUS"),
    ("ntt_regs_contexts", "stop_ntt_regs_contexts", "NumContexts", 5, 4,
     "ksv_ntt_regs.sv", "assert (NumContexts <= (1 << CtxIdxBits))",
     "context index does not fit the descriptor"),
    ("rst_sync_stages", "stop_rst_sync_stages", "Stages", 1, 2,
     "ksv_rst_sync.sv", "assert (Stages >= 2)",
     "ksv_rst_sync needs at least two stages"),
    ("small_width", "stop_small_width", "ElemWidth", 31, 32,
     "ksv_small.sv", "assert (ElemWidth >= 2 * DigitBits",
     "ksv_small needs ElemWidth of at least 32 and a latency within 24"),
    ("small_mul_width", "stop_small_mul_width", "OutWidth", 63, 64,
     "ksv_small_mul.sv", "assert (OutWidth >= MinOutWidth)",
     "ksv_small_mul needs OutWidth of at least 64"),
    ("struct_bursts_time0", "stop_struct_bursts", "StructBursts", 32, 16,
     "ksv_struct.sv", "assert (slots_legal(",
     "StructBursts is 32, which is not legal"),
    ("struct_beat_time0", "stop_struct_beat", "BeatBits", 1024, 512,
     "ksv_struct.sv", "assert (beat_legal(",
     "R data of 1024 bits is not legal"),
    ("struct_rowq_depth", "stop_struct_rowq_depth", "Depth", 48, 64,
     "ksv_struct_rowq.sv", "assert (Depth == (1 << PtrBits))",
     "ksv_struct_rowq needs a power-of-two depth"),
]

# Stops of assertions checked on every cycle, which no size reaches
RUNTIME_STOPS = [
    ("ksv_ntt_bfly.sv", "assert property (p_abandon_drains)"),
    ("ksv_ntt_bfly.sv", "assert (written_stage["),
    ("ksv_ntt_bfly.sv", "assert (32'(lane_rd_addr_o[p])"),
    ("ksv_ntt_tile.sv", "assert property (p_read_phase)"),
    ("ksv_ntt_tile.sv", "assert property (p_write_phase)"),
    ("ksv_ntt_tile.sv", "assert property (p_one_read_per_bank)"),
    ("ksv_ntt_tile.sv", "assert property (p_one_write_per_bank)"),
]

TIME0_TOP = "stops_time0"


# STOP INVENTORY
def code_of(path):
    """Source text with line comments blanked, so a stop named in a comment is not counted."""
    return "\n".join(line.split("//", 1)[0] for line in path.read_text().splitlines())


def all_stops():
    """(file, line) of every $fatal, $error and $stop in rtl/."""
    found = set()
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        for number, line in enumerate(code_of(path).splitlines(), 1):
            if STOP_TOKEN.search(line):
                found.add((path.name, number))
    return found


def stop_line(file, anchor):
    """Line of the first stop after the anchor, which must occur exactly once."""
    text = code_of(ROOT / "rtl" / file)
    if text.count(anchor) != 1:
        raise LookupError(f"{file}: anchor '{anchor}' found {text.count(anchor)} times")
    token = STOP_TOKEN.search(text, text.index(anchor))
    if token is None:
        raise LookupError(f"{file}: no stop after '{anchor}'")
    return text.count("\n", 0, token.start()) + 1


# TOOL RUNS
def run(cmd, log):
    """Exit status and output of one tool run, also written to its log."""
    start = time.monotonic()
    try:
        done = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=TOOL_TIMEOUT)
        status, output = done.returncode, done.stdout + done.stderr
    except subprocess.TimeoutExpired:
        status, output = None, f"timed out after {TOOL_TIMEOUT} s\n"
    log.write_text(" ".join(map(str, cmd)) + "\n\n" + output)
    return status, output, time.monotonic() - start


def slang_errors(output):
    """(file, line, text) of every error that slang printed."""
    errors = []
    for match in re.finditer(r"^(\S+?):(\d+):\d+: error: (.*)$", output, re.M):
        text = re.sub(r"^\$(fatal|error) encountered: ", "", match[3])
        errors.append((pathlib.Path(match[1]).name, int(match[2]), text))
    return errors


def slang_case(case, lines):
    name, wrapper, files, parameter, illegal, legal, file, _, message = case
    expected = (file, lines[name], message)
    results = []

    # ILLEGAL SIZE
    base = ["slang", "--top", wrapper, "-Wnone", "--error-limit", "100"]
    if name == PACKAGE_PATCH[0]:
        try:
            patched = patched_list(files)
        except (OSError, LookupError) as error:
            return [(name, "slang package copy", str(error), 0.0)]
        illegal_cmd = base + ["-f", str(patched), f"dv/elab/{wrapper}.sv"]
        legal_cmd = base + ["-f", FILE_LISTS[files], f"dv/elab/{wrapper}.sv"]
        sizes = ("package copy", "package")
    else:
        common = ["-f", FILE_LISTS[files], f"dv/elab/{wrapper}.sv"]
        illegal_cmd = base + ["-G", f"{parameter}={illegal}"] + common
        legal_cmd = base + ["-G", f"{parameter}={legal}"] + common
        sizes = (f"{parameter}={illegal}", f"{parameter}={legal}")

    status, output, seconds = run(illegal_cmd, OUT / f"{name}_illegal.log")
    errors = slang_errors(output)
    if status is None:
        verdict = "timed out"
    elif status == 0:
        verdict = "elaborated"
    elif expected not in errors:
        verdict = "failed without the stop: " + (errors[0][2] if errors else output.strip()[-200:])
    else:
        others = len(errors) - 1
        verdict = "pass" + (f" (and {others} other errors)" if others else "")
    results.append((name, f"slang {sizes[0]}", verdict, seconds))

    # LEGAL NEIGHBOUR
    allowed = {(f, lines[(f, a)], t) for f, a, t in LEGAL_ERRORS.get(name, [])}
    status, output, seconds = run(legal_cmd, OUT / f"{name}_legal.log")
    errors = set(slang_errors(output))
    if status is None:
        verdict = "timed out"
    elif errors != allowed or (status == 0) != (not allowed):
        shown = sorted(errors - allowed) or sorted(allowed - errors) or [("", 0, output.strip()[-200:])]
        verdict = "refused: " + shown[0][2]
    else:
        verdict = "pass" + (" (stops only on the pass count)" if allowed else "")
    results.append((name, f"slang {sizes[1]}", verdict, seconds))
    return results


def patched_list(files):
    """File list with the package replaced by its changed copy."""
    _, package, old, new = PACKAGE_PATCH
    source = (ROOT / package).read_text()
    if source.count(old) != 1:
        raise LookupError(f"{package} no longer holds '{old}'")
    copy = OUT / pathlib.Path(package).name
    copy.write_text(source.replace(old, new))
    listing = (ROOT / FILE_LISTS[files]).read_text().splitlines()
    if package not in listing:
        raise LookupError(f"{FILE_LISTS[files]} does not list {package}")
    patched = OUT / "ntt_latency.f"
    patched.write_text("\n".join(str(copy) if line == package else line for line in listing) + "\n")
    return patched


# TIME 0 MODEL
def time0_sources():
    """Top module and file list of the model that holds every Verilator case twice."""
    top = ["// Every time-0 stop case at its illegal and its legal size.", f"module {TIME0_TOP};", ""]
    for name, wrapper, parameter, illegal, legal, *_ in VERILATOR_CASES:
        top.append(f"  {wrapper} #(.{parameter}({illegal})) illegal_{name} ();")
        top.append(f"  {wrapper} #(.{parameter}({legal})) legal_{name} ();")
    top += ["", "endmodule", ""]
    (OUT / f"{TIME0_TOP}.sv").write_text("\n".join(top))

    listing = []
    for files in FILE_LISTS.values():
        for line in (ROOT / files).read_text().splitlines():
            if line.strip() and line not in listing:
                listing.append(line)
    listing += sorted({f"dv/elab/{case[1]}.sv" for case in VERILATOR_CASES})
    listing.append(str(OUT / f"{TIME0_TOP}.sv"))
    (OUT / f"{TIME0_TOP}.f").write_text("\n".join(listing) + "\n")


def verilate():
    """Generate the C++ of the time-0 model. The wrappers tie the clock and reset low, so
    Verilator drops the flops of every unit and the model keeps little more than its initial
    blocks. -Wno-fatal is what the test builds use, and the time-0 copies of the
    generate-block stops exist for exactly that build."""
    time0_sources()
    obj = OUT / "obj"
    shutil.rmtree(obj, ignore_errors=True)
    cmd = ["verilator", "--cc", "--exe", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--no-timing", "--x-assign", "0", "--x-initial", "0",
           "--top-module", TIME0_TOP, "-Mdir", str(obj), "-o", TIME0_TOP,
           "-f", str(OUT / f"{TIME0_TOP}.f"), str(HERE / "time0_main.cpp")]
    return run(cmd, OUT / "verilate.log")


def build_and_run(jobs):
    """Compile the model at -O0 and run it to time 0."""
    obj = OUT / "obj"
    cmd = ["make", "-C", str(obj), "-f", f"V{TIME0_TOP}.mk", f"-j{jobs}",
           "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
    status, output, build_seconds = run(cmd, OUT / "compile.log")
    if status != 0:
        return None, "C++ build " + ("timed out" if status is None else "failed"), build_seconds
    status, output, run_seconds = run([str(obj / TIME0_TOP)], OUT / "time0.log")
    for pattern in ("*.gch", "*.o", "*.a"):
        for path in obj.glob(pattern):
            path.unlink()
    if status is None or status < 0:
        return None, "time-0 run crashed or timed out", build_seconds + run_seconds
    return output, None, build_seconds + run_seconds


def time0_results(output, problem, lines, seconds):
    """Verdicts of the Verilator cases from the messages of the time-0 run."""
    failures = []
    for match in re.finditer(r"%(?:Fatal|Error): (\S+?):(\d+): Assertion failed in (\S+): (.*)$",
                             output or "", re.M):
        instance = match[3].split(".")
        failures.append((pathlib.Path(match[1]).name, int(match[2]), instance, match[4].strip()))

    results = []
    claimed = set()
    share = seconds / (2 * len(VERILATOR_CASES))
    # A stop in an illegal instance beside its own one is left unclaimed and fails below
    for name, _, parameter, illegal, legal, file, _, message in VERILATOR_CASES:
        if problem:
            results.append((name, f"verilator {parameter}={illegal}", problem, share))
            results.append((name, f"verilator {parameter}={legal}", problem, share))
            continue
        own = [f for f in failures if f"illegal_{name}" in f[2]]
        hit = [f for f in own if (f[0], f[1], f[3]) == (file, lines[name], message)]
        if hit:
            claimed.update(map(id, hit))
            verdict = "pass"
        elif own:
            claimed.update(map(id, own))
            verdict = f"stopped on {own[0][0]}:{own[0][1]} instead: {own[0][3]}"
        else:
            verdict = "ran to time 0 without the stop"
        results.append((name, f"verilator {parameter}={illegal}", verdict, share))

        legal_hits = [f for f in failures if f"legal_{name}" in f[2]]
        claimed.update(map(id, legal_hits))
        verdict = f"stopped: {legal_hits[0][3]}" if legal_hits else "pass"
        results.append((name, f"verilator {parameter}={legal}", verdict, share))

    extra = [f for f in failures if id(f) not in claimed]
    for file, line, instance, message in extra:
        verdict = f"unexpected stop in {'.'.join(instance)}: {message}"
        results.append(("time-0 model", f"{file}:{line}", verdict, 0.0))
    return results


# MAIN
def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser(description="Check that every size stop of rtl/ fires.")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel tool runs (2)")
    args = parser.parse_args()
    start = time.monotonic()

    missing = [tool for tool in ("slang", "verilator", "make") if shutil.which(tool) is None]
    if missing:
        print(f"elab-stops: missing tools: {' '.join(missing)}")
        print("elab-stops: FAILED")
        return 1
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    OUT.mkdir(parents=True, exist_ok=True)

    # Stops and their cases
    lines = {}
    problems = []
    claims = {}
    entries = [(c[0], c[6], c[7]) for c in SLANG_CASES] + [(c[0], c[5], c[6]) for c in VERILATOR_CASES]
    entries += [(None, f, a) for f, a in RUNTIME_STOPS]
    entries += [(None, f, a) for errors in LEGAL_ERRORS.values() for f, a, _ in errors]
    for name, file, anchor in entries:
        try:
            line = stop_line(file, anchor)
        except (OSError, LookupError) as error:
            problems.append(str(error))
            continue
        lines[(file, anchor)] = line
        if name is not None:
            lines[name] = line
            claims.setdefault((file, line), []).append(name)
        else:
            claims.setdefault((file, line), [])
    for file, line in sorted(all_stops() - set(claims)):
        problems.append(f"{file}:{line}: stop without a case")
    for (file, line), names in sorted(claims.items()):
        if len(names) > 1:
            problems.append(f"{file}:{line}: claimed by {', '.join(names)}")
    if problems:
        for problem in problems:
            print(f"elab-stops: {problem}")
        print("elab-stops: FAILED")
        return 1

    # The model is verilated beside the slang runs and then compiled with every job
    results = []
    cpu_start = child_cpu()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        verilated = pool.submit(verilate)
        for case_results in pool.map(lambda case: slang_case(case, lines), SLANG_CASES):
            results += case_results
        status, _, verilate_seconds = verilated.result()
    parallel_seconds = time.monotonic() - start
    parallel_cpu = child_cpu() - cpu_start
    if status != 0:
        output, problem, seconds = None, "verilation " + ("timed out" if status is None else "failed"), 0.0
    else:
        output, problem, seconds = build_and_run(args.jobs)
    build_cpu = child_cpu() - cpu_start - parallel_cpu
    results += time0_results(output, problem, lines, verilate_seconds + seconds)
    slang_seconds = sum(r[3] for r in results if r[1].startswith("slang"))

    # REPORT
    failed = 0
    for name, run_name, verdict, _ in results:
        if not verdict.startswith("pass"):
            failed += 1
        print(f"{'PASS' if verdict.startswith('pass') else 'FAIL'} {name:22} {run_name:28} {verdict}")
    passed = len(results) - failed
    print(f"elab-stops: slang runs ({slang_seconds:.0f} s) beside the Verilator run "
          f"({verilate_seconds:.0f} s) took {parallel_seconds:.0f} s and {parallel_cpu:.0f} s of CPU "
          f"time, the C++ build and the time-0 run {seconds:.0f} s and {build_cpu:.0f} s of CPU time")
    print(f"elab-stops: {passed} of {len(results)} checks pass, logs in {OUT.relative_to(ROOT)}, "
          f"{time.monotonic() - start:.0f} s")
    if failed:
        print("elab-stops: FAILED")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
