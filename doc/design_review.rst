Design review
=============

The plan was reviewed twice by readers who had no part in it and had only
the requirements and the plan, and the change that added the cluster engines
was reviewed the same way, as was the plan of the post-processor. Each finding below is a failing case that they
worked through the plan, with its severity, the change it led to and the
test or run that covers it. Test names refer to ``dv/tests/tests.list``, and
in the post-processor's table to ``dv/osd/tests.list``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Layered mode read its own updates. A cross-row cluster pass on two
       12 × 6 rows re-reads 14 beats while r1's first accumulations land, so
       r2's suffixes mixed two posterior states.
     - serious
     - Owner bit per posterior word. Reads come from the owner, accumulation
       goes to the other array, and owners flip at the end of the layer.
     - ``layered_cross_row``, ``layered_lift_max``, ``layered_plain_9x9``
   * - 2
     - A cluster type whose checks share a third column (lift 4 × 1,
       block 0 = 1 + x + x², block 1 = 1 + x², δ = x²) fed a column's own
       input back to it.
     - serious
     - Commit rejects a type whose checks share a column outside the pair
       (``TYPE_SHARE``).
     - ``commit_rules``
   * - 3
     - An abort before the prior check reported the previous job's estimate
       as converged, and an abort during a check paired an estimate with
       another estimate's residual.
     - serious
     - Abort takes effect only when a check completes. The estimate under
       check is kept apart from the last checked one, and an aborted job
       never reports converged.
     - ``abort_before_first``, ``abort_mid_iteration``, ``abort_in_check``,
       ``abort_layered``, ``abort_result_waiting``, ``abort_next_buffered``
   * - 4
     - ``ENABLE`` cleared after the first beat of a three-beat job left the
       block busy, or turned the tail into a phantom job after a
       reconfiguration.
     - serious
     - ``ENABLE`` gates only the first beat of a packet, and idle requires
       that no packet is partly received.
     - ``enable_mid_packet``
   * - 5
     - The edge memory was too small for twelve cluster types on a two-row
       12 × 6 code.
     - serious
     - A cross-row type keeps its two roles on the two planes of the same
       entries, and the banks have 256 entries.
     - ``cluster_twelve_types``
   * - 6
     - 13-bit posteriors clipped, so the result depended on message order.
     - minor
     - 17-bit posteriors, with an assertion that none overflows.
     - ``cluster_sixteen_saturating``
   * - 7
     - The syndrome reached no unit that used it.
     - minor
     - Read beats carry the syndrome bits of their check word, and the
       output unit receives the syndrome words.
     - every decode test
   * - 8
     - ``CTRL`` fell under the configuration write protection, so ``ABORT``
       could never be written.
     - minor
     - ``CTRL`` is always writable, and ``ENABLE`` 0 to 1 gets SLVERR unless
       the block is idle.
     - ``reg_access``
   * - 9
     - A soft record waiting under backpressure was repacked after a
       reconfiguration.
     - minor
     - Both output records are packed in natural column order at job end.
     - ``reconfig_soft_waiting``
   * - 10
     - Halving the weights of every order-two offset was wrong, and a
       mirrored repeat of a type passed the repeat check.
     - minor
     - Only a type equal to its own mirror names clusters twice, and repeats
       are compared up to mirroring (``TYPE_REPEAT``).
     - ``commit_rules``, ``cluster_self_mirror``
   * - 11
     - 9 × 9 with three block columns needed a ninth posterior word.
     - minor
     - Superseded by the 121-lane datapath (second review, case 3), on which
       every lift folds into one or two words.
     - ``layered_plain_9x9``, ``commit_rules``
   * - 12
     - The 36-lane departure rested on plain BP alone.
     - minor
     - The lane count now rests on the cluster code and the lift limits, and
       both acceptance codes are latency tests.
     - ``latency`` (gross code and one-type code)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A self-mirror type with halved weights stored its weighted message,
       so each copy read the other's half back as outside evidence and a
       column with no other check drifted.
     - serious
     - The stored message is the damped message before weighting. The
       posterior receives the weighted contribution, and the extrinsic input
       subtracts the unweighted message, in both schedules and both models.
     - ``cluster_self_mirror`` and the model self-test
   * - 2
     - A 12 × 6 code with two same-row cluster types (A = 1 + x + x²,
       B = 1 + y + y²) would take about 54 cycles an iteration with one
       pass a type, so 20 iterations miss 575 cycles and the 600-cycle job
       interval.
     - serious
     - Fixed by the cluster engines below. The two types share one
       flooding pass in every build with two or more engines.
     - ``latency_two_types``, which holds the flooding figure to 575 cycles
       wherever the code fits one pass, and ``throughput``, which streams
       the code at one job every 600 cycles
   * - 3
     - Lifts 7 × 11, 11 × 7 and 11 × 11, and 16 types on 9 × 9, were
       rejected by the 72-lane fold.
     - serious
     - 121 lanes. Every lift up to 12 × 12 folds into one or two words with
       its axes ordered, and 8 posterior words and 256 edge entries hold
       every configuration within the capacity limits.
     - ``lift_max`` (decodes at 12 × 12, 11 × 11 and 12 × 11),
       ``commit_rules`` (accepts 11 × 11 and 12 × 11, rejects 11 × 12, and
       checks ``STORAGE`` with sixteen types at 12 × 12). No test names
       7 × 11, 11 × 7 or sixteen types on 9 × 9.
   * - 4
     - ``ABORT`` named no job, so a late abort could stop the next job.
     - serious
     - ``ABORT`` carries the tag of its job. It is taken only while that job
       is in the core and its final check has not completed.
     - ``abort_wrong_tag``, ``abort_after_final``

