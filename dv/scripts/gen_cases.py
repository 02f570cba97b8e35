#!/usr/bin/env python3
"""Build the test codes in quasi-cyclic form and write them as case files."""

import argparse
import math
import os
import sys
import zlib

import galois
import numpy as np

GF2 = galois.GF(2)

LANES = 121
MAX_LOGICALS = 64


# POLYNOMIALS OVER THE LIFT
# A polynomial is a tuple of monomials (a, b) for x^a y^b.

def conj(poly, l, m):
    return tuple(sorted(((-a) % l, (-b) % m) for a, b in poly))


def shift(n, power):
    return np.roll(np.eye(n, dtype=np.uint8), power % n, axis=1)


def circulant(poly, l, m):
    """Row (i, j) has a one at column ((i + a) mod l, (j + b) mod m) for every x^a y^b."""
    block = np.zeros((l * m, l * m), dtype=np.uint8)
    for a, b in poly:
        block ^= np.kron(shift(l, a), shift(m, b))
    return block


def expand(base, l, m, cols):
    """Binary matrix of a base matrix given as rows of {block column: poly}."""
    size = l * m
    h = np.zeros((len(base) * size, cols * size), dtype=np.uint8)
    for r, row in enumerate(base):
        for c, poly in row.items():
            h[r * size:(r + 1) * size, c * size:(c + 1) * size] ^= circulant(poly, l, m)
    return h


# CODES

class Code:
    def __init__(self, name, l, m, hx, hz, qubit_cols, definition):
        self.name = name
        self.l = l
        self.m = m
        self.hx = hx  # rows of {block column: poly}
        self.hz = hz
        self.qubit_cols = qubit_cols
        self.definition = definition
        self.block_cols = qubit_cols
        self.syndrome_cols = False

    def add_syndrome_columns(self):
        for r, row in enumerate(self.hx):
            row[self.qubit_cols + r] = ((0, 0),)
        self.block_cols = self.qubit_cols + len(self.hx)
        self.syndrome_cols = True
        return self

    def slots(self):
        """Slot lists of the block rows, in block column then monomial order."""
        rows = []
        for row in self.hx:
            slots = []
            for c in sorted(row):
                for a, b in sorted(row[c]):
                    slots.append((c, a % self.l, b % self.m))
            rows.append(slots)
        return rows


def lifted_product(name, l, m, h1, h2, definition):
    """H_X = [H1 x I | I x H2*], H_Z = [I x H2 | H1* x I] over commuting polynomials."""
    r1, n1 = len(h1), len(h1[0])
    r2, n2 = len(h2), len(h2[0])
    hx = []
    for i in range(r1):
        for k in range(n2):
            row = {}
            for j in range(n1):
                if h1[i][j]:
                    row[j * n2 + k] = h1[i][j]
            for j in range(r2):
                if h2[j][k]:
                    row[n1 * n2 + i * r2 + j] = conj(h2[j][k], l, m)
            hx.append(row)
    hz = []
    for j in range(n1):
        for t in range(r2):
            row = {}
            for k in range(n2):
                if h2[t][k]:
                    row[j * n2 + k] = h2[t][k]
            for i in range(r1):
                if h1[i][j]:
                    row[n1 * n2 + i * r2 + t] = conj(h1[i][j], l, m)
            hz.append(row)
    return Code(name, l, m, hx, hz, n1 * n2 + r1 * r2, definition)


def bivariate_bicycle(name, l, m, a, b):
    hx = [{0: tuple(a), 1: tuple(b)}]
    hz = [{0: conj(b, l, m), 1: conj(a, l, m)}]
    text = "bivariate bicycle, A = %s, B = %s" % (poly_text(a), poly_text(b))
    return Code(name, l, m, hx, hz, 2, text)


def two_row_bicycle(name, l, m, a, b, c, d):
    """H_X = [a b c d; c d a b], H_Z = [b* a* d* c*; d* c* b* a*], so that every
    product term cancels in pairs over the commutative group algebra."""
    hx = [{0: a, 1: b, 2: c, 3: d}, {0: c, 1: d, 2: a, 3: b}]
    hz = [{0: conj(b, l, m), 1: conj(a, l, m), 2: conj(d, l, m), 3: conj(c, l, m)},
          {0: conj(d, l, m), 1: conj(c, l, m), 2: conj(b, l, m), 3: conj(a, l, m)}]
    text = "two-row bicycle [a b c d; c d a b] with a = %s, b = %s, c = %s, d = %s" % tuple(
        poly_text(p) for p in (a, b, c, d))
    return Code(name, l, m, hx, hz, 4, text)


