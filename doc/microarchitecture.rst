Microarchitecture
=================

The block is seven units under ``ajk_top``. The host holds the registers and
the stream buffers. Inside the core, a pipeline with fixed latencies and no
backpressure runs from the sequencer's read beats through the message
memories, the check units and the variable unit back into the posterior
arrays. The sequencer spaces the beats so that nothing ever collides, and it
stalls only at job start (no job waiting) and at job end (output buffers
full).

Widths, limits, register offsets and field positions are in
``rtl/include/ajk_defs.vh``. Unless a width is given, ``L`` below is
``LANES``, ``E`` is ``CLU_ENGINES`` and ``P`` is the number of message planes,
2·E with the cluster engine and 1 without it. Where a width names ``E`` or
``P``, field e (or plane p) sits at index e (or p) of the flattened vector.

Cluster engines and planes
--------------------------

A cluster pass runs up to E types of one row pair side by side. Engine e of
a pass runs its e-th type, and an engine with no type in the pass is idle.
Every engine sees every read beat of the pass and owns two message planes,
plane 2e for the c1 role and plane 2e + 1 for the c2 role. Plain rows use
plane 0 of engine 0. Engine 0's edge memory holds 256 entries. Engine e ≥ 1
is used only by passes of at least e + 1 types, so it takes part in at most
⌊16/(e + 1)⌋ passes, and its memory holds ⌊16/(e + 1)⌋ · 16 entries (128, 80
and 64 entries for engines 1, 2 and 3). Its entries are numbered by its own
passes, so that its k-th pass owns entries 16k to 16k + 15 when a block
folds into two words, and 8k to 8k + 7 otherwise. The entry of word w and
slot k of a pass is the pass's entry base plus 8w + k.

Units
-----

=============  ===============================================================
unit           contents
=============  ===============================================================
``ajk_host``   AXI4-Lite register file, commit with validation and derived
               configuration, syndrome input with a buffer for one job, result
               and soft output buffers and streams
``ajk_seq``    job and iteration control, active syndrome in check-word layout,
               pass order for both schedules, read-beat issue, drain tracking,
               early stop, iteration cap, abort, oscillation counters
``ajk_msg``    edge-message memories (two banks, two planes for every engine),
               forward and inverse shifters
``ajk_cnu``    plain check lanes with forward and backward recursions
``ajk_clu``    ``CLU_ENGINES`` cluster engines (``ajk_clu_engine``), each with its
               own check lanes, prefix memory, exchange and pair logic
``ajk_vnu``    posterior arrays, prior load, damping and weighting of every
               plane, plane sum, accumulation, sign snapshot
``ajk_out``    syndrome engine, residual weight, result and soft record packing
=============  ===============================================================

Shared modules: ``ajk_shift`` (two-level shifter, forward or inverse),
``ajk_boxplus``, ``ajk_maxstar``, ``ajk_corr``, ``ajk_ram_sp`` (single-port
RAM wrapper) and ``ajk_reset_sync``.

Derived configuration
---------------------

The host drives these from registers that change only during a commit, so
they are static while any job is in the core. Arrays are flattened with
index 0 in the low bits. Slot arrays are indexed by r·8 + k, type arrays by
t.

============================  ========  ===================================================
signal                        width     meaning
============================  ========  ===================================================
``cfg_enable``                1         ``CTRL.ENABLE``, which any ``CTRL`` write can change
``cfg_lift_l``                4         l
``cfg_lift_m``                4         m
``cfg_fold2``                 1         S = 2
``cfg_lane_count``            7         N = G·m, lanes in use
``cfg_lane_j``                L·4       position j of every lane within its group
``cfg_block_rows``            3         block rows
``cfg_block_cols``            4         block columns
``cfg_columns``               9         columns
``cfg_rows``                  8         checks
``cfg_iter_cap``              8         ``ITER_CAP``
``cfg_damping``               4         ``DAMPING``
``cfg_layered``               1         ``LAYERED``
``cfg_row_weight``            4·4       d of every block row
``cfg_row_plain``             4         row is plain (used and named by no type)
``cfg_plain_count``           3         number of plain rows
``cfg_slot_bcol``             32·3      block column of every slot
``cfg_slot_word_off``         32        r of every slot
``cfg_slot_group_rot``        32·7      q·m of every slot, in lanes
``cfg_slot_lane_rot``         32·4      b of every slot
``cfg_prior``                 8·10      λ of every block column, −512 already replaced
``cfg_type_count``            5         ``TYPES`` (0 when the cluster engine is not built)
``cfg_type_row1``             16·2      R1
``cfg_type_row2``             16·2      R2
``cfg_type_slot1a`` … ``2b``  16·3      the four pair slots
``cfg_type_w_rem``            16·6      ``W_REM``
``cfg_type_w_pair``           16·6      ``W_PAIR``
``cfg_type_xchg_word_off``    16        r of δ
``cfg_type_xchg_group_rot``   16·7      q·m of δ, in lanes
``cfg_type_xchg_lane_rot``    16·4      b of δ
``cfg_cpass_count``           5         cluster passes
``cfg_cpass_row1``            16·2      R1 of every cluster pass
``cfg_cpass_row2``            16·2      R2 of every cluster pass
``cfg_cpass_engine_en``       16·E      engine e has a type in pass c, at c·E + e
``cfg_cpass_type``            16·E·4    type of engine e in pass c, 0 when idle
``cfg_cpass_entry``           16·E·8    entry base of engine e in pass c, 0 when idle
============================  ========  ===================================================

