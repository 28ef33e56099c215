#!/usr/bin/env python3

import argparse
import pathlib
import random
import sys

import galois
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent

# Configurations of ksv_ntt_pkg
CONFIGS = {
    "test": {"tile_log": 6, "max_log": 16, "width": 64, "lanes": 2, "job_depth": 8},
    "ship": {"tile_log": 12, "max_log": 32, "width": 256, "lanes": 2, "job_depth": 8},
}

# Inputs of up to this many elements get galois results
GALOIS_LIMIT = 64

ELEM_BYTES = 32

TOP = 1 << 64

# Completion record status codes
STATUS = {"OK": 0, "ABORTED": 10, "BAD_DESCRIPTOR": 11, "ADDRESS_RANGE": 12, "READ_ERROR": 13,
          "WRITE_ERROR": 14}


# PRIMES AND ROOTS
def is_prime(n):
    if n < 2:
        return False
    for q in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % q == 0:
            return n == q
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def ntt_prime(bits, two_adicity, rng):
    """A prime of exactly the given width with 2^two_adicity dividing p - 1."""
    while True:
        c = rng.randrange(1 << (bits - two_adicity - 1), 1 << (bits - two_adicity))
        p = c * (1 << two_adicity) + 1
        if p.bit_length() == bits and is_prime(p):
            return p


