#!/usr/bin/env python3

import argparse
import pathlib
import random
import sys

import numpy as np
import scipy.sparse as sparse

R_BITS = 256
BLS12_381_R = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
P64 = 0xFFFFFFFFFFFFFFC5  # largest 64-bit prime, 2^64 - 59
PRIMES = {BLS12_381_R: 7, P64: None}  # primitive elements handed to galois

# STATUS CODES
OK, COLUMN_RANGE, POINTER_ORDER, TABLE_RANGE = 0, 1, 2, 3
STRUCT_SLVERR, STRUCT_DECERR, TABLE_SLVERR, TABLE_DECERR = 4, 5, 6, 7
WITNESS_SLVERR, WITNESS_DECERR = 8, 9
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3

GALOIS_LIMIT = 40000  # nonzeros per case up to which galois computes the results


def context(p):
    nbits = p.bit_length()
    assert p % 2 == 1 and 64 <= nbits <= 255
    return {
        "p": p,
        "ninv": (-pow(p, -1, 1 << 64)) % (1 << 64),
        "mu": (1 << (nbits + 32)) // p,
        "nbits": nbits,
    }


def odd_modulus(rng, nbits):
    return rng.getrandbits(nbits - 1) | (1 << (nbits - 1)) | 1


def small_word(value):
    assert -(1 << 30) <= value < (1 << 30)
    return value & 0x7FFFFFFF


def table_word(index):
    return 0x80000000 | index


class Image:
    def __init__(self):
        self.lines = {}
        self.halves = {}

    def write_bytes(self, addr, data):
        pos = 0
        while pos < len(data):
            line = (addr + pos) & ~63
            start = (addr + pos) & 63
            count = min(64 - start, len(data) - pos)
            buf = self.lines.setdefault(line, bytearray(64))
            buf[start:start + count] = data[pos:pos + count]
            mask = (1 if start < 32 else 0) | (2 if start + count > 32 else 0)
            self.halves[line] = self.halves.get(line, 0) | mask
            pos += count

    def dump(self, path):
        with open(path, "w") as out:
            for line in sorted(self.lines):
                value = int.from_bytes(self.lines[line], "little")
                out.write(f"{line:x} {self.halves[line]} {value:0128x}\n")


class Allocator:
    def __init__(self, rng, base=0x1_0000_0000, jitter=True):
        self.rng = rng
        self.next = base
        self.jitter = jitter

    def take(self, size):
        if self.jitter:
            self.next += 64 * self.rng.randrange(16)
        addr = self.next
        self.next = (addr + size + 4095 + 4096) & ~4095
        return addr


class Matrix:
    """One CSR matrix as written to memory; indptr may be edited into an invalid one."""

    def __init__(self, rows, width, per_row_cols, per_row_words):
        indptr = [0]
        cols, words = [], []
        for r in range(rows):
            cols.extend(per_row_cols[r])
            words.extend(per_row_words[r])
            indptr.append(len(cols))
        csr = sparse.csr_matrix(
            (np.array(words, dtype=np.int64), np.array(cols, dtype=np.int64), np.array(indptr, dtype=np.int64)),
            shape=(rows, max(width, 1)))
        self.indptr = [int(x) for x in csr.indptr]
        self.indices = [int(x) for x in csr.indices]
        self.words = [int(x) for x in csr.data]
        self.ptr_base = 0
        self.entry_base = 0
        self.first = 0  # entry index stored at entry_base

    def rebase(self, first):
        """Number the entries from first. The descriptor's entry base moves down to match."""
        self.indptr = [x + first - self.first for x in self.indptr]
        self.first = first

    def shift(self, count):
        """Start the entries at index count, with padding entries below it."""
        self.indptr = [x + count for x in self.indptr]
        self.indices = [0] * count + self.indices
        self.words = [0] * count + self.words


class Job:
    def __init__(self, rows, wit_len, table_len, ctx_index, mont, check, job_id):
        self.rows = rows
        self.wit_len = wit_len
        self.table_len = table_len
        self.ctx_index = ctx_index
        self.mont = mont
        self.check = check
        self.job_id = job_id
        self.matrices = []
        self.witness = {}   # column -> stored value
        self.table = {}     # index -> canonical value t (stored as t*R mod p)
        self.witness_base = 0
        self.table_base = 0
        self.low_bits = {}  # field -> value added to the base in the descriptor only


class Case:
    def __init__(self, seed):
        self.seed = seed
        self.rng = random.Random(seed)
        self.knobs = {}
        self.flow = "jobs"
        self.contexts = {}
        self.jobs = []
        self.err_lines = {}  # (port, line) -> resp
        self.perf = None
        self.galois = True

    def knob(self, **values):
        self.knobs.update(values)


# JOB CONSTRUCTION

def rand_elem(rng, p):
    return rng.getrandbits(p.bit_length() + 8) % p


def build_job(case, p, rows, wit_len, per_row, table_len=0, ctx_index=0, mont=1, check=0,
              job_id=None, witness=None, table=None):
    """per_row: list of three lists (A, B, C) of per-row lists of (column, word)."""
    rng = case.rng
    job = Job(rows, wit_len, table_len, ctx_index, mont, check,
              job_id if job_id is not None else len(case.jobs) + 1)
    for m in range(3):
        cols = [[c for c, _ in per_row[m][r]] for r in range(rows)]
        words = [[w for _, w in per_row[m][r]] for r in range(rows)]
        width = max([wit_len] + [c + 1 for row in cols for c in row])
        job.matrices.append(Matrix(rows, width, cols, words))
    job.table = dict(table or {})
    job.witness = dict(witness or {})
    for mat in job.matrices:
        for col, word in zip(mat.indices, mat.words):
            if col < wit_len:
                for c in (col, col ^ 1):
                    if c < wit_len and c not in job.witness:
                        job.witness[c] = rand_elem(rng, p)
            if word >> 31:
                idx = word & 0x7FFFFFFF
                if idx < table_len:
                    for t in (idx, idx ^ 1):
                        if t < table_len and t not in job.table:
                            job.table[t] = rand_elem(rng, p)
    job.p = p
    case.jobs.append(job)
    return job


def allocate(case):
    alloc = Allocator(case.rng)
    for job in case.jobs:
        for mat in job.matrices:
            mat.ptr_base = alloc.take(8 * len(mat.indptr))
            mat.entry_base = alloc.take(8 * max(max(mat.indptr) - mat.first, len(mat.indices), 1))
        job.witness_base = alloc.take(32 * job.wit_len)
        job.table_base = alloc.take(32 * max(job.table_len, 1))


def place(case, image):
    for job in case.jobs:
        p = job.p
        for mat in job.matrices:
            if job.rows == 0:
                continue
            image.write_bytes(mat.ptr_base, b"".join(x.to_bytes(8, "little") for x in mat.indptr))
            if mat.indices:
                blob = b"".join(c.to_bytes(4, "little") + w.to_bytes(4, "little")
                                for c, w in zip(mat.indices, mat.words))
                image.write_bytes(mat.entry_base, blob)
        for col, value in job.witness.items():
            image.write_bytes(job.witness_base + 32 * col, value.to_bytes(32, "little"))
        for idx, value in job.table.items():
            stored = (value << R_BITS) % p
            image.write_bytes(job.table_base + 32 * idx, stored.to_bytes(32, "little"))


def spans(job):
    """First and last byte of each array that the job may read."""
    top = (1 << 64) - 1
    out = []
    if job.rows:
        for mat in job.matrices:
            out.append((mat.ptr_base, mat.ptr_base + 8 * len(mat.indptr) - 1))
            low = min(mat.indptr) - mat.first
            high = max(max(mat.indptr) - mat.first, len(mat.indices))
            if high > low:
                out.append((mat.entry_base + 8 * low, min(mat.entry_base + 8 * high - 1, top)))
    if job.wit_len:
        out.append((job.witness_base, min(job.witness_base + 32 * job.wit_len - 1, top)))
    if job.table_len:
        out.append((job.table_base, min(job.table_base + 32 * job.table_len - 1, top)))
    for first, last in out:
        assert 0 <= first <= last <= top
    return out


# EXPECTED RESULTS

class Field:
    """Arithmetic mod p, through galois for the known primes and Python integers otherwise."""

    def __init__(self, p, use_galois):
        self.p = p
        self.gf = None
        if use_galois and p in PRIMES:
            import galois
            self.gf = galois.GF(p, primitive_element=PRIMES[p], verify=False)

    def elem(self, value):
        return self.gf(value % self.p) if self.gf is not None else value % self.p

    def add(self, x, y):
        return x + y if self.gf is not None else (x + y) % self.p

    def mul(self, x, y):
        return x * y if self.gf is not None else (x * y) % self.p

    def value(self, x):
        return int(x)