The pass table is indexed by cluster pass c, from 0. In flooding, commit
walks the types in index order, and a type joins the open pass when that
pass has the same R1 and R2 and fewer than E types. Otherwise it opens a new
pass. In layered every type is a pass of its own. Engine 0's entry base of
cluster pass c is (plain rows + c) · 8S, the same numbering as the plain
rows. Without the cluster engine the pass table reads 0 and ``E`` is 1.

The shift of a slot (or of δ) for check word w is word offset
(w + r) mod S, group rotation q·m plus m when w + r ≥ S, taken modulo N, and
lane rotation b. ``ajk_shift`` with ``INVERSE`` = 0 moves a column-layout word
into check layout, and with ``INVERSE`` = 1 back.

The commit is one sequence of steps in ``ajk_host_commit``, which keeps the
rule flags, the reported code and the configuration copied from the
registers. Three modules beside it do the work of the steps:

- ``ajk_host_commit_rules`` walks the slots and the types and reports every
  rule that fails, together with the fold, the sizes and the plain rows.
- ``ajk_host_commit_passes`` groups the types into cluster passes, fills
  the pass table and checks the edge memory of every engine.
- ``ajk_host_commit_shifts`` shifts in the lane positions and the shifts of
  every slot and type.

Host and sequencer
------------------

=====================  =====  =====  ===============================================
signal                 from   width  meaning
=====================  =====  =====  ===============================================
``host_job_valid``     host   1      a complete job waits in the input buffer
``host_job_tag``       host   8      its tag
``host_job_error``     host   2      0 decodable, 1 short, 2 long
``host_job_syndrome``  host   144    its syndrome bits in natural order
``seq_job_take``       seq    1      pulse, the job moves into the core
``seq_busy``           seq    1      the core holds a job
``host_abort_valid``   host   1      pulse, ``CTRL.ABORT`` written with 1
``host_abort_tag``     host   8      ``CTRL.ABORT_TAG`` of that write
=====================  =====  =====  ===============================================

The sequencer keeps what it derives from the configuration alone (the first
row of an iteration, which cluster passes read two rows, which pass is the
last) in registers that load every cycle, reset included, and are not reset. A job therefore
must not start in the cycle after the configuration changes, and none can,
because a packet is accepted only after the commit has ended.

Read beats
----------

The sequencer issues at most one read beat a cycle. In the cycle of the beat
(stage ``_rd``) the posterior word address goes to ``ajk_vnu``, and the edge
address, shift and tag go to ``ajk_msg``. ``ajk_msg`` presents the beat to
both check units ``AJK_MSG_RD_LAT`` cycles later.

=======================  =====  ==========  ==========================================
signal                   from   width       meaning
=======================  =====  ==========  ==========================================
``seq_rd_valid``         seq    1           read beat
``seq_rd_post_word``     seq    3           posterior word to read
``seq_rd_entry``         seq    E·8         edge entry of every engine
``seq_rd_engine_en``     seq    E           engines whose planes the beat reads (plain: engine 0)
``seq_rd_group_rot``     seq    7           group rotation in lanes
``seq_rd_lane_rot``      seq    4           lane rotation
``seq_rd_first_iter``    seq    1           first iteration, stored messages read as 0
``seq_rd_tag``           seq    36          beat tag (fields below)
``seq_rd_syndrome``      seq    L           syndrome bits of the beat's check word
``seq_bank``             seq    1           bank read in this iteration, the other is written
``vnu_rd_post``          vnu    L·17        the posterior word, one cycle after the beat
``msg_beat_valid``       msg    1           beat at the check units
``msg_beat_post``        msg    L·17        posterior word in check layout
``msg_beat_old``         msg    P·L·10      stored messages of every plane, 0 for an engine
                                             not enabled on the beat
``msg_beat_tag``         msg    36          the beat's tag
``msg_beat_syndrome``    msg    L           the beat's syndrome bits
=======================  =====  ==========  ==========================================

Tag fields (offsets in ``ajk_defs.vh``): kind (plain, collect, emit), side
(0 for a word of R1, 1 for a word of R2), slot, check word within the row,
cluster pass (0 on plain beats), first and last beat of the word, last beat
of the drain group, and the write-back address (engine 0's entry, posterior
word, group and lane rotation). The cluster unit forms the other engines'
write-back entries from the pass table.

A plain row is read word by word, slots in ascending order. A cluster pass
is read in a collect phase (every word of R1, then of R2 when R2 ≠ R1, slots
ascending) and an emit phase (the same words, slots descending), with at
least ``AJK_CLU_EMIT_GAP`` cycles from the last collect beat to the first
emit beat. The sequencer sets the drain flag (``PASS_LAST``) on the last beat
that it must see accumulated before going on: the last beat of an iteration
in flooding, and of every layer in layered.

Spacing of plain words. The check unit emits a word in d cycles after its
last collect beat. The sequencer starts word n + 1 no earlier than
max(d_n, 2·d_n − d_(n+1)) cycles after the start of word n, so that two
words are never emitted at once.

Spacing of a cluster pass after plain rows. The first emit beat of a cluster
pass waits until 2·d cycles after the start of the last plain word (d of that
word), so that its emits never meet the check unit's last emits.

Emit beats
----------