def toric(name, l, m):
    code = lifted_product(name, l, m, [[((0, 0), (1, 0))]], [[((0, 0), (0, 1))]],
                          "toric code, hypergraph product of the cycles 1 + x and 1 + y")
    return code


def poly_text(poly):
    terms = []
    for a, b in sorted(poly):
        term = ""
        if a:
            term += "x" if a == 1 else "x^%d" % a
        if b:
            term += "y" if b == 1 else "y^%d" % b
        terms.append(term or "1")
    return " + ".join(terms)


# GF(2) CHECKS AND LOGICAL OPERATORS

def matrices(code):
    cols = code.qubit_cols
    hx = expand([{c: p for c, p in row.items() if c < cols} for row in code.hx], code.l, code.m, cols)
    hz = expand(code.hz, code.l, code.m, cols)
    return GF2(hx), GF2(hz)


def logical_operators(code):
    """The decoder receives H_X, so a residual error r fails when L r = 1 for
    an X-type logical operator L, taken from a basis of ker H_Z modulo the row
    space of H_X. The syndrome-error columns carry zeros."""
    hx, hz = matrices(code)
    if np.any(hx @ hz.T):
        raise SystemExit("%s: H_X H_Z^T is not zero" % code.name)
    n = hx.shape[1]
    rank_x = np.linalg.matrix_rank(hx)
    rank_z = np.linalg.matrix_rank(hz)
    k = n - rank_x - rank_z
    if k > MAX_LOGICALS:
        raise SystemExit("%s: k = %d is over the case limit" % (code.name, k))
    # Independent rows of [row space of H_X; null space of H_Z], taken in order,
    # are the pivot columns of the transposed stack after row reduction.
    basis = hx.row_space()
    null = hz.null_space()
    stack = np.vstack([basis, null]).view(GF2)
    reduced = np.array(stack.T.row_reduce())
    pivots = [int(np.flatnonzero(row)[0]) for row in reduced if row.any()]
    ops = [[int(c) for c in np.flatnonzero(np.array(null[i - basis.shape[0]]))]
           for i in pivots if i >= basis.shape[0]]
    assert len(ops) == k
    return ops, n, rank_x, rank_z


# CLUSTER TYPES

def find_types(slot_rows, l, m):
    """Nameable cluster types, one per class up to mirroring, and the number
    of 4-cycle classes that no type can name (more than two slot pairs)."""
    types = []
    crowded = 0
    for r1 in range(len(slot_rows)):
        for r2 in range(r1, len(slot_rows)):
            classes = {}
            for k1, (c1, a1, b1) in enumerate(slot_rows[r1]):
                for k2, (c2, a2, b2) in enumerate(slot_rows[r2]):
                    if c1 == c2:
                        classes.setdefault(((a1 - a2) % l, (b1 - b2) % m), []).append((k1, k2))
            for delta in sorted(classes):
                pairs = classes[delta]
                mirror = ((-delta[0]) % l, (-delta[1]) % m)
                if r1 == r2 and (delta == (0, 0) or mirror < delta):
                    continue
                if len(pairs) == 2:
                    (s1a, s2a), (s1b, s2b) = pairs
                    types.append({"row1": r1, "row2": r2, "s1a": s1a, "s1b": s1b, "s2a": s2a,
                                  "s2b": s2b, "delta": delta, "self_mirror": r1 == r2 and delta == mirror})
                elif len(pairs) > 2:
                    crowded += 1
    return types, crowded


def distinct_columns(code):
    """No two columns of H_X alike, so that no single error is a tie for BP."""
    h = expand(code.hx, code.l, code.m, code.block_cols)
    return len({col.tobytes() for col in h.T}) == h.shape[1]


