#!/usr/bin/env python3

import argparse
import importlib.util
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent.parent

sys.dont_write_bytecode = True
spec = importlib.util.spec_from_file_location("build_ntt_case", ROOT / "dv" / "gen" / "build_ntt_case.py")
build = importlib.util.module_from_spec(spec)
spec.loader.exec_module(build)


def prime(case):
    return build.test_prime(case) if case.width == 64 else build.ntt_prime(255, 32, case.rng)


def fixed_timing(case, latency=100):
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100
    case.knobs["lat_min"] = latency
    case.knobs["lat_max"] = latency


def ident(case, low, high):
    while True:
        value = case.rng.randrange(low, high)
        if value not in case.ids:
            case.ids.add(value)
            return value


def start_timing(case, args):
    case.context(0, prime(case))
    case.add_job(0, 5, 0, data=None)
    case.add_job(0, 0, 1, data=None)
    case.add_job(0, 5, 2)
    j = case.add_job(0, 4, 1)
    case.jobs[j]["src"] += 32
    case.flow = "start_timing"


def irq_enable(case, args):
    case.context(0, prime(case))
    case.add_job(0, 5, 0, data=None)
    case.flow = "irq_enable"


def reg_access(case, args):
    case.context(0, prime(case))
    case.add_job(0, 0, 1, data=None)
    case.add_job(0, 5, 2)
    case.add_job(0, case.tile_log + 1, 1)
    case.flow = "reg_access"


def ctrl_bits(case, args):
    """A long job with two behind it, then a job and a queued job of the same id below 256."""
    case.context(0, prime(case))
    t = case.tile_log
    case.add_job(0, 2 * t - 1, 2, ident=ident(case, 256, 1 << 16))
    case.add_job(0, 4, 2)
    case.add_job(0, 3, 1)
    shared = ident(case, 1, 256)
    case.add_job(0, t + 2, 1, ident=shared)
    case.add_job(0, 5, 2, ident=shared)
    case.add_job(0, 4, 2)
    case.flow = "ctrl_bits"


def disable_start(case, args):
    case.context(0, prime(case))
    t = case.tile_log
    # job 0 outlasts the two pushes behind it
    case.add_job(0, t, 6)
    case.add_job(0, t - 2, 2)
    case.add_job(0, t - 1, 1)
    case.flow = "disable_start"
    case.knobs.update({"meet_from": args.from_, "meet_to": args.to})
    fixed_timing(case)


def reset_queues(case, args):
    case.context(0, prime(case))
    t = case.tile_log
    case.add_job(0, 5, 0, data=None)
    case.add_job(0, 0, 1, data=None)
    case.add_job(0, t + 3, 2)
    case.add_job(0, 5, 3)
    case.add_job(0, t + 1, 1)
    case.add_job(0, 3, 2)
    case.flow = "reset_queues"


def exokay(case, args):
    """Every OKAY reaches the engine as EXOKAY, beside one read error."""
    case.context(0, prime(case))
    t = case.tile_log
    case.add_job(0, 3, 3)
    case.add_job(0, t + 1, 1)
    bad = case.add_job(0, t + 2, 1)
    case.lines.append(f"rerr {bad} lastpass 3 2")
    case.add_job(0, 2 * t - 1, 1)
    case.add_job(0, t, 2)
    case.knobs["exokay"] = 1


def scales_queued(case, args):
    """Forward and inverse jobs queued together, so each inverse reads what the job before it
    wrote."""
    case.context(0, prime(case))
    t = case.tile_log
    for k in (5, t + 1, 2 * t - 1):
        vectors = 2 if k <= t else 1
        build.inverse_pair(case, 0, k, vectors)
        build.inverse_pair(case, 0, k, vectors, coset=True)
    case.flow = "queued"


def flush_waiting(case, args):
    case.context(0, prime(case))
    case.add_job(0, 0, 1, data=None)
    case.add_job(0, 5, 2)
    case.add_job(0, 4, 3)
    case.flow = "flush_waiting"


def pop_meet(case, args):
    case.context(0, prime(case))
    case.add_job(0, 5, 0, data=None)
    case.add_job(0, case.tile_log, 2)
    case.flow = "pop_meet"
    case.knobs.update({"meet_from": args.from_, "meet_to": args.to})
    fixed_timing(case)