The check units send new messages to ``ajk_vnu``, at most one beat a cycle
between them. ``ajk_cnu`` sends one plane with weight 16. ``ajk_clu`` sends
every plane of every engine in the same beat, with their weights.

============================  ======  ======  =========================================
signal                        from    width   meaning
============================  ======  ======  =========================================
``cnu_em_valid``              cnu     1       emit beat
``cnu_em_new``                cnu     L·10    μnew, check layout
``cnu_em_old``                cnu     L·10    μold of the same edges
``cnu_em_entry``              cnu     8       edge entry
``cnu_em_post_word``          cnu     3       posterior word
``cnu_em_group_rot``          cnu     7       group rotation of the slot
``cnu_em_lane_rot``           cnu     4       lane rotation of the slot
``cnu_em_pass_last``          cnu     1       drain flag, on the word's last emit
``clu_em_valid``              clu     1       emit beat
``clu_em_new``                clu     P·L·10  μnew of every plane
``clu_em_old``                clu     P·L·10  μold of every plane
``clu_em_plane_en``           clu     P       planes carrying a message
``clu_em_weight``             clu     P·6     weight of every plane
``clu_em_entry``              clu     E·8     edge entry of every engine
``clu_em_post_word`` and       clu     -       as for cnu
others
============================  ======  ======  =========================================

``ajk_vnu`` takes one emit beat from either unit. A plain beat becomes
plane 0 with weight 16 and engine 0's entry, and its other planes are
disabled. The unit damps every plane, writes the damped unweighted planes
through ``ajk_msg`` into the bank not being read, weights each enabled plane
by its own counting number and adds the planes into one sum. In flooding
the sum is Σ c(μ) over the enabled planes. In layered it is
Σ (c(μ) − c(μold)) over engine 0's two planes, because every type is a layer
of its own and no other engine carries a message. ``ajk_msg`` rotates the
sum back to column layout, and the unit accumulates it into the posterior
word. ``vnu_acc_last`` pulses in the cycle after the accumulation of a beat
that carries the drain flag.

Write path between the variable unit and the message unit, counted from an
emit beat at the variable unit in cycle T:

==================================  =====  ===========  ==========================================
signal                              from   width        meaning
==================================  =====  ===========  ==========================================
``vnu_wr_valid``                    vnu    1            damped beat at T + 1, to the other bank
``vnu_wr_entry``                    vnu    E·8          edge entry of every engine
``vnu_wr_plane_en``                 vnu    P            planes written
``vnu_wr_msg``                      vnu    P·L·10       damped unweighted messages
``vnu_sum_valid``                   vnu    1            plane sum in check layout at T + 3
``vnu_sum_delta``                   vnu    L·13         the sum
``vnu_sum_group_rot``               vnu    7            group rotation of the slot
``vnu_sum_lane_rot``                vnu    4            lane rotation of the slot
``msg_sh_valid``                    msg    1            the sum in column layout at T + 4
``msg_sh_delta``                    msg    L·13         the rotated sum
==================================  =====  ===========  ==========================================

The word is accumulated at T + 4 and ``vnu_acc_last`` pulses at T + 5. When
two beats in a row hit one word, the second takes the first one's result by
forwarding. A read or a snapshot in the cycle of a job start, swap or layer
end sees the state after the pulse. The variable unit applies a pulse to its
arrays one cycle after it arrives, and neither cycle may meet a beat in the
unit's last two stages, so no pulse comes two to four cycles after an emit
beat. Pulses are at least two cycles apart, and ``seq_bank`` never changes
while a beat is in flight.

We build the variable unit's write path in four stages, named by the
register that closes each:

- Damp (T + 1). ((16 − α)·μnew + α·μold + 8) >> 4 equals the specified
  form. It is formed from four rows that take μold or μnew by the bits of α,
  plus μnew and the rounding constant, so the rows are a mux and three
  carry-save levels feed one add and the saturation. Every plane takes α
  from its own register copy of ``cfg_damping``, one cycle behind it, to
  keep the fanout of the mux selects small. α changes only while the core
  is idle.
- Weight (T + 2). Each enabled plane is weighted and saturated. A disabled
  plane is forced to 0 here, so unknown data on it never reaches the sum.
  The old contribution is negated through the weight, because
  −((w·μ + 8) >> 4) equals (−w·μ + 7) >> 4 and the saturation is symmetric.
- Sum (T + 3). A carry-save tree of full adders reduces the terms to two
  rows, and one 13-bit add per lane finishes the sum. There are P terms for
  the planes and two for engine 0's old contributions (one without the
  cluster engine), at most ten, which takes five levels. Eight saturated
  contributions fit 13 bits, and so does a layered difference of two planes.
- Shift (T + 4). The base word is read while ``ajk_msg`` rotates the sum,
  and the returned sum is added to it, or to the previous beat's result
  when that beat hit the same word.

The two posterior arrays keep an owner bit and a touched bit for every
word. A word is current in the array that its owner bit names, and it is
touched once it has been accumulated since the last pulse. An accumulation
writes the other array, starting on the first touch from λ in flooding and
from the current value in layered. A swap makes the other array current for
every word, with λ for an untouched word, and a layer end flips the owner of
the touched words only, so no read of a layer sees that layer's updates.