def gf2_rank(matrix):
    """Rank over GF(2) by elimination on packed rows, for the searches."""
    rows = [int.from_bytes(np.packbits(row).tobytes(), "big") for row in np.asarray(matrix, dtype=np.uint8)]
    rank = 0
    pivots = {}
    for row in rows:
        while row:
            top = row.bit_length() - 1
            if top not in pivots:
                pivots[top] = row
                rank += 1
                break
            row ^= pivots[top]
    return rank


def code_k(code):
    cols = code.qubit_cols
    hx = expand([{c: p for c, p in row.items() if c < cols} for row in code.hx], code.l, code.m, cols)
    hz = expand(code.hz, code.l, code.m, cols)
    return hx.shape[1] - gf2_rank(hx) - gf2_rank(hz)


def rng_for(seed_name):
    return np.random.default_rng(zlib.crc32(seed_name.encode()))


def random_poly(rng, l, m, terms):
    chosen = set()
    while len(chosen) < terms:
        chosen.add((int(rng.integers(l)), int(rng.integers(m))))
    return tuple(sorted(chosen))


def bb_rank_k(l, m, a, b):
    return code_k(bivariate_bicycle("search", l, m, a, b))


def search_bb(seed_name, l, m, accept, tries=20000):
    """First bivariate bicycle code (A, B of three terms) on a named seed whose
    cluster types pass accept and whose k is above zero."""
    rng = rng_for(seed_name)
    for _ in range(tries):
        a = random_poly(rng, l, m, 3)
        b = random_poly(rng, l, m, 3)
        code = bivariate_bicycle("search", l, m, a, b)
        if not accept(*find_types(code.slots(), l, m)):
            continue
        if bb_rank_k(l, m, a, b) > 0:
            return a, b
    raise SystemExit("search %s found nothing" % seed_name)


def search_product(seed_name, l, m, shape1, shape2, weights, accept, distinct=True, tries=4000):
    """First lifted product on a named seed with the given entry weights whose
    cluster types pass accept and whose k is above zero."""
    rng = rng_for(seed_name)
    for _ in range(tries):
        h1 = [[random_poly(rng, l, m, weights[0]) for _ in range(shape1[1])] for _ in range(shape1[0])]
        h2 = [[random_poly(rng, l, m, weights[1]) for _ in range(shape2[1])] for _ in range(shape2[0])]
        code = lifted_product("search", l, m, h1, h2, "")
        if not accept(*find_types(code.slots(), l, m)) or (distinct and not distinct_columns(code)):
            continue
        if code_k(code) > 0:
            return h1, h2
    raise SystemExit("search %s found nothing" % seed_name)


def search_two_row(seed_name, l, m, accept, mirrored=False, fixed_a=None, tries=4000):
    """Two-row bicycle on a named seed. With mirrored, b = g a* and d = g c* for
    a monomial g, so that a - c and d - b have the same differences and every
    class has two pairs."""
    rng = rng_for(seed_name)
    for _ in range(tries):
        a = fixed_a if fixed_a else random_poly(rng, l, m, 2)
        c = random_poly(rng, l, m, 2)
        if mirrored:
            gx, gy = int(rng.integers(l)), int(rng.integers(m))
            b = tuple(sorted(((gx - u) % l, (gy - v) % m) for u, v in a))
            d = tuple(sorted(((gx - u) % l, (gy - v) % m) for u, v in c))
        else:
            b, d = random_poly(rng, l, m, 2), random_poly(rng, l, m, 2)
        polys = [a, b, c, d]
        code = two_row_bicycle("search", l, m, *polys)
        if not accept(*find_types(code.slots(), l, m)) or not distinct_columns(code):
            continue
        if code_k(code) > 0:
            return polys
    raise SystemExit("search %s found nothing" % seed_name)


def matrix_text(h):
    return "[" + "; ".join(", ".join(poly_text(p) for p in row) for row in h) + "]"


# CASE FILES

def prior_register(p):
    llr = round(8 * math.log((1 - p) / p))
    return max(-512, min(511, llr))


