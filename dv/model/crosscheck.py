#!/usr/bin/env python3
"""Second implementation of the fixed-point algorithm, compared with the C model through its DPI layer."""

import argparse
import ctypes
import os
import random
import sys
from functools import reduce

LIMIT = 511
LANES = 121
MAX_ENGINES = 4
DEFAULT_ENGINES = 3
DER_CPASS_COUNT, DER_CPASS_TYPE, DER_CPASS_ENTRY, DER_CPASS_ROW1, DER_CPASS_ROW2 = 16, 17, 18, 19, 20


# ARITHMETIC

def sat(x, limit=LIMIT):
    return max(-limit, min(limit, x))


def corr(t):
    t = abs(t)
    for bound, value in ((0, 6), (2, 5), (4, 4), (8, 3), (12, 2), (21, 1)):
        if t <= bound:
            return value
    return 0


def boxplus(a, b):
    sign = -1 if (a < 0) != (b < 0) else 1
    return sat(sign * min(abs(a), abs(b)) + corr(a + b) - corr(a - b))


def maxstar(x, y):
    return max(x, y) + corr(x - y)


def join(x, y):
    if x is None:
        return y
    if y is None:
        return x
    return boxplus(x, y)


def left_fold(values):
    return reduce(join, values, None)


def right_fold(values):
    # B_k = v_(k+1) boxplus B_(k+1)
    return reduce(lambda acc, v: join(v, acc), reversed(values), None)


def signed(x, syndrome):
    x = LIMIT if x is None else x
    return -x if syndrome else x


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# CONFIGURATION FROM THE REGISTER WRITES

class Config:
    def __init__(self, writes):
        reg = dict(writes)
        geometry = reg.get(0x00C, 0)
        self.l, self.m = geometry & 0xF, (geometry >> 4) & 0xF
        self.rows, self.cols = (geometry >> 8) & 7, (geometry >> 12) & 0xF
        decode = reg.get(0x010, 0)
        self.cap, self.alpha, self.layered = decode & 0xFF, (decode >> 8) & 0xF, (decode >> 16) & 1
        self.size = self.l * self.m
        self.slots = []
        for r in range(self.rows):
            d = reg.get(0x020 + 4 * r, 0) & 0xF
            self.slots.append([(reg.get(0x100 + 0x20 * r + 4 * k, 0) & 7,
                                (reg.get(0x100 + 0x20 * r + 4 * k, 0) >> 4) & 0xF,
                                (reg.get(0x100 + 0x20 * r + 4 * k, 0) >> 8) & 0xF) for k in range(d)])
        self.prior = [max(-LIMIT, sext(reg.get(0x040 + 4 * c, 0), 10)) for c in range(self.cols)]
        self.types = []
        for t in range(reg.get(0x014, 0) & 0x1F):
            word, weight = reg.get(0x200 + 8 * t, 0), reg.get(0x204 + 8 * t, 0)
            r1, r2 = word & 3, (word >> 2) & 3
            s1a, s1b, s2a, s2b = [(word >> shift) & 7 for shift in (4, 8, 12, 16)]
            _, ax, ay = self.slots[r1][s1a]
            _, bx, by = self.slots[r2][s2a]
            self.types.append({"r1": r1, "r2": r2, "pair1": (s1a, s1b), "pair2": (s2a, s2b),
                               "delta": ((ax - bx) % self.l, (ay - by) % self.m),
                               "w_rem": sext(weight, 6), "w_pair": sext(weight >> 8, 6)})
        named = {t["r1"] for t in self.types} | {t["r2"] for t in self.types}
        self.passes = [("plain", r) for r in range(self.rows) if r not in named]
        self.passes += [("cluster", t) for t in range(len(self.types))]

    def column(self, row, pos, slot):
        c, a, b = self.slots[row][slot]
        i, j = divmod(pos, self.m)
        return c * self.size + ((i + a) % self.l) * self.m + (j + b) % self.m

    def moved(self, pos, delta):
        i, j = divmod(pos, self.m)
        return ((i + delta[0]) % self.l) * self.m + (j + delta[1]) % self.m


# COMMIT RULES, from the register values alone