We prove the ownership rules with SymbiYosys on the unit alone at two
lanes, one engine and two posterior words (``POST_WORDS``, a parameter that
only the proofs reduce). A layered read takes the owner array and a
flooding read the current array or λ, an accumulation always writes the
other array, and a layer end flips the owner of exactly the touched words.
A model built from the pulses, the emit beats and the returned sums alone
holds every word's current and accumulating value, and reads and the
current posteriors must equal it, so no accumulation is lost or repeated,
forwarding included. The message unit is cut away, so the returned sums are
free inputs. ``make formal`` runs these as tasks ``vnu/own`` (full proof,
PDR), ``vnu/values`` (full proof, k-induction at depth 12) and
``vnu/cover``. The bound checker carries the same rules as assertions, so
they also run in the top-level tests.

Message unit
------------

Every engine has its own edge memory of two banks, and a bank holds one
single-port RAM per plane of the engine. The RAMs are ``LANES``·10 bits wide
(1,210 bits at 121 lanes). In an iteration bank ``seq_bank`` is only read and
the other bank only written, so a RAM never sees a read and a write in the
same cycle. Each plane has its own write enable from ``vnu_wr_plane_en``,
because the macros have no write mask.

======  =======  =============  ===========================================
engine  entries  address bits   RAMs
======  =======  =============  ===========================================
0       256      8              4, or 2 without the cluster engine
1       128      7              4
2       80       7              4
3       64       6              4
======  =======  =============  ===========================================

Engine e takes the low address bits of field e of ``seq_rd_entry`` and
``vnu_wr_entry``, and its upper bits are ignored. The default build has
12 RAMs and 2,245,760 bits of edge memory, the four-engine build 16 RAMs and
2,555,520 bits, and the build without the cluster engine 2 RAMs of 256
entries.

A beat reads the RAMs of engine e only when ``seq_rd_engine_en`` [e] is 1
and ``seq_rd_first_iter`` is 0. Of those it reads only the planes that hold
its roles:

- A plain beat reads plane 0.
- A beat of an R1 word reads both planes of every enabled engine.
- A beat of an R2 word reads only the c2 plane (2e + 1) of every enabled
  engine.

Every plane that is not read reaches the check units as 0. A RAM's output is
undefined in a cycle without a read, so the zero is selected in front of the
beat register. Note that an R1 word of a cross-row pass still reads the c2
plane, and that the c2 plane at a pair slot of c2 is never written. The
cluster unit drops both, because they carry no message of the beat.

The RAM stage registers the beat, the bank and the planes read, and the
forward shifter rotates ``vnu_rd_post`` in that stage. The beat stage
registers the planes and the shifted word, which gives ``AJK_MSG_RD_LAT`` = 2.
The inverse shifter rotates ``vnu_sum_delta`` and registers ``msg_sh_delta``
one cycle later.

Two rules on the edge memory are asserted by the unit's bound checker:

- Every plane is written at most once an entry in an iteration.
- The c1 plane of an enabled engine (plane 0 on a plain beat) is never read
  at an entry that the previous iteration of the same job did not write.

In the layout flow ``ajk_ram_sp`` maps a RAM of 80 or 128 entries onto the
256-word macro, whose upper rows are never addressed, because one 256-word
macro is smaller than two 64-word macros. A RAM of 64 entries takes the
64-word macro.

Cluster unit
------------

``ajk_clu`` decodes every read beat, takes the cluster pass c from the tag
and looks up the enable, type and entry base of each engine in the pass
table. It hands the beat to ``CLU_ENGINES`` instances of
``ajk_clu_engine``, and an engine that the pass does not enable takes no
beat. Each engine holds the c1 and c2 roles of its type (``ajk_clu_role``),
its own prefix memory of 32 entries, the exchange (``ajk_clu_exchange``) and
the pair logic (``ajk_clu_pair``), and it drives its own two planes of the
emit beat. The unit places the planes side by side and drives the fields
that all engines share.

A beat takes three cycles from ``msg_beat_valid`` to ``clu_em_valid``,
whatever the number of engines:

=========  ==================================================================
stage      work
=========  ==================================================================
arrival    beat decode, pass table, type fields, v = Λ − μold, prefix read
           ahead
``_s1``    forward fold and prefix write (collect), backward fold against the
           prefix (emit)
``_s2``    last ⊞ with the virtual input, choice of the pair message
emit       ``clu_em_*`` registers
=========  ==================================================================

We register the values that the exchange derives from the configuration,
so that no shifter amount is computed in the datapath. The configuration is
static while a job is in the core, and the first read beat of a job reaches
the cluster unit several cycles after the commit's last write, so these
registers are one cycle late without effect. The cluster checker asserts
that no beat arrives in the cycle after the configuration changes.

==============================  ==========================================
register                        value
==============================  ==========================================
``clu_type_same_row``           R1 = R2, per type
``clu_type_group_carry``        (q·m + m) mod N, the group rotation of the
                                word that wraps, per type
``clu_type_inv_group_rot``      (N − q·m) mod N, per type
``clu_type_inv_group_carry``    (N − carry) mod N, per type
``clu_type_inv_lane_rot``       (m − b) mod m, per type
``clu_lift_m_q`` and others     copies of m, N, the lane positions and S in
                                every engine, for its two shifters
==============================  ==========================================

The back shift of X to the c2 checks runs on a forward shifter with the
undone rotations above, which is the same function as the inverse shifter
without its subtractions.