def push_meet(case, args):
    case.context(0, prime(case))
    t = case.tile_log
    case.add_job(0, t, 6)
    case.add_job(0, t - 1, 1)
    case.add_job(0, 4, 2)
    case.flow = "push_meet"
    case.knobs.update({"meet_from": args.from_, "meet_to": args.to})
    fixed_timing(case)


def abort_batch(case, args):
    """Aborts at random cycles of multi-pass jobs of several vectors and of tiles shared by
    several vectors."""
    case.context(0, prime(case))
    t = case.tile_log
    for _ in range(args.jobs):
        k = case.rng.choice([2, 3, t - 1, t + 1, t + 2, 2 * t - 1])
        vectors = case.rng.randrange(2, 5) if k > t else case.rng.randrange(5, 40)
        case.add_job(0, k, vectors)
    case.flow = "abort_random"
    case.knobs["abort_most"] = args.most


def errors_random(case, args):
    """One read or write error, or one of each, at a random burst of each job, on multi-pass jobs
    of several vectors and on shared tiles. Each job is followed by a clean one."""
    case.context(0, prime(case))
    t = case.tile_log
    for _ in range(args.jobs):
        k = case.rng.choice([3, t - 1, t + 1, t + 2, 2 * t - 1])
        vectors = case.rng.randrange(2, 4) if k > t else case.rng.randrange(3, 20)
        j = case.add_job(0, k, vectors)
        sides = case.rng.choice([("rerr",), ("werr",), ("rerr", "werr")])
        for side in sides:
            case.lines.append(f"{side} {j} permille {case.rng.randrange(1000)} {case.rng.choice([2, 3])}")
        case.add_job(0, 4, 2)


def abort_walk(case, args):
    """Two-pass, three-pass and shared-tile jobs, aborted at steps across their length."""
    case.context(0, prime(case))
    t = case.tile_log
    n_bytes = (1 << 3) * build.ELEM_BYTES
    case.add_job(0, t + 2, 2)
    case.add_job(0, 2 * t - 1, 1)
    case.add_job(0, 3, 3 << (t - 3), stride=n_bytes)
    case.flow = "abort_walk"
    case.knobs["walk_steps"] = args.steps
    fixed_timing(case)


def error_walk(case, args):
    """A two-pass job and a shared-tile job with an error on each of their bursts in turn."""
    case.context(0, prime(case))
    t = case.tile_log
    n_bytes = (1 << 3) * build.ELEM_BYTES
    case.add_job(0, t + 1, 1)
    case.add_job(0, 3, 5 << (t - 4), stride=n_bytes)
    case.flow = "error_walk"
    case.knobs["walk_stride"] = args.stride
    fixed_timing(case)


SCENARIOS = {
    "start_timing": start_timing, "irq_enable": irq_enable, "reg_access": reg_access,
    "ctrl_bits": ctrl_bits, "disable_start": disable_start, "reset_queues": reset_queues,
    "exokay": exokay, "scales_queued": scales_queued, "flush_waiting": flush_waiting,
    "pop_meet": pop_meet, "push_meet": push_meet, "abort_batch": abort_batch, "errors_random": errors_random,
    "abort_walk": abort_walk, "error_walk": error_walk,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--cfg", choices=sorted(build.CONFIGS), default="test")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--from", dest="from_", type=int, default=-3)
    parser.add_argument("--to", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=10)
    parser.add_argument("--steps", type=int, default=40)
    parser.add_argument("--stride", type=int, default=1)
    parser.add_argument("--knob", action="append", default=[], help="name=value, applied after the scenario's own")
    parser.add_argument("--most", type=int, default=3000, help="latest abort, in cycles after the first read")
    args = parser.parse_args()
    args.contexts = None
    args.gaps = None
    args.latency = None
    case = build.Case(args)
    SCENARIOS[args.scenario](case, args)
    for item in args.knob:
        name, _, value = item.partition("=")
        case.knobs[name] = int(value, 0)
    case.write(args.out)


if __name__ == "__main__":
    main()