Cluster engines
---------------

After the first build, types ran one after another, and the two-type code of
the second review took 894 cycles. The architecture now runs up to
``CLU_ENGINES`` types of one row pair in one flooding pass. One reader who had
no part in the change worked cases through the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 13
     - With passes as layers, the three-type code put two types in a layer
       with two engines and three with three, so one configuration gave
       different corrections in two builds.
     - serious
     - In layered every type is a pass and a layer of its own. Flooding
       grouping never changes a result.
     - ``layered_three_types`` and ``cluster_three_types`` in the builds
       with 1 to 4 engines, and the model self-test, which decodes
       every cluster case with 1 to 4 engines
   * - 14
     - A layered pass drains and waits for the check, so the two-type code
       takes about 33 cycles an iteration.
     - serious
     - The latency and interval targets are measured on flooding, the
       default schedule. Layered figures are measured and reported apart.
     - ``latency_two_types``, ``latency_three_types`` (both schedules)
   * - 15
     - The three-type code (A = 1 + y + y², B = 1 + y² + x⁶y) would miss
       the latency target with two engines.
     - serious
     - Three engines by default, and 4 a supported value. A four-type code
       takes two passes unless the block is built with four engines.
     - ``latency_three_types`` (default build), ``latency_four_types``
       (four engines)
   * - 16
     - The build without the cluster engine kept every message plane.
     - minor
     - That build has one plane, and the variable unit's plane logic is
       sized to match.
     - ``make lint`` and ``make elab`` of that build, ``make synth`` with
       ``CLUSTER_ENABLE=0``
   * - 17
     - An idle engine read planes that were never written in the job.
     - minor
     - A per-pass engine-enable bit masks the reads, and the message unit
       sends 0 for an engine that is not enabled. The message checker
       asserts that no enabled plane is read before it was written.
     - ``cluster_idle_engine`` from a random initial state, in every
       build with the cluster engine
   * - 18
     - The per-pass cycle figure held for flooding only.
     - minor
     - The README gives the flooding and layered figures apart.
     - ``latency_two_types``, ``latency_three_types``
   * - 19
     - The plan placed the counting-number weights both in the cluster unit
       and in the variable unit. Weighting before storage would break
       v = Λ − μold.
     - minor
     - Weights are applied in the variable unit after damping, to the
       posterior contribution only.
     - ``cluster_self_mirror``, ``cluster_weights``,
       ``cluster_weights_pass``

Post-processor
--------------

