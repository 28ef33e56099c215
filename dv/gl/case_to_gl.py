#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
REG_DEFS = ROOT / "dv" / "tb" / "ksv_reg_defs_pkg.sv"

# Operation codes of apb.hex, one per line: op (1 digit), address (3), data (8)
OP_WRITE = 0     # write, expect PSLVERR low
OP_READ = 1      # read, expect PSLVERR low and exactly this data
OP_IRQ_HIGH = 2  # wait for irq_o high
OP_IRQ_LOW = 3   # irq_o must be low now

STATUS_OK = 0
STATUS_ABORT = 10


def reg_defs():
    text = REG_DEFS.read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+logic\s+\[\d+:0\]\s+(\w+)\s*=\s*\d+'h([0-9A-Fa-f_]+);", text):
        values[name] = int(value.replace("_", ""), 16)
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+);", text):
        values[name] = int(value)
    return values


def read_case(path):
    knobs, contexts, jobs, errlines = {}, {}, [], []
    for line in (path / "case.txt").read_text().splitlines():
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "end":
            break
        if key == "knob":
            knobs[words[1]] = int(words[2])
        elif key == "ctx":
            contexts[int(words[1])] = [int(w, 16) for w in words[2:6]]
        elif key == "job":
            jobs.append([int(w, 16) for w in words[1:16]])
        elif key == "errline":
            errlines.append(line)
        elif key not in ("seed", "flow", "perf", "span"):
            raise SystemExit(f"{path}/case.txt: unknown keyword {key}")
    if errlines:
        raise SystemExit(f"{path}: the case injects bus errors, which the gate-level memory does not model")
    return knobs, contexts, jobs


