Interface
=========

Ajka-GBP is seen through one AXI4-Lite slave for its registers, one
AXI4-Stream slave for syndromes and two AXI4-Stream masters, one for results
and one for soft posteriors. Software writes the code into the registers,
sets ``CTRL.ENABLE`` and then streams syndromes. Every syndrome packet yields
exactly one result packet, and one soft packet when the soft output is built,
in arrival order and with the packet's tag.

The decoding algorithm, its fixed-point arithmetic and the rules that a
configuration must meet are given in the algorithm notes (Algorithm and
arithmetic).

Parameters
----------

============================  =======  ==================================================
parameter                     default  meaning
============================  =======  ==================================================
``LANES``                     121      datapath lanes. Reduced only for layout and formal.
``CLUSTER_ENABLE``            1        0 removes the cluster engine (plain sum-product BP)
``SOFT_OUTPUT_ENABLE``        1        0 removes the soft stream and oscillation counters
``CLU_ENGINES``               3        cluster engines, 1 to 4. Sets how many types of one
                                       row pair share a flooding pass. Decode results never
                                       depend on it, but the ``STORAGE`` rule does.
                                       Another value stops the build at elaboration.
============================  =======  ==================================================

With ``LANES`` = 121 every lift up to 12 × 12 folds into one or two words
once its axes are ordered (12 × 11, not 11 × 12), so the capacity limits of
the requirements hold for every lift.

Ports
-----

All ports are synchronous to ``clk`` (rising edge). AXI signal names follow
the AXI4 specification with the prefixes below.

=========================  ====  =====  ================================================
port                       dir   width  meaning
=========================  ====  =====  ================================================
``clk``                    in    1      the single clock
``rst_n``                  in    1      asynchronous active-low reset
``s_axil_awvalid``         in    1      write address valid
``s_axil_awready``         out   1      write address ready
``s_axil_awaddr``          in    12     byte address
``s_axil_awprot``          in    3      ignored
``s_axil_wvalid``          in    1      write data valid
``s_axil_wready``          out   1      write data ready
``s_axil_wdata``           in    32     write data
``s_axil_wstrb``           in    4      byte strobes, must be all ones
``s_axil_bvalid``          out   1      write response valid
``s_axil_bready``          in    1      write response ready
``s_axil_bresp``           out   2      OKAY (0) or SLVERR (2)
``s_axil_arvalid``         in    1      read address valid
``s_axil_arready``         out   1      read address ready
``s_axil_araddr``          in    12     byte address
``s_axil_arprot``          in    3      ignored
``s_axil_rvalid``          out   1      read data valid
``s_axil_rready``          in    1      read data ready
``s_axil_rdata``           out   32     read data
``s_axil_rresp``           out   2      OKAY (0) or SLVERR (2)
``s_axis_synd_tvalid``     in    1      syndrome beat valid
``s_axis_synd_tready``     out   1      syndrome beat ready
``s_axis_synd_tdata``      in    64     syndrome bits
``s_axis_synd_tuser``      in    8      job tag, sampled on the first beat
``s_axis_synd_tlast``      in    1      last beat of the job
``m_axis_res_tvalid``      out   1      result beat valid
``m_axis_res_tready``      in    1      result beat ready
``m_axis_res_tdata``       out   64     status or correction bits
``m_axis_res_tuser``       out   8      job tag, on every beat
``m_axis_res_tlast``       out   1      last beat of the result
``m_axis_soft_tvalid``     out   1      soft beat valid (0 when the soft output is not built)
``m_axis_soft_tready``     in    1      soft beat ready
``m_axis_soft_tdata``      out   64     four soft columns
``m_axis_soft_tuser``      out   8      job tag, on every beat
``m_axis_soft_tlast``      out   1      last beat of the soft record
=========================  ====  =====  ================================================

Both AXI4-Stream masters hold ``tdata``, ``tuser`` and ``tlast`` stable while
``tvalid`` is high and ``tready`` is low, and never drop ``tvalid`` before the
transfer. The register slave handles one write and one read at a time. It
accepts a write when both the address and the data are present, raising
``AWREADY`` and ``WREADY`` together for one cycle, and answers every write and
read with exactly one response.

Reset
-----

There is one clock and one reset. ``rst_n`` asserts asynchronously and is
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge of ``clk`` after ``rst_n`` rises. Reset clears every
writable register to zero, empties the input buffer, drops the job in the
core and both output buffers, and returns the block to idle with
``CTRL.ENABLE`` at 0.
While the logic is in reset every ready and valid output is 0, so no port
accepts or offers a transfer. A transfer offered in the first cycle after
reset ends is handled normally. A packet that was partly received when reset
asserted is lost, and the sender must restart it from its first beat. A
register access that has not been answered when reset asserts gets no
response. A result or soft record partly sent is cut off without its
``tlast``, and the receiver must discard it.

Reset also ends a commit or a register write in progress, and leaves
nothing of either:

- A commit cut short gets no response. ``CTRL.ENABLE`` stays 0,
  ``STATUS.ERROR`` reads 0 even when an earlier commit had failed, and the
  configuration registers read 0, so software must write the configuration
  again and commit it.
- A write whose address and data were taken reads back as the reset value of
  its register, whether it had taken effect or not. Its response, offered or
  not yet offered, is withdrawn and never repeated.
- Of a write that had only its address or only its data offered, nothing is
  kept. The first write after reset is taken from its own address and data.

Registers
---------

Registers are 32 bits wide and word aligned. Unused bits read as 0 and are
ignored on write. Every writable register resets to 0. ``ID`` is a constant,
and ``STATUS`` reads ``IDLE`` = 1 once reset ends.

===========  ==============  ====  ===========================================
offset       name            type  contents
===========  ==============  ====  ===========================================
0x000        ``ID``          RO    ``LANES`` [7:0], ``CLUSTER_ENABLE`` [8],
                                   ``SOFT_OUTPUT_ENABLE`` [9], ``CLU_ENGINES``
                                   [12:10] (0 without the cluster engine),
                                   0xA6B9 [31:16]
0x004        ``CTRL``        RW    ``ENABLE`` [0], ``ABORT`` [1] (reads 0),
                                   ``ABORT_TAG`` [15:8]
0x008        ``STATUS``      RO    ``ENABLED`` [0], ``IDLE`` [1], ``BUSY`` [2],
                                   ``COMMITTING`` [3], ``ERROR`` [7:4],
                                   ``DRAINED`` [8]
0x00C        ``GEOMETRY``    CFG   ``LIFT_L`` [3:0], ``LIFT_M`` [7:4],
                                   ``BLOCK_ROWS`` [10:8], ``BLOCK_COLS`` [15:12]
0x010        ``DECODE``      CFG   ``ITER_CAP`` [7:0], ``DAMPING`` [11:8],
                                   ``LAYERED`` [16]
0x014        ``TYPES``       CFG   number of cluster types [4:0]
0x020 + 4r   ``ROW[r]``      CFG   slot count ``d`` of block row r [3:0], r = 0..3
0x040 + 4c   ``PRIOR[c]``    CFG   prior LLR of block column c [9:0], signed, c = 0..7
0x100 +      ``SLOT[r][k]``  CFG   ``BLOCK_COL`` [2:0], ``X_EXP`` [7:4],
0x20r + 4k                         ``Y_EXP`` [11:8], r = 0..3, k = 0..7
0x200 + 8t   ``TYPE[t]``     CFG   ``ROW1`` [1:0], ``ROW2`` [3:2], ``SLOT1A`` [6:4],
                                   ``SLOT1B`` [10:8], ``SLOT2A`` [14:12],
                                   ``SLOT2B`` [18:16], t = 0..15
0x204 + 8t   ``WEIGHT[t]``   CFG   ``W_REM`` [5:0], ``W_PAIR`` [13:8], signed,
                                   four fraction bits (16 is 1.0)
===========  ==============  ====  ===========================================

``STATUS`` fields:

- ``ENABLED`` mirrors ``CTRL.ENABLE``.
- ``IDLE`` is 1 when no syndrome packet is partly received, the input buffer is
  empty, the core holds no job and no finished job is being packed (packing
  ends by the first cycle in which the job's status beat is valid). Results
  waiting in the output buffers do not count.
- ``BUSY`` is 1 while the core holds a job.
- ``COMMITTING`` is 1 while a configuration is being validated. ``ENABLE``
  and ``ENABLED`` read 0, ``IDLE`` reads 1 and ``ERROR`` keeps its value
  until the commit ends.
- ``ERROR`` holds the code of the last failed commit, and is cleared by a
  successful one.
- ``DRAINED`` is 1 when ``IDLE`` is 1 and both output buffers are empty: no
  result and no soft record waits or is partly sent. Without the soft
  output only the result buffer counts. It reads 1 once reset ends, and it
  is what software waits for before it flushes a post-processor behind the
  decoder (Post-processor, Flush and drain).

With ``CLUSTER_ENABLE`` = 0, ``TYPES``, ``TYPE`` and ``WEIGHT`` read as 0.
A write to them with every ``WSTRB`` bit set is answered OKAY and ignored,
whether or not the block is enabled or idle, and a partial ``WSTRB`` is
answered SLVERR as on every register.

``PRIOR`` value −512 is used as −511. ``DAMPING`` is the fraction α in
sixteenths. ``W_REM`` and ``W_PAIR`` are counting numbers, which software
sets by the rule in the algorithm notes (Counting numbers) so that every
check's evidence is counted once. ``ITER_CAP`` may be 0, in which case only
the prior check runs.

Cluster type order
~~~~~~~~~~~~~~~~~~

In flooding, the commit groups up to ``CLU_ENGINES`` types of adjacent
indices and the same ``ROW1`` and ``ROW2`` into one cluster pass (the exact
rule is in the algorithm notes, Passes and schedules). In layered every type
is a pass of its own. Software should therefore write the types of one row
pair at adjacent indices. The grouping never changes a result, only the
cycle count of an iteration and the edge entries that ``STORAGE`` counts, so
a configuration can pass ``STORAGE`` with more engines, or in flooding, and
fail it with fewer, or in layered.

Register access rules
~~~~~~~~~~~~~~~~~~~~~

- A write with ``WSTRB`` other than 0xF, to an offset that maps no register,
  or to ``ID`` or ``STATUS`` gets SLVERR and changes nothing. A read of an
  offset that maps no register gets SLVERR and data 0. An offset that is not
  a multiple of 4 maps no register.
- A write to a CFG register gets SLVERR and changes nothing unless
  ``CTRL.ENABLE`` is 0 and the block is idle.
- ``CTRL`` is always writable. A write that changes ``ENABLE`` from 0 to 1
  while the block is not idle gets SLVERR and changes nothing, its ``ABORT``
  bit included. Every other ``CTRL`` write stores ``ABORT_TAG``, also one
  whose commit fails.
- A write that changes ``ENABLE`` from 0 to 1 while idle starts a commit. The
  configuration is validated and the derived values are computed, which takes
  at most 2,000 cycles. The write response is held until the commit ends. On
  success it is OKAY and ``ENABLE`` reads 1. On failure it is SLVERR,
  ``ENABLE`` stays 0 and ``STATUS.ERROR`` holds the code.
- Writing ``ENABLE`` = 1 while it is already 1 does not commit again.
- Clearing ``ENABLE`` stops new packets from starting. A packet already
  started is accepted through its ``TLAST``, and jobs already accepted are
  decoded with the committed configuration.
- A read and a write to the same register that are in flight together may be
  ordered either way. A read issued after a write's response returns the
  written value.

Commit error codes
~~~~~~~~~~~~~~~~~~

The rules are checked in the order of the table, and the code of the first
rule that fails is reported. Each rule is stated exactly in the algorithm
notes (Commit rules).

====  ================  ============================================================
code  name              rule that failed
====  ================  ============================================================
1     ``LIFT``          1 ≤ l, m ≤ 12 and the lift folds into at most two words
2     ``SHAPE``         1 ≤ ``BLOCK_ROWS`` ≤ 4 and 1 ≤ ``BLOCK_COLS`` ≤ 8
3     ``SIZE``          at most 288 columns and 144 rows
4     ``SLOT``          every used row has 1 ≤ d ≤ 8 and every used slot names a
                        block column below ``BLOCK_COLS`` and exponents below l and m
5     ``DUPLICATE``     no two slots of a row name the same block column and monomial
6     ``BLOCK_MONO``    at most three slots of a row name one block column
7     ``COL_WEIGHT``    at most four slots over all rows name one block column
8     ``STORAGE``       posterior words ≤ 8, check words ≤ 4, and the edge
                        entries of every cluster engine fit its memory
9     ``TYPE_COUNT``    ``TYPES`` ≤ 16
10    ``TYPE_SLOTS``    every type names two shared columns of two distinct checks
11    ``TYPE_SHARE``    the two checks of a type share no other column
12    ``TYPE_REPEAT``   no type repeats an earlier one or its mirror
====  ================  ============================================================

Syndrome stream
---------------

A job is one packet of ``ceil(rows / 64)`` beats, where rows is
``BLOCK_ROWS`` · l · m. Bit b of beat k is the syndrome bit of check
64k + b in natural order (see the algorithm notes). Bits past the last check
are ignored. The tag is taken from ``tuser`` of the first beat.

The block accepts the first beat of a packet only while ``CTRL.ENABLE`` is 1
and the input buffer is free. The input buffer holds one complete job while
the core decodes another. A packet whose ``TLAST`` comes early is a short
packet. A packet with more beats than expected is accepted up to its
``TLAST`` and is a long packet. Neither is decoded, and each gets a result
with the error code below and a soft record, in order with the other jobs.

Result stream
-------------

A result is one status beat followed by ``ceil(columns / 64)`` correction
beats, where columns is ``BLOCK_COLS`` · l · m. ``tlast`` marks the last
correction beat. ``tuser`` carries the tag on every beat.

Status beat:

=========  ===============  =======================================================
bits       field            meaning
=========  ===============  =======================================================
[7:0]      ``TAG``          the job tag
[8]        ``CONVERGED``    the correction reproduces the syndrome
[9]        ``ABORTED``      the job was stopped by ``CTRL.ABORT``
[11:10]    ``ERROR``        0 decoded, 1 short packet, 2 long packet
[23:16]    ``ITERATIONS``   iterations behind the reported estimate (0 to 255)
[32:24]    ``RESIDUAL``     weight of H·x̂ ⊕ s for the reported estimate
others     0
=========  ===============  =======================================================

Bit b of correction beat k is the hard decision of column 64k + b in natural
order, and bits past the last column are 0. A job with a packet error reports
``CONVERGED`` = 0, ``ITERATIONS`` = 0, ``RESIDUAL`` = 0 and an all-zero
correction. ``CONVERGED`` is 1 exactly when ``RESIDUAL`` is 0 on a decoded
job, and ``ABORTED`` and ``CONVERGED`` are never both 1.

Soft stream
-----------

When the soft output is built, every job also yields a soft record of
``ceil(columns / 4)`` beats. Bits [16i + 15 : 16i] of beat k describe column
4k + i: the posterior of the reported estimate saturated to
[−2047, 2047] (signed, [11:0]) and the oscillation count ([15:12], saturating at 15).
Fields past the last column are 0, and a job with a packet error sends an
all-zero record. ``tlast`` marks the last beat and ``tuser`` the tag. The
result and soft streams have independent backpressure.

Jobs and ordering
-----------------

Jobs are decoded one at a time in arrival order. A finished job is packed
into the output buffers, which hold one result and one soft record, so the
next job decodes while the outputs are held by backpressure. The core stalls
at the end of a job only while a buffer it needs is still occupied. A result
or soft record that waits through a commit keeps the lengths of the
configuration under which its job was accepted.

A job that waits in the input buffer enters the core as soon as the previous
job's records are packed. The input buffer is free again, and ``tready`` is 1
for the first beat of the next packet while ``ENABLE`` is 1, at most 4 cycles
after the later of two events: the first cycle in which the previous job's
status beat is valid on the result stream, and the waiting job's own last
beat.

Abort
-----

Writing ``CTRL`` with ``ABORT`` = 1 requests an abort of the job whose tag
is ``ABORT_TAG``. The request is judged in the first cycle of its write
response, and it is taken only when the core holds that job and the job's
final check has not completed. Otherwise it is ignored, and so is
a request for a job with a packet error. A taken
request ends the job at the first check of an estimate that completes after
it. If that check finds the estimate converged, the job ends normally with
``ABORTED`` = 0. Otherwise the job ends with ``ABORTED`` = 1,
``CONVERGED`` = 0, the checked estimate, its residual weight, its
iteration count and, on the soft stream, its posteriors. A pending request
is cleared when its job ends. Jobs behind an aborted job are not affected.

With both output streams ready, the last beat of the result of a job ended
by a taken request leaves at most one iteration plus 40 cycles after the
first cycle of the abort write's response. One iteration here is the number
of cycles that each further iteration adds to a job's latency under the same
configuration.

Conflicts
---------

=====================================================  ===========================================
requests that meet                                     outcome
=====================================================  ===========================================
read and write of one register in flight together      order free (see register access rules)
CFG write while enabled or not idle                    SLVERR, no change
``ENABLE`` 0 to 1 while not idle                       SLVERR, no change
``ENABLE`` cleared in the middle of a packet           the packet is accepted through ``TLAST``
``ABORT`` for a tag not in the core                    ignored
``ABORT`` tag of both the core job and a waiting job   only the job in the core is aborted
``ABORT`` for a job with a packet error                ignored
``ABORT`` after the job's final check completed        ignored
``ABORT`` and convergence at the same check            the job converges, ``ABORTED`` = 0
second ``ABORT`` for a job with one pending            no further effect
new packet while the input buffer holds a job          ``tready`` low until the buffer is free
result ready while an output buffer is occupied        the core waits, nothing is dropped
=====================================================  ===========================================

Post-processor
--------------

``ajk_osd_top`` is the ordered-statistics post-processor. It takes a job's
syndrome and the soft values that a BP decoder left for the job's columns,
and returns a correction that reproduces the syndrome whenever the syndrome
lies in the image of H. It has its own registers and streams, and it can be
used alone. Its syndrome stream and its result stream have the formats of
the decoder's, and its soft input stream has the format of the decoder's
soft stream, so that it sits behind the decoder:

- The syndrome stream goes to both blocks through an AXI4-Stream broadcaster
  that remembers which output has taken the current beat. A plain fork with
  the two ``tready`` ANDed would repeat a beat to the block that took it
  while the other was full.
- The decoder's soft stream feeds the post-processor's soft input. The
  decoder sends exactly one soft record for every syndrome packet it accepts,
  also for aborted jobs and for packets with a length error (an all-zero
  record).
- Both blocks should share their reset. A reset of one alone costs error
  results for the jobs in flight (see Pairing), and later jobs pair again.
  This holds only if the broadcaster gives the post-processor the first
  beat of a packet after the decoder has taken it, starts no packet while
  either block is in reset, and drops the rest of a packet in progress for
  a block in reset while the other block still gets all of it. The decoder
  then loses at most three jobs to its reset. A packet that the
  post-processor took ahead of the decoder, or alone, could be a fourth
  packet without a soft record, and four such packets fill the syndrome
  FIFO, so that no later packet, and so no record that would retire them,
  can reach either block.

The algorithm, to the bit, is in the algorithm notes (Post-processor).

Post-processor parameters
~~~~~~~~~~~~~~~~~~~~~~~~~

===================  =======  =================================================
parameter            default  meaning
===================  =======  =================================================
``MAX_ROWS``         144      checks, and stages of the elimination chain
``MAX_COLS``         288      columns
``MAX_SINGLES``      128      largest ``K``
``MAX_LAMBDA``       16       largest λ
===================  =======  =================================================

The defaults are the capacity of the requirements. Smaller values are used
only for formal proofs and layout. The ``SIZE`` and ``SEARCH`` commit rules
follow the parameters, and the ``CAPACITY`` register reports them.

Post-processor ports
~~~~~~~~~~~~~~~~~~~~

``clk``, ``rst_n``, the AXI4-Lite slave (``s_axil_*``), the syndrome stream
(``s_axis_synd_*``) and the result stream (``m_axis_res_*``) have the names,
widths and handshake rules of the decoder's ports. The soft input is an
AXI4-Stream slave:

=========================  ====  =====  ================================================
port                       dir   width  meaning
=========================  ====  =====  ================================================
``s_axis_soft_tvalid``     in    1      soft beat valid
``s_axis_soft_tready``     out   1      soft beat ready
``s_axis_soft_tdata``      in    64     four soft columns
``s_axis_soft_tuser``      in    8      job tag, sampled on the first beat
``s_axis_soft_tlast``      in    1      last beat of the soft record
=========================  ====  =====  ================================================

Post-processor reset
~~~~~~~~~~~~~~~~~~~~

Reset behaves as the decoder's. ``rst_n`` asserts asynchronously and is
released through a two-stage synchronizer. While the logic is in reset every
ready and valid output is 0. Reset clears every writable register,
``STATUS.ERROR`` and every counter to zero, empties the syndrome FIFO and
both order banks, drops the job in the core and the result buffer, and
leaves ``CTRL.ENABLE`` at 0. A flush in progress ends with the reset, and
``CTRL.FLUSH`` reads 0.
A packet partly received on either input is lost, and its sender must
restart it from its first beat. A result partly sent is cut off without its
``tlast``, and the receiver must discard it. A register access that has not
been answered gets no response. A transfer offered in the first cycle after
reset ends is handled normally.

Post-processor registers
~~~~~~~~~~~~~~~~~~~~~~~~

``GEOMETRY``, ``ROW`` and ``SLOT`` have the offsets and fields of the
decoder's registers, so that software writes one image of the base matrix
to both blocks. Every other decoder offset maps no register here. Registers
are 32 bits, unused bits read as 0 and are ignored on write, and every
writable register resets to 0.

===========  ================  ====  ===========================================
offset       name              type  contents
===========  ================  ====  ===========================================
0x000        ``ID``            RO    0xA6D5 [31:16]
0x004        ``CTRL``          RW    ``ENABLE`` [0], ``FLUSH`` [1]
0x008        ``STATUS``        RO    ``ENABLED`` [0], ``IDLE`` [1], ``BUSY`` [2],
                                     ``COMMITTING`` [3], ``ERROR`` [7:4]
0x00C        ``GEOMETRY``      CFG   ``LIFT_L`` [3:0], ``LIFT_M`` [7:4],
                                     ``BLOCK_ROWS`` [10:8], ``BLOCK_COLS`` [15:12]
0x018        ``CAPACITY``      RO    ``MAX_ROWS`` [7:0], ``MAX_SINGLES`` [15:8],
                                     ``MAX_COLS`` [24:16], ``MAX_LAMBDA`` [29:25]
0x020 + 4r   ``ROW[r]``        CFG   slot count ``d`` of block row r [3:0], r = 0..3
0x100 +      ``SLOT[r][k]``    CFG   ``BLOCK_COL`` [2:0], ``X_EXP`` [7:4],
0x20r + 4k                           ``Y_EXP`` [11:8], r = 0..3, k = 0..7
0x300        ``MODE``          CFG   ``FORCE`` [0]
0x304        ``SEARCH``        CFG   ``K`` [7:0], ``LAMBDA`` [12:8]
0x320 + 4c   ``COST[c]``       CFG   cost of a column of block column c [7:0],
                                     unsigned, c = 0..7
0x380        ``SYND_COUNT``    RO    syndrome packets received
0x384        ``SOFT_COUNT``    RO    soft records received
0x388        ``RES_COUNT``     RO    results sent
0x38C        ``BYP_COUNT``     RO    results sent of bypassed jobs
===========  ================  ====  ===========================================

``STATUS`` fields:

- ``ENABLED`` mirrors ``CTRL.ENABLE``.
- ``IDLE`` is 1 when no packet is partly received on either input, the
  syndrome FIFO and both order banks are empty, the core holds no job and
  no flush runs. A result waiting in the result buffer does not count.
- ``BUSY`` is 1 while the core holds a job.
- ``COMMITTING`` is 1 while a configuration is being validated. ``ENABLE``
  and ``ENABLED`` read 0 and ``IDLE`` reads 1 until the commit ends.
- ``ERROR`` holds the code of the last failed commit, and is cleared by a
  successful one. A failed commit leaves ``ENABLE`` at 0 and the
  configuration of the last successful commit in force. Before the first
  successful commit after reset there is none.

The counters are 32 bits and wrap. A packet or record counts when its
``tlast`` beat is accepted, whatever its length, or when a flush closes it,
and a result when its ``tlast`` beat is sent. ``BYP_COUNT`` counts results with ``OSD`` = 0 and
``ERROR`` = 0.

The register access rules of the decoder hold, with these differences.
``CTRL`` has no abort, and every ``CTRL`` write that is not refused stores
``ENABLE``. ``FLUSH`` reads 1 from the write that starts a flush until the
flush ends (see Flush and drain), and writing it 0 has no effect. A write that changes ``ENABLE`` from 0 to 1 while idle starts a
commit that takes at most 256 cycles, with the write response held until it
ends. ``MODE`` is a configuration register like the others, so ``FORCE``
changes only while the block is disabled and idle. A write to any RO
register (``ID``, ``STATUS``, ``CAPACITY`` and the four counters) gets
SLVERR and changes nothing.

Post-processor commit error codes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules are checked in the order of the table, and the first rule that
fails is reported. Rules 2 and 4 to 7 are the decoder's rules of the same
names (algorithm notes, Commit rules).

====  ================  ============================================================
code  name              rule that failed
====  ================  ============================================================
1     ``LIFT``          1 ≤ l ≤ 12 and 1 ≤ m ≤ 12 (there is no fold here)
2     ``SHAPE``         1 ≤ ``BLOCK_ROWS`` ≤ 4 and 1 ≤ ``BLOCK_COLS`` ≤ 8
3     ``SIZE``          at most ``MAX_COLS`` columns and ``MAX_ROWS`` rows
4     ``SLOT``          every used row has 1 ≤ d ≤ 8 and every used slot names a
                        block column below ``BLOCK_COLS`` and exponents below l and m
5     ``DUPLICATE``     no two slots of a row name the same block column and monomial
6     ``BLOCK_MONO``    at most three slots of a row name one block column
7     ``COL_WEIGHT``    at most four slots over all rows name one block column
8     ``SEARCH``        ``K`` ≤ ``MAX_SINGLES`` and ``LAMBDA`` ≤ ``MAX_LAMBDA``
====  ================  ============================================================

Post-processor streams
~~~~~~~~~~~~~~~~~~~~~~

The syndrome stream is the decoder's: a packet is ``ceil(rows / 64)`` beats,
bit b of beat k is check 64k + b, bits past the last check are ignored, and
the tag is ``tuser`` of the first beat.

A soft record is ``ceil(columns / 4)`` beats. Bits [16i + 11 : 16i] of beat
k are the soft value L of column 4k + i, signed, and bits
[16i + 15 : 16i + 12] are ignored, so the decoder's oscillation counts may
stay in the record. Fields past the last column are ignored. The tag is
``tuser`` of the first beat.

A packet or record whose ``tlast`` comes early is short. One with more beats
than expected is accepted up to its ``tlast`` and is long. Neither is
decoded, and each is reported in its job's result (see Pairing).

The result stream has the decoder's layout: one status beat, then
``ceil(columns / 64)`` correction beats with bit b of beat k the correction
of column 64k + b, bits past the last column 0, ``tlast`` on the last beat
and the tag in ``tuser`` of every beat.

Status beat:

=========  ===============  =======================================================
bits       field            meaning
=========  ===============  =======================================================
[7:0]      ``TAG``          the job tag
[8]        ``SOLVED``       the correction reproduces the syndrome
[9]        ``OSD``          1 when the job ran the elimination, 0 when bypassed
[12:10]    ``ERROR``        result error code (below), 0 for a decoded job
[23:16]    ``RANK``         rank r of H found by the elimination
[32:24]    ``RESIDUAL``     weight of H·e ⊕ s for the correction e
[47:40]    ``INDEX``        index of the chosen candidate
[63:48]    ``COST``         cost of the chosen candidate
others     0
=========  ===============  =======================================================

A bypassed job reports ``SOLVED`` = 1, ``OSD`` = 0, the hard decision as
its correction, and 0 in ``RANK``, ``RESIDUAL``, ``INDEX`` and ``COST``.
A result with an error code reports 0 in every field but ``TAG`` and
``ERROR``, and an all-zero correction. ``SOLVED`` is 1 exactly when
``RESIDUAL`` is 0 on a job that ran the elimination.

Result error codes:

====  ==================  ======================================================
code  name                meaning
====  ==================  ======================================================
0     ``OK``              decoded or bypassed
1     ``SYND_SHORT``      the syndrome packet was short
2     ``SYND_LONG``       the syndrome packet was long
3     ``SOFT_SHORT``      the soft record was short (syndrome packet correct)
4     ``SOFT_LONG``       the soft record was long (syndrome packet correct)
5     ``UNPAIRED_SYND``   the syndrome packet was retired by pairing, its tag
6     ``UNPAIRED_SOFT``   the soft record was retired by pairing, its tag
====  ==================  ======================================================

Pairing
~~~~~~~

A job is a syndrome packet and the soft record with the same tag. Syndrome
packets wait in a FIFO of four. A soft record fills one of two order banks,
so the next record can arrive while a job runs. Soft records are paired one
at a time in arrival order. A complete record is paired once the record
before it is finished with, the core holds no job and the FIFO holds at least
one complete packet. It is compared with the packets in the FIFO, oldest
first:

- When the oldest packet has the record's tag, the two form the job.
- When a later packet has the record's tag, every packet before it is
  retired with an ``UNPAIRED_SYND`` result (with the packet's tag), oldest
  first, and the record forms the job with the matching packet.
- When no packet has the record's tag, the record is retired with an
  ``UNPAIRED_SOFT`` result (with the record's tag), and the packets stay.

So one lost or extra packet on either input costs error results for the jobs
in flight and never shifts later pairs. Tags of the jobs in flight must
differ, which an 8-bit tag allows. A record that is complete while the FIFO
is empty waits for the next packet. Behind a decoder every syndrome packet is
complete long before its soft record, and then the outcome depends only on
the order of the packets. A packet that arrives after its own record has been
compared with other packets is not considered for that record. A packet still
being received when the record is compared is not compared with it. Whether a
packet whose last beat comes within a few cycles of the record's last beat is
complete by then is free.

A job whose syndrome packet had a length error gets that error code, and
otherwise a job whose soft record had a length error gets that one. Neither
is decoded. Results leave in the order in which pairing decides them, so
every syndrome packet yields exactly one result, in order, with its tag, and
an ``UNPAIRED_SOFT`` result stands at the place of its record.

Enable, idle and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ENABLE`` gates only a syndrome packet that would open a new job: its
first beat is refused while ``ENABLE`` is 0 unless more complete soft records
wait in the order banks than the FIFO holds syndrome packets. A soft record
is never refused by ``ENABLE``. A packet that can complete a held record,
and every record, are therefore accepted while ``ENABLE`` is 0, and clearing
``ENABLE`` drains the block. A packet already started is accepted through
its ``tlast``.

While ``ENABLE`` is 0 a complete record is also compared when the FIFO is
empty, provided no syndrome packet is partly received, and is then retired
at once with an ``UNPAIRED_SOFT`` result. So a disabled post-processor, for
example after a reset of its own, never holds up the decoder's soft stream
and never keeps a record for a later job of the same tag. A syndrome packet
whose record was lost is left in the FIFO, and only a flush retires it.
A lone record counts as waiting from its last beat until it is compared, a
few cycles later with the core free, so a syndrome packet whose first beat is
offered in those cycles may be taken and then pairs with the record when the
tags match. Whether it is taken is free. Behind a decoder this does not
arise, because a packet always ends before its record starts.

The syndrome input takes the first beat of a packet only while the FIFO,
counting a packet being received, holds fewer than four packets. The soft
input takes the first beat of a record only while an order bank is free
and no ``CTRL`` write is being decided (from the cycle the write is taken
until its response is offered) or commit runs, because a commit sets the
length that the record is read with. A bank is free again once its job has
left the core, or once its record has been retired. An eliminated or
bypassed job leaves the core when its result is in the output unit's
register, because the output unit maps the result through the job's order.

Jobs run one at a time. A job enters the core once it is paired and the job
before it has left the core. A job that needs elimination holds the core
until its result has been mapped to natural column order and checked in the
output unit's own register, so a result waiting on backpressure never reads
state of the job behind it. Up to two results wait on backpressure outside
the core, one in the result buffer and one in the output unit's register, so
the next job runs while a result is held. A third job stays in the core, and
keeps its order bank, until one of them leaves.

A result that waits on backpressure does not keep the block from being
idle, so a commit can run while results wait. Every such result keeps the
number of correction beats of the configuration that decoded it.

Flush and drain
~~~~~~~~~~~~~~~

A flush tells the block that nothing more is coming on either input. It is
started by a ``CTRL`` write with ``FLUSH`` = 1 and ``ENABLE`` = 0 while
``ENABLE`` is 0, answered OKAY at once. A write with ``FLUSH`` = 1 while
``ENABLE`` is 1, or with both bits set, gets SLVERR and changes nothing.

While the flush runs neither input accepts a beat. A packet or record whose
``tlast`` has not been taken when the flush starts is closed at once as
short, however many beats it has: it takes the
place of a complete one with a length error, and its tag is that of its first
beat. Pairing then runs by its usual rules (see Pairing) on what the block
holds. What is left without a partner is then retired, every syndrome packet
with an ``UNPAIRED_SYND`` result, oldest first, and then every record with an
``UNPAIRED_SOFT`` result in arrival order, whatever the length of each. The
flush ends, and ``FLUSH`` reads 0, once the block is idle. Backpressure on
the result stream only delays it, and the last result may still wait in the
result buffer when it ends.

Behind a decoder, software drains both blocks in this order:

1. Clear the decoder's ``ENABLE``.
2. Keep the post-processor enabled and read both result streams until the
   decoder's ``STATUS.DRAINED`` reads 1. Every soft record the decoder owes
   has then reached the post-processor.
3. Clear the post-processor's ``ENABLE``, write ``FLUSH`` = 1 and read its
   result stream until ``FLUSH`` reads 0.

Both blocks are then idle, every syndrome packet that either block took has
its result, and both can be configured. No record can reach the
post-processor after step 3, so a later job of a reused tag never pairs with
stale soft values. This procedure is the only way to drain the chain. Clearing
both ``ENABLE`` bits at once can deadlock it, because a packet that the
decoder has started but the post-processor has not would open a new job
there and be refused, so the broadcaster would never give the decoder its
next beat. A flush started before ``DRAINED`` could retire a packet whose
record was still on its way.

After a reset of the decoder alone, ``DRAINED`` reads 1 at once, and step 3
retires the packets whose records were lost. After a reset of the
post-processor alone, software first writes its configuration and enables
it, so that the packets and records the decoder has begun can complete, and
then drains from step 1. Records that reach the post-processor while it is
disabled are retired at once (see Enable, idle and flow control). While they
are received and retired the block is not idle, so a configuration write or
the enabling write can get SLVERR, and software repeats each refused write
until it is answered OKAY.

A packet or record is judged by the configuration committed when its first
beat is taken, and its result has the correction beats of that
configuration. Before the first commit after reset that configuration has
no rows and no columns, so every packet and record is long and its result is
the status beat alone.

Post-processor budgets
~~~~~~~~~~~~~~~~~~~~~~

For the acceptance configuration (the decoder's 12 × 6 codes with their
identity columns: 72 rows, 216 columns, ``K`` = 128, λ = 16,
``FORCE`` = 1) the specification's figures are:

======================  ===================================================================
figure                  bound
======================  ===================================================================
latency                 600 cycles from the last beat of the later of the two packets of a
                        job to the last beat of its result, with the core free and the
                        result stream ready
sustained interval      a job every 600 cycles, every job with elimination, the inputs
                        never stalled and the result stream always ready
bypass                  a bypassed job's last result beat within 20 cycles of the later
                        last beat, with the core free
======================  ===================================================================

At 144 rows and 288 columns a job takes longer; the figure is reported, not
bounded.

Post-processor conflicts
~~~~~~~~~~~~~~~~~~~~~~~~

=====================================================  ===========================================
requests that meet                                     outcome
=====================================================  ===========================================
read and write of one register in flight together      order free, as in the decoder
CFG write (``MODE`` too) while enabled or not idle     SLVERR, no change
``ENABLE`` 0 to 1 while not idle                       SLVERR, no change
``ENABLE`` cleared in the middle of a packet           the packet is accepted through ``tlast``
``ENABLE`` cleared with a syndrome packet held         its soft record is accepted, the job runs
``ENABLE`` cleared with a lone soft record held        the record is retired once compared,
                                                       unless its packet has arrived by then (see
                                                       Enable, idle and flow control)
record complete while disabled, FIFO empty             ``UNPAIRED_SOFT`` result at once, unless a
                                                       syndrome packet is partly received
``FLUSH`` while ``ENABLE`` is 1                        SLVERR, no change
``FLUSH`` and ``ENABLE`` set in one write              SLVERR, no change
``FLUSH`` while a flush runs                           OKAY, the running flush goes on
``ENABLE`` 0 to 1 or CFG write while a flush runs      SLVERR, no change (the block is not idle)
beat offered on either input while a flush runs        ``tready`` low until the flush ends
packet or record partly received when a flush starts   closed as short, then paired or retired
reset while a flush runs                               the flush ends, as every state in reset
syndrome packet while the FIFO holds four              ``tready`` low until a packet leaves
soft record while both order banks are taken           ``tready`` low until a bank is free
soft record with no packet of its tag in the FIFO      ``UNPAIRED_SOFT`` result, packets stay
soft record matching a later packet                    earlier packets retired, ``UNPAIRED_SYND``
two packets of one tag in the FIFO                     the older one is paired first
result ready while two results wait on backpressure    the core waits, nothing is dropped
=====================================================  ===========================================