One reader who had no part in the post-processor's plan worked a 3 × 6
example through the chain by hand (pivots, tags, e0 and the residual all
matched Gauss–Jordan elimination), recomputed the latency budget (about 484
of 600 cycles) and found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - Soft records were paired with syndrome packets by arrival count. A
       reset of the post-processor alone flushed syndromes 7 to 9 while the
       decoder still held their jobs, so record 7 met syndrome 10 and every
       later pair was off by three for good.
     - serious
     - A record pairs with the packet of its own tag among the FIFO's
       four, earlier packets are retired with ``UNPAIRED_SYND`` results, and
       a record with no match is retired alone with ``UNPAIRED_SOFT``. The
       decoder's duty of one soft record a syndrome packet is written down.
     - ``pairing_recovery``, the chained test (``make test``, a reset of
       each block alone)
   * - 21
     - With syndrome 20 held and ``ENABLE`` cleared, its soft record was
       refused, the block never became idle, every configuration write and
       the re-enable got SLVERR, and the decoder's outputs and then its
       input stalled.
     - serious
     - ``ENABLE`` gates only a packet that would open a new job, a record
       that can complete a held packet is always taken, and idle is defined
       over the FIFO, both order banks and the core.
     - ``enable_between_packets``, ``enable_orphan_record``
   * - 22
     - With the result buffer full, job 5 entered the chain while job 4's
       result waited, and job 4 was then mapped through job 5's stage
       columns and checked against job 5's syndrome.
     - serious
     - The output unit maps and checks a result into its own register
       before the next job enters the chain.
     - ``output_backpressure``
   * - 23
     - e0 was defined as the set of pivots used. Columns b = 01 and a = 11
       in that order with s = 10 give e0 = {a, b}, while the only pivot
       used is a.
     - minor
     - e0 is the exclusive or of the used pivots' tags.
     - the model's self-test against Gauss–Jordan elimination (``make
       test``), every decode test
   * - 24
     - A four-wide H·e over 216 columns took 54 cycles and collided with
       the next record's H·x̂, and the rank of each new column is a
       288-input count, not one stage.
     - minor
     - H·e has its own generator fed only the result's set columns, and
       the budget names the count.
     - ``latency``, ``interval``
   * - 25
     - A wire fork of the syndrome stream with the two ``tready`` ANDed
       repeats a beat to the block that took it while the other was full.
     - minor
     - The interface names a broadcaster that remembers which output has
       taken the beat.
     - the chained test, with the post-processor's FIFO full
   * - 26
     - Whether skipped candidates counted changed the reported index, and
       ``FORCE`` in an always-writable ``CTRL`` had no defined sampling
       point.
     - minor
     - Skipped candidates keep their index, and ``FORCE`` is in ``MODE``,
       a configuration register.
     - ``search_limits``, ``decode_lift_one``, ``reg_access``
   * - 27
     - The planned property "every leaving column is zero" fails on a
       correct chain for a syndrome outside the image.
     - minor
     - The property excludes the syndrome.
     - the chain's unit testbench and the chain checker's zero-exit
       assertion in every test

Flush and drain
---------------