def root_of_unity(p, log_n):
    """A root of order exactly 2^log_n."""
    s, c = 0, p - 1
    while c % 2 == 0:
        c //= 2
        s += 1
    assert log_n <= s, f"2^{log_n} does not divide p - 1"
    z = 2
    while pow(z, (p - 1) // 2, p) != p - 1:
        z += 1
    return pow(pow(z, c, p), 1 << (s - log_n), p)


# CASE
class Case:
    def __init__(self, args):
        self.cfg = CONFIGS[args.cfg]
        self.cfg_name = args.cfg
        self.rng = random.Random(args.seed)
        self.seed = args.seed
        self.flow = "jobs"
        self.knobs = {}
        self.contexts = {}
        self.jobs = []
        self.lines = []
        self.next_addr = 0x1000_0000
        self.ids = set()
        self.galois_fields = {}
        self.perf = None
        self.aims = {}
        self.num_contexts = args.contexts
        gaps = args.gaps
        if gaps is None:
            gaps = self.rng.choice([70, 80, 90])
        for channel in ("ar", "r", "aw", "w", "b"):
            self.knobs[f"{channel}_pct"] = gaps
        if args.latency is not None:
            self.knobs["lat_min"] = args.latency
            self.knobs["lat_max"] = args.latency
        for item in args.knob:
            name, _, value = item.partition("=")
            self.knobs[name] = int(value, 0)

    @property
    def width(self):
        return self.cfg["width"]

    @property
    def tile_log(self):
        return self.cfg["tile_log"]

    def mont(self, p, value):
        return value * (1 << self.width) % p

    def context(self, idx, p):
        assert p % 2 == 1 and p < 1 << (self.width - 1)
        ninv = (-pow(p, -1, 1 << 64)) % (1 << 64)
        self.contexts[idx] = (p, ninv, (1 << self.width) % p)

    def alloc(self, size):
        base = self.next_addr
        self.next_addr += (size + 4095) // 4096 * 4096 + 4096 * self.rng.randrange(1, 4)
        return base

    def job_id(self):
        while True:
            ident = self.rng.randrange(1 << 16)
            if ident not in self.ids:
                self.ids.add(ident)
                return ident

    def add_job(self, ctx, log_n, vectors, w=None, pre=None, post=None, stride=None, src=None,
                dst=None, scratch=None, data="random", domain="std", ident=None):
        """Add a job. w, pre = (a, g) and post = (c, h) are plain values, and data is "random",
        "zero", "pmax", "mixed", None (the source was written by an earlier job) or a list of
        vectors of plain values."""
        p = self.contexts[ctx][0]
        n = 1 << log_n
        if w is None:
            w = root_of_unity(p, log_n)
        if stride is None:
            stride = n * ELEM_BYTES + 64 * self.rng.choice([0, 0, 1, 3])
        size = stride * (vectors - 1) + n * ELEM_BYTES
        src = self.alloc(size) if src is None else src
        dst = self.alloc(size) if dst is None else dst
        scratch = self.alloc(size) if scratch is None else scratch
        job = {
            "id": self.job_id() if ident is None else ident, "ctx": ctx, "log_n": log_n,
            "vectors": vectors, "src": src, "dst": dst, "scratch": scratch, "stride": stride,
            "w": w, "pre": pre, "post": post, "data": data, "domain": domain,
        }
        self.jobs.append(job)
        return len(self.jobs) - 1

    def aim(self, job, status, pass_=0, vector=0, resp=0):
        """The record the specification gives for a job, which the testbench checks its own
        expectation against."""
        self.aims[job] = (STATUS[status], resp, pass_, vector)

    # galois results of a job whose inputs are written out
    def expected(self, job, vectors):
        p = self.contexts[job["ctx"]][0]
        if p not in self.galois_fields:
            # galois factors p - 1 to find a primitive element, which takes too long for a
            # random prime of 255 bits. Sums and products of a large field do not use it, so
            # any element is given there and not verified.
            if p.bit_length() <= 64:
                self.galois_fields[p] = galois.GF(p)
            else:
                self.galois_fields[p] = galois.GF(p, primitive_element=2, verify=False)
        field = self.galois_fields[p]
        n = 1 << job["log_n"]
        w = field(job["w"])
        index = np.arange(n)
        if job["w"] == 1:
            # A root of one gives the Walsh-Hadamard form, with the output index bit-reversed
            k = job["log_n"]
            rev = [int(format(j, f"0{k}b")[::-1], 2) for j in range(n)]
            signs = [[bin(i & rev[j]).count("1") & 1 for i in range(n)] for j in range(n)]
            powers = field([[p - 1 if sign else 1 for sign in row] for row in signs])
        else:
            powers = w ** np.outer(index, index)
        a, g = job["pre"] or (1, 1)
        c, h = job["post"] or (1, 1)
        pre = field(a) * field(g) ** index
        post = field(c) * field(h) ** index
        out = []
        for x in vectors:
            plain = field([self.plain(p, job, v) for v in x])
            result = post * (powers @ (pre * plain))
            out.append([self.stored(p, job, int(v)) for v in result])
        return out

    def plain(self, p, job, value):
        return value * pow(1 << self.width, -1, p) % p if job["domain"] == "mont" else value

    def stored(self, p, job, value):
        return self.mont(p, value) if job["domain"] == "mont" else value

    def write(self, out_dir):
        lines = [f"cfg {self.cfg_name}", f"seed {self.seed}", f"flow {self.flow}"]
        if self.num_contexts is not None:
            lines.append(f"contexts {self.num_contexts}")
        for name, value in sorted(self.knobs.items()):
            lines.append(f"knob {name} {value}")
        if self.perf:
            lines.append(f"perf {self.perf[0]} {self.perf[1]}")
        for idx, (p, ninv, one) in sorted(self.contexts.items()):
            lines.append(f"ctx {idx} {p:x} {ninv:x} {one:x}")
        for k, job in enumerate(self.jobs):
            p = self.contexts[job.get("values_ctx", job["ctx"])][0]
            a, g = job["pre"] or (1, 1)
            c, h = job["post"] or (1, 1)
            scale = [self.mont(p, v) for v in (job["w"], a, g, c, h)]
            fields = [job["id"], job["src"], job["dst"], job["scratch"], job["stride"], job["log_n"],
                      job["vectors"], job["ctx"], int(job["pre"] is not None), int(job["post"] is not None)]
            lines.append("job " + " ".join(f"{v:x}" for v in fields + scale))
            data = job["data"]
            n = 1 << job["log_n"]
            if data == "random" and n <= GALOIS_LIMIT and job["vectors"] <= 8:
                data = [[self.rng.randrange(p) for _ in range(n)] for _ in range(job["vectors"])]
            if isinstance(data, list):
                stored = [[self.stored(p, job, v) for v in x] for x in data]
                for v, x in enumerate(stored):
                    lines.append(f"vec {k} {v} " + " ".join(f"{e:x}" for e in x))
                if n <= GALOIS_LIMIT:
                    for v, x in enumerate(self.expected(job, stored)):
                        lines.append(f"out {k} {v} " + " ".join(f"{e:x}" for e in x))
            elif data is not None:
                lines.append(f"fill {k} {data}")
        for k, (status, resp, pass_, vector) in sorted(self.aims.items()):
            lines.append(f"aim {k} {status} {resp} {pass_} {vector}")
        lines += self.lines
        lines.append("end")
        out = pathlib.Path(out_dir)
        out.mkdir(parents=True, exist_ok=True)
        (out / "case.txt").write_text("\n".join(lines) + "\n")


# MODULI
def test_prime(case, bits=62, adicity=20):
    return ntt_prime(bits, adicity, case.rng)


def inverse_pair(case, ctx, log_n, vectors, coset=False, data="random"):
    """A forward job and the job that undoes it, with a round-trip check."""
    p = case.contexts[ctx][0]
    w = root_of_unity(p, log_n)
    n = 1 << log_n
    g = case.rng.randrange(2, p) if coset else None
    fwd = case.add_job(ctx, log_n, vectors, w=w, pre=(1, g) if coset else None, data=data)
    first = case.jobs[fwd]
    inv = case.add_job(ctx, log_n, vectors, w=pow(w, -1, p),
                       post=(pow(n, -1, p), pow(g, -1, p) if coset else 1),
                       stride=first["stride"], src=first["dst"], data=None)
    case.lines.append(f"roundtrip {fwd} {inv}")
    return fwd, inv


# SCENARIOS
def sizes(case, args):
    ks = [int(v) for v in args.ks.split(",")]
    case.context(0, test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng))
    for k in ks:
        vectors = args.vectors or (3 if k <= case.tile_log else 1)
        case.add_job(0, k, vectors)
    if args.queued:
        case.flow = "queued"


