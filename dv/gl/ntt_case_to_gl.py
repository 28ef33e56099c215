#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
REG_DEFS = ROOT / "dv" / "tb" / "ksv_ntt_reg_defs_pkg.sv"

# Operation codes of apb.hex, as in case_to_gl.py
OP_WRITE = 0
OP_READ = 1
OP_IRQ_HIGH = 2
OP_IRQ_LOW = 3

ELEM_BYTES = 32
LINE_BYTES = 64
TILE_LOG = 6   # test configuration
STATUS_OK = 0
LATENCY = 20   # cycles from a handshake to the first R beat or to B


def reg_defs():
    text = REG_DEFS.read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+logic\s+\[\d+:0\]\s+(\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+);", text):
        values[name] = int(value.replace("_", ""), 16)
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+);", text):
        values[name] = int(value)
    return values


def read_case(path):
    """Contexts, jobs and the source and galois vectors of a case.txt of build_ntt_case.py."""
    contexts, jobs, vectors, results = {}, [], {}, {}
    for line in (path / "case.txt").read_text().splitlines():
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "end":
            break
        if key == "cfg" and words[1] != "test":
            raise SystemExit(f"{path}: the case is for the {words[1]} configuration, the netlist has the test one")
        if key == "flow" and words[1] != "jobs":
            raise SystemExit(f"{path}: flow {words[1]}, only the jobs flow runs on the netlist")
        if key == "ctx":
            contexts[int(words[1])] = [int(w, 16) for w in words[2:5]]
        elif key == "job":
            jobs.append([int(w, 16) for w in words[1:16]])
        elif key in ("vec", "out"):
            table = vectors if key == "vec" else results
            table[(int(words[1]), int(words[2]))] = [int(w, 16) for w in words[3:]]
        elif key not in ("cfg", "seed", "flow", "knob"):
            raise SystemExit(f"{path}: '{key}' lines are not modelled by the gate-level memory")
    return contexts, jobs, vectors, results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="folder written by dv/gen/build_ntt_case.py")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cycles", type=int, default=0, help="watchdog, by default from the case size")
    args = parser.parse_args()

    case = pathlib.Path(args.case)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    regs = reg_defs()
    contexts, jobs, vectors, results = read_case(case)
    if not jobs:
        raise SystemExit(f"{case}: no job")

    # APB PROGRAM
    ops = []

    def write(addr, data):
        ops.append((OP_WRITE, addr, data & 0xFFFF_FFFF))

    def write_value(addr, value):
        for w in range(8):
            write(addr + 4 * w, value >> (32 * w))

    for k, (modulus, ninv, one) in sorted(contexts.items()):
        base = regs["CTX0_MOD_0_OFFSET"] + 0x80 * k
        write_value(base, modulus)
        write(base + 0x20, ninv)
        write(base + 0x24, ninv >> 32)
        write_value(base + 0x40, one)
    write(regs["IRQ_ENABLE_OFFSET"], regs["IRQ_ENABLE_DONE_MASK"] | regs["IRQ_ENABLE_ERROR_MASK"])
    write(regs["CTRL_OFFSET"], regs["CTRL_ENABLE_MASK"])

    source, expected = {}, {}

    def place(image, addr, value):
        line, slot = addr & ~(LINE_BYTES - 1), (addr >> 5) & 1
        image[line] = image.get(line, 0) | (value << (256 * slot))

    butterflies = 0
    for k, job in enumerate(jobs):
        (job_id, src, dst, scratch, stride, log_n, count, ctx, pre, post,
         root, pre_mul, pre_ratio, post_mul, post_ratio) = job
        n = 1 << log_n
        if log_n > TILE_LOG or log_n == 0 or count == 0:
            raise SystemExit(f"job {job_id:x}: 2^{log_n} x {count} is not a single-pass transform")
        for v in range(count):
            if (k, v) not in vectors or (k, v) not in results:
                raise SystemExit(f"job {job_id:x} vector {v}: the case holds no source or no galois result")
            for i, (x, y) in enumerate(zip(vectors[(k, v)], results[(k, v)])):
                addr = v * stride + i * ELEM_BYTES
                place(source, src + addr, x)
                place(expected, dst + addr, y)

        # The lanes run a power of two of columns in a tile, so a partial tile counts in full
        group = 1 << (TILE_LOG - log_n)
        issued = sum((1 << (min(group, count - v) - 1).bit_length()) * n // 2 * log_n
                     for v in range(0, count, group))
        butterflies += issued

        write(regs["SRC_LO_OFFSET"], src)
        write(regs["SRC_HI_OFFSET"], src >> 32)
        write(regs["DST_LO_OFFSET"], dst)
        write(regs["DST_HI_OFFSET"], dst >> 32)
        write(regs["SCR_LO_OFFSET"], scratch)
        write(regs["SCR_HI_OFFSET"], scratch >> 32)
        write(regs["STRIDE_LO_OFFSET"], stride)
        write(regs["STRIDE_HI_OFFSET"], stride >> 32)
        write(regs["JOB_CFG_OFFSET"], (log_n << regs["JOB_CFG_LOG_N_LSB"]) | (ctx << regs["JOB_CFG_CONTEXT_LSB"])
              | (pre << regs["JOB_CFG_PRESCALE_LSB"]) | (post << regs["JOB_CFG_POSTSCALE_LSB"])
              | (job_id << regs["JOB_CFG_JOB_ID_LSB"]))
        write(regs["NUM_VECTORS_OFFSET"], count)
        for name, value in (("ROOT", root), ("PRE_MUL", pre_mul), ("PRE_RATIO", pre_ratio),
                            ("POST_MUL", post_mul), ("POST_RATIO", post_ratio)):
            write_value(regs[f"{name}_0_OFFSET"], value)
        write(regs["JOB_PUSH_OFFSET"], 1)

        # Record, interrupt cause and counters of the finished job
        info = (job_id << regs["CMP_INFO_JOB_ID_LSB"]) | (STATUS_OK << regs["CMP_INFO_STATUS_LSB"]) \
            | (1 << regs["CMP_INFO_VALID_LSB"])
        ops.append((OP_IRQ_HIGH, 0, 0))
        ops.append((OP_READ, regs["CMP_INFO_OFFSET"], info))
        ops.append((OP_READ, regs["CMP_POS_OFFSET"], 0))
        ops.append((OP_READ, regs["IRQ_STATUS_OFFSET"], regs["IRQ_STATUS_DONE_MASK"]))
        ops.append((OP_READ, regs["PERF_BUTTERFLIES_LO_OFFSET"], issued))
        ops.append((OP_READ, regs["PERF_READ_BEATS_LO_OFFSET"], count * n * ELEM_BYTES // LINE_BYTES))
        ops.append((OP_READ, regs["PERF_WRITE_BEATS_LO_OFFSET"], count * n * ELEM_BYTES // LINE_BYTES))
        write(regs["CMP_POP_OFFSET"], 1)
        write(regs["IRQ_STATUS_OFFSET"], regs["IRQ_STATUS_DONE_MASK"])
        ops.append((OP_IRQ_LOW, 0, 0))

    overlap = sorted(set(source) & set(expected))
    if overlap:
        raise SystemExit(f"{case}: line {overlap[0]:x} is both read and written, which the fixed image cannot follow")

    # FILES
    with open(out / "apb.hex", "w") as f:
        for op, addr, data in ops:
            f.write(f"{op:01x}{addr:03x}{data:08x}\n")
    for name, image in (("mem.hex", source), ("wr.hex", expected)):
        with open(out / name, "w") as f:
            for addr in sorted(image):
                f.write(f"{addr:016x}{image[addr]:0128x}\n")

    cycles = args.cycles or 20000 + 50 * len(ops) + 20 * butterflies
    sizes = [len(ops), len(source), len(expected), LATENCY, cycles]
    with open(out / "sizes.hex", "w") as f:
        for value in sizes:
            f.write(f"{value:08x}\n")
    print(f"{out}: {len(jobs)} jobs, {len(ops)} APB operations, {len(source)} source lines, "
          f"{len(expected)} result lines, latency {LATENCY}, watchdog {cycles} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
