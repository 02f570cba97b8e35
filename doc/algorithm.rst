Algorithm and arithmetic
========================

The decoder runs region-based (generalized) belief propagation on one basis
of a CSS code. Plain checks send sum-product messages. Each configured
cluster type turns every pair of checks that share two columns into a
cluster region whose belief over the shared pair is computed exactly. This
note fixes the arithmetic to the bit, so that a model written from it is
bit-exact with the RTL.

Code and natural order
----------------------

The parity-check matrix H has ``BLOCK_ROWS`` × ``BLOCK_COLS`` blocks over a
lift of l × m. A position of a block is (i, j) with 0 ≤ i < l and 0 ≤ j < m.
Check (i, j) of block row R has natural index R·l·m + i·m + j, and column
(i, j) of block column C has natural index C·l·m + i·m + j.

Slot k of block row R names a block column C and a monomial x^a y^b. It
connects every check (i, j) of block row R to column ((i + a) mod l,
(j + b) mod m) of block column C. Block row R has ``d`` slots (its row
weight), numbered 0 to d − 1, and a block is the sum of the slots that name
it.

LLR values are log(P0/P1) in units of 1/8. A hard decision is 1 exactly when
the LLR is negative.

Fold
----

The datapath works on words of ``LANES`` lanes. A block is folded into S
words:

- S = 1 when l·m ≤ ``LANES``.
- S = 2 when l is even and (l/2)·m ≤ ``LANES``.
- Otherwise the lift is rejected (``LIFT``). Software orders the two axes so
  that the fold works (12 × 11, not 11 × 12).

G = l/S groups of m lanes are used in a word. Position (i, j) lies in word
w = i mod S, group g = i div S, lane g·m + j. Lanes from G·m up are unused.
Block column C occupies posterior words C·S to C·S + S − 1, and block row R
occupies check words R·S to R·S + S − 1.