The prefix memory is read one beat ahead, so that the backward fold starts
from a register and not from the memory output. The cycle after the last
collect write reads the entry of the first emit beat. Every emit beat, on
arrival, reads the entry of the beat after it: the next lower slot, or the
highest slot of the next word, which the engine keeps from the collect
pass. The data waits in a register of 2·L·10 + 2 bits until its beat is in
``_s1``, so emit beats may have gaps between them. The emit gap
(``AJK_CLU_EMIT_GAP``) is unchanged.

Engine 0 writes back to the tag's entry. Engine e ≥ 1 takes the base of its
pass plus 8·w + k. Plane 2e carries ``W_PAIR`` of the engine's type on a pair
slot and ``W_REM`` otherwise, and plane 2e + 1 carries ``W_REM``.

An engine loads its plane registers in every cycle, with 0 wherever it has
no message. A plane without a message therefore goes out with enable, new
message, old message and weight all 0, on an idle engine and on an enabled
one alike, and never shows stale data or the μold of an unwritten entry.

The bound checker asserts that the engines enabled in a pass take every
beat of it and emit in the same cycles, that no engine emits a plane outside
a pass that enables it, that the pass table gives engine 0 the tag's entry,
and that the read-ahead register holds the prefix of the beat that uses it.
The unit testbench (``make test-clu``) compares every engine's planes with
the reference model's pass of its own type, for 1 to 4 engines
(``CLU_ENGINE_COUNTS``).

Sequencer and variable unit
---------------------------

=====================  =====  ==========  ===============================================
signal                 from   width       meaning
=====================  =====  ==========  ===============================================
``seq_job_start``      seq    1           pulse, load λ as Λ(0), clear touched and owner bits
``seq_flood_swap``     seq    1           pulse, the accumulated array becomes current
``seq_layer_end``      seq    1           pulse, touched words change owner
``seq_snapshot``       seq    1           pulse, capture the sign bits of the current posteriors
``vnu_acc_last``       vnu    1           pulse, drain-flagged beat accumulated
``vnu_snap``           vnu    8·L         sign snapshot, valid the cycle after ``seq_snapshot``
``vnu_post``           vnu    8·L·17      current posteriors, for the soft record
=====================  =====  ==========  ===============================================

``seq_layer_end`` fires in the cycle of ``vnu_acc_last``, and so does
``seq_flood_swap`` unless the check of the previous estimate is still
running. The swap then waits for that check to complete (the hold state),
because ``ajk_out`` holds one estimate under check at a time. No present
configuration reaches the hold state, since a check takes at most five
cycles. ``seq_snapshot`` fires in the same cycle as the job start,
the swap or the last layer end, and the variable unit captures the updated
arrays. In layered mode iteration 1 waits for the prior check, because a
dropped layered iteration would already have changed owner bits. A dropped
flooding iteration stops at the next word boundary.

Abort timing. A request in the same cycle as a completing check does not
count for that check. A request in the cycle a job is taken is ignored,
because the core holds the job from the next cycle.

Sequencer and output unit
-------------------------

==========================  =====  ========  ===========================================
signal                      from   width     meaning
==========================  =====  ========  ===========================================
``seq_syndrome``            seq    4·L       active syndrome in check-word layout
``seq_chk_start``           seq    1         pulse, check ``vnu_snap`` against the syndrome
``out_chk_done``            out    1         pulse, check finished
``out_chk_resid``           out    9         its residual weight
``seq_done_valid``          seq    1         pulse, the job ends with the last checked estimate
``seq_done_tag``            seq    8         tag
``seq_done_iter``           seq    8         iterations behind the estimate
``seq_done_aborted``        seq    1         aborted
``seq_done_error``          seq    2         packet error (no decode, no check)
``seq_osc_count``           seq    8·L·4     oscillation counts, fold layout
``out_done_ready``          out    1         out and the output buffers can take a job end
``out_idle``                out    1         no check or packing in progress
==========================  =====  ========  ===========================================

The sequencer takes the next job only while ``out_idle`` is 1, because the
packing of the previous job still reads the posteriors and the last checked
estimate.

``ajk_out`` keeps the snapshot under check apart from the last checked one,
and packs the last checked one. Its residual weight goes with it.
``out_chk_done`` comes W + 1 cycles after ``seq_chk_start`` for W check
words. The records reach the host 1 to 8 cycles after a job end is taken,
one cycle for every posterior word, and in 1 cycle for a job with a packet
error.

Output unit and host
--------------------

=======================  =====  ========  ================================================
signal                   from   width     meaning
=======================  =====  ========  ================================================
``out_res_valid``        out    1         a packed result
``out_res_status``       out    64        the status beat
``out_res_correction``   out    288       the correction, natural order
``host_res_ready``       host   1         the result buffer is free
``out_soft_valid``       out    1         a packed soft record
``out_soft_record``      out    288·16    the soft record, natural order
``host_soft_ready``      host   1         the soft buffer is free
=======================  =====  ========  ================================================

The result and its soft record are handed over in the same cycle.

Drain
-----

Every pipelined unit drives ``<unit>_idle`` (``msg_idle``, ``cnu_idle``,
``clu_idle``, ``vnu_idle``), which is 1 when no beat is inside it. The
sequencer ends a job, or drops a speculative iteration, only when its own
issue has stopped and all four are 1, so that no beat of one job reaches the
next.

Clock and reset
---------------