def scales(case, args):
    ks = [int(v) for v in args.ks.split(",")]
    case.context(0, test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng))
    for k in ks:
        vectors = 2 if k <= case.tile_log else 1
        inverse_pair(case, 0, k, vectors)
        inverse_pair(case, 0, k, vectors, coset=True)
        p = case.contexts[0][0]
        both = (case.rng.randrange(1, p), case.rng.randrange(1, p))
        case.add_job(0, k, vectors, pre=both, post=(case.rng.randrange(1, p), case.rng.randrange(1, p)))


def batch(case, args):
    case.context(0, test_prime(case))
    case.add_job(0, args.k, args.vectors, stride=(1 << args.k) * ELEM_BYTES)
    case.knobs["max_cycles"] = 6_000_000


def edges(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    k = min(5, case.tile_log)
    if args.part == "roots":
        # A root of one gives the Walsh-Hadamard form, in one pass and in two. p - 1 is a
        # root of order exactly N only for N = 2, and other roots of lower order are undefined.
        case.add_job(0, k, 2, w=1)
        case.add_job(0, 1, 3, w=p - 1)
        case.add_job(0, case.tile_log + 1, 1, w=1)
        return
    case.add_job(0, k, 2, data=[[0] * (1 << k), [p - 1] * (1 << k)])
    case.add_job(0, k + 3, 2, data="mixed")
    case.add_job(0, k + 3, 1, data="zero", pre=(p - 1, p - 1), post=(p - 1, p - 1))
    case.add_job(0, 1, 5, data=[[p - 1, p - 1], [0, p - 1], [p - 1, 0], [1, p - 1], [0, 0]])


def moduli(case, args):
    widths = [int(v) for v in args.widths.split(",")]
    for i, bits in enumerate(widths):
        case.context(i, ntt_prime(bits, min(24, bits - 8), case.rng))
    for i, _ in enumerate(widths):
        for domain in ("std", "mont"):
            case.add_job(i, 5, 2, domain=domain)
            fwd = case.add_job(i, args.k, 1, domain=domain, data="random")
            p = case.contexts[i][0]
            n = 1 << args.k
            first = case.jobs[fwd]
            inv = case.add_job(i, args.k, 1, w=pow(first["w"], -1, p), post=(pow(n, -1, p), 1),
                               src=first["dst"], stride=first["stride"], data=None, domain=domain)
            case.lines.append(f"roundtrip {fwd} {inv}")


def overlap(case, args):
    case.context(0, test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng))
    t = case.tile_log
    for k in (t - 1, t + 1, 2 * t - 1):
        if k > case.cfg["max_log"]:
            continue
        vectors = 3 if k < t else 2
        a = case.add_job(0, k, vectors)
        case.jobs[a]["dst"] = case.jobs[a]["src"]
        b = case.add_job(0, k, vectors)
        if k > t:
            case.jobs[b]["scratch"] = case.jobs[b]["src"]