def fold_of(l, m, lanes):
    """S = l / G for the largest divisor G of l with G * m <= lanes."""
    groups = max((g for g in range(1, l + 1) if l % g == 0 and g * m <= lanes), default=0)
    return l // groups if groups else 0


def cluster_passes(pairs, engines, layered):
    """Types in index order; a type joins the open pass when it has the same
    ordered row pair and the pass has room, otherwise it opens a new one."""
    passes = []
    for t, pair in enumerate(pairs):
        if passes and not layered and passes[-1]["rows"] == pair and len(passes[-1]["types"]) < engines:
            passes[-1]["types"].append(t)
        else:
            passes.append({"rows": pair, "types": [t]})
    return passes


def pass_table(passes, plain, fold):
    """Rows and (type, entry base) of every engine slot of every pass, (-1, -1)
    for an idle engine. Engine 0 counts plain rows and cluster passes, every
    other engine only its own passes."""
    words = 8 * fold
    table = []
    for c, cluster in enumerate(passes):
        engines = []
        for e in range(MAX_ENGINES):
            if e >= len(cluster["types"]):
                engines.append((-1, -1))
            elif e == 0:
                engines.append((cluster["types"][0], (plain + c) * words))
            else:
                own = sum(1 for earlier in passes[:c] if len(earlier["types"]) > e)
                engines.append((cluster["types"][e], own * words))
        table.append((cluster["rows"], engines))
    return table


