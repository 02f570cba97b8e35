Verification
============

We verify Ajka-GBP at its ports. The top-level testbench (``dv/tb``) writes
the registers through an AXI4-Lite model, streams syndromes and takes the
results and soft records with random backpressure. Its scoreboard pairs every
accepted packet with its result and soft record, in order and by tag, and
compares both bit for bit with the fixed-point C model, which is called over
DPI. Expected values come from that model and from the testbench's own reading
of the commit rules, never from the design. A port checker asserts the AXI
rules on every cycle, the bound checkers of ``rtl/checkers`` assert the
invariants inside the units, and a cycle watchdog ends a test that hangs.
Every test starts the design from a random state.

The tests are the rows of ``dv/tests/tests.list``. Each row names a test, a
named seed and the builds it runs on, and marks a known issue with its
reason. ``make test`` runs every row in the simulator, and a known issue
that fails is reported without failing the target. The builds are the three
shipped ones (``default``, ``no_cluster``, ``no_soft``) and the default build
with one, two and four engines (``engines1``, ``engines2``, ``engines4``). The same testbench compiles in Verilator for ``make coverage``,
which measures line and branch coverage of the RTL and the covergroups of
``dv/tb/ajk_coverage.svh``.

Two soak tests mix what the directed tests do one at a time. ``soak`` commits
a new random legal code every 20 to 120 jobs (every lift class, one to four
block rows, up to sixteen cluster types in grouped or broken pass order,
both schedules, damping and caps up to 255) and runs about 3,000 jobs with
random syndromes, aborts with right and wrong tags, register reads and
refused writes while busy, and random holds on both output streams.
``soak_reset`` adds resets aimed anywhere, with an access in the first cycle
after each. Both account for every accepted job and end on a progress
watchdog if no packet moves within the code's bound.

Cover points
------------

The covergroups sample what the environment already sees. A configuration
is sampled when its commit succeeds, a job outcome when the scoreboard has
checked the result, and stream conditions from the port signals each cycle.
Cover points below are written ``group.point.bin``.

==================  =========================================================
group               samples
==================  =========================================================
``cg_config``       lift class (``lift_one``, ``fold_one``, ``fold_two``,
                    ``lift_max``), largest row weight, block rows, types in
                    the fullest pass, an idle engine, one or several cluster
                    passes, cross-row and self-mirror types, schedule,
                    damping, iteration cap, and schedule crossed with plain or
                    cluster codes
``cg_outcome``      converged at 0 iterations, converged early, converged at
                    the cap, residual after the cap, aborted, short and long
                    packets, and for an aborted job the check that ended it
``cg_abort``        every ``CTRL`` write with ``ABORT`` set: wrong tag, a job
                    still in the input buffer, and for a job in the core
                    whether it ended aborted, converged or neither (a late
                    request), and a second request for one job
``cg_stream``       result or soft stream held while a later job is in the
                    block, a first beat offered in the cycle after the last
                    beat of the previous packet, a first beat held while
                    enabled, a reset with a job in the block, in the middle of
                    a packet or with a result held, and a write, a read or a
                    syndrome beat in the first cycle after reset
==================  =========================================================

Types per pass are computed in the testbench from the committed
configuration and the build's ``CLU_ENGINES``, with the grouping rule of the
algorithm notes (section Passes and schedules).