def evaluate(case, job, use_galois):
    p = job.p
    field = Field(p, use_galois)
    r_inv = field.elem(pow(1 << R_BITS, -1, p))
    causes = {}

    def report(row, code):
        causes.setdefault(row, set()).add(code)

    def err(port, addr):
        resp = case.err_lines.get((port, addr & ~63), OKAY)
        return resp if resp & 2 else None

    def struct_code(resp):
        return STRUCT_SLVERR if resp == SLVERR else STRUCT_DECERR

    sums = []
    for r in range(job.rows):
        row_sums = []
        for mat in job.matrices:
            acc = field.elem(0)
            for k in (r, r + 1):
                resp = err(0, mat.ptr_base + 8 * k)
                if resp:
                    report(r, struct_code(resp))
            lo, hi = mat.indptr[r], mat.indptr[r + 1]
            if hi < lo:
                report(r, POINTER_ORDER)
                hi = lo
            for i in range(lo, hi):
                resp = err(0, mat.entry_base + 8 * (i - mat.first))
                if resp:
                    report(r, struct_code(resp))
                col, word = mat.indices[i - mat.first], mat.words[i - mat.first]
                # one entry can hold several errors, and each is a cause of its row
                failed = False
                if word >> 31:
                    idx = word & 0x7FFFFFFF
                    if idx >= job.table_len:
                        report(r, TABLE_RANGE)
                        failed = True
                    else:
                        resp = err(0, job.table_base + 32 * idx)
                        if resp:
                            report(r, TABLE_SLVERR if resp == SLVERR else TABLE_DECERR)
                            failed = True
                        else:
                            coef = field.elem(job.table[idx])
                else:
                    s = word - (1 << 31) if word & 0x40000000 else word
                    coef = field.elem(s)
                if col >= job.wit_len:
                    report(r, COLUMN_RANGE)
                    continue
                resp = err(1, job.witness_base + 32 * col)
                if resp:
                    report(r, WITNESS_SLVERR if resp == SLVERR else WITNESS_DECERR)
                    continue
                if not failed:
                    acc = field.add(acc, field.mul(coef, field.elem(job.witness[col])))
            row_sums.append(acc)
        sums.append(row_sums)

    kill = min(causes) if causes else job.rows
    status_mask = sum(1 << c for c in causes[kill]) if causes else 1 << OK
    check_row = None
    for r in range(kill):
        az, bz, cz = sums[r]
        lhs = field.mul(field.mul(az, bz), r_inv) if job.mont else field.mul(az, bz)
        if field.value(lhs) != field.value(cz):
            check_row = r
            break
    rows = [[field.value(x) for x in sums[r]] for r in range(kill)]
    return {"status_mask": status_mask, "row": kill, "rows": rows,
            "check_fail": check_row is not None, "check_row": check_row or 0}


# OUTPUT FILES

def write_case(case, out):
    out.mkdir(parents=True, exist_ok=True)
    image = Image()
    place(case, image)
    image.dump(out / "image.hex")
    nnz = sum(len(m.indices) for j in case.jobs for m in j.matrices)
    use_galois = case.galois and nnz <= GALOIS_LIMIT
    with open(out / "case.txt", "w") as f:
        f.write(f"seed {case.seed}\n")
        f.write(f"flow {case.flow}\n")
        for name, value in sorted(case.knobs.items()):
            f.write(f"knob {name} {value}\n")
        if case.perf:
            f.write("perf {} {} {}\n".format(*case.perf))
        for idx, p in sorted(case.contexts.items()):
            ctx = context(p)
            f.write(f"ctx {idx} {ctx['p']:x} {ctx['ninv']:x} {ctx['mu']:x} {ctx['nbits']:x}\n")
        for (port, line), resp in sorted(case.err_lines.items()):
            f.write(f"errline {port} {line:x} {resp}\n")
        for job in case.jobs:
            m = job.matrices
            low = lambda name: job.low_bits.get(name, 0)
            ent = [mat.entry_base - 8 * mat.first for mat in m]
            f.write(f"job {job.job_id:x} {m[0].ptr_base + low('ptr0'):x} {ent[0] + low('ent0'):x} "
                    f"{m[1].ptr_base + low('ptr1'):x} {ent[1] + low('ent1'):x} "
                    f"{m[2].ptr_base + low('ptr2'):x} {ent[2] + low('ent2'):x} "
                    f"{job.witness_base + low('witness'):x} {job.wit_len:x} {job.rows:x} "
                    f"{job.table_base + low('table'):x} {job.table_len:x} "
                    f"{job.ctx_index:x} {job.mont:x} {job.check:x}\n")
        for k, job in enumerate(case.jobs):
            for first, last in spans(job):
                f.write(f"span {k} {first:x} {last:x}\n")
        f.write("end\n")
    if use_galois:
        with open(out / "expect.txt", "w") as f:
            for k, job in enumerate(case.jobs):
                res = evaluate(case, job, True)
                f.write(f"job {k} {res['status_mask']:x} {res['row']:x} {len(res['rows']):x} "
                        f"{int(res['check_fail'])} {res['check_row']:x}\n")
                for r, (az, bz, cz) in enumerate(res["rows"]):
                    f.write(f"row {r:x} {az:x} {bz:x} {cz:x}\n")
            f.write("end\n")
    elif (out / "expect.txt").exists():
        (out / "expect.txt").unlink()


# WORKLOADS

def random_rows(case, rows, wit_len, nnz_choices, table_frac, table_values, small_range=(1 << 30)):
    rng = case.rng
    per_row = [[], [], []]
    for m in range(3):
        for _ in range(rows):
            k = rng.choice(nnz_choices)
            row = []
            for _ in range(k):
                col = rng.randrange(wit_len)
                if table_values and rng.random() < table_frac:
                    row.append((col, table_word(rng.choice(table_values))))
                else:
                    row.append((col, small_word(rng.randrange(-small_range, small_range))))
            per_row[m].append(row)
    return per_row


def sat_rows(case, rows, a_b_width, nnz, table_values):
    """A and B on columns below a_b_width, C row r on its own column a_b_width + r."""
    rng = case.rng
    per_row = [[], [], []]
    for m in range(2):
        for _ in range(rows):
            row = []
            for _ in range(nnz):
                col = rng.randrange(a_b_width)
                if table_values and rng.random() < 0.3:
                    row.append((col, table_word(rng.choice(table_values))))
                else:
                    row.append((col, small_word(rng.randrange(-1000, 1000))))
            per_row[m].append(row)
    per_row[2] = [[(a_b_width + r, small_word(1))] for r in range(rows)]
    return per_row


def satisfy(case, job, a_b_width, fail_rows=()):
    """Set the C witness column of each row so that Az*Bz = Cz holds in the job's domain."""
    p = job.p
    r_inv = pow(1 << R_BITS, -1, p)
    for r in range(job.rows):
        sums = []
        for mat in job.matrices[:2]:
            acc = 0
            for i in range(mat.indptr[r], mat.indptr[r + 1]):
                col, word = mat.indices[i], mat.words[i]
                coef = job.table[word & 0x7FFFFFFF] if word >> 31 else (
                    word - (1 << 31) if word & 0x40000000 else word)
                acc += coef * job.witness[col]
            sums.append(acc % p)
        cz = sums[0] * sums[1] % p
        if job.mont:
            cz = cz * r_inv % p
        if r in fail_rows:
            cz = (cz + 1) % p
        job.witness[a_b_width + r] = cz


def default_latency(case, lo=50, hi=300):
    case.knob(lat_min0=lo, lat_max0=hi, lat_min1=lo, lat_max1=hi, reorder=1, interleave=1)