def commit(reg, engines, lanes=LANES):
    """Commit code and, on success, the cluster pass table with entry bases."""
    geometry = reg.get(0x00C, 0)
    l, m = geometry & 0xF, (geometry >> 4) & 0xF
    rows, cols = (geometry >> 8) & 7, (geometry >> 12) & 0xF
    layered = (reg.get(0x010, 0) >> 16) & 1
    count = reg.get(0x014, 0) & 0x1F

    if not (1 <= l <= 12 and 1 <= m <= 12) or fold_of(l, m, lanes) not in (1, 2):
        return 1, None
    fold = fold_of(l, m, lanes)
    if not (1 <= rows <= 4 and 1 <= cols <= 8):
        return 2, None
    if cols * l * m > 288 or rows * l * m > 144:
        return 3, None

    weight = [reg.get(0x020 + 4 * r, 0) & 0xF for r in range(rows)]
    if any(not 1 <= d <= 8 for d in weight):
        return 4, None
    slot = [[((reg.get(0x100 + 0x20 * r + 4 * k, 0)) & 7, (reg.get(0x100 + 0x20 * r + 4 * k, 0) >> 4) & 0xF,
              (reg.get(0x100 + 0x20 * r + 4 * k, 0) >> 8) & 0xF) for k in range(weight[r])] for r in range(rows)]
    if any(b >= cols or x >= l or y >= m for row in slot for b, x, y in row):
        return 4, None
    if any(len(set(row)) != len(row) for row in slot):
        return 5, None
    if any(sum(1 for b, _, _ in row if b == c) > 3 for row in slot for c in range(cols)):
        return 6, None
    if any(sum(1 for row in slot for b, _, _ in row if b == c) > 4 for c in range(cols)):
        return 7, None

    # Types past the sixteenth have no registers, and each counts as a pass of engine 0.
    words = [reg.get(0x200 + 8 * t, 0) for t in range(min(count, 16))]
    pairs = [(w & 3, (w >> 2) & 3) for w in words]
    plain = sum(1 for r in range(rows) if all(r not in pair for pair in pairs))
    passes = cluster_passes(pairs, engines, layered)
    if cols * fold > 8 or rows * fold > 4:
        return 8, None
    if (plain + len(passes) + max(0, count - 16)) * 8 * fold > 256:
        return 8, None
    for e in range(1, engines):
        if sum(1 for p in passes if len(p["types"]) > e) * 8 * fold > (16 // (e + 1)) * 16:
            return 8, None
    if count > 16:
        return 9, None

    def offset(r1, k1, r2, k2):
        (_, x1, y1), (_, x2, y2) = slot[r1][k1], slot[r2][k2]
        return (x1 - x2) % l, (y1 - y2) % m

    types = []
    for w in words:
        r1, r2 = w & 3, (w >> 2) & 3
        s1a, s1b, s2a, s2b = [(w >> shift) & 7 for shift in (4, 8, 12, 16)]
        if r1 >= rows or r2 >= rows or max(s1a, s1b) >= weight[r1] or max(s2a, s2b) >= weight[r2]:
            return 10, None
        if s1a == s1b or s2a == s2b:
            return 10, None
        if slot[r1][s1a][0] != slot[r2][s2a][0] or slot[r1][s1b][0] != slot[r2][s2b][0]:
            return 10, None
        delta = offset(r1, s1a, r2, s2a)
        if delta != offset(r1, s1b, r2, s2b) or (r1 == r2 and delta == (0, 0)):
            return 10, None
        types.append((r1, r2, frozenset({(s1a, s2a), (s1b, s2b)}), delta))
    for r1, r2, named, delta in types:
        shared = {(k1, k2) for k1 in range(weight[r1]) for k2 in range(weight[r2])
                  if slot[r1][k1][0] == slot[r2][k2][0] and offset(r1, k1, r2, k2) == delta}
        if shared != named:
            return 11, None
    for t, (r1, r2, named, _) in enumerate(types):
        mirror = (r2, r1, frozenset((b, a) for a, b in named))
        if any((u[0], u[1], u[2]) in ((r1, r2, named), mirror) for u in types[:t]):
            return 12, None

    return 0, pass_table(passes, plain, fold)


# ONE PASS: a list of (role, position, slot, column, new message, weight)

def plain_pass(cfg, row, post, old, syndrome):
    out = []
    for pos in range(cfg.size):
        cols = [cfg.column(row, pos, k) for k in range(len(cfg.slots[row]))]
        v = [sat(post[c] - old.get((0, pos, k), 0)) for k, c in enumerate(cols)]
        s = syndrome[row * cfg.size + pos]
        for k, c in enumerate(cols):
            out.append((0, pos, k, c, signed(join(left_fold(v[:k]), right_fold(v[k + 1:])), s), 16))
    return out


def cluster_pass(cfg, t, post, old, syndrome):
    ty = cfg.types[t]
    r1, r2 = ty["r1"], ty["r2"]
    rem1 = [k for k in range(len(cfg.slots[r1])) if k not in ty["pair1"]]
    rem2 = [k for k in range(len(cfg.slots[r2])) if k not in ty["pair2"]]
    out = []
    for p in range(cfg.size):
        q = cfg.moved(p, ty["delta"])
        s1, s2 = syndrome[r1 * cfg.size + p], syndrome[r2 * cfg.size + q]
        v1 = {k: sat(post[cfg.column(r1, p, k)] - old.get((0, p, k), 0)) for k in range(len(cfg.slots[r1]))}
        v2 = {k: sat(post[cfg.column(r2, q, k)] - old.get((1, q, k), 0)) for k in rem2}
        in1, in2 = [v1[k] for k in rem1], [v2[k] for k in rem2]
        l1, l2 = signed(left_fold(in1), s1), signed(left_fold(in2), s2)
        va, vb = v1[ty["pair1"][0]], v1[ty["pair1"][1]]
        parity = sat(maxstar(0, -(va + vb)) - maxstar(-vb, -va))
        x, v = sat(parity + l1), sat(parity + l2)
        for n, k in enumerate(rem1):
            inner = join(left_fold(in1[:n]), right_fold(in1[n + 1:]))
            out.append((0, p, k, cfg.column(r1, p, k), signed(join(inner, v), s1), ty["w_rem"]))
        for n, k in enumerate(rem2):
            inner = join(left_fold(in2[:n]), right_fold(in2[n + 1:]))
            out.append((1, q, k, cfg.column(r2, q, k), signed(join(inner, x), s2), ty["w_rem"]))
        w = l1 + l2
        d01, d10, d11 = vb + w, va + w, va + vb
        out.append((0, p, ty["pair1"][0], cfg.column(r1, p, ty["pair1"][0]),
                    sat(maxstar(0, -d01) - maxstar(-d10, -d11) - va), ty["w_pair"]))
        out.append((0, p, ty["pair1"][1], cfg.column(r1, p, ty["pair1"][1]),
                    sat(maxstar(0, -d10) - maxstar(-d01, -d11) - vb), ty["w_pair"]))
    return out


# DECODE

def decode(cfg, syndrome, abort_at=-1):
    columns = cfg.cols * cfg.size
    lam = [cfg.prior[c // cfg.size] for c in range(columns)]
    stored = [dict() for _ in cfg.passes]

    def residual(post):
        hard = [int(x < 0) for x in post]
        weight = 0
        for r in range(cfg.rows):
            for pos in range(cfg.size):
                parity = sum(hard[cfg.column(r, pos, k)] for k in range(len(cfg.slots[r]))) & 1
                weight += parity ^ syndrome[r * cfg.size + pos]
        return hard, weight

    def run(index, post, acc, layered):
        kind, which = cfg.passes[index]
        old = stored[index]
        edges = (plain_pass if kind == "plain" else cluster_pass)(cfg, which, post, old, syndrome)
        for role, pos, k, column, new, weight in edges:
            previous = old.get((role, pos, k), 0)
            mu = sat(new + ((cfg.alpha * (previous - new) + 8) >> 4))
            acc[column] += sat((weight * mu + 8) >> 4)
            if layered:
                acc[column] -= sat((weight * previous + 8) >> 4)
            old[(role, pos, k)] = mu

    post = list(lam)
    hard, weight = residual(post)
    osc = [0] * columns
    t = 0
    while weight and t < cfg.cap and t != abort_at:
        t += 1
        if cfg.layered:
            for index in range(len(cfg.passes)):
                acc = list(post)
                run(index, post, acc, True)
                post = acc
        else:
            acc = list(lam)
            for index in range(len(cfg.passes)):
                run(index, post, acc, False)
            post = acc
        previous = hard
        hard, weight = residual(post)
        osc = [min(15, o + (h != p)) for o, h, p in zip(osc, hard, previous)]
    aborted = int(weight != 0 and t == abort_at)
    return {"iterations": t, "residual": weight, "converged": int(weight == 0), "aborted": aborted,
            "hard": hard, "post": post, "osc": osc}


# C MODEL THROUGH THE DPI LAYER

def load_library(path):
    lib = ctypes.CDLL(path)
    lib.ajk_dpi_res_beat.restype = ctypes.c_uint64
    lib.ajk_dpi_set_error.argtypes = [ctypes.c_int, ctypes.c_uint64]
    lib.ajk_dpi_reg_write.argtypes = [ctypes.c_uint, ctypes.c_uint, ctypes.c_uint, ctypes.c_int]
    lib.ajk_dpi_load_case.argtypes = [ctypes.c_char_p]
    lib.ajk_dpi_reset.argtypes = [ctypes.c_int] * 4
    lib.ajk_dpi_derived.argtypes = [ctypes.c_int, ctypes.c_int]
    return lib


def read_case(path):
    writes, expect_error = [], 0
    with open(path) as f:
        for line in f:
            fields = line.split("#")[0].split()
            if fields and fields[0] == "write":
                writes.append((int(fields[1], 16), int(fields[2], 16)))
            if fields and fields[0] == "expect_error":
                expect_error = int(fields[1])
    return writes, expect_error


def model_table(lib):
    """The cluster pass table that the C model reports through the DPI layer."""
    table = []
    for c in range(lib.ajk_dpi_derived(DER_CPASS_COUNT, 0)):
        rows = (lib.ajk_dpi_derived(DER_CPASS_ROW1, c), lib.ajk_dpi_derived(DER_CPASS_ROW2, c))
        table.append((rows, [(lib.ajk_dpi_derived(DER_CPASS_TYPE, c * 4 + e),
                              lib.ajk_dpi_derived(DER_CPASS_ENTRY, c * 4 + e)) for e in range(MAX_ENGINES)]))
    return table


def check_commits(lib, path, writes):
    """Commit codes and pass tables of one case for every engine count; returns failures."""
    name = os.path.basename(path)
    failures = 0
    for engines in range(1, MAX_ENGINES + 1):
        for layered in (None, 0, 1):
            reg = dict(writes)
            lib.ajk_dpi_reset(LANES, 1, 1, engines)
            got = lib.ajk_dpi_load_case(path.encode())
            if layered is not None:
                reg[0x010] = (reg.get(0x010, 0) & ~(1 << 16)) | layered << 16
                lib.ajk_dpi_reg_write(0x004, 0, 0xF, 1)
                lib.ajk_dpi_reg_write(0x010, reg[0x010], 0xF, 1)
                got = lib.ajk_dpi_commit()
            expected, table = commit(reg, engines)
            label = "%s, %d engines, %s" % (name, engines, "as written" if layered is None else
                                              "layered" if layered else "flooding")
            if got != expected:
                print("FAIL %s: commit code %d, expected %d" % (label, got, expected))
                failures += 1
            elif table is not None and model_table(lib) != table:
                print("FAIL %s: pass table %s, expected %s" % (label, model_table(lib), table))
                failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library")
    parser.add_argument("cases")
    parser.add_argument("--errors", type=int, default=3, help="random errors per case and schedule")
    args = parser.parse_args()
    lib = load_library(os.path.abspath(args.library))
    rng = random.Random("crosscheck")
    passed = failed = 0

    names = sorted(name for name in os.listdir(args.cases) if name.endswith(".case"))
    if not names:
        print("FAIL no case files in %s" % args.cases)
        return 1
    for name in names:
        path = os.path.join(args.cases, name)
        writes, expect_error = read_case(path)
        commit_failures = check_commits(lib, path, writes)
        failed += commit_failures
        passed += 3 * MAX_ENGINES - commit_failures
        if expect_error:
            continue
        # Each variant decodes with another engine count, or with the default
        # one where its types do not fit that count.
        for variant, (layered, damping) in enumerate(((0, None), (1, None), (0, 7), (1, 3))):
            decode_word = (dict(writes).get(0x010, 0) & ~(1 << 16)) | layered << 16
            if damping is not None:
                decode_word = (decode_word & ~0xF00) | damping << 8
            engines = 1 + variant % MAX_ENGINES
            if commit(dict(writes + [(0x010, decode_word)]), engines)[0] != 0:
                engines = DEFAULT_ENGINES
            lib.ajk_dpi_reset(LANES, 1, 1, engines)
            lib.ajk_dpi_load_case(path.encode())
            lib.ajk_dpi_reg_write(0x004, 0, 0xF, 1)
            lib.ajk_dpi_reg_write(0x010, decode_word, 0xF, 1)
            if lib.ajk_dpi_commit() != 0:
                print("FAIL %s does not commit with %d engines" % (name, engines))
                failed += 1
                continue
            cfg = Config(writes + [(0x010, decode_word)])
            columns = cfg.cols * cfg.size
            for trial in range(args.errors):
                weight = 1 + trial * 2
                error = [0] * columns
                for c in rng.sample(range(columns), weight):
                    error[c] = 1
                lib.ajk_dpi_clear_error()
                for w in range((columns + 63) // 64):
                    lib.ajk_dpi_set_error(w, sum(error[c] << (c - 64 * w) for c in range(64 * w, min(columns, 64 * w + 64))))
                lib.ajk_dpi_syndrome_of_error()
                syndrome = [0] * (cfg.rows * cfg.size)
                for r in range(cfg.rows):
                    for pos in range(cfg.size):
                        syndrome[r * cfg.size + pos] = sum(error[cfg.column(r, pos, k)]
                                                           for k in range(len(cfg.slots[r]))) & 1
                abort_at = -1 if trial != 2 else min(3, cfg.cap)
                expected = decode(cfg, syndrome, abort_at)
                lib.ajk_dpi_decode(0, trial, abort_at)
                status = lib.ajk_dpi_res_beat(0)
                got = {"converged": (status >> 8) & 1, "aborted": (status >> 9) & 1,
                       "iterations": (status >> 16) & 0xFF, "residual": (status >> 24) & 0x1FF,
                       "post": [lib.ajk_dpi_posterior(c) for c in range(columns)],
                       "osc": [lib.ajk_dpi_osc_count(c) for c in range(columns)],
                       "hard": [int((lib.ajk_dpi_res_beat(1 + c // 64) >> (c % 64)) & 1) for c in range(columns)]}
                label = "%s %s damping %d, %d engines, error weight %d%s" % (
                    name, "layered" if layered else "flooding", cfg.alpha, engines, weight,
                    " abort at %d" % abort_at if abort_at >= 0 else "")
                bad = [key for key in got if got[key] != expected[key]]
                if bad:
                    failed += 1
                    print("FAIL %s: %s differ" % (label, ", ".join(bad)))
                else:
                    passed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
