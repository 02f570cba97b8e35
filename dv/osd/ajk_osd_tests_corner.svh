// Directed corner cases of the flow: jobs whose neighbours meet them on shared state.

// A bypassed job whose record is followed at once by the next job's record. The next record
// fills the other order bank while the bypass decision is taken, and the core is free, so the
// bypassed job must still meet the bypass budget.
class ajk_osd_test_bypass_next_record extends ajk_osd_test_perf;
  function new(ajk_osd_env env);
    super.new("bypass_next_record", env);
  endfunction

  virtual task body();
    ajk_osd_config list[$];
    int worst = 0;
    if (!acceptance_fits()) return;
    acceptance(list, 0);
    foreach (list[n]) begin
      env.program_ok(list[n]);
      for (int j = 0; j < 3; j++) begin
        ajk_osd_packet synds[$];
        ajk_osd_packet softs[$];
        ajk_cols_t err = random_error(list[n], 30_000);
        int values[$];
        int first;
        ajk_osd_expect e;
        env.wait_drained();
        env.wait_cycles(50);
        env.res_mon.ready_pct = 100;

        // BYPASSED JOB, THEN ANY JOB RIGHT BEHIND IT
        // On the second round the job behind has a record of one beat, which sends the fill
        // bank back to the bypassed job's bank while its last beat is still in flight. That
        // beat holds an error, so a decision taken on the sum before it would not bypass.
        if (j == 1) err[list[n].columns()-1] = 1'b1;
        soft_values(list[n], err, values, 2047, 0);
        add_job(list[n], list[n].code.syndrome_of(err), values, synds, softs);
        if (j == 1) begin
          int other[$];
          soft_values(list[n], random_error(list[n], 30_000), other, 2047, 8);
          add_job(list[n], '0, other, synds, softs, AJK_JOB_OK, AJK_JOB_SHORT,
                  0, list[n].soft_beats() - 1);
        end else begin
          add_random_job(list[n], 30_000, synds, softs, 8);
        end
        softs[1].after = null;
        first = env.sb.finished.size();
        fork
          begin
            env.send_packet(synds[0], -1, 1);
            env.send_packet(synds[1], -1, 1);
          end
          begin
            wait (synds[1].sent);
            env.send_packet(softs[0], -1, 1);
            env.send_packet(softs[1], -1, 1);
          end
        join
        env.wait_drained();
        env.res_mon.ready_pct = 70;

        e = env.sb.finished[first];
        if (!e.bypassed) fail("the first job of the pair was not bypassed");
        $display("[%0d] %s: bypass with a record behind it, %0d cycles", env.cycle(),
                 list[n].name, e.latency());
        if (e.latency() > worst) worst = e.latency();
      end
    end
    $display("FIGURE osd_bypass_next_record cycles=%0d bound=%0d config=%s", worst,
             AJK_OSD_TB_BYPASS, list[0].name);
    if (worst > AJK_OSD_TB_BYPASS)
      fail($sformatf("bypass latency %0d cycles with a record behind it, over the budget of %0d",
                     worst, AJK_OSD_TB_BYPASS));
  endtask
endclass

// A decode job that is paired while the output unit still offers the result of the job before
// it, which the held result stream keeps there. The paired job has entered the core, so BUSY
// must read 1 until the stream moves again.
class ajk_osd_test_busy_paired_job extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("busy_paired_job", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(random_code("busy_paired_code", 0, 6));
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    env.program_ok(cfg);

    // RESULT IN THE BUFFER, RESULT IN THE OUTPUT UNIT, THIRD JOB PAIRED
    env.res_mon.hold = 1;
    for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs);
    fork
      env.send_streams(synds, softs);
    join_none
    env.wait_cycles(4_000);
    expect_status_bits(1, 0, 1, "with a paired job waiting for the output unit");

    env.res_mon.hold = 0;
    env.wait_drained();
    env.wait_idle("after the held results left");
    expect_status_bits(1, 1, 0, "once drained");
  endtask
endclass

// A packet whose record was lost waits in the FIFO when ENABLE is cleared, and the next job is
// offered. Its packet would open a new job and is refused, and its record, which ENABLE never
// gates, finds no packet of its tag and is retired. The drain of a block alone then flushes the
// lost record's packet while the next packet stays offered. Once enabled again the block takes
// that packet, which decodes with its record sent again.
class ajk_osd_test_enable_orphan_packet extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("enable_orphan_packet", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("orphan_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_osd_packet again;
    int first;
    env.program_ok(cfg);
    add_random_job(cfg, 40_000, synds, softs);
    void'(softs.pop_back());
    add_random_job(cfg, 40_000, synds, softs);
    softs[0].after = null;
    first = env.sb.finished.size();
    env.send_packet(synds[0]);
    env.wait_cycles(50);
    env.set_enable(0, 0);
    expect_status_bits(0, 0, 0, "with a packet held whose record was lost and ENABLE clear");

    // NEXT JOB, RECORD SENT WHILE ITS PACKET IS REFUSED
    fork
      env.send_packet(synds[1]);
    join_none
    env.wait_cycles(200);
    env.send_packet(softs[0]);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_cycles(200);
    if (synds[1].first_beat_cycle != 0)
      fail("the next job's packet was taken with ENABLE clear and no record waiting for it");
    if (results_with_error(first, AJK_OSD_JOB_UNPAIRED_SOFT) != 1)
      fail("the next job's record was not retired while its packet was refused");
    expect_status_bits(0, 0, 0, "with the lost record's packet still held");

    // DRAIN
    env.flush("with a packet whose record was lost");
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle("after the flush");
    if (results_with_error(first, AJK_OSD_JOB_UNPAIRED_SYND) != 1)
      fail("the packet whose record was lost was not retired by the flush");
    if (env.sb.finished.size() - first != 2 ||
        env.sb.finished[first].tag != softs[0].tag || env.sb.finished[first+1].tag != synds[0].tag)
      fail("the retired record and the flushed packet did not leave in that order");
    env.wait_cycles(200);
    if (synds[1].first_beat_cycle != 0) fail("the next job's packet was taken by the flush");
    env.check_counters("after the drain");

    // RE-ENABLE
    env.program_ok(cfg, 0);
    while (!synds[1].sent) env.wait_cycles(1);
    begin
      int values[$];
      for (int q = 0; q < cfg.columns(); q++) values.push_back(softs[0].llr[q]);
      again = env.soft_record(cfg, values, softs[0].tag);
    end
    env.send_packet(again);
    env.wait_drained();
    if (decoded_since(first) != 1) fail("the next job did not decode after the re-enable");
    synds.delete();
    softs.delete();
    for (int n = 0; n < 2; n++) add_random_job(cfg, 40_000, synds, softs);
    run(synds, softs);
  endtask
endclass