def sc_basic(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    values = list(range(0, 64, 3))
    per_row = random_rows(case, 24, 200, [0, 1, 2, 3, 4, 6], 0.3, values)
    build_job(case, p, 24, 200, per_row, table_len=64, mont=1, check=0)


def sc_empty(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    empty = [[[] for _ in range(20)] for _ in range(3)]
    build_job(case, p, 20, 16, empty, table_len=0, check=1)
    one = random_rows(case, 12, 40, [1, 2], 0.0, [])
    one[1] = [[] for _ in range(12)]
    build_job(case, p, 12, 40, one, check=0)
    build_job(case, p, 1, 4, [[[]], [[]], [[]]], check=1)


def sc_dup_column(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    per_row = [[], [], []]
    for m in range(3):
        for r in range(16):
            col = case.rng.randrange(64)
            k = 2 + r % 5
            row = [(col, small_word(case.rng.randrange(-50, 50))) for _ in range(k)]
            row += [(col, table_word(r % 8)), (col ^ 1, small_word(3)), (col, table_word(r % 8))]
            case.rng.shuffle(row)
            per_row[m].append(row)
    build_job(case, p, 16, 64, per_row, table_len=8)


def sc_long_row(case, args):
    default_latency(case, 100, 300)
    p = BLS12_381_R
    case.contexts[0] = p
    values = list(range(32))
    per_row = random_rows(case, 6, 4096, [3], 0.25, values)
    for m in range(3):
        per_row[m][2] = random_rows(case, 1, 4096, [700 + 37 * m], 0.25, values)[0][0]
    per_row[0][4] = random_rows(case, 1, 4096, [1200], 0.0, [])[0][0]
    build_job(case, p, 6, 4096, per_row, table_len=32)


def sc_neg_one_zero(case, args):
    default_latency(case)
    jobs = [(BLS12_381_R, 1), (P64, 0)]
    for index, (p, mont) in enumerate(jobs):
        case.contexts[index] = p
        per_row = [[], [], []]
        for m in range(3):
            for r in range(12):
                if r % 3 == 0:
                    row = [(2, small_word(-1))]
                elif r % 3 == 1:
                    row = [(2, table_word(0)), (4, small_word(-1)), (4, small_word(1))]
                else:
                    row = [(5, small_word(-7)), (5, small_word(7)), (6, table_word(1)), (6, table_word(2))]
                per_row[m].append(row)
        witness = {2: 0, 3: 0, 4: rand_elem(case.rng, p), 5: rand_elem(case.rng, p)}
        table = {0: p - 1, 1: 5, 2: p - 5}
        build_job(case, p, 12, 8, per_row, table_len=4, ctx_index=index, mont=mont,
                  witness=witness, table=table)


def sc_dr3(case, args):
    """An SLVERR on the last beat of a 1 KiB entry burst in mid-row, then a job on a new modulus."""
    default_latency(case)
    p1, p2 = BLS12_381_R, P64
    case.contexts[0] = p1
    case.contexts[1] = p2
    rows1 = 700
    per_row = random_rows(case, rows1, 2048, [0, 1, 2, 3, 4], 0.25, list(range(64)))
    per_row[1][500] = random_rows(case, 1, 2048, [24], 0.25, list(range(64)))[0][0]
    job1 = build_job(case, p1, rows1, 2048, per_row, table_len=64, ctx_index=0, mont=1)
    per_row2 = random_rows(case, 300, 512, [1, 2, 3], 0.25, list(range(16)))
    build_job(case, p2, 300, 512, per_row2, table_len=16, ctx_index=1, mont=0)
    case.after_place = lambda: dr3_error(case, job1, 500)


def dr3_error(case, job, row):
    """Shift B's entries so that a 1 KiB burst ends in the middle of the row, and fail that beat."""
    mat = job.matrices[1]
    lo, hi = mat.indptr[row], mat.indptr[row + 1]
    middle = (lo + hi) // 2
    mat.shift(((-(mat.entry_base + 8 * middle)) % 1024) // 8)
    boundary = mat.entry_base + 8 * (mat.indptr[row] + (middle - lo))
    assert boundary % 1024 == 0
    case.err_lines[(0, boundary - 64)] = SLVERR


ERROR_KINDS = ["column", "pointer", "table_range", "struct_ptr_slverr", "struct_ent_decerr",
               "table_slverr", "table_decerr", "witness_slverr", "witness_decerr"]


def make_error_job(case, kind, row, rows=32, check=0):
    rng = case.rng
    values = list(range(0, 40, 2))
    per_row = random_rows(case, rows, 240, [1, 2, 3], 0.25, values)
    wit_len, table_len = 256, 48
    marker_col, marker_idx = 250, 44
    mat_index = rng.randrange(3)
    target = per_row[mat_index][row]
    if kind == "column":
        target.append((wit_len + rng.randrange(5), small_word(1)))
    elif kind == "table_range":
        target.append((3, table_word(table_len + rng.randrange(100))))
    elif kind in ("table_slverr", "table_decerr"):
        target.append((5, table_word(marker_idx)))
    elif kind in ("witness_slverr", "witness_decerr"):
        target.append((marker_col, small_word(2)))
    elif kind == "struct_ent_decerr" and not target:
        target.append((9, small_word(4)))
    job = build_job(case, BLS12_381_R, rows, wit_len, per_row, table_len=table_len, check=check)
    mat = job.matrices[mat_index]
    if kind == "pointer":
        if mat.indptr[row] == 0:
            mat.shift(2)
        mat.indptr[row + 1] = mat.indptr[row] - 1

    def inject():
        if kind in ("table_slverr", "table_decerr"):
            resp = SLVERR if kind == "table_slverr" else DECERR
            case.err_lines[(0, (job.table_base + 32 * marker_idx) & ~63)] = resp
        elif kind in ("witness_slverr", "witness_decerr"):
            resp = SLVERR if kind == "witness_slverr" else DECERR
            case.err_lines[(1, (job.witness_base + 32 * marker_col) & ~63)] = resp
        elif kind == "struct_ptr_slverr":
            # the beat holding ptr[row + 1]; a lower row may need it first
            case.err_lines[(0, (mat.ptr_base + 8 * (row + 1)) & ~63)] = SLVERR
        elif kind == "struct_ent_decerr":
            case.err_lines[(0, (mat.entry_base + 8 * mat.indptr[row]) & ~63)] = DECERR
    return job, inject


def sc_errors(case, args):
    default_latency(case)
    case.contexts[0] = BLS12_381_R
    rows = 32
    row = {"row0": 0, "mid": 13, "last": rows - 1}[args.where]
    injects = []
    for kind in ERROR_KINDS:
        job, inject = make_error_job(case, kind, row, rows, check=1 if args.where == "row0" else 0)
        injects.append(inject)
    case.after_place = lambda: [f() for f in injects]
    if args.queued:
        case.flow = "queued"


def sc_two_errors(case, args):
    """The higher row's error is found first: a cold table fill that fails sits below a bad column."""
    case.knob(lat_min0=250, lat_max0=300, lat_min1=50, lat_max1=60, reorder=1, interleave=1)
    p = BLS12_381_R
    case.contexts[0] = p
    injects = []
    for low, high, kind in [(6, 9, "column"), (10, 40, "column"), (3, 4, "witness"), (0, 20, "column")]:
        per_row = random_rows(case, 48, 128, [1, 2], 0.0, [])
        per_row[0][low].append((7, table_word(33)))
        if kind == "column":
            per_row[2][high].append((128 + high, small_word(1)))
        else:
            per_row[2][high].append((100, small_word(1)))
        job = build_job(case, p, 48, 128, per_row, table_len=40)

        def inject(job=job, kind=kind):
            case.err_lines[(0, (job.table_base + 32 * 33) & ~63)] = SLVERR
            if kind == "witness":
                case.err_lines[(1, (job.witness_base + 32 * 100) & ~63)] = DECERR
        injects.append(inject)
    case.after_place = lambda: [f() for f in injects]


def sc_modulus(case, args):
    default_latency(case)
    rng = case.rng
    if args.bits == 64:
        moduli = [P64, odd_modulus(rng, 64), (1 << 63) + 1 + 2 * rng.randrange(1 << 20)]
    else:
        moduli = [BLS12_381_R, odd_modulus(rng, 255), (1 << 255) - 19]
    values = list(range(24))
    for index, p in enumerate(moduli):
        case.contexts[index] = p
        per_row = random_rows(case, 40, 300, [0, 1, 3, 5], 0.3, values)
        build_job(case, p, 40, 300, per_row, table_len=24, ctx_index=index, mont=index % 2)


def sc_domains(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    case.contexts[1] = P64
    values = list(range(16))
    for mont in (1, 0):
        for index, q in ((0, p), (1, P64)):
            rows, width = 32, 96
            per_row = sat_rows(case, rows, width, 2, values)
            job = build_job(case, q, rows, width + rows, per_row, table_len=16, ctx_index=index,
                            mont=mont, check=1)
            satisfy(case, job, width)


def sc_rows_zero(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    build_job(case, p, 0, 8, [[], [], []], table_len=0, check=1)
    build_job(case, p, 0, 8, [[], [], []], table_len=4, check=0, mont=0)
    per_row = random_rows(case, 10, 32, [1, 2], 0.0, [])
    build_job(case, p, 10, 32, per_row)


def sc_check_fail(case, args):
    default_latency(case)
    case.contexts[0] = BLS12_381_R
    case.contexts[1] = P64
    values = list(range(16))
    plan = [(1, BLS12_381_R, 0, (17, 30)), (0, BLS12_381_R, 0, (0,)), (0, P64, 1, (39,)),
            (1, P64, 1, (5, 6)), (0, BLS12_381_R, 0, ())]
    for mont, q, index, fails in plan:
        rows, width = 40, 64
        per_row = sat_rows(case, rows, width, 2, values)
        job = build_job(case, q, rows, width + rows, per_row, table_len=16, ctx_index=index,
                        mont=mont, check=1)
        satisfy(case, job, width, fails)


def sc_dr1(case, args):
    """Runs of entries on one witness line and one table index, so accesses land in every
    cycle around the return of the first read."""
    case.knob(lat_min0=args.latency, lat_max0=args.latency, lat_min1=args.latency,
              lat_max1=args.latency, reorder=0, interleave=0)
    p = BLS12_381_R
    case.contexts[0] = p
    rows = 160
    per_row = [[], [], []]
    for r in range(rows):
        group = r // 40
        col = 64 * group + 10
        per_row[0].append([(col, small_word(r + 1)), (col ^ 1, small_word(-r))])
        per_row[1].append([(col + (r & 1), table_word(group * 4)), (col, small_word(2))])
        per_row[2].append([(col ^ 1, table_word(group * 4 + 1)), (col, table_word(group * 4))])
    build_job(case, p, rows, 512, per_row, table_len=32)


def sc_dr2(case, args):
    """Row 45 waits on a cold table miss and links to a primary read issued for row 55,
    which is killed by an out-of-range column in row 52."""
    case.knob(lat_min0=150, lat_max0=150, lat_min1=150, lat_max1=150, reorder=0, interleave=0)
    p = BLS12_381_R
    case.contexts[0] = p
    rows, width = 64, 1024
    for variant in range(3):
        per_row = [[[(r * 7 % 500 + 500, small_word(r + 1))] for r in range(rows)] for _ in range(3)]
        col = 300 + variant
        per_row[0][45] = [(col, table_word(9 + variant))]
        per_row[1][55] = [(col, small_word(5))]
        per_row[0][52] = [(width + 3, table_word(12 + variant))]
        if variant == 1:
            per_row[2][50] = [(col ^ 1, small_word(3))]
        if variant == 2:
            per_row[2][52] = [(col, small_word(9))]
        build_job(case, p, rows, width, per_row, table_len=16)


def sc_dr4(case, args):
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    injects = []
    for kind in ("column", "table_range", "witness_slverr", "struct_ent_decerr"):
        job, inject = make_error_job(case, kind, 0, 100, check=1)
        injects.append(inject)
    build_job(case, p, 0, 8, [[], [], []], check=1)
    per_row = random_rows(case, 8, 32, [1], 0.0, [])
    build_job(case, p, 8, 32, per_row, check=1)
    case.after_place = lambda: [f() for f in injects]


def sc_stride(case, args):
    """Table values 1,024 indices apart, which a direct-mapped cache would put in one line."""
    default_latency(case, 200, 200)
    case.knob(reorder=0)
    p = BLS12_381_R
    case.contexts[0] = p
    values = [k * 1024 for k in range(512)]
    per_row = random_rows(case, args.rows, 1 << 16, [4], 0.25, values)
    build_job(case, p, args.rows, 1 << 16, per_row, table_len=1 << 20)


def sc_dr8(case, args):
    """Standard-domain one-entry rows with the check enabled, so the checker sets the rate."""
    case.knob(lat_min0=200, lat_max0=200, lat_min1=200, lat_max1=200, reorder=0, interleave=0,
              arready_pct=100, sink_pct=100)
    p = BLS12_381_R
    case.contexts[0] = p
    rows, width = args.rows, 4096
    per_row = sat_rows(case, rows, width, 1, [])
    job = build_job(case, p, rows, width + rows, per_row, table_len=0, mont=0, check=1)
    satisfy(case, job, width)
    # the same rows without the check, to tell the checker's share of the rate
    build_job(case, p, rows, width + rows, per_row, table_len=0, mont=0, check=0,
              witness=job.witness)
    case.flow = "perf"
    case.perf = ("dr8_standard_checker", 750, 0)


def sc_random(case, args):
    rng = case.rng
    lat_lo = rng.choice([50, 60, 100, 150])
    case.knob(lat_min0=lat_lo, lat_max0=rng.choice([lat_lo, 200, 300]), lat_min1=lat_lo,
              lat_max1=rng.choice([lat_lo + 1, 250, 300]), reorder=1,
              interleave=rng.randrange(2), arready_pct=rng.choice([100, 90, 60]),
              sink_pct=rng.choice([100, 95, 70, 40]))
    for index in range(4):
        choice = rng.randrange(4)
        if choice == 0:
            case.contexts[index] = BLS12_381_R
        elif choice == 1:
            case.contexts[index] = P64
        else:
            case.contexts[index] = odd_modulus(rng, rng.randrange(64, 256))
    for _ in range(args.jobs):
        index = rng.randrange(4)
        p = case.contexts[index]
        rows = rng.choice([1, 5, 30, 100, 300])
        wit_len = rng.choice([2, 33, 500, 5000, 1 << 20])
        table_len = rng.choice([0, 7, 64, 600])
        values = list(range(table_len)) if table_len else []
        nnz = rng.choice([[0, 1], [1, 2, 3], [0, 4, 8], [12], [0, 0, 0, 30]])
        per_row = random_rows(case, rows, wit_len, nnz, rng.choice([0.0, 0.25, 0.6, 1.0]), values)
        build_job(case, p, rows, wit_len, per_row, table_len=table_len, ctx_index=index,
                  mont=rng.randrange(2), check=rng.randrange(2))
    case.flow = "queued" if args.queued else "jobs"


def sc_flow(case, args):
    """Small jobs for the register, abort, reset and backpressure flows."""
    default_latency(case, args.latency, args.latency + 100)
    p = BLS12_381_R
    case.contexts[0] = p
    case.contexts[1] = P64
    case.flow = args.flow or "jobs"
    values = list(range(20))
    if args.flow == "abort_drain":
        # column errors below and far above the output buffer depth, ahead of the clean jobs
        make_error_job(case, "column", 10, args.rows)
        make_error_job(case, "column", args.rows - 40, args.rows)
    # job ids that the abort flows name
    ids = {"abort_other": [0x0105, 0x0002, 0x0003, 0x0005], "abort_end": [5, 6]}.get(args.flow, [])
    if args.flow == "abort_end":
        case.knob(lat_min0=args.latency, lat_max0=args.latency, lat_min1=args.latency,
                  lat_max1=args.latency, reorder=0, interleave=0)
    for k in range(args.jobs):
        rows = args.rows
        per_row = random_rows(case, rows, 512, [1, 2, 4], 0.25, values)
        index = k % 2
        build_job(case, case.contexts[index], rows, 512, per_row, table_len=20, ctx_index=index,
                  mont=1, check=0 if args.flow == "regs_irq" else k % 2,
                  job_id=ids[k] if k < len(ids) else None)
    if args.flow == "regs_irq":
        # job 2 fails its check, job 3 ends on a column error
        per_row = sat_rows(case, 16, 32, 1, [])
        job = build_job(case, p, 16, 48, per_row, table_len=0, check=1)
        satisfy(case, job, 32, fail_rows=(3,))
        per_row = random_rows(case, 16, 64, [1], 0.0, [])
        per_row[0][7].append((70, small_word(1)))
        build_job(case, p, 16, 64, per_row)


def sc_perf(case, args):
    case.knob(lat_min0=200, lat_max0=200, lat_min1=200, lat_max1=200, reorder=0, interleave=0,
              arready_pct=100, sink_pct=100)
    case.flow = "perf"
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len = args.rows, 1 << 20
    table_len = 1 << 20
    values = rng.sample(range(table_len), 512)
    if args.workload == "banded":
        per_row = [[], [], []]
        for m in range(3):
            for r in range(rows):
                per_row[m].append([(r + rng.randrange(1024),
                                    table_word(rng.choice(values)) if rng.random() < 0.25
                                    else small_word(rng.randrange(-(1 << 30), 1 << 30)))
                                   for _ in range(4)])
        case.perf = ("banded_cache", 950, 90)
    else:
        frac = 1.0 if args.workload == "table" else 0.25
        per_row = random_rows(case, rows, wit_len, [4], frac, values)
        case.perf = ("table_only", 450, 0) if args.workload == "table" else ("mixed", 850, 0)
    if args.flow == "jobs":
        # the same workload for correctness, with random latency, order and backpressure
        default_latency(case)
        case.knob(arready_pct=80, sink_pct=85)
        case.flow = "jobs"
        case.perf = None
    build_job(case, p, rows, wit_len, per_row, table_len=table_len, mont=1, check=0)


def perf_word(rng, values):
    """A coefficient of the first target's mix."""
    if rng.random() < 0.25:
        return table_word(rng.choice(values))
    return small_word(rng.randrange(-(1 << 30), 1 << 30))


def sc_rate(case, args):
    """Rows of other shapes than the targets' matrices, with the first target's coefficients.
    With --window the columns of row r lie in a 1,024-element window that moves by 16 per row."""
    latency = args.latency
    case.knob(lat_min0=latency, lat_max0=latency, lat_min1=latency, lat_max1=latency, reorder=0,
              interleave=0, arready_pct=100, sink_pct=100, max_cycles=4_000_000)
    case.flow = "perf"
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    wit_len = table_len = 1 << 20
    values = rng.sample(range(table_len), 512)
    # B and C stay empty for one_a
    matrices = 1 if args.workload == "one_a" else 3
    if args.workload in ("one_entry", "one_a"):
        lengths = lambda: 1
    elif args.workload == "long_row":
        lengths = lambda: args.entries
    elif args.workload == "wide_rows":
        lengths = lambda: rng.randint(256, 1024)
    elif args.workload == "varied":
        lengths = lambda: rng.randint(0, 8)
    else:
        raise SystemExit(f"rate: unknown workload {args.workload}")
    base = rng.randrange(wit_len - 16 * args.rows - 1024) if args.window else 0
    per_row = [[[] for _ in range(args.rows)] for _ in range(3)]
    for m in range(matrices):
        for r in range(args.rows):
            if args.window:
                cols = [base + 16 * r + rng.randrange(1024) for _ in range(lengths())]
            else:
                cols = [rng.randrange(wit_len) for _ in range(lengths())]
            per_row[m][r] = [(c, perf_word(rng, values)) for c in cols]
    name = args.workload + ("_window" if args.window else "")
    target = args.target or (950 if args.window else 850)
    case.perf = (name, target, 0)
    build_job(case, p, args.rows, wit_len, per_row, table_len=table_len, mont=1, check=0)


def sc_coef_miss_stress(case, args):
    """Table coefficients from 4,096 values against the 1,024-entry coefficient cache, table fills
    failing in mid-job, and a job on another modulus after them. Port 1 answers in 1,500 to
    3,000 cycles and port 0 in 10 to 20, so where few rows hold table coefficients every tag
    waits on a witness read and the fills return while the entries behind the tags are still
    queued. The memory holds the first failed fill of jobs 1 and 2 until 256 witness reads
    are outstanding. Job 3 fails a fill among the rows that are mostly table coefficients."""
    case.knob(lat_min0=10, lat_max0=20, lat_min1=1500, lat_max1=3000, reorder=1, interleave=1,
              arready_pct=100, sink_pct=90, fill_error_busy=256, fill_error_jobs=0b011,
              max_cycles=3_000_000)
    rng = case.rng
    case.contexts[0] = BLS12_381_R
    case.contexts[1] = P64
    wit_len = table_len = 1 << 20
    reserved = 1 << 13  # columns at the top of the witness, for the entries of failed fills
    values = rng.sample(range(table_len), 4096)
    taken = set(values)
    spare_cols = iter(range(wit_len - reserved, wit_len, 2))

    def failing_index():
        while True:
            t = rng.randrange(table_len)
            if t not in taken and t ^ 1 not in taken:
                taken.update((t, t ^ 1))
                return t

    def rows_of(first, last, nnz, frac):
        rows = random_rows(case, last - first, wit_len - reserved, nnz, frac, values)
        return [[[] for _ in range(first)] + rows[m] for m in range(3)]

    def segments(heavy, rows):
        """Rows below heavy are 60% table coefficients, the rest 3%."""
        a = rows_of(0, heavy, [1, 2, 3, 4], 0.6)
        b = rows_of(heavy, rows, [1, 2, 3], 0.03)
        return [a[m][:heavy] + b[m][heavy:] for m in range(3)]

    injects = []

    def fail(job, index, resp):
        injects.append(lambda: case.err_lines.__setitem__((0, (job.table_base + 32 * index) & ~63), resp))

    rows = 360
    # job 1: one entry names the failing index
    per_row = segments(100, rows)
    t = failing_index()
    per_row[0][250].append((next(spare_cols), table_word(t)))
    fail(build_job(case, BLS12_381_R, rows, wit_len, per_row, table_len=table_len, mont=1), t, SLVERR)
    # job 2: the failing index again in another matrix of the row, in the next rows and later
    per_row = segments(100, rows)
    t = failing_index()
    per_row[1][240].append((next(spare_cols), table_word(t)))
    per_row[2][240].append((next(spare_cols), table_word(t)))
    for r in (241, 243, 260, 300):
        per_row[r % 3][r].append((next(spare_cols), table_word(t)))
    fail(build_job(case, BLS12_381_R, rows, wit_len, per_row, table_len=table_len, mont=0), t, DECERR)
    # job 3: the failure among rows of mostly table coefficients
    per_row = segments(200, rows)
    t = failing_index()
    per_row[2][120].append((next(spare_cols), table_word(t)))
    per_row[0][121].append((next(spare_cols), table_word(t)))
    fail(build_job(case, BLS12_381_R, rows, wit_len, per_row, table_len=table_len, mont=1), t, DECERR)
    # job 4: no failure, on the 64-bit modulus
    per_row = segments(150, 300)
    build_job(case, P64, 300, wit_len, per_row, table_len=table_len, ctx_index=1, mont=0)
    case.after_place = lambda: [f() for f in injects]


def sc_ring_kill(case, args):
    """One-entry rows in A keep all 256 ring slots open with the next row's open offered and its
    entry landed, until a witness read returns SLVERR for a row inside the ring. The kill then
    meets the offered open of the row one ring above the head. With --flow hold_stream stream B
    holds the head near row 36 and the failing read is that of row 200. Otherwise witness reads
    take --latency cycles and row 10 fails while row 0, on the Montgomery path, still waits.
    With --where pointer row 600 also holds a decreasing pointer, which the opener reaches
    before the kill, because the open queue runs 512 rows ahead of the ring."""
    hold = args.flow == "hold_stream"
    latency = args.latency
    case.knob(lat_min0=50, lat_max0=50, lat_min1=latency, lat_max1=latency, reorder=0,
              interleave=0, arready_pct=100, sink_pct=100)
    case.flow = "hold_stream" if hold else "jobs"
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len, table_len = args.rows, 4096, 8
    fail_row = 200 if hold else 10
    marker_col = wit_len - 2  # the only entry on the last witness line
    per_row = [[], [[] for _ in range(rows)], [[] for _ in range(rows)]]
    for r in range(rows):
        col = rng.randrange(wit_len - 64)
        if r == fail_row:
            per_row[0].append([(marker_col, small_word(3))])
        elif r < fail_row and not hold:
            per_row[0].append([(col, table_word(r % table_len))])
        else:
            per_row[0].append([(col, perf_word(rng, list(range(table_len))))])
    job = build_job(case, p, rows, wit_len, per_row, table_len=table_len)
    if args.where == "pointer":
        # a decreasing pointer far ahead, which the opener finds before the kill
        ptr = job.matrices[0].indptr
        ptr[601] = ptr[600] - 1
    # a clean job after it, on every slot of the ring
    per_row = random_rows(case, 300, 512, [1, 2], 0.25, list(range(table_len)))
    build_job(case, p, 300, 512, per_row, table_len=table_len)
    case.after_place = lambda: case.err_lines.__setitem__(
        (1, (job.witness_base + 32 * marker_col) & ~63), SLVERR)


def sc_coef_bypass(case, args):
    """Runs of entries on one table index, one per cycle, so that entries reach the coefficient
    lookup in each cycle around the index's fill return and before its line is written. Each
    run keeps to one witness line. The counters flow checks that every entry counted as a
    coefficient miss read its own element and was neither a hit nor a merge."""
    case.knob(lat_min0=60, lat_max0=60, lat_min1=200, lat_max1=200, reorder=0, interleave=0,
              arready_pct=100, sink_pct=100, coef_miss_reads=1)
    case.flow = "regs_counters"
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    runs, run_rows = 6, 24
    rows, wit_len, table_len = runs * run_rows, 1024, 64
    per_row = [[], [], []]
    for r in range(rows):
        run = r // run_rows
        for m in range(3):
            per_row[m].append([(64 * run + rng.randrange(2), table_word(8 * run)) for _ in range(2)])
    build_job(case, p, rows, wit_len, per_row, table_len=table_len)
    build_job(case, p, 0, 64, [[], [], []], table_len=8)

def sc_fill_wait(case, args):
    """Table fills slower than witness reads, so pending entries fill every tag and wait for
    their fills, many of them on one fill register. Port 0 answers in 800 to 1,600 cycles and
    port 1 in 50 to 120. Job 1 is clean and uses 12 of the values, job 2 fails the fill of an
    index first named in row 150, job 3 fails the witness read of a pending entry in row 100
    while its fill is out, and job 4 runs on the 64-bit modulus."""
    case.knob(lat_min0=800, lat_max0=1600, lat_min1=50, lat_max1=120, reorder=1, interleave=1,
              arready_pct=100, sink_pct=90, max_cycles=2_000_000)
    rng = case.rng
    case.contexts[0] = BLS12_381_R
    case.contexts[1] = P64
    wit_len = table_len = 1 << 16
    values = rng.sample(range(table_len), 40)
    taken = set(values)

    def fresh_index():
        while True:
            t = rng.randrange(table_len)
            if t not in taken and t ^ 1 not in taken:
                taken.update((t, t ^ 1))
                return t

    def rows_of(rows, pool=values):
        return random_rows(case, rows, wit_len - 64, [2, 3, 4], 0.9, pool)

    injects = []
    # twelve values, so that every cold lookup merges into an open fill and no miss stalls
    build_job(case, BLS12_381_R, 300, wit_len, rows_of(300, values[:12]), table_len=table_len)

    per_row = rows_of(300)
    t = fresh_index()
    for r in (150, 151, 170, 220):
        per_row[r % 3][r].append((rng.randrange(wit_len - 64), table_word(t)))
    job = build_job(case, BLS12_381_R, 300, wit_len, per_row, table_len=table_len, mont=0)
    injects.append(lambda job=job, t=t: case.err_lines.__setitem__(
        (0, (job.table_base + 32 * t) & ~63), SLVERR))

    per_row = rows_of(300)
    t = fresh_index()
    marker_col = wit_len - 2
    per_row[1][100].append((marker_col, table_word(t)))
    per_row[0][130].append((rng.randrange(wit_len - 64), table_word(t)))
    job = build_job(case, BLS12_381_R, 300, wit_len, per_row, table_len=table_len)
    injects.append(lambda job=job: case.err_lines.__setitem__(
        (1, (job.witness_base + 32 * marker_col) & ~63), DECERR))

    build_job(case, P64, 200, wit_len, rows_of(200), table_len=table_len, ctx_index=1, mont=0)
    case.after_place = lambda: [f() for f in injects]

def sc_woken_stream(case, args):
    """One row of 20,000 table entries in A, in blocks of 40 on a fresh index each. Fills take
    150 cycles and witness reads 50, so nearly every entry is pending and waits for its fill,
    and each fill wakes about 40 tags at once. The woken tags are then the main source of the
    ksv_mont dispatcher and their set never empties, while the lowest free tag is reused first.
    The top-level bind checks that every woken tag leaves within its bound."""
    case.knob(lat_min0=150, lat_max0=150, lat_min1=50, lat_max1=50, reorder=0, interleave=0,
              arready_pct=100, sink_pct=100, max_cycles=2_000_000)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    wit_len = table_len = 1 << 16
    blocks, block = 500, 40
    indices = rng.sample(range(table_len), blocks)
    row = [(rng.randrange(wit_len), table_word(indices[k // block])) for k in range(blocks * block)]
    per_row = [[row, [(3, small_word(5))]], [[], []], [[], []]]
    build_job(case, p, 2, wit_len, per_row, table_len=table_len)

def sc_line_race(case, args):
    """Both elements of one 64-byte witness line, the second asked for by another row while the
    first one's read is pending. Witness reads take 300 cycles and structure reads 50, so entries
    a few dozen rows apart reach the cache well inside one witness read."""
    case.knob(lat_min0=50, lat_max0=50, lat_min1=300, lat_max1=300, reorder=0, interleave=0)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len = 200, 1 << 16
    values = list(range(16))
    gaps = [1, 1, 2, 3, 5, 8, 13, 21, 34, 55]
    for mirrored in (0, 1):
        # fillers on lines whose cache index (column bits 10:1) lies above every pair's line
        per_row = [[[(2048 * rng.randrange(1, 32) + 1024 + rng.randrange(1024),
                      small_word(rng.randrange(-1000, 1000)))] for _ in range(rows)] for _ in range(3)]
        # column 0 at row 0, then column 1 at row 1, or the reverse
        first, second = (1, 0) if mirrored else (0, 1)
        per_row[0][0] = [(first, small_word(rng.randrange(-1000, 1000)))]
        per_row[0][1] = [(second, small_word(rng.randrange(-1000, 1000)))]
        claimed = {(0, 0), (0, 1)}

        def put(m, r, entry):
            if (m, r) in claimed:
                per_row[m][r].append(entry)
            else:
                per_row[m][r] = [entry]
                claimed.add((m, r))

        row, line = 4, 1
        for gap in gaps:
            for order in (0, 1):
                m1, m2 = rng.randrange(3), rng.randrange(3)
                col = 2 * line
                a, b = (col + 1, col) if order else (col, col + 1)
                # the first entry has a small coefficient so that no table miss holds it back
                put(m1, row, (a, small_word(rng.randrange(-1000, 1000))))
                put(m2, row + gap, (b, table_word(rng.choice(values)) if rng.random() < 0.5 else small_word(7)))
                row += 2
                line += 1
        build_job(case, p, rows, wit_len, per_row, table_len=16, mont=1, check=0)


def sc_table_limit(case, args):
    """Table indices at the top of a 2^20-element table and just past it, indices with bits
    above bit 19 set, and a table coefficient in a job without a table."""
    default_latency(case)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    top = 1 << 20
    rows = 24
    edges = [top - 1, top - 2, top - 3, 0, 1, top // 2]

    def edge_rows():
        per_row = random_rows(case, rows, 256, [1, 2, 3], 0.3, edges)
        for m in range(3):
            per_row[m][rows - 1].append((rng.randrange(256), table_word(top - 1)))
        return per_row

    build_job(case, p, rows, 256, edge_rows(), table_len=top)
    for bad, row in [(top, 9), (top + 5, 0), ((1 << 30) | 3, 14), ((1 << 31) - 1, rows - 1), (1 << 21, 6)]:
        per_row = edge_rows()
        per_row[rng.randrange(3)][row].append((rng.randrange(256), table_word(bad)))
        build_job(case, p, rows, 256, per_row, table_len=top)
    # a short table, its last index and the first one past it
    per_row = random_rows(case, rows, 256, [1, 2], 0.5, [0, 1, 2, 3, 4])
    per_row[1][17].append((5, table_word(5)))
    build_job(case, p, rows, 256, per_row, table_len=5)
    per_row = random_rows(case, rows, 256, [1, 2], 0.0, [])
    per_row[2][3].append((7, table_word(0)))
    build_job(case, p, rows, 256, per_row, table_len=0)


def sc_witness_limit(case, args):
    """Columns at the end of a 2^32-element witness, the last element of odd witness lengths
    and the first column past them, and a job without a witness."""
    default_latency(case)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    values = list(range(8))
    rows = 16

    def rows_on(wit_len, cols):
        per_row = random_rows(case, rows, min(wit_len, 1 << 16), [0, 1, 2], 0.25, values)
        for m in range(3):
            for r in range(rows):
                per_row[m][r].append((rng.choice(cols), perf_word(rng, values)))
        return per_row

    top = 1 << 32
    build_job(case, p, rows, top, rows_on(top, [top - 1, top - 2, top - 3, 1 << 31, (1 << 31) - 1, 0]),
              table_len=8)
    per_row = rows_on(top - 1, [top - 2, top - 3, top - 4])
    per_row[1][9].append((top - 1, small_word(3)))
    build_job(case, p, rows, top - 1, per_row, table_len=8)
    per_row = rows_on(33, [32, 31, 30])
    per_row[2][5].append((33, table_word(2)))
    build_job(case, p, rows, 33, per_row, table_len=8)
    per_row = rows_on(33, [32, 0])
    build_job(case, p, rows, 33, per_row, table_len=8, check=1)
    empty = [[[] for _ in range(6)] for _ in range(3)]
    build_job(case, p, 6, 0, empty, table_len=8)
    empty[0][2] = [(0, small_word(1))]
    build_job(case, p, 6, 0, empty, table_len=8)


def sc_coef_extremes(case, args):
    """Small coefficients at both ends of their range and tables of p - 1 against elements
    next to 0 and p, on the smallest and largest odd moduli of 64 and 255 bits."""
    default_latency(case)
    rng = case.rng
    moduli = [(1 << 63) + 1, (1 << 64) - 1, (1 << 254) + 1, (1 << 255) - 1]
    small = [-(1 << 30), (1 << 30) - 1, -1, 1, 0, -2, 1 << 29]
    rows, wit_len = 32, 16
    for index, p in enumerate(moduli):
        case.contexts[index] = p
        elems = [0, 1, 2, p - 1, p - 2, (p - 1) // 2, (p + 1) // 2, p - (1 << 30)]
        witness = {c: elems[c % len(elems)] if c < 12 else rand_elem(rng, p) for c in range(wit_len)}
        table = {0: p - 1, 1: 1, 2: 0, 3: (p + 1) // 2, 4: p - 2, 5: rand_elem(rng, p)}
        per_row = [[], [], []]
        for m in range(3):
            for r in range(rows):
                kind = r % 4
                if kind == 0:
                    # many large products in one sum
                    row = [(c, small_word(small[(r + k) % 2])) for k, c in enumerate([3, 4, 7, 3, 4, 3] * 6)]
                elif kind == 1:
                    row = [(rng.randrange(wit_len), small_word(rng.choice(small))) for _ in range(8)]
                elif kind == 2:
                    row = [(rng.randrange(wit_len), table_word(rng.randrange(6))) for _ in range(8)]
                else:
                    # products that cancel to 0
                    col = rng.randrange(wit_len)
                    row = [(col, small_word(-(1 << 30))), (col, small_word((1 << 30) - 1)), (col, small_word(1)),
                           (3, table_word(0)), (3, small_word(1))]
                rng.shuffle(row)
                per_row[m].append(row)
        build_job(case, p, rows, wit_len, per_row, table_len=6, ctx_index=index, mont=index % 2,
                  check=1, witness=witness, table=table)


def sc_rows_max(case, args):
    """Jobs of 2^32 - 1 rows, ended by an abort or by an error, and a short job whose row pointers
    hold entry indices above 2^32. Pointers of the long jobs are stored for the first rows only,
    far more than the engine can fetch ahead of a held output."""
    default_latency(case)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    case.flow = "rows_max"
    case.galois = False
    stored = 1 << 16
    values = list(range(16))
    for error_row in (None, 50):
        per_row = random_rows(case, 300, 512, [0, 1, 2], 0.25, values)
        if error_row is not None:
            per_row[1][error_row].append((600, small_word(1)))
        for m in range(3):
            per_row[m] += [[] for _ in range(stored - 300)]
        job = build_job(case, p, stored, 512, per_row, table_len=16)
        job.rows = (1 << 32) - 1
    per_row = random_rows(case, 40, 512, [1, 2], 0.25, values)
    job = build_job(case, p, 40, 512, per_row, table_len=16)
    for mat, first in zip(job.matrices, [(1 << 33) + 3, 1 << 36, (1 << 40) + 12345]):
        mat.rebase(first)

    # the entries stay where they are, so their base moves up to keep the descriptor's base positive
    def lift():
        for mat in job.matrices:
            mat.entry_base += 1 << 44
    case.after_place = lift


def line_range(start, size):
    return range(start & ~63, start + max(size, 1), 64)


def sc_unaligned(case, args):
    """Bases with every bit below their alignment set, one kind of base per job."""
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    values = list(range(24))
    for low_bits in ({"witness": 63}, {"table": 17}, {"ptr0": 7, "ptr1": 4, "ptr2": 3},
                     {"ent0": 1, "ent1": 6, "ent2": 5}):
        per_row = random_rows(case, 40, 300, [0, 1, 3, 5], 0.3, values)
        job = build_job(case, p, 40, 300, per_row, table_len=24)
        job.low_bits = low_bits


def exokay_lines(case, job):
    """Answer every read of the job with EXOKAY."""
    for mat in job.matrices:
        for line in line_range(mat.ptr_base, 8 * len(mat.indptr)):
            case.err_lines[(0, line)] = EXOKAY
        for line in line_range(mat.entry_base, 8 * len(mat.indices)):
            case.err_lines[(0, line)] = EXOKAY
    for col in job.witness:
        case.err_lines[(1, (job.witness_base + 32 * col) & ~63)] = EXOKAY
    for idx in job.table:
        case.err_lines[(0, (job.table_base + 32 * idx) & ~63)] = EXOKAY


def sc_same_row(case, args):
    """Two causes on one row: in one entry, in two entries of different matrices, and a pointer
    error beside an entry error."""
    case.knob(lat_min0=50, lat_max0=300, lat_min1=50, lat_max1=300, reorder=1, interleave=1)
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len, table_len = 32, 128, 40
    injects = []

    # the random entries stay below column 96, so that columns 96 and up belong to the errors
    def job_with(edit, inject=None):
        per_row = random_rows(case, rows, 96, [1, 2], 0.25, list(range(0, 30)))
        edit(per_row)
        job = build_job(case, p, rows, wit_len, per_row, table_len=table_len)
        if inject:
            injects.append(lambda: inject(job))
        return job

    # table index and column both out of range in one entry
    job_with(lambda pr: pr[0][7].append((wit_len + 2, table_word(table_len + 3))))
    # table SLVERR in A, column range in C, same row
    def two_matrices(pr):
        pr[0][10].append((3, table_word(33)))
        pr[2][10].append((wit_len + 1, small_word(2)))
    job_with(two_matrices, lambda job: case.err_lines.__setitem__((0, (job.table_base + 32 * 33) & ~63), SLVERR))
    # table DECERR and witness SLVERR in one entry
    job_with(lambda pr: pr[1][18].append((100, table_word(35))),
             lambda job: (case.err_lines.__setitem__((0, (job.table_base + 32 * 35) & ~63), DECERR),
                          case.err_lines.__setitem__((1, (job.witness_base + 32 * 100) & ~63), SLVERR)))
    # pointer order in B and a column error in A on row 12, table range in C on row 0 of the next job
    pointer_job = job_with(lambda pr: pr[0][12].append((wit_len + 7, small_word(1))))
    mat = pointer_job.matrices[1]
    if mat.indptr[12] == 0:
        mat.shift(2)
    mat.indptr[13] = mat.indptr[12] - 1
    row0_job = job_with(lambda pr: pr[2][0].append((4, table_word(table_len))))
    mat = row0_job.matrices[0]
    mat.shift(3)
    mat.indptr[1] = mat.indptr[0] - 2
    case.after_place = lambda: [f() for f in injects]


def sc_context_switch(case, args):
    """Queued jobs on all four contexts in turn, on the same witness columns and table indices at
    other addresses, with an error job and an empty job between them. Every read of the odd jobs
    answers EXOKAY, and job 7 also meets a DECERR among them."""
    default_latency(case)
    rng = case.rng
    moduli = [BLS12_381_R, P64, odd_modulus(rng, 200), (1 << 63) + 1]
    for index, p in enumerate(moduli):
        case.contexts[index] = p
    rows, wit_len, table_len = 60, 96, 12
    values = list(range(table_len))
    exokay_jobs = []
    for k in range(10):
        index = k % 4
        p = moduli[index]
        if k == 5:
            build_job(case, p, 0, wit_len, [[], [], []], table_len=table_len, ctx_index=index, check=1)
            continue
        # random columns stay below 90, so that column 93 belongs to the DECERR of job 7
        per_row = random_rows(case, rows, 90, [1, 2, 4], 0.4, values)
        if k == 3:
            per_row[1][40].append((wit_len + 1, small_word(1)))
        if k == 7:
            per_row[0][30].append((93, small_word(3)))
        job = build_job(case, p, rows, wit_len, per_row, table_len=table_len, ctx_index=index,
                        mont=k % 2, check=(k // 2) % 2)
        if k % 2:
            exokay_jobs.append(job)
        if k == 7:
            decerr_job = job

    def responses():
        for job in exokay_jobs:
            exokay_lines(case, job)
        case.err_lines[(1, (decerr_job.witness_base + 32 * 93) & ~63)] = DECERR
    case.after_place = responses
    case.flow = "queued"


def sc_counters(case, args):
    """Jobs whose counters the testbench can work out: repeated columns and table indices, output
    backpressure, an error job and an empty job."""
    default_latency(case)
    case.knob(arready_pct=80, sink_pct=60)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    case.contexts[1] = P64
    case.flow = "regs_counters"
    values = list(range(10))
    per_row = random_rows(case, 120, 64, [1, 3, 5], 0.3, values)
    build_job(case, p, 120, 64, per_row, table_len=10)
    per_row = random_rows(case, 80, 4096, [2, 4], 0.5, values)
    build_job(case, P64, 80, 4096, per_row, table_len=10, ctx_index=1, mont=0)
    per_row = random_rows(case, 60, 64, [1, 2], 0.3, values)
    per_row[2][45].append((70, small_word(1)))
    build_job(case, p, 60, 64, per_row, table_len=10)
    build_job(case, p, 0, 64, [[], [], []], table_len=10)
    per_row = random_rows(case, 30, 16, [2], 0.0, [])
    build_job(case, p, 30, 16, per_row)


def sc_file(case, args):
    """A hand-written case: see the files in dv/tests/cases."""
    default_latency(case)
    text = pathlib.Path(args.file).read_text().splitlines()
    p, mont, rows, wit_len, table_len, check = BLS12_381_R, 1, 0, 0, 0, 0
    witness, table = {}, {}
    per_row = [[], [], []]
    for line in text:
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, vals = words[0], words[1:]
        if key == "modulus":
            p = {"bls12_381_r": BLS12_381_R, "p64": P64}.get(vals[0]) or int(vals[0], 0)
        elif key == "domain":
            mont = 1 if vals[0] == "montgomery" else 0
        elif key == "check":
            check = int(vals[0])
        elif key == "witness":
            witness = {c: int(v, 0) % p for c, v in enumerate(vals)}
            wit_len = len(vals)
        elif key == "table":
            table = {i: int(v, 0) % p for i, v in enumerate(vals)}
            table_len = len(vals)
        elif key in ("a", "b", "c"):
            m = "abc".index(key)
            row = []
            for item in vals[1:]:
                col, coef = item.split(":")
                word = table_word(int(coef[1:])) if coef.startswith("t") else small_word(int(coef))
                row.append((int(col), word))
            r = int(vals[0])
            while len(per_row[m]) <= r:
                per_row[m].append([])
            per_row[m][r] = row
            rows = max(rows, r + 1)
        elif key == "rows":
            rows = max(rows, int(vals[0]))
        else:
            raise SystemExit(f"{args.file}: unknown key {key}")
    for m in range(3):
        per_row[m] += [[] for _ in range(rows - len(per_row[m]))]
    case.contexts[0] = p
    build_job(case, p, rows, wit_len, per_row, table_len=table_len, mont=mont, check=check,
              witness=witness, table=table)


# INTERFACE CLAUSES

def sc_iface_errors(case, args):
    """One job for each error code, a clean job, and a long job that the flow aborts."""
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    case.flow = "iface_error_irq"
    injects = []
    for kind in ERROR_KINDS:
        _, inject = make_error_job(case, kind, 13, 32)
        injects.append(inject)
    values = list(range(0, 40, 2))
    build_job(case, p, 32, 256, random_rows(case, 32, 240, [1, 2, 3], 0.25, values), table_len=48)
    build_job(case, p, 300, 256, random_rows(case, 300, 240, [1, 2, 3], 0.25, values), table_len=48)
    case.after_place = lambda: [f() for f in injects]


def sc_iface_irq_race(case, args):
    """A job of one row that ends on a column error at once, then a clean job and a job that
    ends on a column error near its end, under fixed latency so that each run of a job takes
    the same number of cycles."""
    latency = args.latency
    case.knob(lat_min0=latency, lat_max0=latency, lat_min1=latency, lat_max1=latency, reorder=0,
              interleave=0)
    p = BLS12_381_R
    case.contexts[0] = p
    case.flow = "iface_irq_race"
    build_job(case, p, 1, 64, [[[(70, small_word(1))]], [[]], [[]]])
    values = list(range(16))
    build_job(case, p, 24, 64, random_rows(case, 24, 64, [1, 2, 3], 0.25, values), table_len=16)
    per_row = random_rows(case, 24, 64, [1, 2, 3], 0.25, values)
    per_row[1][20].append((64 + 5, small_word(1)))
    build_job(case, p, 24, 64, per_row, table_len=16)


def sc_iface_strobe(case, args):
    """A long clean job, a job that fails its check and a job that ends on a column error."""
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    case.flow = args.flow
    values = list(range(16))
    build_job(case, p, 300, 256, random_rows(case, 300, 256, [1, 2, 3], 0.25, values), table_len=16)
    job = build_job(case, p, 16, 48, sat_rows(case, 16, 32, 1, []), check=1)
    satisfy(case, job, 32, fail_rows=(6,))
    per_row = random_rows(case, 16, 64, [1, 2], 0.0, [])
    per_row[2][9].append((64 + 3, small_word(1)))
    build_job(case, p, 16, 64, per_row)


def moduli_rows(case, rows, width, values):
    """A and B rows on columns below width with extreme small and table coefficients, and C row r
    on its own column width + r."""
    rng = case.rng
    small = [-(1 << 30), (1 << 30) - 1, -1, 1, -2]
    per_row = [[], [], []]
    for m in range(2):
        for _ in range(rows):
            row = []
            for _ in range(rng.choice([1, 2, 3])):
                col = rng.randrange(width)
                if rng.random() < 0.35:
                    row.append((col, table_word(rng.choice(values))))
                elif rng.random() < 0.5:
                    row.append((col, small_word(rng.choice(small))))
                else:
                    row.append((col, small_word(rng.randrange(-(1 << 30), 1 << 30))))
            per_row[m].append(row)
    per_row[2] = [[(width + r, small_word(1))] for r in range(rows)]
    return per_row


def sc_iface_moduli(case, args):
    """Moduli of the given bit lengths in both domains with the check enabled, with elements and
    table values next to 0, p and the 64-bit limb boundaries."""
    default_latency(case)
    rng = case.rng
    widths = [int(w) for w in args.widths.split(",")]
    assert len(widths) == 3
    moduli = [odd_modulus(rng, n) for n in widths] + [(1 << widths[1]) - 1]
    rows, width, table_len = 24, 16, 8
    for index, p in enumerate(moduli):
        case.contexts[index] = p
        limbs = [(1 << (64 * k)) % p for k in range(1, 4)] + [((1 << (64 * k)) - 1) % p for k in range(1, 4)]
        edges = [0, 1, p - 1, p - 2, (p + 1) // 2, 1 << (p.bit_length() - 1)] + limbs
        witness = {c: edges[c] if c < len(edges) else rand_elem(rng, p) for c in range(width)}
        table = {t: [p - 1, 1, limbs[0], limbs[3]][t] if t < 4 else rand_elem(rng, p) for t in range(table_len)}
        for mont in (1, 0):
            per_row = moduli_rows(case, rows, width, list(range(table_len)))
            job = build_job(case, p, rows, width + rows, per_row, table_len=table_len, ctx_index=index,
                            mont=mont, check=1, witness=witness, table=table)
            satisfy(case, job, width, fail_rows=(17,) if mont else ())


SHARED_ROWS = 48
SHARED_BASE_ROW = 30  # base row that holds the failing data


def shared_job(case, p, offsets, kind):
    """A, B and C read one pointer array and one entry array, matrix m starting at base row
    offsets[m], so that one base row is row 30 - offset of every matrix. Each base row holds
    exactly one 64-byte beat of entries."""
    rng = case.rng
    base_rows = SHARED_ROWS + max(offsets)
    values = list(range(0, 40, 2))
    base = []
    for r in range(base_rows):
        row = [(rng.randrange(240), table_word(rng.choice(values)) if rng.random() < 0.25
                else small_word(rng.randrange(-1000, 1000))) for _ in range(8)]
        base.append(row)
    if kind == "witness":
        base[SHARED_BASE_ROW][3] = (250, small_word(5))
    elif kind == "table":
        base[SHARED_BASE_ROW][5] = (17, table_word(44))
    job = build_job(case, p, base_rows, 256, [base, base, base], table_len=48)
    job.rows = SHARED_ROWS
    for mat, offset in zip(job.matrices, offsets):
        mat.indptr = mat.indptr[offset:offset + SHARED_ROWS + 1]

    def relocate():
        ptr, ent = job.matrices[0].ptr_base, job.matrices[0].entry_base
        for mat, offset in zip(job.matrices, offsets):
            mat.ptr_base = ptr + 8 * offset
            mat.entry_base = ent
        if kind == "pointer":
            # pointers 32 to 39, needed by rows 31 - offset to 39 - offset of each matrix
            case.err_lines[(0, ptr + 64 * 4)] = SLVERR
        elif kind == "entry":
            case.err_lines[(0, ent + 64 * SHARED_BASE_ROW)] = DECERR
        elif kind == "witness":
            case.err_lines[(1, (job.witness_base + 32 * 250) & ~63)] = SLVERR
        elif kind == "table":
            case.err_lines[(0, (job.table_base + 32 * 44) & ~63)] = DECERR
    return relocate


def sc_iface_shared_fail(case, args):
    """A failing pointer beat, entry beat, witness read and table read, each needed by rows of
    A, B and C, with the lowest of those rows in a different matrix in each job, then the same
    sharing without an error."""
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    moves = []
    plan = [((10, 18, 0), "pointer"), ((0, 10, 18), "entry"), ((18, 0, 10), "witness"),
            ((10, 0, 18), "table"), ((18, 10, 0), None)]
    for offsets, kind in plan:
        moves.append(shared_job(case, p, offsets, kind))
    case.after_place = lambda: [f() for f in moves]


def sc_iface_top_address(case, args):
    """Every base in the top 16 MiB of the address space, with the array named by --top ending
    at 2^64 and its last burst ending just below it."""
    default_latency(case)
    rng = case.rng
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len, table_len = 40, 1024, 64
    values = list(range(table_len))
    per_row = random_rows(case, rows, wit_len, [1, 2, 4], 0.3, values)
    # the last witness element, the last table index and a last entry in every matrix
    per_row[0][3].append((wit_len - 1, small_word(-3)))
    per_row[1][rows - 1].append((wit_len - 2, table_word(table_len - 1)))
    for m in range(3):
        per_row[m][rows - 1].append((rng.randrange(wit_len), table_word(table_len - 1)))
    job = build_job(case, p, rows, wit_len, per_row, table_len=table_len)
    top = 1 << 64

    def relocate():
        m = job.matrices
        arrays = {"pointers": [(mat, "ptr_base", 8 * len(mat.indptr)) for mat in m],
                  "entries": [(mat, "entry_base", 8 * len(mat.indices)) for mat in reversed(m)],
                  "witness": [(job, "witness_base", 32 * wit_len)],
                  "table": [(job, "table_base", 32 * table_len)]}
        order = arrays[args.top] + [a for name, group in arrays.items() if name != args.top for a in group]
        cursor = top
        for obj, field, size in order:
            base = (cursor - size) & ~63 if cursor != top else cursor - size
            setattr(obj, field, base)
            cursor = (base - 4096 - 64 * rng.randrange(16)) & ~63
        assert cursor >= top - (1 << 24)
    case.after_place = relocate



def sc_iface_top_end(case, args):
    """One array of a job placed --slack bytes below 2^64, with every other array at its usual
    place, and an odd witness and table length."""
    default_latency(case)
    p = BLS12_381_R
    case.contexts[0] = p
    rows, wit_len, table_len = 40, 1023, 63
    per_row = random_rows(case, rows, wit_len, [1, 2], 0.3, list(range(table_len)))
    per_row[2][rows - 1].append((wit_len - 1, table_word(table_len - 1)))
    job = build_job(case, p, rows, wit_len, per_row, table_len=table_len)
    top = 1 << 64

    def relocate():
        if args.top == "pointers":
            mat = job.matrices[0]
            mat.ptr_base = top - args.slack - 8 * len(mat.indptr)
        elif args.top == "entries":
            mat = job.matrices[2]
            mat.entry_base = top - args.slack - 8 * len(mat.indices)
        elif args.top == "witness":
            job.witness_base = (top - args.slack - 32 * wit_len) & ~63
        else:
            job.table_base = top - args.slack - 32 * table_len
    case.after_place = relocate

SCENARIOS = {
    "basic": sc_basic, "empty": sc_empty, "dup_column": sc_dup_column, "long_row": sc_long_row,
    "neg_one_zero": sc_neg_one_zero, "dr3": sc_dr3, "errors": sc_errors, "two_errors": sc_two_errors,
    "modulus": sc_modulus, "domains": sc_domains, "rows_zero": sc_rows_zero,
    "check_fail": sc_check_fail, "dr1": sc_dr1, "dr2": sc_dr2, "dr4": sc_dr4, "stride": sc_stride,
    "dr8": sc_dr8, "random": sc_random, "flow": sc_flow, "perf": sc_perf, "file": sc_file,
    "rate": sc_rate, "line_race": sc_line_race, "table_limit": sc_table_limit,
    "witness_limit": sc_witness_limit, "coef_extremes": sc_coef_extremes, "rows_max": sc_rows_max,
    "unaligned": sc_unaligned, "same_row": sc_same_row, "context_switch": sc_context_switch,
    "counters": sc_counters, "coef_miss_stress": sc_coef_miss_stress,
    "iface_errors": sc_iface_errors, "iface_irq_race": sc_iface_irq_race,
    "iface_strobe": sc_iface_strobe, "iface_moduli": sc_iface_moduli,
    "iface_shared_fail": sc_iface_shared_fail, "iface_top_address": sc_iface_top_address,
    "iface_top_end": sc_iface_top_end,
    "ring_kill": sc_ring_kill, "coef_bypass": sc_coef_bypass, "fill_wait": sc_fill_wait, "woken_stream": sc_woken_stream,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--where", default="mid")
    parser.add_argument("--bits", type=int, default=255)
    parser.add_argument("--rows", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--latency", type=int, default=60)
    parser.add_argument("--flow", default="")
    parser.add_argument("--workload", default="mixed")
    parser.add_argument("--queued", action="store_true")
    parser.add_argument("--file")
    parser.add_argument("--entries", type=int, default=4096)
    parser.add_argument("--window", action="store_true")
    parser.add_argument("--target", type=int, default=0, help="rate target in thousandths, instead of the workload's")
    parser.add_argument("--widths", default="64,65,127", help="three modulus bit lengths")
    parser.add_argument("--top", default="entries", choices=["entries", "pointers", "witness", "table"])
    parser.add_argument("--slack", type=int, default=0, help="bytes between the array's end and 2^64")
    parser.add_argument("--knob", action="append", default=[], help="name=value override")
    args = parser.parse_args()

    case = Case(args.seed)
    case.after_place = None
    SCENARIOS[args.scenario](case, args)
    for item in args.knob:
        name, _, value = item.partition("=")
        case.knobs[name] = int(value)
    allocate(case)
    if case.after_place:
        case.after_place()
    write_case(case, pathlib.Path(args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