class Case:
    def __init__(self, name, code, notes, iter_cap=20, damping=0, layered=False, prob=0.01,
                 types=(), weights=(), expect_error=0, seed=None, priors=None):
        self.name = name
        self.code = code
        self.notes = notes
        self.iter_cap = iter_cap
        self.damping = damping
        self.layered = layered
        self.prob = prob
        self.types = list(types)
        self.weights = list(weights)
        self.expect_error = expect_error
        self.seed = seed
        self.geometry = None
        self.rows_override = None
        self.priors = priors  # PRIOR register values per block column, in place of prob

    def prior_values(self):
        if self.priors:
            return list(self.priors)
        return [prior_register(self.prob)] * self.code.block_cols

    def writes(self):
        code = self.code
        slot_rows = self.rows_override or code.slots()
        rows, cols = len(slot_rows), code.block_cols
        geometry = self.geometry or (code.l & 0xF | (code.m & 0xF) << 4 | rows << 8 | cols << 12)
        out = [(0x00C, geometry),
               (0x010, self.iter_cap | self.damping << 8 | int(self.layered) << 16)]
        for r, slots in enumerate(slot_rows):
            out.append((0x020 + 4 * r, len(slots)))
            for k, (c, a, b) in enumerate(slots):
                out.append((0x100 + 0x20 * r + 4 * k, c | a << 4 | b << 8))
        for c, value in enumerate(self.prior_values()):
            out.append((0x040 + 4 * c, value & 0x3FF))
        out.append((0x014, len(self.types)))
        for t, (ty, (w_rem, w_pair)) in enumerate(list(zip(self.types, self.weights))[:16]):
            out.append((0x200 + 8 * t, ty["row1"] | ty["row2"] << 2 | ty["s1a"] << 4 | ty["s1b"] << 8
                        | ty["s2a"] << 12 | ty["s2b"] << 16))
            out.append((0x204 + 8 * t, (w_rem & 0x3F) | (w_pair & 0x3F) << 8))
        return out

    def text(self):
        code = self.code
        lines = ["# Generated by dv/scripts/gen_cases.py; edit the generator, not this file.",
                 "# case %s: %s" % (self.name, code.definition)]
        lines += ["# %s" % note for note in self.notes]
        if self.seed:
            lines.append("# search seed: %s" % self.seed)
        lines.append("# lift %d x %d, %d block rows, %d block columns%s" % (
            code.l, code.m, len(code.hx), code.block_cols,
            ", the last %d are syndrome-error columns" % len(code.hx) if code.syndrome_cols else ""))
        if self.priors:
            lines.append("# PRIOR per block column %s, ITER_CAP = %d, DAMPING = %d/16, %s" % (
                ", ".join(str(v) for v in self.priors), self.iter_cap, self.damping,
                "layered" if self.layered else "flooding"))
        else:
            lines.append("# prior p = %g on every column (PRIOR = %d), ITER_CAP = %d, DAMPING = %d/16, %s" % (
                self.prob, prior_register(self.prob), self.iter_cap, self.damping,
                "layered" if self.layered else "flooding"))
        for t, (ty, (w_rem, w_pair)) in enumerate(zip(self.types, self.weights)):
            lines.append("# type %d: rows %d and %d, slots 1a %d 1b %d 2a %d 2b %d, offset x^%d y^%d, "
                         "W_REM %d/16, W_PAIR %d/16%s" % (
                             t, ty["row1"], ty["row2"], ty["s1a"], ty["s1b"], ty["s2a"], ty["s2b"],
                             ty["delta"][0], ty["delta"][1], w_rem, w_pair,
                             ", its own mirror" if ty["self_mirror"] else ""))
        for addr, data in self.writes():
            lines.append("write 0x%03X 0x%08X" % (addr, data))
        lines.append("expect_error %d" % self.expect_error)
        if self.expect_error == 0:
            ops, n, rank_x, rank_z = logical_operators(code)
            size = code.l * code.m
            lines.append("# n = %d, rank H_X = %d, rank H_Z = %d, k = %d" % (n, rank_x, rank_z, len(ops)))
            lines.append("columns %d" % (code.block_cols * size))
            lines.append("qubits %d" % (code.qubit_cols * size))
            # Without prob lines the double model takes PRIOR / 8
            for c in range(code.block_cols if not self.priors else 0):
                lines.append("prob %d %.17g" % (c, self.prob))
            for op in ops:
                lines.append("logical " + " ".join(str(c) for c in op))
        return "\n".join(lines) + "\n"


# THE CASES

def one_type(types, crowded):
    return len(types) == 1 and not crowded and not types[0]["self_mirror"]