def errors(case, args):
    """Error jobs, each followed by a job on another modulus."""
    t = case.tile_log
    big = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    other = test_prime(case, 40, 16) if case.width == 64 else ntt_prime(129, 24, case.rng)
    case.context(0, big)
    case.context(1, other)
    if args.where == "read_last_pass":
        k = t + 2 if case.width == 64 else t + 1
        bad = case.add_job(0, k, 2)
        case.lines.append(f"rerr {bad} lastpass -1 {args.resp}")
        case.add_job(1, t - 1, 3)
        # three passes in the test build, two in the shipped one
        bad = case.add_job(0, 2 * t - 1 if case.width == 64 else t + 1, 1)
        case.lines.append(f"rerr {bad} lastpass {args.index} {args.resp}")
        case.add_job(1, 5, 2)
    elif args.where == "write":
        bad = case.add_job(0, t + 1, 2 if case.width == 64 else 1)
        case.lines.append(f"werr {bad} permille 300 {args.resp}")
        case.add_job(1, t, 2)
        bad = case.add_job(0, t - 2, 9)
        case.lines.append(f"werr {bad} burst -1 {args.resp}")
        case.add_job(1, 4, 2)
    elif args.where == "first_beat":
        # the first beat of a 16-beat burst in mid-job, and later error beats of the job dropped
        bad = case.add_job(0, t, 4)
        case.lines.append(f"rerrbeat {bad} burst 3 0 {args.resp}")
        case.lines.append(f"rerrbeat {bad} burst 4 5 2")
        case.add_job(1, t - 1, 3)
    elif args.where == "lanes":
        # DR16: the last beat of tile 4 fails while tile 3 is in the lanes
        bad = case.add_job(0, t, 8)
        bursts_per_tile = (1 << t) * ELEM_BYTES // 1024 or 1
        case.lines.append(f"rerr {bad} burst {5 * bursts_per_tile - 1} {args.resp}")
        case.add_job(1, min(5, t), 4)
    case.flow = "queued"