The abort bins are judged from the ports. A job has left the input buffer
when it is the oldest job without a result, or the second oldest while the
result of the oldest is offered. A request for a job that has not left the
buffer counts as ``job_buffered``. A request for a job that has left it is
judged by the job's result: aborted (``taken``), converged
(``converged_after_request``) or neither (``late``, which the abort rules
allow only after the job's final check).

Features and rules
------------------

Every row names the tests that exercise the feature or rule and the cover
points that sample it. "Scoreboard" means the check runs on every result of
every test. A test runs on every build its row names.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - feature or rule
     - tests
     - cover points
   * - ``CLUSTER_ENABLE`` = 0 (plain BP, ``TYPES``, ``TYPE`` and ``WEIGHT``
       read 0 and ignore writes)
     - every row on the ``no_cluster`` build, ``reg_access``,
       ``decode_random_codes`` (third seed)
     - ``cg_config.cp_types.plain``
   * - ``SOFT_OUTPUT_ENABLE`` = 0 (no soft stream)
     - every row on the ``no_soft`` build, port checker (soft valid stays 0)
     - none
   * - ``LANES``
     - only 121 is simulated. Smaller values are used by the proofs alone.
     - none
   * - AXI4-Stream masters hold data while valid and not ready, and never
       drop valid
     - port checker, every test
     - ``cg_stream.cp_event.result_held_next_job``,
       ``soft_held_next_job``
   * - register slave answers every request exactly once, one at a time
     - port checker, every test
     - none
   * - reset clears every register and job, no port ready while in reset
     - ``reg_access`` (reset values), ``reset_aimed``, ``reset_traffic``,
       ``stress``, port checker
     - ``cg_stream.cp_event.reset_job_in_block``, ``reset_result_held``
   * - a transfer in the first cycle after reset is handled
     - ``reset_first_cycle``, ``reset_traffic``, ``stress``
     - ``cg_stream.cp_event.write_first_cycle``, ``read_first_cycle``,
       ``syndrome_first_cycle``
   * - a packet partly received at reset is lost
     - ``reset_aimed``, ``reset_traffic``, ``stress``
     - ``cg_stream.cp_event.reset_mid_packet``
   * - ``STATUS.DRAINED`` is 0 while a result or a soft record waits or is
       partly sent, 1 after, and 1 in the first read after reset
     - ``drained_status``, ``output_backpressure``, ``reg_access``,
       ``reset_in_commit``, ``reset_first_cycle``, the chained test
     - none
   * - register map, reset values, unused bits
     - ``reg_access``
     - none
   * - SLVERR for a bad ``WSTRB``, an unmapped offset and writes to ``ID``
       or ``STATUS``
     - ``reg_access``
     - none
   * - CFG writes refused while enabled or not idle
     - ``reg_access``
     - none
   * - ``CTRL`` always writable, ``ENABLE`` 0 to 1 refused while not idle
     - ``reg_access``
     - none
   * - commit within 2,000 cycles with the response held, ``STATUS`` during
       and after it
     - every configuration of every test, ``reg_access``
     - every ``cg_config`` bin
   * - ``ENABLE`` written 1 while already 1 does not commit again
     - ``reg_access``
     - none
   * - ``ENABLE`` cleared in the middle of a packet
     - ``enable_mid_packet``
     - none
   * - read and write of one register in flight together, read after write
     - ``reg_access``
     - none
   * - ``PRIOR`` value −512 used as −511
     - ``cluster_sixteen_saturating``, ``saturating_priors``
     - none
   * - ``DAMPING``
     - ``cluster_weights``, ``stress``
     - ``cg_config.cp_damping.none``, ``some``, ``max``
   * - ``ITER_CAP`` = 0 runs the prior check alone
     - ``zero_syndrome``
     - ``cg_config.cp_cap.zero``
   * - commit error codes 1 to 12, checked in order
     - ``commit_rules``
     - none
   * - lift of 1, one-word and two-word folds, the maximum lift
     - ``lift_one``, ``decode_gross``, ``lift_max``, ``layered_lift_max``
     - ``cg_config.cp_lift.lift_one``, ``fold_one``, ``fold_two``,
       ``lift_max``
   * - row weights and block rows
     - ``decode_random_codes``, ``random_cluster_codes``,
       ``cluster_twelve_types``, ``cluster_sixteen_saturating``
     - ``cg_config.cp_row_weight.*``, ``cg_config.cp_block_rows.*``
   * - cluster types, cross-row and self-mirror types
     - ``cluster_one_type``, ``cluster_overlapping``,
       ``cluster_cross_row``, ``cluster_self_mirror``,
       ``cluster_weights``, ``random_cluster_codes``
     - ``cg_config.cp_cross_row.yes``, ``cp_self_mirror.yes``,
       ``cp_pass_types.*``
   * - layered schedule
     - ``layered_cross_row``, ``layered_lift_max``, ``layered_plain_9x9``,
       ``layered_plain_rows_types``
     - ``cg_config.x_schedule.*``
   * - syndrome packet of ``ceil(rows / 64)`` beats, tag from the first beat
     - scoreboard
     - ``cg_stream.cp_event.back_to_back_jobs``
   * - short and long packets get an empty result and soft record, in order
     - ``packet_errors``, ``stress``
     - ``cg_outcome.cp_outcome.short_packet``, ``long_packet``
   * - input buffer holds one job, ``tready`` low until it is free
     - ``throughput``, ``output_backpressure``
     - ``cg_stream.cp_event.input_full``
   * - status beat fields, ``CONVERGED`` exactly when ``RESIDUAL`` is 0,
       correction bits past the last column are 0
     - scoreboard
     - ``cg_outcome.cp_outcome.*``
   * - a zero syndrome finishes in zero iterations
     - ``zero_syndrome``
     - ``cg_outcome.cp_outcome.converged_zero``
   * - early stop and the iteration cap
     - every decode test, ``rank_deficient``
     - ``cg_outcome.cp_outcome.converged_early``, ``converged_at_cap``,
       ``residual_after_cap``
   * - soft record fields, oscillation counts
     - scoreboard on the ``default`` and ``no_cluster`` builds
     - none
   * - result and soft streams with independent backpressure, next job
       decodes while the outputs are held
     - ``output_backpressure``, ``abort_result_waiting``,
       ``reconfig_soft_waiting``
     - ``cg_stream.cp_event.result_held_next_job``, ``soft_held_next_job``
   * - one result per packet, in order, with its tag
     - scoreboard
     - none
   * - abort at the prior check, in an iteration, in layered, at the cap
     - ``abort_before_first``, ``abort_mid_iteration``, ``abort_in_check``,
       ``abort_layered``
     - ``cg_outcome.cp_abort_point.prior_check``, ``flooding_iteration``,
       ``layered_iteration``, ``cap_check``
   * - abort with a result waiting or the next job buffered
     - ``abort_result_waiting``, ``abort_next_buffered``
     - ``cg_abort.cp_abort.taken``, ``job_buffered``
   * - abort for a tag not in the core, after the final check
     - ``abort_wrong_tag``, ``abort_after_final``
     - ``cg_abort.cp_abort.wrong_tag``, ``late``
   * - abort and convergence at the same check
     - ``abort_in_check``
     - ``cg_abort.cp_abort.converged_after_request``
   * - second abort for a job with one pending
     - ``abort_mid_iteration``
     - ``cg_abort.cp_abort.second_request``
   * - messages never wrap, posteriors never saturate
     - bound checkers, ``saturating_priors``,
       ``cluster_sixteen_saturating``
     - none
   * - reset in a commit, after a failed commit, with results held on both
       streams, on one or partly sent, and a packet waiting for ``ENABLE``,
       then a write, a read and a syndrome beat in the first cycle
     - ``reset_in_commit``
     - none
   * - reset in a register write in mid-traffic (taken with its response
       held, taken and reset before the response, address alone, data
       alone), then a write, a read and a syndrome beat in the first cycle
     - ``reset_in_write``
     - none

Cluster engines
~~~~~~~~~~~~~~~

The rows below run in the ``default`` build and in the engine builds that
the rules of section Builds in CI give them.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - feature
     - tests
     - cover points
   * - grouping of the types of one row pair into flooding passes
     - ``cluster_two_types``, ``cluster_three_types``,
       ``cluster_cross_row_passes``, ``cluster_pass_break``,
       ``review_row_pairs``, ``cluster_sixteen_types``,
       ``random_cluster_codes``
     - ``cg_config.cp_pass_types.*``, ``cp_pass_count.*``
   * - an engine idle in a pass (its planes masked)
     - ``cluster_idle_engine`` from a random initial state
     - ``cg_config.cp_engine_idle.idle``, ``all_busy``
   * - results independent of ``CLU_ENGINES`` (1 to 4, both schedules)
     - the engine-build rows of section Builds in CI, each against the one
       model, and the model self-test (``make test``), which decodes every
       cluster case with 1 to 4 engines
     - none (compared across builds)
   * - four-type code, two passes with three engines and one with four,
       its latency and its job interval with a job offered every 600 cycles
     - ``latency_four_types`` (also with four engines),
       ``cluster_mirror_pass``, ``cluster_idle_engine``
     - none
   * - entries of every engine at the two-word numbering, prefix read-ahead
       across the word boundary
     - ``review_fold2_engines``
     - none
   * - abort while a pass of several types is in flight
     - ``abort_cluster_pass``, ``review_abort_fold2``
     - none
   * - first job right after a commit, pass table just written
     - ``review_commit_then_job``
     - none
   * - ``STORAGE`` counted per engine, so a configuration can commit with
       more engines and fail with fewer
     - ``commit_rules`` in the ``default``, ``no_cluster`` and engine
       builds, and the model self-test
     - none
   * - ``ID.CLU_ENGINES``
     - ``reg_access`` in the shipped builds and with four engines
     - none

Design review findings
----------------------

Finding n of the first review is written 1.n here, and of the second review
2.n. The findings of the cluster engines change keep their numbers, 13 to 19.

=======  ==============================  ==========================================
finding  tests                           cover points
=======  ==============================  ==========================================
1.1      ``layered_cross_row``,          ``cg_config.x_schedule.layered_x_cluster``,
         ``layered_lift_max``,           ``layered_x_plain``
         ``layered_plain_9x9``
1.2      ``commit_rules``                none
1.3      ``abort_before_first``,         ``cg_outcome.cp_abort_point.*``
         ``abort_mid_iteration``,
         ``abort_in_check``,
         ``abort_layered``,
         ``abort_result_waiting``,
         ``abort_next_buffered``
1.4      ``enable_mid_packet``           none
1.5      ``cluster_twelve_types``        ``cg_config.cp_pass_count.several``
1.6      ``cluster_sixteen_saturating``  none
1.7      every decode test               none
1.8      ``reg_access``                  none
1.9      ``reconfig_soft_waiting``       ``cg_stream.cp_event.soft_held_next_job``
1.10     ``commit_rules``,               ``cg_config.cp_self_mirror.yes``
         ``cluster_self_mirror``
1.11     ``layered_plain_9x9``,          ``cg_config.cp_lift.fold_one``
         ``commit_rules``
1.12     ``latency``                     none
2.1      ``cluster_self_mirror``         ``cg_config.cp_self_mirror.yes``
2.2      ``latency_two_types``,          none
         ``throughput``
2.3      ``lift_max``, ``commit_rules``  ``cg_config.cp_lift.lift_max``,
                                         ``fold_two``
2.4      ``abort_wrong_tag``,            ``cg_abort.cp_abort.wrong_tag``, ``late``
         ``abort_after_final``
13       ``layered_three_types``,        ``cg_config.cp_pass_types.three``,
         ``cluster_three_types``         ``cp_engine_idle.all_busy``
14       ``latency_two_types``,          none
         ``latency_three_types``
15       ``latency_three_types``,        ``cg_config.cp_engine_idle.all_busy``
         ``latency_four_types``
16       ``make lint``, ``make elab``,   none
         ``make synth`` of the
         ``no_cluster`` build
17       ``cluster_idle_engine``         ``cg_config.cp_engine_idle.idle``
18       ``latency_two_types``,          none
         ``latency_three_types``
19       ``cluster_self_mirror``,        ``cg_config.cp_self_mirror.yes``
         ``cluster_weights``,
         ``cluster_weights_pass``
=======  ==============================  ==========================================

Builds in CI
------------

Every row of the test list runs in the ``default`` build. A row runs in
another build only where it reaches logic that differs there, and the table
below gives that logic for every such run. The other rows run in the
``default`` build alone.

``no_cluster`` has no cluster engine. Its registers read ``TYPES``, ``TYPE``
and ``WEIGHT`` as 0, its commit checks no cluster rule, its message memory
has one plane, its variable unit merges no cluster messages and its
sequencer walks no cluster pass. ``no_soft`` has no soft stream, no
oscillation counters and no soft half in the output buffers, and reads 0 in
``ID.SOFT``. The engine builds change the engine count alone. Their engines
are copies of the default build's, so what differs is the grouping limit of
a flooding pass, the storage limit of the last engine, the width of the
widest pass and ``ID.CLU_ENGINES``.

==============  =====================================  ==============================================
build           row (seed name)                        logic it reaches there
==============  =====================================  ==============================================
``no_cluster``  ``reg_access`` (base)                  register image without the cluster registers
\               ``commit_rules`` (base)                commit without the cluster rules, with types
                                                       written and ignored
\               ``decode_random_codes`` (third)        one-plane memory and the variable unit without
                                                       the merge, random lifts, both schedules
\               ``latency`` (base)                     latency of the plain build against its target
``no_soft``     ``reg_access`` (base)                  ``ID.SOFT`` at 0
\               ``output_backpressure`` (base)         results held in buffers without a soft half
\               ``drained_status`` (base)              ``STATUS.DRAINED`` from the result stream alone,
                                                       and after reset
\               ``packet_errors`` (base)               empty results packed without soft fields
\               ``latency`` (base)                     latency without the soft fields against its
                                                       target
``engines1``    ``commit_rules`` (engines)             ``STORAGE`` of engine 0 alone
\               ``cluster_sixteen_types`` (base)       sixteen passes of one type, the longest walk
``engines2``    ``commit_rules`` (engines)             engine 1 as the last engine, filled to its
                                                       eight passes
``engines4``    ``latency_four_types`` (base)          one pass of four types, the README's figure
                                                       with four engines
\               ``commit_rules`` (engines)             ``STORAGE`` of engine 3
\               ``reg_access`` (engines)               ``ID.CLU_ENGINES`` at 4, its one value with the
                                                       top bit set
==============  =====================================  ==============================================

Nothing else runs in these builds. The random rows (``random_cluster_codes``,
``stress``, ``soak_reset``) and the abort and reset rows reach no logic there
that the rows above leave out, so they run in the ``default`` build alone,
where their mixes of that logic are checked. A code whose passes change with
the engine count walks them with the same logic as in the default build,
where the cluster rows check it against the model, and the model self-test
decodes every cluster case with one to four engines. ``commit_rules`` does
not run in ``no_soft``, whose commit is the default build's.

``throughput`` runs in the ``default`` build alone. The job interval
follows from the latency of the gross code, which ``latency`` checks in each
shipped build, and ``throughput`` measured the same intervals in all three
builds when it ran there.

``soak`` runs 500 jobs and ``soak_reset`` 300 in ``make test``, the mutant
runs and ``make coverage``, on their fixed seeds. Most of their time is
fixed, so shorter runs would save little. The rows that CI runs shorter are
the tests with a ``DV_CI_LENGTH_<test>`` in ``dv/dv.mk``, and ``make soak``
runs each of them at its full length (3,000 jobs for ``soak`` and 1,000 for
``soak_reset``) in every build its rows name. A release runs ``make soak``.

Coverage run
------------

``make coverage`` compiles the testbench in Verilator for the default build,
runs the rows below and merges their data. Line and branch coverage of
``rtl/*.v`` must be at least 90%, and every covergroup bin must be hit or
carry an exclusion with its reason in ``dv/coverage/exclusions.txt``. A run
that fails (other than a listed known issue), a missing data file, an
unparsed line of a data file or of the merged report, and an exclusion that
matches no line, names no bin or was hit each fail the target.

=====================  ========================================================
group                  rows (first seed unless named)
=====================  ========================================================
registers and streams  ``reg_access``, ``commit_order``, ``drained_status``
codes and schedules    ``layered_lift_max``, ``layered_cross_row``,
                       ``lift_max``, ``zero_syndrome``, ``saturating_priors``,
                       ``cluster_weights``
aborts and resets      ``abort_before_first``, ``abort_result_waiting``,
                       ``reset_aimed``
random mixes           ``stress``, ``random_cluster_codes``,
                       ``decode_random_codes`` (first and third seed)
=====================  ========================================================

The rows were chosen from a measurement of 50 rows of the default build, each
with its own data. They are the cheapest set we found that reaches every
line, branch and bin that the 50 reached, plus the third seed of
``decode_random_codes``, the only row that draws a code of three block rows.
Two rows of that set, ``reg_rules_edges`` and ``layered_plain_rows_types``,
were then left out, because they cost 3 CPU minutes for 3 branches and 1
line. The 16 rows reach 99.6% of the decoder's lines and 98.7% of its
branches, and every bin. ``make test`` runs every row.

The builds without the cluster engine and without the soft stream are not
measured. Their two compiles cost about 40 CPU minutes, and in the last
measurement that included them they added 3 lines of ``ajk_host_output.v``,
which only the build without the soft stream elaborates, and 1 branch of
``ajk_host_commit.v``. ``make test`` runs their rows.

The Verilator step runs on one thread, and the C++ compile runs as a
sub-make that takes the cores of the make call. A compile of the default
build takes up to 5 GB.

Accuracy run
------------

``make accuracy`` runs outside CI. It decodes 10,000 trials at each of four
error rates (0.001, 0.002, 0.004 and 0.008) on three codes: the gross code,
the one-type accuracy code (12 × 6, A = x⁶y³ + x⁸y⁵ + x¹⁰,
B = x²y³ + x³y³ + x⁴y³, with the identity syndrome column; not the one-type
code of the latency target) and the two-type code (12 × 6, A = 1 + x + x²,
B = 1 + y + y², with the identity syndrome column). Every trial runs on the
default build, where the RTL must equal the fixed-point model and the failure
count must stay within 10% plus 3 of the double-precision model, and on the
build without the cluster engine, where the RTL gives the plain-BP column and
must equal the fixed-point model of that build. The model's own plain figure
is printed beside it.

``make osd-accuracy`` runs outside CI. For each trial of ``make
accuracy``'s error stream (the same codes, rates, trial count and seed name)
it decodes with the decoder's fixed-point model, sends the syndrome and the
model's soft record to the post-processor RTL at full size and compares
every result beat with the post-processor's model. It counts failures with
the rule of ``make accuracy`` for OSD-0 (``K`` = λ = 0), for the acceptance
``K`` = 128 and λ = 16, and for the acceptance search behind the plain-BP
model, with ``FORCE`` = 1 and every ``COST`` 1. The decoder's own counts
must equal in every setting. The RTL is not in the loop on the decoder's
side, and ``FORCE`` = 0 and other costs are not run.

Known gaps
----------

- ``make coverage`` runs neither ``soak`` nor ``soak_reset``. The 16 rows
  reach every point that ``soak_reset`` reached in the measurement that
  chose them.
- ``make coverage`` measures only the default build. The builds without
  the cluster engine or the soft stream, and those with one, two and four
  engines, are checked against the model by ``make test`` only.
- Only ``LANES`` = 121 is simulated.
- The abort bins infer from the ports where a job was. A request in the
  few cycles between the core taking a job and the previous result being
  offered can be counted as ``job_buffered``, and one that reaches the
  oldest job before the core takes it counts as ``late``.
- Cover properties of the bound checkers are printed by ``make coverage``
  but are not part of this plan.
- No test aims an abort at a tag that the job in the core shares with a
  waiting job.

Conflicts and reset
-------------------

Every row of the Conflicts table of the interface and every rule of its Reset
section is listed below with the tests whose code checks the outcome, not
only the stimulus. The abort rows are judged by the scoreboard, which fails a
result marked aborted unless the test allowed the abort, and compares every
aborted result with the model stopped at the reported iteration.

=====================================================  ================================
rule or requests that meet                             tests
=====================================================  ================================
read and write of one register in flight together      ``reg_access``
CFG write while enabled or not idle                    ``reg_access``,
                                                       ``reg_rules_edges``
``ENABLE`` 0 to 1 while not idle                       ``reg_access``,
                                                       ``reg_rules_edges``
``ENABLE`` cleared in the middle of a packet           ``enable_mid_packet``
``ABORT`` for a tag not in the core                    ``abort_wrong_tag``,
                                                       ``abort_next_buffered``,
                                                       ``abort_ignored``
``ABORT`` for a job with a packet error                ``abort_ignored``
``ABORT`` after the job's final check completed        ``abort_after_final``,
                                                       ``abort_ignored``
``ABORT`` and convergence at the same check            ``abort_in_check``
second ``ABORT`` for a job with one pending            ``abort_mid_iteration``,
                                                       ``abort_ignored``
new packet while the input buffer holds a job          ``output_backpressure``
result ready while an output buffer is occupied        ``output_backpressure``,
                                                       ``abort_result_waiting``
reset clears every register                            ``reg_access`` (from a random
                                                       state), ``reset_aimed``
reset drops every job and both output buffers          ``reset_aimed``,
                                                       ``reset_traffic``, ``stress``
no port ready or valid while in reset                  port checker in every test,
                                                       ``reset_aimed``,
                                                       ``reset_first_cycle``
a transfer in the first cycle after reset              ``reset_first_cycle``
a packet partly received at reset is lost              ``reset_aimed``
=====================================================  ================================

``reset_aimed`` resets between two beats of a packet, with results held by
backpressure and jobs in the core and the input buffer, while ``STATUS``
shows a commit, and with a pulse of ``rst_n`` between two clock edges. After
each reset it reads every register against its reset
value, waits with both outputs ready to see that nothing comes out, and
decodes again, starting with a packet that is short because framing starts
again after reset. While ``rst_n`` is low it offers a transfer on every input
channel and holds both output streams ready. ``reset_first_cycle`` offers a
write, a read, a commit, a syndrome beat, and all of them together, each in
the first cycle after a reset taken with jobs in the block. It confirms that
each was offered in that cycle and checks the written value, the read data,
the commit code and that the syndrome waits for ``ENABLE`` and is then
decoded.

Two rules are checked only in part. That the logic leaves reset on the
second rising edge after ``rst_n`` rises is checked only as no port being
ready before that edge, because a port may be not ready in any cycle. That a
taken abort ends its job at the first check that completes after it is held
only to the interface's bound of one iteration plus 40 cycles
(``abort_mid_iteration``, ``abort_in_check``),
because the checks are not seen at the ports.

Three more tests check rules outside the table. ``reg_rules_edges`` writes
and reads the misaligned offsets next to thirteen registers and every
unmapped offset, and then reads the whole map back unchanged. It also checks
that a write whose address and data arrive up to 22 cycles apart lands, that
the first CFG write taken after a job ends leaves that job's records as they
were, and that ``ITER_CAP`` = 255 reports 255 iterations. ``packet_lengths``
sends short packets of every length and long packets of up to 257 extra
beats on codes of one, two and three beats a packet. ``commit_order`` breaks
two commit rules at once and expects the code of the earlier rule, also where
a later cluster type fails an earlier rule than the type before it.

Post-processor
--------------

We verify the post-processor at its ports with a testbench of its own
(``dv/osd``). It drives the AXI4-Lite slave and both input streams through
the decoder's bus-functional models, takes expected results from the
post-processor's C model over DPI (``dv/model/ajk_osd_model.c``) and predicts
pairing, order, flow control and the counters itself from the interface. The
model was written from the algorithm notes only, and its self-test
(``make test``, ``osd-model-test``) compares it with a separate Gauss–Jordan
elimination on random matrices of up to 144 × 288, with rank deficiency,
zero and duplicate columns and syndromes in and outside the image. Every
test starts the design from a random state and runs in both builds,
``osd`` (the defaults) and ``osd_small`` (``MAX_ROWS`` = 16, ``MAX_COLS`` =
32, ``MAX_SINGLES`` = 8, ``MAX_LAMBDA`` = 4), unless its row in
``dv/osd/tests.list`` names one.

The flush tests, ``disabled_record_retired`` and ``random_traffic_flush``
run in ``osd_small`` only. A flush, pairing and the ``ENABLE`` rules do not
depend on the sizes, and a job decodes there in a few hundred cycles, which
keeps the CI run within its budget. In ``make test`` (``osd-test``) each of
the ten flush and disabled-record tests simulates 2,000 to 7,500 cycles,
and ``random_traffic_flush`` about 12,400.

The scoreboard applies a flush on the cycle of the write's response. It
closes a packet or record in progress as short with the tag of its first
beat, pairs by the usual rules and retires what is left, packets first.
While ``ENABLE`` is 0 it retires a complete record that meets an empty FIFO
at once, unless a syndrome packet is partly received, and it does so from
the cycle in which the write that clears ``ENABLE`` is issued. It judges a
packet or record, and sizes its error result, by the configuration
committed when its first beat was taken, which before the first commit
after reset has no columns (``flush_reset``, ``reset_mid_job``). A beat taken
between the write's response and the last ``CTRL`` read that still saw
``FLUSH`` at 1 fails the test. Each flush test also checks the errors and
tags of its results, in order, against a list written from the interface
apart from the scoreboard. A round behind three held jobs keeps the core
busy, so that the flush must still run while a beat is offered. The random
drains stop offering syndrome packets before they clear ``ENABLE`` and wait
for the records the sources owe, as the decoder's ``DRAINED`` would, before
they flush. The ``orphan`` seed of ``random_traffic`` reaches a drain with a
packet whose record was lost.

Three more benches cover what the ports show least:

- ``dv/unit/osd_elim`` drives the elimination chain alone with random
  matrices and orders at 16 and 144 rows and compares every leaving column,
  tag, residual, e0 and pivot with a GF(2) oracle of its own.
- ``dv/osd/chain`` connects the decoder to the post-processor through a
  broadcaster in the testbench. Every decoder result is checked against the
  decoder's model and every post-processor result against the
  post-processor's model fed the decoder model's soft record. It resets each
  block alone in mid-traffic and fills the post-processor's FIFO. It then
  drains both blocks by the interface's procedure three times: after a
  reset of the decoder alone in the middle of a soft record, after a reset
  of the post-processor alone followed by its configuration and enable, and
  with the FIFO full and the result stream held while the decoder has taken
  the first beat of a packet that the post-processor has not. To reach that
  state it lets one held result out whenever neither block takes the next
  packet, which happens when the post-processor still holds a job ahead of
  its elimination and so keeps an order bank. Each drain checks the
  decoder's ``DRAINED``, the post-processor's ``FLUSH`` (refused while it is
  enabled) and its counters, and is followed by good jobs, the first with a
  tag that was in flight before, which must decode bit-exact. After the reset of the post-processor alone,
  a configuration write that it refuses while a record comes in or a packet
  waits is repeated, and the lengths of what it takes before its commit are
  judged against the reset configuration (0 rows and columns).
- Bound checkers (``rtl/checkers/ajk_osd_*``) assert the handshakes, the
  FIFO, the order banks' issue, the chain's echelon invariant and zero exit
  (the syndrome excluded), one result per syndrome packet in order, and
  ``SOLVED`` against the chain's residual, in every simulation.
  ``ajk_osd_top_props.sv`` holds the top-level properties as one clocked
  expression each, so that the proofs below check the same text.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - feature or rule
     - tests
   * - register map, access rules, counters, ``CAPACITY``, ``ID``
     - ``reg_access``
   * - commit rules in table order, a failed commit changes nothing
     - ``commit_rules``
   * - lift 1, the 12 × 6 acceptance codes with their identity columns, the
       decoder's case files, random codes of every size class with
       rank-deficient H, 144 × 288
     - ``decode_lift_one``, ``decode_acceptance``, ``decode_cases``,
       ``decode_random_codes``, ``decode_max``
   * - order with ties, all equal, all zero, values at ±2047
     - ``order_ties``
   * - zero syndrome, syndrome outside the image (``SOLVED`` = 0 and its
       ``RESIDUAL``)
     - ``syndrome_edges``, ``decode_random_codes``
   * - ``K`` and λ at 0, at the maxima and above the non-pivot count
     - ``search_limits``, ``decode_lift_one``
   * - bypass and ``FORCE``
     - ``bypass_force``, ``bypass_latency``
   * - short and long packets on each input
     - ``packet_errors``, ``random_traffic``, the chained test
   * - pairing: a dropped and a duplicated packet on each input, then good
       jobs; a record compared while a job runs
     - ``pairing_recovery``, ``pairing_core_busy``, ``random_traffic``
   * - syndrome FIFO full, both order banks taken
     - ``fifo_full``, the chained test
   * - result backpressure across two jobs with different orders, a commit
       while results wait
     - ``output_backpressure``
   * - ``ENABLE`` cleared between the two packets of a job and inside each
       packet, then a reconfiguration; a lone record retired when ``ENABLE``
       is cleared
     - ``enable_between_packets``, ``enable_orphan_record``
   * - records taken while disabled without a stall and retired at once,
       long and short ones included; a record kept while a packet is partly
       received; a later job of a retired record's tag
     - ``disabled_record_retired``
   * - flush of a lone packet, a lone record, a packet and a record partly
       received, each behind held results and alone, with the next job's
       packet or a stray record offered while it runs; results, order,
       tags and counters
     - ``flush_lone_packet``, ``flush_lone_record``,
       ``flush_partial_packet``, ``flush_partial_record``
   * - flush with the result stream held, two lone packets, a partial packet
       and a partial record, nothing lost
     - ``flush_backpressure``
   * - ``FLUSH`` refused while enabled and together with ``ENABLE``; a second
       ``FLUSH``, ``ENABLE``, a CFG write and ``CTRL`` = 0 while a flush runs
     - ``flush_refused``
   * - reset in a flush, then every port in the first cycle after it
     - ``flush_reset``
   * - flush a few cycles after a record pairs while disabled and the next
       packet is offered; behind held results and a lone record that packet
       is let in and the flush retires it; the block is idle once the flush
       ends
     - ``flush_after_pairing``, ``random_traffic_flush``
   * - drain of a block alone with a packet whose record was lost; a stale
       record after a flush, then a job of its tag; drains at random points
       in random traffic
     - ``enable_orphan_packet``, ``flush_stale_record``, ``random_traffic``,
       ``random_traffic_flush``
   * - input gaps, records ahead of their packets
     - ``input_gaps``
   * - reset in mid-job, inside a packet on each input, inside a result and
       a commit, with accesses in the first cycle after it (a record taken
       then is closed by a flush); a reset of each block alone behind the
       decoder
     - ``reset_mid_job``, ``random_traffic``, the chained test
   * - the drain procedure behind the decoder after a reset of either block
       alone and with the FIFO full and the result stream held, then jobs
       of reused tags
     - the chained test
   * - latency, sustained interval and bypass against the interface's
       budgets, the latency at 144 × 288
     - ``latency``, ``interval``, ``bypass_latency``, ``latency_max``
   * - the register map from the interface's tables alone: reset values,
       every stored bit, reserved bits, all byte strobes, every offset,
       writes to RO registers, handshake order and a second access behind a
       held response
     - ``spec_reg_map``
   * - failed commits and ``ERROR``, ``ENABLE`` refused while not idle, CFG
       writes while busy, the counters, and resets against accesses, a
       commit and traffic
     - ``spec_ctrl_rules``, ``spec_reset_access``
   * - two packets of one tag with different syndromes; a record offered
       during a commit; ``ENABLE`` cleared with a record behind a busy core;
       both order banks with a job held in the core
     - ``spec_same_tag``, ``spec_record_commit``,
       ``spec_disabled_record_busy``, ``spec_banks_busy``

Three points of the interface shape how the tests drive the block:

- A disabled block compares a lone record a few cycles after its ``tlast``,
  and whether a syndrome packet offered in those cycles is taken is free.
  The tests do not offer one there. A flush round offers either a packet or
  a record, never both, a record offered in the first cycle after reset is
  held after its first beat, and the random drains stop the syndrome source
  first. A random drain that did not stop it reached the case: a record that
  arrived after a flush paired with a duplicate packet let in this way.
- With ``ENABLE`` cleared and the core free, a lone record is retired once
  it is compared, and ``enable_orphan_record`` checks that.
- A flush closes a packet whose ``tlast`` has not come as short even when it
  already has its full length (``flush_partial_packet`` in ``osd_small``,
  where the held syndrome packet is a long one of a one-beat geometry).

The post-processor's proofs are tasks of ``make formal``, and each runs alone
with ``make formal-run FORMAL_TASK=NAME``. They take two harnesses in
``dv/formal``.

The chain harness holds ``ajk_osd_elim`` alone at 6 rows. Its proof assumes
these rules of the column stream, and the chain checker asserts the same rules
in every simulation:

- the row count is at most ``MAX_ROWS``, and 1 to ``MAX_ROWS`` while columns
  come in,
- a syndrome enters only when no other syndrome is in the chain,
- it changes only between jobs, once the syndrome of the last job has left
  (a commit needs the block idle), while beats of that job may still be in
  the stages past its exit,
- the chain is cleared after a change before the next column enters,
- no column other than the syndrome has a bit past the last row.

The top harness holds ``ajk_osd_top`` at 65 rows and 5 columns, so that
packets and records have two beats and a flush can close either. The commit
is replaced by one that loads exactly this configuration one cycle after it
starts, and the column generators, chain and sweep by free outputs. The
proof assumes that the bus and both inputs keep a request, its address, data,
tag and ``tlast`` until it is taken, and ``ajk_osd_top_props.sv`` asserts
these rules in simulation. Stream data may change while a beat waits, which
only widens the environment.

The progress bounds count only cycles in which the result stream is not
stalled, the column generators are not busy and no job waits for the sweep's
choice, so they hold whatever the core takes. A job holds the core for at
most ``MAX_ROWS`` + ``MAX_COLS`` + 48 such cycles, a command of the
sequencer and a result of the output unit wait at most ``MAX_ROWS`` + 32, and
a flush hands over a result, or ends, within ``MAX_ROWS`` + ``MAX_COLS`` + 48
after it starts or after its previous result.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - task
     - properties
     - strength
   * - ``osd_elim/prove``
     - every held pivot is 1 at its own check and 0 at the check of every
       earlier pivot, and every column other than the syndrome leaves as 0
     - full proof (PDR)
   * - ``osd_pair/order``
     - FIFO count and held packets at most four, no first beat into a full
       FIFO, a pop only of a held packet, no beat taken in a flush, no
       packet or record held when a flush ends, one response per register
       access, no ready or valid in reset
     - full proof (PDR)
   * - ``osd_pair/order_full``
     - a result of a packet has one and takes the tag of the oldest packet
       still without a result, the same for records, and at most seven of
       each without a result, with the twelve invariants of
       ``ajk_osd_pair_checker.sv`` that tie every tag held in the FIFO, soft
       input, order banks, sequencer, output unit and result buffer to those
       queues
     - full proof (k-induction, depth 2)
   * - ``osd_pair/progress``
     - the four progress bounds, at 4 rows and 5 columns
     - full proof (PDR)
   * - ``osd_elim/cover``, ``osd_pair/cover``, ``osd_pair/cover_small``
     - a full chain, a leaving column, a nonzero residual, a reduced pivot,
       decoded, retired and disabled-record results, a flush that closes a
       packet or a record, retires a packet and ends
     - cover to depth 16, and to depth 30 at 65 and at 4 rows

We exclude the syndrome from the zero exit, because its residual is nonzero
whenever it lies outside the image of H. The chain's data properties of
``ajk_osd_top_props.sv`` (zero exit, stage order, ``SOLVED`` against the
residual) are left out of the top harness, where the chain is cut.

The result order is proved at 65 rows and 5 columns with one fixed
configuration from the commit stub. Alone, its properties are not inductive,
and PDR did not decide them in ten minutes. The invariants of the pair
checker, each proved in the same induction, make them inductive at depth 2.
The checker copies the state encodings of the host, sequencer and output
unit, so it must follow them. Simulation asserts the properties and the
invariants in every post-processor test.

Three faults applied to copies of the RTL show that the proofs can fail. A
stage that reduces by the wrong check fails ``osd_elim/prove`` at step 6, a
packet retired on a later tag match with the tag of the FIFO's second entry
fails ``osd_pair/order_full`` in its induction step,
and an output unit that never hands over a result of one tag fails
``osd_pair/progress`` at step 49. These copies are not kept.

The post-processor's 30 mutant rows (M49 to M78) run in ``make mutants``
against the tests their rows name, in the ``osd_small`` build, except M50.
That row writes the derived sizes in every step of the commit's second walk
but the size step, which leaves the bases of unused block columns at their
multiples of the lift area, and at the 12 × 12 lift those pass 511 and wrap
below the used columns. Only ``decode_max`` and ``latency_max`` in the
``osd`` build run such a code, and the row names ``decode_max``, where the
column generator's checker stops it. The four survivors
(M54, M55, M63, M71) are proved equivalent with eqy, M55 on the commit unit
and one check-vector generator from a start in reset, and no row is waived.
Every row names
the cheapest run of the test lists found to kill it, or for a survivor a
short run that reaches its line, and ``dv/mutants/cheapest.tsv``, which
``dv/mutants/cheapest.py`` writes, keeps the search's evidence.

Post-processor coverage
~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` compiles the post-processor's testbench in Verilator
once, in the ``osd_small`` build, and runs every row of
``dv/osd/tests.list`` that runs in that build (36 of the 42 rows). The six
rows left out run only in the ``osd`` build: ``decode_acceptance`` and the
latency, interval and bypass timing rows. The compile takes about seven CPU
minutes and the 36 runs about 11 CPU seconds together. The data are merged
with the decoder's, and the files ``rtl/ajk_osd_*.v`` are reported in a table of
their own against a target of 90% of lines and 90% of branches. The RAM
wrapper and the reset synchronizer, which both blocks instantiate, are
counted with the decoder's files.

The exclusions, each with its reason in ``dv/coverage/exclusions.txt``, are:

- the default arms of the commit and output state registers and of the
  configuration write's select, which no reachable encoding takes,
- the padding of the order unit's column counts. No group of 16 columns is
  padded in either build, and the count tree pads leaves only in the
  ``osd`` build, which coverage does not compile.

One branch stays open. The soft input's beat counter holds at its maximum
only in a record of 128 beats or more, and none of these runs sends one.

``make coverage`` measures 1,202 of 1,202 lines (100%) and 647 of 648
branches (99.8%) of the post-processor's files, and every one of its 53
bins is hit, with none excluded.

Two cover properties of the bound checkers are not hit by these runs. The
host checker's short syndrome packet that ends with ``tlast`` cannot occur
in ``osd_small``, where a syndrome packet has one beat and a short one comes
only from a flush. The order checker's ``c_back_to_back`` (a record's first
beat in the cycle after the previous record is done) is not reached either.

==================  =========================================================
group               samples
==================  =========================================================
``cg_osd_result``   every result without an error code: ``SEARCH.K``
                    (``none``, ``some``, ``max`` at ``MAX_SINGLES``), λ
                    (``none``, ``one``, ``some``, ``max`` at
                    ``MAX_LAMBDA``), K and λ above the non-pivot count,
                    rank (``full``, ``deficient``, ``full_max_rows``),
                    candidate kind (``e0``, ``single``, ``pair``), chosen
                    index (``e0``, first, inner and last single, first,
                    inner and last pair), bypass (``bypassed``, ``forced``,
                    ``decoded`` after the hard decision failed) and
                    ``SOLVED``. A bypassed result counts in ``cp_bypass``
                    only.
``cg_osd_error``    the error code of every result, all seven codes
``cg_osd_resync``   pairing outside a flush: packets retired before a match
                    (``packets_before_match``, ``several_before_match``), a
                    record retired alone while enabled (``record_alone``)
                    and while disabled (``record_disabled``)
``cg_osd_flush``    every flush the block applies: ``lone_packet``,
                    ``lone_record``, ``partial_packet``, ``partial_record``,
                    ``backpressure`` (result stream held),
                    ``nothing_held``, ``pairs_first`` and
                    ``reset_in_flush``
``cg_osd_stream``   a result held at its first beat, inside it and with the
                    next result decided, a syndrome packet refused with the
                    FIFO full and while disabled, a record refused while
                    enabled, and a result and a syndrome packet held
                    together
==================  =========================================================

The covergroups (``dv/osd/ajk_osd_coverage.svh``) read the environment and
the scoreboard and draw no random numbers. They are built in an initial
block of their own, so that the simulator runs stay as they were. The
scoreboard decides pairing at the falling edge, and every new expected
result is classified at the next rising edge by its id. A flush is a
``FLUSH`` write that the block takes while disabled, and what the scoreboard
retires in that cycle is what the flush retired. A result is sampled once
the scoreboard has checked it, so every value sampled has matched the model.

Mutant proofs
-------------

A survivor is proved equivalent with eqy from the configuration that its
verdict names in ``dv/mutants/eqy/``, run by ``make mutants`` on the original
RTL and the row's copy. eqy compares the copies wherever the original's value
is known, from an unknown start, so a value that only reset sets is compared
after reset. The mutated register is left unmatched, and the logic of the
flags that guard its readers is added to their partitions. Where a proof
needs the reset at its start, its wrapper holds the reset low in the first
cycle with a register that has an initial value, and leaves it free after
that.

Every partition is proved by k-induction in smtbmc or by abc pdr. eqy's
``sat`` strategy is not used, and ``make mutants`` refuses a configuration
that names it. That strategy finds no model in its base case once the gate
copy holds registers, so it passes any partition whose induction step holds.
Two small designs show it: a register loaded from ``a[0]`` against one
loaded from ``a[1]``, and a register whose reset value differs between the
copies, are both passed by ``sat`` and both failed by smtbmc and pdr. The
partitions that hold no fault have the same logic in both copies, so each
configuration merges them into a few large partitions, because every
partition costs a solver start. The partitions that read the mutated
register stay on their own, and some are pinned to pdr.

No strategy has a time limit, and ``make mutants`` refuses a configuration
with a strategy ``timeout`` line. A partition goes on to the next strategy
only when induction at the strategy's depth neither proves nor refutes it.
The limits below can only fail a proof. Every process of a proof
may use 900 s of CPU time (``MUTANTS_PROOF_CPU``), and a solver stopped
there fails its partition and the row. The largest solver run, smtbmc on
a merged partition of M38, took 37 to 49 s of CPU time and the M38 proof
147 to 201 s in all, in ``make mutants`` and in ``make mutants-prove``
runs of M38. A proof that has not ended after an
hour of wall time fails as well (``MUTANTS_PROOF_TIMEOUT``), which catches
only a hang. In a run of the table each proof proves as many partitions at
once as the cores divided by the script's jobs, so the proofs side by side
fill the cores, and a proof run alone (``make mutants-prove``) uses every
core. A proof also fails when one of its pin, apply or noapply lines names
a partition that eqy did not make, so a renamed partition cannot fall to
another strategy unnoticed.

The configuration of every equivalent row was run once against a copy with a
second, visible fault in the logic it proves (a changed load line or a reset
value that is read without a guard), and each of those runs failed. The
control row's configuration was run once on an unchanged copy and passed.
These runs were repeated with the configurations as they are now, with no
time limits. Every equivalent row failed on its second fault, and the
control passed. For M14 and M37 the second fault first changed a matched
register, so a further run changed a line that only the partitions that
read the mutated register see, and those partitions failed as well. The
copies are not kept.