def read_expect(path, count):
    results = []
    for line in (path / "expect.txt").read_text().splitlines():
        words = line.split()
        if not words or words[0] == "end":
            continue
        if words[0] == "job":
            mask, row, emit, check_fail, check_row = (int(w, 16) for w in words[2:7])
            results.append({"mask": mask, "row": row, "emit": emit, "check_fail": check_fail,
                            "check_row": check_row, "rows": []})
        elif words[0] == "row":
            results[-1]["rows"].append([int(w, 16) for w in words[2:5]])
    if len(results) != count:
        raise SystemExit(f"{path}/expect.txt holds {len(results)} jobs, case.txt {count}")
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="folder written by dv/gen/build_case.py")
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=["full", "lite"], required=True)
    parser.add_argument("--cycles", type=int, default=0, help="watchdog, by default from the case size")
    args = parser.parse_args()

    case = pathlib.Path(args.case)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    regs = reg_defs()
    knobs, contexts, jobs = read_case(case)
    results = read_expect(case, len(jobs))
    checker = args.build == "full"

    # APB PROGRAM
    ops = []

    def write(name, data):
        ops.append((OP_WRITE, regs[name], data & 0xFFFF_FFFF))

    def read(name, data):
        ops.append((OP_READ, regs[name], data & 0xFFFF_FFFF))

    for k, (modulus, ninv, mu, nbits) in sorted(contexts.items()):
        base = regs["CTX0_MOD_0_OFFSET"] + 0x40 * k
        for w in range(8):
            ops.append((OP_WRITE, base + 4 * w, (modulus >> (32 * w)) & 0xFFFF_FFFF))
        for offset, value in ((0x20, ninv), (0x24, ninv >> 32), (0x28, mu), (0x2C, (mu >> 32) & 1),
                              (0x30, nbits)):
            ops.append((OP_WRITE, base + offset, value & 0xFFFF_FFFF))
    write("IRQ_ENABLE_OFFSET", regs["IRQ_ENABLE_DONE_MASK"])
    write("CTRL_OFFSET", regs["CTRL_ENABLE_MASK"])

    streams = [[], [], []]
    for job, res in zip(jobs, results):
        job_id, wit_base, wit_len, rows, tab_base, tab_len, ctx, mont, check = (
            job[0], job[7], job[8], job[9], job[10], job[11], job[12], job[13], job[14])
        for m, name in enumerate("ABC"):
            write(f"{name}_PTR_LO_OFFSET", job[1 + 2 * m])
            write(f"{name}_PTR_HI_OFFSET", job[1 + 2 * m] >> 32)
            write(f"{name}_ENT_LO_OFFSET", job[2 + 2 * m])
            write(f"{name}_ENT_HI_OFFSET", job[2 + 2 * m] >> 32)
        write("WIT_BASE_LO_OFFSET", wit_base)
        write("WIT_BASE_HI_OFFSET", wit_base >> 32)
        write("WIT_LEN_LO_OFFSET", wit_len)
        write("WIT_LEN_HI_OFFSET", (wit_len >> 32) & 1)
        write("NUM_ROWS_OFFSET", rows)
        write("TAB_BASE_LO_OFFSET", tab_base)
        write("TAB_BASE_HI_OFFSET", tab_base >> 32)
        write("TAB_LEN_OFFSET", tab_len)
        write("JOB_CFG_OFFSET", (job_id << 16) | (check << 5) | (mont << 4) | ctx)
        write("JOB_PUSH_OFFSET", 1)

        # The record must be exact, so a job with more than one allowed status is refused.
        mask = res["mask"]
        if mask & (mask - 1):
            raise SystemExit(f"job {job_id:x}: expect.txt allows several status codes ({mask:x})")
        status = mask.bit_length() - 1
        if status == STATUS_ABORT:
            raise SystemExit(f"job {job_id:x}: aborts are not part of this test")
        finished = status == STATUS_OK
        check_on = checker and check
        check_fail = check_on and res["check_fail"]
        info = (job_id << regs["CMP_INFO_JOB_ID_LSB"]) | (status << regs["CMP_INFO_STATUS_LSB"]) \
            | (1 << regs["CMP_INFO_VALID_LSB"]) | (int(check_on) << regs["CMP_INFO_CHECK_EN_LSB"]) \
            | (int(check_fail) << regs["CMP_INFO_CHECK_FAIL_LSB"])
        ops.append((OP_IRQ_HIGH, 0, 0))
        read("CMP_INFO_OFFSET", info)
        read("CMP_ROW_OFFSET", 0 if finished else res["row"])
        read("CMP_CHECK_ROW_OFFSET", res["check_row"] if check_fail else 0)
        write("CMP_POP_OFFSET", 1)
        write("IRQ_STATUS_OFFSET", regs["IRQ_STATUS_DONE_MASK"])
        ops.append((OP_IRQ_LOW, 0, 0))

        if len(res["rows"]) != res["emit"]:
            raise SystemExit(f"job {job_id:x}: expect.txt lists {len(res['rows'])} rows, emit {res['emit']}")
        for r, sums in enumerate(res["rows"]):
            last = finished and r == rows - 1
            for s in range(3):
                streams[s].append((int(last), r, sums[s]))

    # FILES
    with open(out / "apb.hex", "w") as f:
        for op, addr, data in ops:
            f.write(f"{op:01x}{addr:03x}{data:08x}\n")

    lines = []
    for line in (case / "image.hex").read_text().splitlines():
        words = line.split()
        if len(words) != 3:
            raise SystemExit(f"{case}/image.hex: unparsed line {line!r}")
        lines.append((int(words[0], 16), int(words[2], 16)))
    lines.sort()
    with open(out / "mem.hex", "w") as f:
        for addr, data in lines:
            f.write(f"{addr:016x}{data:0128x}\n")

    for s, name in enumerate("abc"):
        with open(out / f"s{name}.hex", "w") as f:
            for last, user, data in streams[s]:
                f.write(f"{last:01x}{user:08x}{data:064x}\n")

    latency = [knobs.get(f"lat_min{p}", 50) for p in range(2)]
    cycles = args.cycles or 5000 + 400 * sum(job[9] for job in jobs) + 50 * len(ops)
    sizes = [len(ops), len(lines), *(len(s) for s in streams), *latency, cycles]
    with open(out / "sizes.hex", "w") as f:
        for value in sizes:
            f.write(f"{value:08x}\n")
    print(f"{out}: {len(ops)} APB operations, {len(lines)} image lines, "
          f"{len(streams[0])} beats per stream, latency {latency[0]}/{latency[1]}, watchdog {cycles} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