def bad_desc(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.context(2, p)
    k = 5
    n_bytes = (1 << k) * ELEM_BYTES
    bad = [case.add_job(0, 0, 1), case.add_job(0, case.cfg["max_log"] + 1, 1, data=None),
           case.add_job(0, k, 0, data=None)]
    j = case.add_job(0, k, 1)
    case.jobs[j]["src"] += 32
    bad.append(j)
    j = case.add_job(0, k, 1)
    case.jobs[j]["dst"] += 16
    bad.append(j)
    j = case.add_job(0, case.tile_log + 1, 1)
    case.jobs[j]["scratch"] += 8
    bad.append(j)
    j = case.add_job(0, k, 2)
    case.jobs[j]["stride"] += 32
    bad.append(j)
    for j in bad:
        case.aim(j, "BAD_DESCRIPTOR")
    case.aim(case.add_job(2, k, 2), "OK")

    # A region that ends exactly at 2^64 is legal. One that crosses it is no bad descriptor,
    # and the job ends at its first burst past 2^64.
    case.aim(case.add_job(0, k, 1, src=TOP - n_bytes), "OK")
    case.aim(case.add_job(0, k, 2, src=TOP - 2 * n_bytes - 1024, stride=n_bytes + 2048), "ADDRESS_RANGE", 0, 1)
    case.aim(case.add_job(0, k, 1, dst=TOP - n_bytes // 2), "ADDRESS_RANGE", 0, 0)
    case.aim(case.add_job(2, k, 2), "OK")


def address_range(case, args):
    """Regions that cross 2^64 with several bursts below it, each job followed by a clean one."""
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    t = case.tile_log
    two = t + 2
    small = 6
    small_bytes = (1 << small) * ELEM_BYTES
    two_bytes = (1 << two) * ELEM_BYTES
    group = 1 << (t - small)  # vectors of k = 6 in a tile

    def clean():
        case.aim(case.add_job(0, 4, 2), "OK")

    # The regions near 2^64 overlap from job to job, so their sources get no galois results
    def crossing(log_n, vectors, **regions):
        return case.add_job(0, log_n, vectors, data="mixed", **regions)

    # Vector 2 of four crosses, one vector a tile in the test build and one tile in the shipped
    # one. In two passes the column segments of tile 0 of a region that crosses halfway lie on
    # both sides, in pass 0 for the source and in the last pass for the destination.
    if args.side == "read":
        case.aim(crossing(small, 4, stride=small_bytes, src=TOP - 2 * small_bytes - small_bytes // 4),
                 "ADDRESS_RANGE", 0, 2)
        clean()
        case.aim(crossing(two, 1, src=TOP - two_bytes // 2), "ADDRESS_RANGE", 0, 0)
        clean()
    elif args.side == "write":
        case.aim(crossing(small, 4, stride=small_bytes, dst=TOP - 2 * small_bytes - small_bytes // 4),
                 "ADDRESS_RANGE", 0, 2)
        clean()
        case.aim(crossing(two, 1, dst=TOP - two_bytes // 2), "ADDRESS_RANGE", 1, 0)
        clean()
    elif args.side == "both":
        # A scratch across 2^64 stops the stores of pass 0, and the reads of pass 1 that would
        # cross wait behind their barrier forever, so the write side ends the job.
        case.aim(crossing(two, 1, scratch=TOP - two_bytes // 2), "ADDRESS_RANGE", 0, 0)
        clean()
        # Both cross in one tile. The write of vector 2 needs the tile loaded, so the read of
        # vector 5 ends the job although its vector is the higher.
        k = 3
        n_bytes = (1 << k) * ELEM_BYTES
        case.aim(crossing(k, 8, stride=n_bytes, src=TOP - 5 * n_bytes - n_bytes // 2,
                          dst=TOP - 2 * n_bytes - n_bytes // 2), "ADDRESS_RANGE", 0, 5)
        clean()
        # The destination crosses in tile 0 and the source in tile 12, so the order of the two
        # events depends on how far the loads run ahead, and the testbench takes it from the
        # bursts the engine raised. No aim is given because the order is one of timing. With
        # three tile buffers the loads stop two tiles ahead of a store that never starts.
        far = 12 * group
        crossing(small, far + 2, stride=small_bytes, src=TOP - far * small_bytes - small_bytes // 2,
                 dst=TOP - small_bytes // 2)
        clean()
    elif args.side == "errors":
        # A read error in the tile whose store would cross comes first
        j = crossing(small, 2, stride=small_bytes, dst=TOP - small_bytes // 2)
        case.lines.append(f"rerr {j} burst 1 2")
        case.aim(j, "READ_ERROR", 0, 0, resp=2)
        clean()
        # A write error in pass 0 comes before a last-pass store behind its barrier
        j = crossing(two, 1, dst=TOP - two_bytes // 2)
        case.lines.append(f"werr {j} burst 0 2")
        case.aim(j, "WRITE_ERROR", 0, 0, resp=2)
        clean()
    else:
        sys.exit(f"unknown side {args.side}")


def absent_job(case, ctx, log_n, vectors):
    """A job naming a context the build does not have, with its values taken from context 0.
    Its source is never written, because the job must not read it."""
    j = case.add_job(0, log_n, vectors, data=None)
    case.jobs[j]["ctx"] = ctx
    case.jobs[j]["values_ctx"] = 0
    return j


def contexts(case, args):
    """Jobs on contexts 2 and 3 of a two-context build between jobs on contexts 0 and 1."""
    if case.width != 64 or args.contexts != 2:
        sys.exit("contexts runs on the test configuration at two contexts")
    case.context(0, test_prime(case))
    case.context(1, test_prime(case, 40, 16))
    t = case.tile_log
    case.add_job(0, 5, 2)
    absent_job(case, 2, 5, 1)
    case.add_job(1, t + 2, 1)
    absent_job(case, 3, t + 2, 1)
    case.add_job(0, 3, 3)
    absent_job(case, 2, t + 1, 2)
    absent_job(case, 3, 1, 1)
    case.add_job(1, t, 2)
    case.flow = "contexts"


def context_regs(case, args):
    if case.width != 64 or args.contexts != 2:
        sys.exit("context_regs runs on the test configuration at two contexts")
    case.context(0, test_prime(case))
    case.context(1, test_prime(case, 40, 16))
    absent_job(case, 2, 5, 1)
    absent_job(case, 3, 4, 2)
    case.add_job(1, 5, 2)
    case.add_job(0, case.tile_log + 1, 1)
    case.flow = "context_regs"


def abort(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.add_job(0, args.k, args.vectors)
    if args.werr:
        case.lines.append("werr 0 burst -1 2")
    case.flow = args.flow
    case.knobs.update({"abort_from": args.from_, "abort_to": args.to})
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100


def abort_start(case, args):
    """A job, a bad descriptor, and a job with the bad descriptor's id, each pushed to an idle
    engine with an abort near the push."""
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.add_job(0, args.k, args.vectors or 1)
    bad = case.add_job(0, 5, 0, data=None)
    case.add_job(0, 4, 2, ident=case.jobs[bad]["id"])
    case.flow = "abort_start"
    case.knobs.update({"abort_from": args.from_, "abort_past": args.to})
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100


def irq_timing(case, args):
    case.context(0, test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng))
    case.add_job(0, 5, 0, data=None)
    case.flow = "irq_timing"


def same_cycle(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.context(1, test_prime(case, 50, 16) if case.width == 64 else ntt_prime(200, 24, case.rng))
    t = case.tile_log
    if args.order == "write":
        # single pass, a tile a vector: the error response of vector 1 ranks first
        case.add_job(0, t, 6)
        per_tile = max(1, (1 << t) * ELEM_BYTES // 1024)
        case.lines.append(f"werr 0 burst {2 * per_tile - 1} 3")
        case.lines.append(f"rerr 0 burst {4 * per_tile - 1} 2")
    elif args.order == "read":
        # two passes of one vector: pass 0 reads tile 2 while it writes tile 0, the read ranks first
        case.add_job(0, t + 2, 1)
        case.lines.append("werr 0 burst 0 3")
        case.lines.append("rerr 0 permille 200 2")
    else:
        # G = 2^(T - 3) vectors of k = 3 share a tile, and with a stride of one vector each vector
        # is one burst. Tile 1 holds vectors G to 2G - 1 and is the first tile not stored at the
        # abort, so the abort ranks as vector G, ahead of an error on a later vector of the tile.
        k = 3
        group = 1 << (t - k)
        case.add_job(0, k, 3 * group, stride=(1 << k) * ELEM_BYTES)
        if args.order == "packed_read":
            case.lines.append(f"rerr 0 burst {group + 5} 2")
        elif args.order == "packed_write":
            # AWREADY stays low from the AW of vector G + 3 to the abort, so tile 1 is not stored
            case.lines.append(f"werr 0 burst {group + 3} 3")
            case.lines.append(f"rerr 0 burst {2 * group + 1} 2")
            case.knobs["sync_aw_hold"] = 1
        else:
            sys.exit(f"unknown order {args.order}")
        case.knobs["sync_tile"] = 1
    case.add_job(1, 4, 2)
    case.flow = "same_cycle"
    case.knobs["sync_errors"] = 1
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100


def barrier(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.context(1, test_prime(case, 45, 16) if case.width == 64 else ntt_prime(150, 24, case.rng))
    case.add_job(0, case.tile_log + 2, 1)
    case.add_job(1, 6, 2)
    case.flow = "abort_barrier"
    case.knobs.update({"lat_min": 300, "lat_max": 300})


def reset_traffic(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.add_job(0, case.tile_log + (3 if case.width == 64 else 1), 2)
    case.add_job(0, case.tile_log, 3)
    case.flow = "reset_traffic"


def enable_flush(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.add_job(0, case.tile_log + 2, 1)
    case.add_job(0, 5, 2)
    case.add_job(0, 4, 3)
    case.add_job(0, 6, 2)
    case.flow = "enable_flush"


def meet_case(case, args, flow):
    case.flow = flow
    case.knobs.update({"meet_from": args.from_, "meet_to": args.to})
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100


def flush_start(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    t = case.tile_log
    # job 0 outlasts the two pushes behind it
    case.add_job(0, t, 6)
    case.add_job(0, t - 2, 2)
    case.add_job(0, t - 1, 1)
    case.add_job(0, 3, 2)
    case.add_job(0, t, 1)
    meet_case(case, args, "flush_start")


def record_meet(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.add_job(0, case.tile_log, 2)
    meet_case(case, args, "record_meet")


def push_full(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    t = case.tile_log
    # job 0 outlasts the pushes that fill the queue behind it, and the last job is staged
    case.add_job(0, t, 12)
    for _ in range(case.cfg["job_depth"]):
        case.add_job(0, 3, 1)
    case.add_job(0, 4, 2)
    meet_case(case, args, "push_full")


def abort_random(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    t = case.tile_log
    for _ in range(args.vectors or 12):
        k = case.rng.choice([t - 2, t, t + 1, t + 3, 2 * t - 1 if case.width == 64 else t + 2])
        case.add_job(0, k, case.rng.randrange(1, 4) if k <= t else 1)
    case.flow = "abort_random"
    case.knobs["abort_most"] = args.k * 100


def regs(case, args):
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    case.context(1, p)
    case.add_job(0, 0, 1, data=None)
    case.add_job(1, 5, 2)
    case.flow = "regs"


def perf(case, args):
    p = ntt_prime(255, 32, case.rng)
    case.context(0, p)
    workloads = {
        "one": (16, 1, False, False, 900),
        "coset": (12, 8, True, False, 850),
        "inverse": (10, 32, False, True, 850),
        "coset_two_pass": (16, 1, True, False, 0),
    }
    k, vectors, pre, post, target = workloads[args.workload]
    q = case.contexts[0][0]
    case.add_job(0, k, vectors, stride=(1 << k) * ELEM_BYTES,
                 pre=(1, case.rng.randrange(2, q)) if pre else None,
                 post=(pow(1 << k, -1, q), 1) if post else None)
    case.flow = "perf"
    case.perf = (args.workload, target)
    case.knobs.update({"lat_min": 200, "lat_max": 200, "max_cycles": 4_000_000})
    for channel in ("ar", "r", "aw", "w", "b"):
        case.knobs[f"{channel}_pct"] = 100


def from_file(case, args):
    """A written case: a modulus, a plain root and plain vectors, one job per 'job' line."""
    text = (ROOT / args.file).read_text()
    ctx = 0
    for line in text.splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if words[0] == "modulus":
            case.context(ctx, int(words[1], 0))
        elif words[0] == "job":
            opts = dict(w.split("=", 1) for w in words[1:])
            vectors = [[int(v, 0) for v in vec.split(",")] for vec in opts["vectors"].split(";")]
            log_n = (len(vectors[0]) - 1).bit_length()
            w = int(opts["root"], 0) if "root" in opts else None
            pre = tuple(int(v, 0) for v in opts["pre"].split(",")) if "pre" in opts else None
            post = tuple(int(v, 0) for v in opts["post"].split(",")) if "post" in opts else None
            j = case.add_job(ctx, log_n, len(vectors), w=w, pre=pre, post=post, data=vectors,
                             domain=opts.get("domain", "std"))
            if "expect" in opts:
                want = [[int(v, 0) for v in vec.split(",")] for vec in opts["expect"].split(";")]
                job = case.jobs[j]
                got = case.expected(job, [[case.stored(case.contexts[ctx][0], job, v) for v in x] for x in vectors])
                plain = [[case.plain(case.contexts[ctx][0], job, v) for v in x] for x in got]
                if plain != want:
                    sys.exit(f"{args.file}: galois gives {plain} for job {len(case.jobs) - 1}, the file {want}")
        else:
            sys.exit(f"{args.file}: unknown line {line!r}")


def model(case, args):
    """Small jobs of every shape for the model's self-check against galois."""
    p = test_prime(case) if case.width == 64 else ntt_prime(255, 32, case.rng)
    case.context(0, p)
    for k in range(1, 7):
        case.add_job(0, k, 2)
        case.add_job(0, k, 1, pre=(case.rng.randrange(1, p), case.rng.randrange(1, p)),
                     post=(case.rng.randrange(1, p), case.rng.randrange(1, p)), domain="mont")
        case.add_job(0, k, 1, w=1)
    case.flow = "model"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("--cfg", choices=sorted(CONFIGS), default="test")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--knob", action="append", default=[])
    parser.add_argument("--latency", type=int)
    parser.add_argument("--gaps", type=int, help="percent of cycles each channel is ready or valid")
    parser.add_argument("--ks", default="1")
    parser.add_argument("--k", type=int, default=5)
    parser.add_argument("--vectors", type=int, default=0)
    parser.add_argument("--queued", action="store_true")
    parser.add_argument("--widths", default="64")
    parser.add_argument("--where", default="read_last_pass")
    parser.add_argument("--resp", type=int, default=2)
    parser.add_argument("--index", type=int, default=-1)
    parser.add_argument("--flow", default="abort_aw")
    parser.add_argument("--from", dest="from_", type=int, default=-3)
    parser.add_argument("--to", type=int, default=3)
    parser.add_argument("--werr", action="store_true")
    parser.add_argument("--order", default="write")
    parser.add_argument("--part", default="values")
    parser.add_argument("--side", default="read")
    parser.add_argument("--workload", default="one")
    parser.add_argument("--file")
    parser.add_argument("--contexts", type=int, help="NumContexts of the build the case is for")
    args = parser.parse_args()

    case = Case(args)
    scenarios = {
        "sizes": sizes, "scales": scales, "batch": batch, "edges": edges, "moduli": moduli,
        "overlap": overlap, "errors": errors, "bad_desc": bad_desc, "address_range": address_range,
        "abort": abort,
        "abort_start": abort_start, "irq_timing": irq_timing,
        "same_cycle": same_cycle, "barrier": barrier, "reset_traffic": reset_traffic,
        "regs": regs, "enable_flush": enable_flush, "flush_start": flush_start,
        "record_meet": record_meet, "push_full": push_full, "abort_random": abort_random,
        "perf": perf, "file": from_file, "model": model,
        "contexts": contexts, "context_regs": context_regs,
    }
    if args.scenario not in scenarios:
        sys.exit(f"unknown scenario {args.scenario}")
    scenarios[args.scenario](case, args)
    case.write(args.out)


if __name__ == "__main__":
    main()