def counting_numbers(types):
    """W_REM and W_PAIR in sixteenths for same-row types that each cover every
    check of one block row: 1/(2T) and 1/T. A self-mirror type gives each check
    two roles in one region, which the rule counts like any other two roles."""
    count = len(types)
    weights = []
    for ty in types:
        assert ty["row1"] == ty["row2"]
        weights.append((round(16 / (2 * count)), round(16 / count)))
    return weights


def build_cases():
    cases = []

    # Acceptance codes
    gross = bivariate_bicycle("gross", 12, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)])
    gross.definition = "[[144,12,12]] gross code, " + gross.definition
    gross.add_syndrome_columns()
    assert find_types(gross.slots(), 12, 6) == ([], 0)
    cases.append(Case("gross_144", gross, ["no 4-cycles, so every row is plain"]))

    seed = "cluster-one-type"
    a, b = search_bb(seed, 12, 6, one_type)
    code = bivariate_bicycle("cluster_one_type", 12, 6, a, b).add_syndrome_columns()
    types = find_types(code.slots(), 12, 6)[0]
    cases.append(Case("cluster_one_type", code,
                      ["the 4-cycles form exactly one same-row cluster type, which covers every check"],
                      types=types, weights=counting_numbers(types), seed=seed))

    extremes = bivariate_bicycle("gross", 12, 6, [(3, 0), (0, 1), (0, 2)], [(0, 3), (1, 0), (2, 0)])
    extremes.definition = gross.definition
    extremes.add_syndrome_columns()
    cases.append(Case("prior_extremes", extremes,
                      ["the gross code with the largest prior on the data columns of block 0, the register "
                       "value -512 (used as -511) on block 1 and zero on the syndrome-error columns"],
                      priors=[511, -512, 0]))

    # Lifts
    surface = lifted_product("lift1_surface", 1, 1, [[((0, 0),), ((0, 0),)]], [[((0, 0),), ((0, 0),)]],
                             "[[5,1,2]] surface code, hypergraph product of two [2,1] repetition codes")
    surface.add_syndrome_columns()
    cases.append(Case("lift1_surface5", surface, ["lift 1 x 1, so every block is a single bit"], prob=0.05))

    big = bivariate_bicycle("bb288", 12, 12, [(3, 0), (0, 2), (0, 7)], [(0, 3), (1, 0), (2, 0)])
    big.definition = "[[288,12,18]] code, " + big.definition
    cases.append(Case("bb288_12x12", big, ["lift 12 x 12 folds into two words"], prob=0.005))

    cases.append(Case("toric_6x6", toric("toric_6x6", 6, 6),
                      ["no syndrome-error columns; H has rank 35 of 36, so a syndrome of odd weight "
                       "lies outside its image"], prob=0.02))
    cases.append(Case("toric_11x11", toric("toric_11x11", 11, 11),
                      ["lift 11 x 11 uses all 121 lanes in one word"], prob=0.02))

    hamming = ((0, 0), (1, 0), (3, 0))
    hamming_y = ((0, 0), (0, 1), (0, 3))
    hgp = lifted_product("hgp_7x7", 7, 7, [[hamming]], [[hamming_y]],
                         "hypergraph product of the cyclic [7,4] Hamming codes 1 + x + x^3 and 1 + y + y^3")
    hgp.add_syndrome_columns()
    cases.append(Case("hgp_7x7", hgp, [], prob=0.01))

    seed = "plain-9x9"
    a, b = search_bb(seed, 9, 9, lambda t, crowded: not t and not crowded)
    code = bivariate_bicycle("plain_9x9", 9, 9, a, b).add_syndrome_columns()
    cases.append(Case("plain_9x9_layered", code, ["no 4-cycles, three block columns"], layered=True,
                      seed=seed))

    # Cluster codes
    code = bivariate_bicycle("cluster_two_types", 12, 6, [(0, 0), (1, 0), (2, 0)], [(0, 0), (0, 1), (0, 2)])
    code.add_syndrome_columns()
    types = find_types(code.slots(), 12, 6)[0]
    assert len(types) == 2
    cases.append(Case("cluster_two_types", code,
                      ["two same-row types overlap. With the type of offset x, column p + x^2 of block 0 is b of "
                       "cluster p and a of cluster p + x, and it is also a remaining column of clusters of the "
                       "type of offset y"],
                      types=types, weights=counting_numbers(types)))

    # Three and four types of one row pair, one flooding pass with three and four engines
    code = bivariate_bicycle("cluster_three_types", 12, 6, [(0, 0), (0, 1), (0, 2)], [(0, 0), (0, 2), (6, 1)])
    code.add_syndrome_columns()
    types = find_types(code.slots(), 12, 6)[0]
    assert len(types) == 3 and not any(t["self_mirror"] for t in types)
    cases.append(Case("cluster_three_types", code, ["three same-row types, one pass with three engines"],
                      types=types, weights=counting_numbers(types)))

    code = bivariate_bicycle("cluster_four_types", 12, 6, [(0, 0), (0, 1), (0, 2)], [(0, 0), (0, 3), (6, 0)])
    code.add_syndrome_columns()
    types = find_types(code.slots(), 12, 6)[0]
    assert len(types) == 4 and [t["self_mirror"] for t in types] == [False, True, True, True]
    cases.append(Case("cluster_four_types", code,
                      ["four same-row types, one pass with four engines",
                       "types 1 to 3 have offsets of order two, so each is its own mirror"],
                      types=types, weights=counting_numbers(types)))

    seed = "cluster-self-mirror"
    polys = search_two_row(seed, 12, 6, lambda t, crowded: any(x["self_mirror"] for x in t),
                           fixed_a=((0, 0), (6, 0)))
    code = two_row_bicycle("cluster_self_mirror", 12, 6, *polys)
    types = [t for t in find_types(code.slots(), 12, 6)[0] if t["self_mirror"]][:1]
    cases.append(Case("cluster_self_mirror", code,
                      ["the type with offset x^6 is its own mirror",
                       "the other 4-cycles are not configured as clusters"],
                      types=types, weights=counting_numbers(types), seed=seed))

    seed = "cluster-12x12-same-row"
    a, b = search_bb(seed, 12, 12, one_type)
    code = bivariate_bicycle("cluster_12x12", 12, 12, a, b)
    types = find_types(code.slots(), 12, 12)[0]
    cases.append(Case("cluster_12x12_same_row", code, ["one same-row type on a lift that folds into two words"],
                      types=types, weights=counting_numbers(types), layered=True, damping=2, seed=seed,
                      prob=0.005))

    seed = "cluster-cross-row"
    h1, h2 = search_product(seed, 12, 6, (1, 1), (2, 2), (3, 2),
                            lambda t, crowded: len(t) == 1 and not crowded and t[0]["row1"] != t[0]["row2"])
    code = lifted_product("cluster_cross_row", 12, 6, h1, h2,
                          "lifted product of H1 = %s and H2 = %s" % (matrix_text(h1), matrix_text(h2)))
    types = find_types(code.slots(), 12, 6)[0]
    cases.append(Case("cluster_cross_row", code,
                      ["one cross-row type between block rows 0 and 1",
                       "every check plays one role, so counting each check once needs W_PAIR = 2, which the "
                       "six-bit field cannot hold. The case keeps W_PAIR = 1"],
                      types=types, weights=[(16, 16)], layered=True, seed=seed))

    seed = "cluster-twelve-types"
    a, b, c, d = search_two_row(seed, 12, 6, lambda t, crowded: sum(x["row1"] == x["row2"] for x in t) >= 4
                                and sum(x["row1"] != x["row2"] for x in t) >= 8, mirrored=True)
    code = two_row_bicycle("cluster_twelve_types", 12, 6, a, b, c, d)
    found = find_types(code.slots(), 12, 6)[0]
    same = [t for t in found if t["row1"] == t["row2"]][:4]
    cross = [t for t in found if t["row1"] != t["row2"]][:8]
    rng = rng_for(seed + "-weights")
    weights = [(int(rng.integers(4, 17)), int(rng.integers(4, 17))) for _ in range(12)]
    cases.append(Case("cluster_twelve_types", code,
                      ["two block rows of weight 8, four same-row and eight cross-row types"],
                      types=same + cross, weights=weights, damping=4, seed=seed))

    seed = "cluster-sixteen-types"
    h1, h2 = search_product(seed, 6, 6, (2, 2), (2, 2), (2, 2), lambda t, crowded: len(t) >= 16, distinct=False)
    code = lifted_product("cluster_sixteen_types", 6, 6, h1, h2,
                          "lifted product of H1 = %s and H2 = %s" % (matrix_text(h1), matrix_text(h2)))
    found = find_types(code.slots(), 6, 6)[0][:16]
    rng = rng_for(seed + "-weights")
    weights = [(int(rng.integers(-8, 25)), int(rng.integers(-8, 25))) for _ in range(16)]
    cases.append(Case("cluster_sixteen_types", code,
                      ["sixteen types on four block rows, with weights drawn to exercise the arithmetic",
                       "some columns of H are alike, so a single error on one of them is a tie for BP",
                       "self-mirror types here keep unhalved weights on purpose"],
                      types=found, weights=weights, damping=3, seed=seed))
    cases.append(Case("cluster_sixteen_saturating", code,
                      ["the same sixteen types with priors that saturate at 511"],
                      types=found, weights=weights, damping=3, seed=seed, prob=1e-40))
    cases += commit_cases()
    return cases