Every unit has ``clk`` and ``rst_n``. ``rst_n`` is the synchronized reset
from ``ajk_reset_sync``, asynchronous assert and synchronous release. Control
state is reset, except the sequencer's registered copies of static
configuration (Host and sequencer above). Datapath storage (posterior arrays, message memories, prefix
memory, slot state) is not reset, because it is never read before it is
written within a job. Each unit also takes the ``cfg_*`` signals it needs,
by the names above.

Latency budget
--------------

A flooding iteration may take 28 cycles at most for every acceptance code of
the latency target whose cluster types fit one pass (the one-, two- and
three-type codes in the default build, the four-type code with
``CLU_ENGINES`` = 4). That is seven collect beats, the exchange, seven emit
beats and the write and accumulation pipeline, whatever the number of
engines in the pass. 20 iterations, 2 cycles of job start, 6 of final check
and 6 result beats then give at most 574 cycles from the last syndrome beat
to the last result beat. Every further flooding pass adds 2·W·d + 3 cycles an
iteration. Layered iterations drain between layers and wait for the check,
so they have no cycle budget.

Post-processor
--------------

``ajk_osd_top`` holds seven units and a reset synchronizer. Widths and field
positions are in ``rtl/include/ajk_osd_defs.vh``. Below, ``R`` is
``MAX_ROWS`` and ``C`` is ``MAX_COLS``. Column and check indices are 9 and 8
bits wide in every build.

==================  =============================================================
unit                contents
==================  =============================================================
``ajk_osd_host``    AXI4-Lite registers, commit with validation and the derived
                    check lists, syndrome input and FIFO of four packets, soft
                    input, result buffer and stream, counters
``ajk_osd_seq``     pairing, bypass decision, job start, the job's syndrome
                    register, commands to the output unit
``ajk_osd_order``   two order banks, ranks counted while the beats arrive, issue
                    in rank order one column a cycle
``ajk_osd_colgen``  column generators: four-wide H·x̂ while the beats arrive, one
                    column a cycle for the chain, H·e for the output unit
``ajk_osd_elim``    the elimination chain of ``R`` stages
``ajk_osd_sweep``   tag memory, candidate costs on two pipelined trees, choice
``ajk_osd_out``     mapping to natural order, H·e ⊕ s, result packing
==================  =============================================================

Shared with the decoder: ``ajk_ram_sp`` (the tag memory) and
``ajk_reset_sync``.

Job flow
~~~~~~~~

While a soft record arrives, ``ajk_osd_order`` counts the rank of every
column in the bank being filled and ``ajk_osd_colgen`` accumulates H·x̂ for
that bank. When the oldest complete record is ready and the core is free,
``ajk_osd_seq`` pairs it with the FIFO (retiring packets or the record
through error commands), takes the paired syndrome out of the FIFO into its
own register, and then either sends an error or bypass command to
``ajk_osd_out`` or clears the chain and starts the issue. ``ajk_osd_order``
issues the columns in rank order, one a cycle, followed by one syndrome beat.
``ajk_osd_colgen`` turns each into its column of H (the syndrome beat carries
s), and ``ajk_osd_elim`` reduces the stream. Non-pivot columns and the
syndrome leave the chain after stage rows − 1. ``ajk_osd_sweep`` stores the
first ``K`` non-pivot tags in its memory and the first λ in flops, and once
the syndrome has left it evaluates the candidates and holds its choice.
``ajk_osd_out`` maps the choice to natural column order, feeds the set
columns to the H·e generator, forms the residual and the status, and raises
``out_done``. Only then does the sequencer start the next job, because the
stage columns and the syndrome register belong to the job until that point.
The packed result then moves to the result buffer in ``ajk_osd_host``.

Signals between the units
~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration from the host is registered at commit and static while the
block is enabled or not idle. A failed commit changes none of the ``cfg_``
values, which keep those of the last successful commit (all 0 after reset).
Column q of block column c at position (i, j)
is c·l·m + i·m + j, and it meets check R·l·m + ((i − a) mod l)·m +
((j − b) mod m) for every entry (R, a, b) of the check list of c.

=====================  =========  ======================================================
signal                 width      meaning
=====================  =========  ======================================================
``cfg_enable``         1          ``CTRL.ENABLE``
``cfg_lift_l``,        4, 4       l and m
``cfg_lift_m``
``cfg_rows``           8          ``BLOCK_ROWS``·l·m
``cfg_cols``           9          ``BLOCK_COLS``·l·m
``cfg_synd_beats``     2          beats of a syndrome packet
``cfg_soft_beats``     7          beats of a soft record
``cfg_corr_beats``     3          correction beats of a result
``cfg_force``          1          ``MODE.FORCE``
``cfg_singles``        8          ``K``
``cfg_lambda``         5          λ
``cfg_cost``           8·8        ``COST[c]`` at [8c + 7 : 8c]
``cfg_col_base``       8·9        c·l·m at [9c + 8 : 9c], and ``cfg_cols`` for c at and
                                  past ``BLOCK_COLS``
``cfg_row_step``       12·8       i·m at [8i + 7 : 8i], i = 0..11
``cfg_clist_valid``    8·4        entry e of block column c is used, at [4c + e]
``cfg_clist_base``     8·4·8      R·l·m of the entry's block row, at [8(4c + e) + 7 : …]
``cfg_clist_xexp``     8·4·4      the entry's a, at [4(4c + e) + 3 : …]
``cfg_clist_yexp``     8·4·4      the entry's b, at [4(4c + e) + 3 : …]
=====================  =========  ======================================================