The post-processor's own tests found that a syndrome packet whose record was
lost kept the block from draining (28). The fix, a flush command and a drained
status on the decoder, was read by one reader with the requirements, the plan
and the interface. That reader worked lone packets, lone and partial records,
double and combined writes, backpressure and resets through it and found the
other four faults.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 28
     - The decoder is reset alone after taking packet 14, whose record never
       comes. With ``ENABLE`` cleared, packet 14 waits in the FIFO for good,
       the block is never idle, and every commit and re-enable gets SLVERR
       until a reset.
     - serious
     - ``CTRL.FLUSH`` retires every packet and record left without a
       partner, and the decoder's ``STATUS.DRAINED`` tells software when the
       last record has left it.
     - ``enable_orphan_packet``, ``random_traffic`` on the ``orphan`` seed,
       ``flush_lone_packet``, ``flush_lone_record``
   * - 29
     - The decoder is reset in the middle of a soft record and software
       flushes. The flush waits for a last beat that never comes.
     - serious
     - A flush closes a packet or record partly received on either input
       at once as short.
     - ``flush_partial_packet``, ``flush_partial_record``, the chained test
       (decoder reset in a soft record, then the drain procedure)
   * - 30
     - With the post-processor's FIFO full under result backpressure, the
       decoder has taken the first beat of packet 6 and the post-processor
       has not. Both ``ENABLE`` bits are cleared. Packet 6 would open a new
       job in the post-processor and is refused, so the broadcaster never
       gives the decoder beat 2, and the decoder is never idle.
     - serious
     - The drain procedure clears the decoder's ``ENABLE`` first and keeps
       the post-processor enabled, with both result streams read, until the
       decoder reads ``DRAINED``.
     - the chained test (drain with the FIFO full and the result stream
       held)
   * - 31
     - After a reset of the post-processor alone it is disabled with an
       empty FIFO, so the decoder's records for jobs A to C would open jobs
       and are refused. The decoder's soft buffer fills, its core stalls and
       ``DRAINED`` never rises.
     - serious
     - While disabled the post-processor refuses no record, and retires a
       record that finds no packet at once. Software configures and enables
       it before it drains.
     - ``disabled_record_retired``, the chained test (post-processor reset
       alone, then configuration, enable and the drain procedure)
   * - 32
     - Software flushes without waiting for ``DRAINED``, enables again and
       restarts its tags at 0. The old record of tag 0 pairs with the new
       packet of tag 0, and that job decodes stale soft values with no
       error.
     - minor
     - With 29 to 31 fixed no record can follow a drained flush, the
       interface makes the procedure the only way to drain, and a disabled
       post-processor retires a lone record at once instead of banking it.
     - ``flush_stale_record``
   * - 33
     - The interface freed an order bank once its job had entered the
       elimination chain or been bypassed. The output unit maps a result
       through its job's order, so the bank stays taken until the job leaves
       the core. With two results held on backpressure and a third job in
       the core, a second lone record is refused where the text promised a
       free bank.
     - minor
     - The interface frees a bank when its job leaves the core or its record
       is retired, and states that two results wait outside the core.
     - ``spec_banks_busy``

Layout constraints
------------------

The constraints that every unit's layout shares were read the same way,
against the requirements' sign-off rules, once the units had been laid out
from them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 34
     - A flop of one unit drives an output with no logic after it, and the
       port reaches a flop of another unit through an enable mux. The
       receiving unit's run credited its inputs with 87 ps, while the
       sending unit's outputs were held only to about 25 ps before the
       clock, so in the block the path could miss hold by 30 to 55 ps with
       both runs passing.
     - serious
     - One budget. Inputs are credited with 20 ps, below the fastest flop's
       clock-to-output at the fast corner (22.3 ps), and the minimum output
       delay is −20 ps, so every output holds until then. The layout check
       fails when the outputs' minimum delay does not cover the inputs' or a
       port lacks a minimum or maximum delay.
     - ``make pnr``, every unit
   * - 35
     - Every unit's run false-pathed ``rst_n``, which in a unit is the
       synchronizer's output, released in step with the clock. A buffered
       reset net that reaches some control flops too late for recovery at
       the slow corner releases them a cycle after their neighbours, and no
       run timed it.
     - serious
     - A unit's ``rst_n`` is timed as an input with its own delays, so
       recovery and removal are checked at every clear pin. The one
       exception is the path from a block top's ``rst_n`` into the two
       synchronizer flops. The layout check fails on a missing or negative
       recovery or removal slack and on any other false path.
     - ``make pnr``, every unit
   * - 36
     - The maximum port delays are not one budget either. An output is
       required 70 % of the period after the clock less the uncertainty,
       and an input is credited with 30 %. In the routed sequencer of the
       post-processor ``seq_fifo_pop`` arrives 751 ps after the clock at the
       unit's reference flop, from the host's FIFO count through 230 ps of
       logic, and the host's run credits it with 522 ps.
     - serious
     - None yet. A pair of figures that adds up leaves no time for a path
       from an input port to an output port, such as this one, so those
       ports need budgets of their own or a register. Listed in the
       README's known issues.
     - none