def raw_type(row1, row2, s1a, s1b, s2a, s2b, delta=(0, 0)):
    return {"row1": row1, "row2": row2, "s1a": s1a, "s1b": s1b, "s2a": s2a, "s2b": s2b,
            "delta": delta, "self_mirror": False}


def raw_code(name, l, m, rows, cols, text):
    """A configuration given slot by slot, for commit tests."""
    return Code(name, l, m, [{} for _ in rows], [], cols, text)


def commit_cases():
    """Configurations that commit must reject, each with the code of the first rule it breaks."""
    out = []

    def add(name, l, m, rows, cols, text, expect, types=(), geometry=None):
        code = raw_code(name, l, m, rows, cols, text)
        case = Case(name, code, ["commit must fail with code %d" % expect], types=types,
                    weights=[(16, 16)] * len(types), expect_error=expect)
        case.rows_override = rows
        case.geometry = geometry
        out.append(case)

    add("commit_lift_11x12", 11, 12, [[(0, 0, 0)]], 1, "lift 11 x 12 folds into neither one nor two words", 1)
    add("commit_size_rows", 12, 6, [[(0, 0, 0)]] * 3, 1, "three block rows of 72 checks", 3)
    add("commit_type_share", 4, 1, [[(0, 0, 0), (0, 1, 0), (0, 2, 0), (1, 0, 0), (1, 2, 0)]], 2,
        "block 0 = 1 + x + x^2, block 1 = 1 + x^2; checks c and c + x^2 share a third column", 11,
        types=[raw_type(0, 0, 2, 4, 0, 3, (2, 0))])
    add("commit_order_two_share", 4, 1, [[(0, 0, 0), (0, 2, 0), (1, 1, 0), (1, 3, 0)]], 2,
        "block 0 = 1 + x^2, block 1 = x + x^3; checks c and c + x^2 share all four columns", 11,
        types=[raw_type(0, 0, 1, 3, 0, 2, (2, 0))])
    rows = [[(0, 0, 0), (0, 1, 0), (1, 0, 0)], [(0, 0, 0), (0, 1, 0), (1, 1, 0)]]
    add("commit_mirror_repeat", 3, 1, rows, 2, "type 1 is the mirror of type 0", 12,
        types=[raw_type(0, 1, 0, 1, 0, 1), raw_type(1, 0, 0, 1, 0, 1)])
    add("commit_type_slots", 3, 1, rows, 2, "slots 1a and 2a name different block columns", 10,
        types=[raw_type(0, 1, 0, 2, 0, 1)])
    # Types on row pairs (0, 0) and (1, 1) in turn never share a pass, so the result does not
    # depend on the engine count.
    alternating = [raw_type(t % 2, t % 2, 0, 1, 1, 0, (6, 0)) for t in range(17)]
    add("commit_storage_17_types", 12, 12, [[(0, 0, 0), (0, 6, 0)]], 1,
        "seventeen types on alternating row pairs, each a cluster pass of its own, overflow the edge "
        "memory of a lift that folds into two words", 8, types=alternating)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for case in build_cases():
        with open(os.path.join(args.out, case.name + ".case"), "w") as f:
            f.write(case.text())
        print("wrote %s" % case.name, file=sys.stderr)


if __name__ == "__main__":
    main()