Syndrome FIFO, host to sequencer. Only complete packets are shown. A pop
takes effect at the clock edge, so the next cycle shows the next packet.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``host_fifo_count``      3      complete packets held, 0 to 4
``host_fifo_tag``        4·8    tag of the e-th oldest packet at [8e + 7 : 8e]
``host_fifo_error``      4·2    its length error (0 none, 1 short, 2 long)
``host_fifo_syndrome``   R      syndrome of the oldest packet, bits past rows 0
``seq_fifo_pop``         1      drop the oldest packet (only while the count is not 0)
=======================  =====  ======================================================

Soft beats, host to order and column generator. The host takes the first
beat of a record only while ``order_bank_free`` is 1, and every later beat of
it without a stall. Beats past the expected count are accepted and dropped,
except the first beat, which is always given so that a record taken before
the first commit still opens a bank. The beats reach these units one cycle
after they are accepted. The host holds the first beat of a record off while
``host_soft_done`` is 1 and in the cycle after, because ``order_bank_free``
and ``order_rec_count`` count the record that ended only from then on. It
also holds it off while a ``CTRL`` write is decided and while a commit runs,
because the commit sets the beat count and the column count that a record in
progress is read with. The syndrome input is closed then anyway, since a
commit starts only on an idle, disabled block.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``host_soft_beat``       1      a beat within the expected length, or a first beat
``host_soft_first``      1      with ``host_soft_beat``, the first beat of a record
``host_soft_data``       4·12   the four soft values of the beat, field i at
                                [12i + 11 : 12i], 0 past ``cfg_cols``
``host_soft_col``        9      column of field 0, 4k on beat k
``host_soft_done``       1      the record's ``tlast`` beat was accepted (with the last
                                ``host_soft_beat``, or alone after a long record), or
                                a flush closed the record
``host_soft_tag``        8      the record's tag, with ``host_soft_done``
``host_soft_error``      2      its length error, with ``host_soft_done``
=======================  =====  ======================================================

Order banks, to and from the sequencer. The oldest complete record stays
shown until its release.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``order_bank_free``      1      the bank that the next record fills is empty
``order_fill_bank``      1      the bank that the current or next record fills
``order_rec_count``      2      complete records held, not yet released
``order_rec_valid``      1      the oldest complete record has its ranks final
``order_rec_bank``       1      its bank
``order_rec_tag``        8      its tag
``order_rec_error``      2      its length error
``order_rec_hard``       C      its hard decisions, 0 past ``cfg_cols``
``seq_rec_issue``        1      start issuing the oldest record in rank order
``seq_rec_release``      1      the oldest record is finished with, its bank is free
``order_issue_valid``    1      an issue beat
``order_issue_col``      9      the column of the next rank
``order_issue_synd``     1      with ``order_issue_valid``, the beat after the last
                                column, which carries the syndrome
=======================  =====  ======================================================

The issue runs ``cfg_cols`` + 1 beats in consecutive cycles. The sequencer
releases the record of a decode job in the cycle of its syndrome beat, which
it sees on ``order_issue_valid`` and ``order_issue_synd``.

A record's ranks are final, and ``order_rec_valid`` rises, three cycles after
``host_soft_done``. The first issue beat follows ``seq_rec_issue`` by three
cycles. With the core free, the sequencer pops the paired packet in the first
cycle in which ``order_rec_valid`` is 1 and the FIFO holds a packet, and
offers the job's command two cycles later. Only a job that may be bypassed
(``MODE.FORCE`` 0 and no length error) also waits for ``colgen_hx_busy`` to
be 0 before its command.

Column generator.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``colgen_hx``            2·R    H·x̂ of bank b at [R·b + R − 1 : R·b], cleared by the
                                first beat of a record into that bank
``colgen_hx_busy``       1      a beat of a record that has ended (a bank other than
                                ``order_fill_bank``) is given or still in the H·x̂
                                pipeline
``colgen_col_valid``     1      a beat of the chain's input stream
``colgen_col_synd``      1      the syndrome beat
``colgen_col_vec``       R      the column of H, or ``seq_syndrome`` on the syndrome beat
``colgen_col_index``     9      the natural column, 0 on the syndrome beat
``colgen_col_cost``      8      its cost, 0 on the syndrome beat
``out_he_clear``         1      start a new H·e, which counts a column given in the
                                same cycle
``out_he_valid``         1      a set column of the result
``out_he_col``           9      its natural index
``colgen_he``            R      H·e over the columns given since the clear
``colgen_he_busy``       1      a clear or a column is given or still in the H·e
                                pipeline
=======================  =====  ======================================================

The chain stream follows the issue by seven cycles. ``colgen_hx`` and
``colgen_he`` are final in the first cycle in which their busy signal is 0,
and they stay unchanged while it is 0.

Elimination chain. Pivot k sits at stage k, because stages fill in order,
so a tag bit k names pivot k. Stage contents stay until the next clear.
A stage holds its pivot's vector, tag, column and cost, and its check as an
8-bit index, the lowest set bit of the vector at capture. A passing beat is
reduced when its bit at that index is 1.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``seq_chain_clear``      1      empty every stage and restart the sweep, before the
                                first issue beat of a job
``elim_out_valid``       1      a non-pivot column or the syndrome leaves stage
                                rows − 1