Slot derivation. For a monomial x^a y^b, q = a div S and r = a mod S. Check
word w of the slot's row reads column word C·S + ((w + r) mod S). The word is
rotated by q' = (q + c) mod G groups, where c = 1 when w + r ≥ S and 0
otherwise, and by b mod m lanes within every group. After rotation, check
lane (g, j) holds column lane ((g + q') mod G, (j + b) mod m). The inverse
rotation takes a message from check layout back to column layout.

Fixed-point operations
----------------------

- sat10(x) clips x to [−511, 511]. Messages and extrinsic inputs are 10 bits
  and never leave this range.
- f(t) is the correction table, ln(1 + e^−t) in LLR units, for t ≥ 0:

  ======  ======
  t       f(t)
  ======  ======
  0       6
  1–2     5
  3–4     4
  5–8     3
  9–12    2
  13–21   1
  ≥ 22    0
  ======  ======

  It is round(8·ln(1 + e^(−t/8))).
- a ⊞ b = sat10(σ·min(abs(a), abs(b)) + f(abs(a + b)) − f(abs(a − b))), with σ = −1
  when exactly one of a, b is negative and +1 otherwise. The sum and
  difference are formed without overflow.
- max*(x, y) = max(x, y) + f(abs(x − y)), exact (no saturation).
- ⊞ over a sequence v0, …, vn−1 is a fold in sequence order. A fold over an
  empty sequence is empty, x ⊞ empty = x, and a value that is empty at the
  end is +511.
- Damping. With α = ``DAMPING``, μ = sat10(μnew + ((α·(μold − μnew) + 8) >> 4)),
  where >> is an arithmetic shift.
- Weighting. With a weight w (six bits signed, sixteenths), the contribution
  of a message μ is c(μ) = sat10((w·μ + 8) >> 4). Plain-check messages have
  w = 16, so c(μ) = μ.
- Priors. λ of column group C is ``PRIOR[C]``, with −512 used as −511.
- Posteriors are 17 bits signed. Within the capacity limits no posterior can
  leave that range, so no saturation is applied to them.

Regions and messages
--------------------

Every edge of a region holds a stored message, which is 0 in the first
iteration of a job. A region reads the extrinsic input
v = sat10(Λ − μold) of each of its edges, where Λ is the posterior of the
column as the schedule presents it and μold is the edge's stored message.
It computes μnew for each edge, damps it to μ, stores μ on the edge and adds
c(μ) to the posterior of the column. The stored message is the unweighted
one, so a region never reads back its own weighted share as outside
evidence.

Plain check
~~~~~~~~~~~

A block row that no cluster type names is plain. For check c with syndrome
bit s and slots 0 … d−1 with inputs v_k:

- F_k is the fold of v_0 … v_(k−1), built as F_k = F_(k−1) ⊞ v_(k−1).
- B_k is the fold of v_(k+1) … v_(d−1), built as B_k = v_(k+1) ⊞ B_(k+1).
- μnew_k = (−1)^s · (F_k ⊞ B_k), empty ends taken as above.

Cluster region
~~~~~~~~~~~~~~

Cluster type t names rows R1 and R2 and four slots: 1a and 1b of R1, 2a and
2b of R2. Slots 1a and 2a name the same block column, and so do 1b and 2b.
With the monomials written as vectors, the offset δ = m(1a) − m(2a) =
m(1b) − m(2b) mod (l, m). The type has one cluster for every check position
p: c1 is check p of R1 and c2 is check p + δ of R2. Column a is the column
that c1 reaches through slot 1a, and b the one it reaches through 1b. rem1
is the slots of R1 other than 1a and 1b, in slot order, and rem2 likewise.

Each cluster keeps two roles of stored messages. The c1 role holds messages
on every slot of c1, and the c2 role holds messages on the rem2 slots of c2.
v1_k and v2_k denote the extrinsic inputs of the two roles.

1. L1 = (−1)^s1 · fold of v1 over rem1, and L2 = (−1)^s2 · fold of v2 over
   rem2.
2. With va = v1_(1a), vb = v1_(1b) and E11 = va + vb,
   P = sat10(max*(0, −E11) − max*(−vb, −va)).
3. X = sat10(P + L1) is sent to c2, and V = sat10(P + L2) stays at c1.
4. A slot k of rem1 gets μnew = (−1)^s1 · ((F_k ⊞ B_k) ⊞ V), where F_k and
   B_k are the folds of rem1 before and after k as in the plain check. A slot
   of rem2 gets the same with v2, s2 and X.
5. With W = L1 + L2, D01 = vb + W, D10 = va + W and D11 = E11:

   - slot 1a gets μnew = sat10(max*(0, −D01) − max*(−D10, −D11) − va),
   - slot 1b gets μnew = sat10(max*(0, −D10) − max*(−D01, −D11) − vb).

6. Messages to rem1 and rem2 are weighted by ``W_REM`` and the two pair
   messages by ``W_PAIR``.

Only the c1 role sends pair messages. A cluster type whose rows are equal
gives every check of the row both roles, one in the cluster where it is c1
and one where it is c2.

Counting numbers
~~~~~~~~~~~~~~~~

Software sets ``W_REM`` and ``W_PAIR`` so that the evidence of every check
is counted once. A pair message carries the evidence of both checks of its
cluster, so it counts half for each. In every role that a check plays, an
edge of the check gets ``W_REM`` when it is a remaining slot of that role and
half of ``W_PAIR`` when it is a pair slot. The rule is that these weights,
summed over every role that the check plays in every type, come to 1 on
every edge of the check.

A same-row type that covers every check gives each check one c1 role and
one c2 role. With T such types the rule gives:

- ``W_REM`` = 1/(2T) and ``W_PAIR`` = 1/T for every type.

A self-mirror type names every cluster twice (see Commit rules), so a check
plays its c1 and its c2 role in the same region, with the same two pair
slots. The rule counts those two roles like any other two, so a self-mirror
type takes the same weights as an ordinary one. Halved weights leave an
edge part of its check's evidence: on the four-type code, with three
self-mirror types, every edge then gets 10/16, and cluster decoding fails
more trials than plain BP (``make accuracy-sweep
SWEEP_CASE=cluster_four_types``). A check that no type covers is plain and
keeps weight 1.

The codes of the latency target are the gross code (A = x³ + y + y²,
B = y³ + x + x²), the one-type code (A = 1 + x + x², B = 1 + y + y³), the
two-type code (A = 1 + x + x², B = 1 + y + y²) and the three-type code
(A = 1 + y + y², B = 1 + y² + x⁶y). All four are 12 × 6 codes with one block
row, H = [A | B | I], whose identity block column models syndrome errors.
Each type of the three cluster codes is a same-row type over every check. In
the register's sixteenths:

==========  =====  ===========  ===========
code        T      ``W_REM``    ``W_PAIR``
==========  =====  ===========  ===========
gross       0      unused       unused
one-type    1      8 (1/2)      16 (1)
two-type    2      4 (1/4)      8 (1/2)
three-type  3      3 (≈ 1/6)    5 (≈ 1/3)
==========  =====  ===========  ===========

The three-type values are the nearest sixteenths. Each edge then gets
between 15/16 and 18/16 of its check's evidence, depending on how many of
its six roles use it as a pair slot.

Commit rules
------------

A block row R < ``BLOCK_ROWS`` is used, and so is every slot k < d of a used
row. The rules below are checked in order, and the first that fails is
reported with its code.

1. ``LIFT``: 1 ≤ l ≤ 12, 1 ≤ m ≤ 12, and the fold gives S = 1 or S = 2.
2. ``SHAPE``: 1 ≤ ``BLOCK_ROWS`` ≤ 4 and 1 ≤ ``BLOCK_COLS`` ≤ 8.
3. ``SIZE``: ``BLOCK_COLS``·l·m ≤ 288 and ``BLOCK_ROWS``·l·m ≤ 144.
4. ``SLOT``: every used row has 1 ≤ d ≤ 8, and every used slot has a block
   column below ``BLOCK_COLS``, ``X_EXP`` < l and ``Y_EXP`` < m.
5. ``DUPLICATE``: no two used slots of a row name the same block column and
   the same exponents.
6. ``BLOCK_MONO``: no more than three used slots of a row name one block
   column.
7. ``COL_WEIGHT``: no more than four used slots over all used rows name one
   block column.
8. ``STORAGE``: ``BLOCK_COLS``·S ≤ 8, ``BLOCK_ROWS``·S ≤ 4, and the edge
   entries of every cluster engine fit its memory, with cluster passes formed
   as in Passes and schedules:

   - engine 0: (plain rows + cluster passes + types past the sixteenth)·8·S
     ≤ 256, where types past the sixteenth are max(0, ``TYPES`` − 16),
   - engine e ≥ 1: (cluster passes in which engine e runs a type)·8·S
     ≤ ⌊16/(e + 1)⌋·16.

   A type past the sixteenth has no registers, so it counts here as a pass of
   its own, and ``TYPE_COUNT`` reports it if ``STORAGE`` does not. With
   ``CLU_ENGINES`` = 1 every type is a pass of engine 0, and the rule is the
   one the block always had, (plain rows + ``TYPES``)·8·S ≤ 256. The limit of
   an engine e ≥ 1 is never reached with 16 types, because each of its passes
   holds at least e + 1 types.
9. ``TYPE_COUNT``: ``TYPES`` ≤ 16.
10. ``TYPE_SLOTS``: for every type t < ``TYPES``, R1 and R2 are used rows,
    its four slots are used slots of their rows, 1a ≠ 1b, 2a ≠ 2b, 1a and 2a
    name the same block column, 1b and 2b name the same block column,
    m(1a) − m(2a) = m(1b) − m(2b) mod (l, m), and the two checks are
    distinct (R1 ≠ R2 or δ ≠ 0).
11. ``TYPE_SHARE``: for every type, the only pairs of a used slot k1 of R1
    and a used slot k2 of R2 with the same block column and
    m(k1) − m(k2) = δ are (1a, 2a) and (1b, 2b).
12. ``TYPE_REPEAT``: no type equals an earlier type or the mirror of an
    earlier type. Two types are equal when their R1 and their R2 are equal
    and their sets of slot pairs {(1a, 2a), (1b, 2b)} are equal. The mirror
    of a type has rows (R2, R1) and slot pairs {(2a, 1a), (2b, 1b)}.

A type equal to its own mirror names every cluster twice. It is accepted,
and its weights follow the rule of Counting numbers like any other type's.

Passes and schedules
--------------------

The passes of an iteration are the plain rows in ascending order, then the
cluster passes in ascending order. The commit forms the cluster passes from
the types:

- In flooding, the types are walked in index order. A type joins the open
  cluster pass when that pass has the same R1 and the same R2 and fewer than
  ``CLU_ENGINES`` types. R1 and R2 are compared in order, so a type on rows
  (1, 0) does not join a pass on rows (0, 1). Otherwise the type opens a new
  cluster pass.
- In layered (``DECODE.LAYERED`` = 1), every type is a cluster pass of its own.

Engine e of a cluster pass runs the pass's e-th type, and an engine with no
type in the pass is idle. Pass π, counted from 0 over the plain rows and then
the cluster passes, owns the entries (π·S + w)·8 + k of engine 0 for check
word w of its rows and slot k. An engine e ≥ 1 numbers its entries by its own
passes: the n-th cluster pass (from 0) in which it runs a type owns its
entries (n·S + w)·8 + k. A plain row keeps one message an entry. A cluster
type keeps the c1 role on its engine's first plane at R1's entries and the
c2 role on the second plane at R2's entries, which are the same entries when
R1 = R2.

Flooding. Every pass of iteration t reads the posteriors Λ(t−1), and
Λ(t) = λ + Σ c(μ) over every message of iteration t.

Every type of a flooding pass reads the same posteriors, so the grouping of
types changes only the cycle count, never a value.

Layered. Every pass is a layer, so every type is a layer of its own. A
layer reads the posteriors as they were when it began, and when it ends
Λ += Σ (c(μ) − c(μold)) over the layer's edges. Λ(t) is the posterior after
the last layer of iteration t.

Stopping. Λ(0) = λ. The estimate x̂(t) is the hard decision of Λ(t). The
job checks x̂(0) first, then x̂(t) after every iteration t = 1 … ``ITER_CAP``,
and ends at the first estimate with H·x̂ = s (``CONVERGED`` = 1,
``ITERATIONS`` = t), or after the check of x̂(``ITER_CAP``). A zero syndrome
therefore ends at iteration 0 when no ``PRIOR`` is negative. The residual
weight is the weight of H·x̂ ⊕ s. The soft record carries Λ(t) of the
reported estimate clipped to [−2047, 2047]. The oscillation count of a column is the number of
t' in 1 … t with x̂(t') ≠ x̂(t'−1), saturating at 15.

An aborted job reports the estimate of the check at which it ended, with that
estimate's t, residual weight and posteriors.

Hardware timing does not change any value above. In flooding the hardware
starts iteration t + 1 before the check of x̂(t) completes and drops it when
the check passes, and in layered it waits for the check.

Post-processor
--------------

The post-processor runs ordered-statistics decoding with a combination
sweep (OSD-CS) over GF(2). The code, the natural order of checks and
columns and the block column of a column are those of the decoder. Let
rows and columns be the configured counts, s the job's syndrome and L_q the
soft value of column q (12 bits, signed). The cost of column q is
c_q = ``COST[C]`` of its block column C. Sets of columns and vectors over
GF(2) are used alike, and ⊕ is their exclusive or.

Bypass
~~~~~~

The hard decision is x̂_q = 1 exactly when L_q < 0. When H·x̂ = s and
``MODE.FORCE`` is 0, the result is x̂ and the job does no elimination.

Order
~~~~~

The columns are sorted by L ascending, the likeliest errors first, and
equal values by ascending natural index. This is a permutation π of
0 … columns − 1, and position t of the order holds column π(t).

Pivots and reduction
~~~~~~~~~~~~~~~~~~~~

The columns are taken in order. Each keeps a vector v (its column of H)
and a tag T (a set of columns, empty at first). For every pivot k found so
far, in the order in which the pivots were found, v is reduced: when v is 1
at pivot k's check, v ⊕= v_k and T ⊕= T_k. If v is then nonzero, the column
becomes pivot number r (r counts the pivots so far). Its check is the
lowest-numbered check at which v is 1, and its tag is T ⊕ {q}, so that
H·T_k = v_k. Otherwise the column is a non-pivot with tag A = T, and
H·A = h_q.

The number of pivots is the rank r of H. Every pivot's vector is 1 at its
own check and 0 at the checks of the pivots before it.

After the last column the syndrome is reduced the same way and never
becomes a pivot. What is left of it is the residual z, and its tag is e0,
so that H·e0 = s ⊕ z. z is zero exactly when s lies in the image of H. For
such a syndrome e0 and every A are the same whatever elimination method
finds them. The stated order of reduction and choice of check make them
exact for a syndrome outside the image too.

Candidates
~~~~~~~~~~

The non-pivot columns in the order are n1, n2, …, nN with N = columns − r
and tags A1 … AN. With ``K`` and λ = ``LAMBDA`` from ``SEARCH``, the
candidates and their indices are:

- index 0: e0;
- index i for 1 ≤ i ≤ K: e0 ⊕ A_i ⊕ {n_i};
- index K + 1 + p for 1 ≤ i < j ≤ λ: e0 ⊕ A_i ⊕ A_j ⊕ {n_i, n_j}, where
  p = (i − 1)·λ − i·(i − 1)/2 + (j − i − 1) numbers the pairs in
  lexicographic order from 0.

A candidate that names a non-pivot past nN is skipped, and keeps its index.
Every candidate has the syndrome of e0.

Choice and result
~~~~~~~~~~~~~~~~~

The cost of a candidate is the sum of c_q over its columns (at most
r + 2 columns of 255, so 16 bits never overflow). The result e is the
candidate of least cost, and of those the one with the lowest index. The
result reports ``RANK`` = r, ``INDEX`` and ``COST`` of e, ``RESIDUAL`` =
weight of H·e ⊕ s and ``SOLVED`` = 1 exactly when that weight is 0, both
computed again from e.

With ``K`` = λ = 0 the post-processor is OSD-0 and returns e0.