``elim_out_synd``        1      it is the syndrome
``elim_out_vec``         R      its reduced vector, zero for a column, z for the
                                syndrome
``elim_out_tag``         R      its tag, bit k for pivot k
``elim_out_index``       9      its natural column
``elim_out_cost``        8      its cost
``elim_stage_valid``     R      stage k holds a pivot
``elim_stage_col``       R·9    the natural column of pivot k
``elim_stage_cost``      R·8    the cost of pivot k
``elim_rank``            8      pivots held
=======================  =====  ======================================================

A beat that is not captured leaves rows + 2 cycles after it enters stage 0,
because the pick of stage rows − 1 among the stages takes two registered
levels. A beat goes no further than stage rows − 1, so a later configuration
with more rows never sees it again. A captured pivot shows on
``elim_stage_*`` and ``elim_rank`` in the cycle after its capture.

Sweep choice, held until the output unit takes it. ``seq_chain_clear``
drops a choice that has not been taken.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``sweep_valid``          1      the job's choice is ready
``sweep_bits``           R      the pivots in the chosen candidate
``sweep_n1_valid``,      1, 9   first non-pivot column of the candidate
``sweep_n1_col``
``sweep_n2_valid``,      1, 9   second non-pivot column of the candidate
``sweep_n2_col``
``sweep_index``          8      candidate index
``sweep_cost``           16     candidate cost
``out_sweep_take``       1      the output unit takes the choice
=======================  =====  ======================================================

Sequencer to output unit, and output unit to host. The sequencer holds
``seq_syndrome`` from job entry until ``out_done``. The output unit takes
``order_rec_hard`` in the cycle it takes a bypass command. ``out_done`` is
one cycle long and comes in the first cycle of ``out_res_valid``. The result
then stays unchanged until a cycle with ``host_res_ready``, which moves it,
and ``out_cmd_ready`` is 0 until the cycle after that.

=======================  =====  ======================================================
signal                   width  meaning
=======================  =====  ======================================================
``seq_syndrome``         R      the syndrome of the job in the core
``seq_out_valid``        1      a command
``seq_out_kind``         2      decode, bypass or error
``seq_out_tag``          8      the result's tag
``seq_out_error``        3      the result error code of an error command
``out_cmd_ready``        1      the output unit takes a command
``out_done``             1      the result is in the output unit's own register,
                                mapped and checked
``out_res_valid``        1      a packed result for the result buffer
``out_res_status``       64     its status beat
``out_res_corr``         C      its correction in natural order
``host_res_ready``       1      the result buffer is free
=======================  =====  ======================================================

Block state, between host and sequencer.

=========================  =====  ====================================================
signal                     width  meaning
=========================  =====  ====================================================
``seq_busy``               1      the core holds a job, from entry to ``out_done``
``seq_job_held``           1      a paired record is held (the job has left the FIFO)
``seq_rec_waiting``        2      complete records held that are neither paired nor
                                  being retired
``host_flush``             1      ``CTRL.FLUSH``, a flush runs
``host_synd_receiving``    1      a syndrome packet is partly received
``host_soft_receiving``    1      a soft record is partly received, or ended less than
                                  three cycles ago
=========================  =====  ====================================================

The host takes ``ENABLE``'s gate of a syndrome packet from
``host_fifo_count`` and ``seq_rec_waiting``, and idle from its own inputs,
``order_rec_count`` and ``seq_busy``. ``STATUS.BUSY`` is ``seq_busy`` or
``seq_job_held``, because a job enters the core once it is paired. A record
leaves ``seq_rec_waiting`` once it is paired or its command is offered, and
a record that is bound to meet an empty FIFO (the oldest record, while
``ENABLE`` is 0, the sequencer is free and no packet is partly received)
leaves it as soon as it is held, while its ranks still settle. A disabled
block therefore refuses a packet for a record that it will retire. The host takes a
result's length from ``cfg_corr_beats`` as it was in the last cycle before
``out_res_valid`` rose, because a commit can run while a result waits in the
output unit.

While ``ENABLE`` is 0 and no packet is partly received, the sequencer also
compares a ready record with an empty FIFO. Nothing matches, so the record
gets an ``UNPAIRED_SOFT`` command at once, also a record that was already
held when ``ENABLE`` was cleared. A packet whose first beat was taken before
the record ended, or while the core held a job, is partly received, and the
record then waits for it as usual.

Flush
~~~~~

``host_flush`` is set by the ``CTRL`` write that starts a flush and cleared
at the end of the first cycle in which the block is empty (idle but for the
flush itself). ``STATUS.IDLE`` is that empty state with ``host_flush``
at 0, so a commit or a CFG write is refused while a flush runs. The flush
walks in three steps:

- Both ``tready`` are 0 from the first cycle of ``host_flush``. In that
  cycle a packet in progress is pushed into the FIFO with a short length
  error, and a record in progress gets ``host_soft_done`` with a short
  error, each with the tag of its first beat. Either counts in its counter
  then.
- Pairing goes on as usual. Since the inputs are closed, every record is
  either paired or retired against the FIFO, empty or not.
- Once no input is open and ``order_rec_count`` is 0, the sequencer retires
  the oldest packet with an ``UNPAIRED_SYND`` command, one packet per
  command, until the FIFO is empty.

No record is left when the packets are retired, so the flush needs no step
of its own for records. The flush ends once the last command has been taken
and the result has left the core, so the result buffer and the output unit
may still hold results then.
