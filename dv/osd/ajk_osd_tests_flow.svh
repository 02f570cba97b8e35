// Packet errors, pairing, flow control, ENABLE and reset under traffic.

// Short and long packets on each input, mixed with good jobs.
class ajk_osd_test_packet_errors extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("packet_errors", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("errors_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    // synd error, synd extra beats, soft error, soft extra beats
    int kinds[$][4];
    int want[int];
    int first = env.sb.finished.size();
    kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_OK, 0});
    if (cfg.synd_beats() > 1) kinds.push_back('{AJK_JOB_SHORT, 1, AJK_JOB_OK, 0});
    kinds.push_back('{AJK_JOB_LONG, 1, AJK_JOB_OK, 0});
    kinds.push_back('{AJK_JOB_LONG, 3, AJK_JOB_OK, 0});
    if (cfg.soft_beats() > 1) begin
      kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_SHORT, 1});
      kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_SHORT, cfg.soft_beats() - 1});
      kinds.push_back('{AJK_JOB_LONG, 2, AJK_JOB_SHORT, 1});
    end
    kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_LONG, 1});
    kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_LONG, 4});
    kinds.push_back('{AJK_JOB_OK, 0, AJK_JOB_LONG, 40});
    kinds.push_back('{AJK_JOB_LONG, 12, AJK_JOB_OK, 0});
    if (cfg.synd_beats() > 1) kinds.push_back('{AJK_JOB_SHORT, 1, AJK_JOB_LONG, 2});
    env.program_ok(cfg);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) kinds.shuffle();
      foreach (kinds[n]) begin
        ajk_cols_t err = random_error(cfg, 30_000);
        int values[$];
        int code_of;
        soft_values(cfg, err, values, 2047, 8);
        add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, kinds[n][0], kinds[n][2],
                kinds[n][1], kinds[n][3]);
        add_random_job(cfg, 30_000, synds, softs);
        code_of = (kinds[n][0] == AJK_JOB_SHORT) ? AJK_OSD_JOB_SYND_SHORT :
            (kinds[n][0] == AJK_JOB_LONG) ? AJK_OSD_JOB_SYND_LONG :
            (kinds[n][2] == AJK_JOB_SHORT) ? AJK_OSD_JOB_SOFT_SHORT :
            (kinds[n][2] == AJK_JOB_LONG) ? AJK_OSD_JOB_SOFT_LONG : AJK_OSD_JOB_OK;
        want[code_of] = want.exists(code_of) ? want[code_of] + 1 : 1;
      end
    end
    run(synds, softs);
    foreach (want[code_of]) begin
      if (code_of != AJK_OSD_JOB_OK && results_with_error(first, code_of) != want[code_of])
        fail($sformatf(
             "%0d results with error %0d, expected %0d",
             results_with_error(
                 first, code_of
             ),
             code_of,
             want[code_of]
             ));
    end
  endtask
endclass

// A dropped and a duplicated packet on each input, each followed by good jobs that must decode.
class ajk_osd_test_pairing_recovery extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("pairing_recovery", env);
  endfunction

  function void good_jobs(ajk_osd_config cfg, int count, ref ajk_osd_packet synds[$],
                          ref ajk_osd_packet softs[$]);
    for (int n = 0; n < count; n++) add_random_job(cfg, 40_000, synds, softs, 8);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::three_type() : max_code("pairing_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    int first;
    int goods;
    int lone_records;
    int lone_packets;
    env.program_ok(cfg);
    first = env.sb.finished.size();
    good_jobs(cfg, 2, synds, softs);

    // dropped syndrome packet: its record is retired alone
    add_random_job(cfg, 40_000, synds, softs);
    void'(synds.pop_back());
    softs[$].after = synds[$];
    good_jobs(cfg, 3, synds, softs);

    // dropped record: its packet is retired by the next record
    add_random_job(cfg, 40_000, synds, softs);
    void'(softs.pop_back());
    good_jobs(cfg, 3, synds, softs);

    // duplicated syndrome packet: the copy is retired by the next record
    add_random_job(cfg, 40_000, synds, softs);
    begin
      ajk_osd_packet copy = env.synd_packet(cfg, synds[$].syndrome, synds[$].tag);
      synds.push_back(copy);
    end
    good_jobs(cfg, 3, synds, softs);

    // duplicated record: the copy finds no packet and is retired alone
    add_random_job(cfg, 40_000, synds, softs);
    begin
      int values[$];
      for (int q = 0; q < cfg.columns(); q++) values.push_back(softs[$].llr[q]);
      softs.push_back(env.soft_record(cfg, values, softs[$].tag));
      softs[$].after = synds[$];
    end
    good_jobs(cfg, 3, synds, softs);

    // two dropped records in a row: both packets are retired, oldest first
    add_random_job(cfg, 40_000, synds, softs);
    void'(softs.pop_back());
    add_random_job(cfg, 40_000, synds, softs);
    void'(softs.pop_back());
    good_jobs(cfg, 3, synds, softs);

    // a packet with a length error whose record was lost is retired like any other
    begin
      ajk_cols_t err = random_error(cfg, 40_000);
      int values[$];
      soft_values(cfg, err, values);
      add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs,
              (cfg.synd_beats() > 1) ? AJK_JOB_SHORT : AJK_JOB_LONG);
      void'(softs.pop_back());
      good_jobs(cfg, 2, synds, softs);
    end

    // a long record whose packet was lost is retired alone
    begin
      ajk_cols_t err = random_error(cfg, 40_000);
      int values[$];
      soft_values(cfg, err, values);
      add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, AJK_JOB_OK, AJK_JOB_LONG, 0, 2);
      void'(synds.pop_back());
      softs[$].after = synds[$];
      good_jobs(cfg, 2, synds, softs);
    end
    run(synds, softs);

    // a packet that arrives after its record was compared is not considered for it
    synds.delete();
    softs.delete();
    add_random_job(cfg, 40_000, synds, softs);
    void'(softs.pop_back());
    add_random_job(cfg, 40_000, synds, softs);
    softs[0].after = null;
    env.send_packet(synds[0]);
    env.send_packet(softs[0]);
    env.wait_cycles(300);
    env.send_packet(synds[1]);
    synds.delete();
    softs.delete();
    good_jobs(cfg, 3, synds, softs);
    run(synds, softs);

    goods = decoded_since(first);
    lone_records = results_with_error(first, AJK_OSD_JOB_UNPAIRED_SOFT);
    lone_packets = results_with_error(first, AJK_OSD_JOB_UNPAIRED_SYND);
    if (lone_records != 4 || lone_packets != 7 || goods != 26)
      fail($sformatf(
           "%0d UNPAIRED_SOFT, %0d UNPAIRED_SYND and %0d decoded, expected 4, 7 and 26",
           lone_records,
           lone_packets,
           goods
           ));
  endtask
endclass

// A record that completes while a job runs is compared with the FIFO only once the core holds
// no job, so a packet of its tag that arrives in the meantime is paired with it, and the
// packet before it, whose record was lost, is retired.
class ajk_osd_test_pairing_core_busy extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("pairing_core_busy", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(max_code("busy_code"));
    int first;
    env.program_ok(cfg);
    first = env.sb.finished.size();
    for (int round = 0; round < 3; round++) begin
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_osd_expect running;
      ajk_osd_packet late;
      // job J runs; x lost its record; y's record comes before its packet
      add_random_job(cfg, 40_000, synds, softs);
      add_random_job(cfg, 40_000, synds, softs);
      add_random_job(cfg, 40_000, synds, softs);
      env.wait_drained();
      env.res_mon.ready_pct = 100;
      env.send_packet(synds[0]);
      env.send_packet(synds[1]);
      env.send_packet(softs[0], -1, 1);
      env.wait_cycles(1);
      running = env.sb.expected[$];
      env.sb.defer_pairing = 1;
      softs[2].after = null;
      env.send_packet(softs[2], -1, 1);
      env.wait_cycles(5);
      env.send_packet(synds[2], -1, 1);
      late = synds[2];
      env.wait_cycles(1);
      env.sb.defer_pairing = 0;
      synds.delete();
      softs.delete();
      for (int n = 0; n < 2; n++) add_random_job(cfg, 40_000, synds, softs);
      run(synds, softs);
      env.res_mon.ready_pct = 70;

      // The running job must have held the core until the late packet was in: its last result
      // beat comes some cycles after the core is free.
      if (running.error != AJK_OSD_JOB_OK || running.result_cycle < late.last_beat_cycle + 20)
        fail($sformatf(
             "%s ended at %0d, before the late packet at %0d, so the case was not reached",
             running.text(),
             running.result_cycle,
             late.last_beat_cycle
             ));
    end
    if (results_with_error(
            first, AJK_OSD_JOB_UNPAIRED_SOFT
        ) != 0 || results_with_error(
            first, AJK_OSD_JOB_UNPAIRED_SYND
        ) != 3)
      fail($sformatf(
           "%0d UNPAIRED_SOFT and %0d UNPAIRED_SYND results, expected 0 and 3",
           results_with_error(
               first, AJK_OSD_JOB_UNPAIRED_SOFT
           ),
           results_with_error(
               first, AJK_OSD_JOB_UNPAIRED_SYND
           )
           ));
  endtask
endclass

// The syndrome FIFO full, both order banks taken, and both under held results.
class ajk_osd_test_fifo_full extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("fifo_full", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("fifo_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_osd_packet none[$];
    env.program_ok(cfg);

    // FOUR PACKETS HELD, THE FIFTH WAITS
    for (int n = 0; n < 5; n++) add_random_job(cfg, 40_000, synds, softs);
    for (int n = 0; n < 4; n++) env.send_packet(synds[n]);
    fork
      env.send_packet(synds[4]);
    join_none
    env.wait_cycles(1_000);
    if (synds[4].first_beat_cycle != 0) fail("a fifth syndrome packet was taken with four held");
    expect_status_bits(1, 0, 0, "with four syndrome packets held");
    env.send_streams(none, softs);
    env.wait_drained();

    // TWO RECORDS HELD WITHOUT PACKETS, THE THIRD WAITS
    synds.delete();
    softs.delete();
    for (int n = 0; n < 3; n++) begin
      add_random_job(cfg, 40_000, synds, softs);
      softs[n].after = null;
    end
    env.send_packet(softs[0]);
    env.send_packet(softs[1]);
    fork
      env.send_packet(softs[2]);
    join_none
    env.wait_cycles(1_000);
    if (softs[2].first_beat_cycle != 0) fail("a third soft record was taken with two held");
    expect_status_bits(1, 0, 0, "with two soft records held");
    env.send_streams(synds, none);
    env.wait_drained();

    // BOTH FULL UNDER HELD RESULTS
    synds.delete();
    softs.delete();
    env.res_mon.hold = 1;
    for (int n = 0; n < 8; n++) add_random_job(cfg, 40_000, synds, softs);
    fork
      env.send_streams(synds, softs);
    join_none
    env.wait_cycles(6_000);
    env.res_mon.hold = 0;
    env.wait_drained();
  endtask
endclass

// Results held across two jobs with different orders, then a reconfiguration while they wait.
class ajk_osd_test_output_backpressure extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("output_backpressure", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("held_code");
    ajk_code other = (env.max_rows >= 72) ? ajk_codes::lift_max() : random_code("other_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_config next_cfg = config_of(other, env.max_singles / 2, env.max_lambda / 2);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    bit [31:0] status;
    longint unsigned start;
    cfg.random_costs(1, 30);
    env.program_ok(cfg);

    // two jobs behind a held result stream; the second job's order reverses the first's
    env.res_mon.hold = 1;
    begin
      ajk_cols_t err = random_error(cfg, 40_000);
      int values[$];
      int reversed[$];
      soft_values(cfg, err, values, 2047, 10);
      foreach (values[q]) reversed.push_back(values[q] == -2048 ? 2047 : -values[q]);
      add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs);
      add_job(cfg, cfg.code.syndrome_of(random_error(cfg, 40_000)), reversed, synds, softs);
    end
    env.send_streams(synds, softs);

    // the block becomes idle with both results waiting
    start = env.cycle();
    do env.read_status(status); while (!status[AJK_OSD_STAT_IDLE] && env.cycle() - start < 20_000);
    if (!status[AJK_OSD_STAT_IDLE] || status[AJK_OSD_STAT_BUSY])
      fail($sformatf("STATUS 0x%08x with two results held: expected IDLE 1, BUSY 0", status));

    // reconfigure while they wait; they keep their own geometry
    env.set_enable(0);
    env.wait_idle("with results held");
    begin
      bit [11:0] addr [$];
      bit [31:0] data [$];
      bit [ 1:0] resp;
      next_cfg.reg_image(addr, data);
      foreach (addr[n]) env.expect_write(addr[n], data[n], 0, "with results held");
      env.write(AJK_OSD_REG_CTRL, 32'h1, resp);
      if (resp != 0) fail("the commit with results held was refused");
      env.active = next_cfg;
      env.sb.set_active(next_cfg);
    end
    env.wait_cycles(200);
    env.res_mon.hold = 0;
    env.wait_drained();

    // jobs of the new configuration, then random backpressure
    synds.delete();
    softs.delete();
    for (int n = 0; n < 3; n++) add_random_job(next_cfg, 40_000, synds, softs);
    run(synds, softs);
    env.program_ok(cfg);
    synds.delete();
    softs.delete();
    env.res_mon.ready_pct = 15;
    for (int n = 0; n < 6; n++) add_random_job(cfg, 40_000, synds, softs);
    run(synds, softs);

    // three jobs behind a held stream
    synds.delete();
    softs.delete();
    env.res_mon.hold = 1;
    for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs);
    fork
      env.send_streams(synds, softs);
    join_none
    env.wait_cycles(4_000);
    env.res_mon.hold = 0;
    env.res_mon.ready_pct = 70;
    env.wait_drained();
  endtask
endclass

// ENABLE cleared between the two packets of a job and in the middle of each packet, then a
// reconfiguration and re-enable.
class ajk_osd_test_enable_between_packets extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("enable_between_packets", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("enable_code");
    ajk_code other = (env.max_rows >= 72) ? ajk_codes::cluster_two() : random_code("other_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_config next_cfg = full_search(other, 0);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_osd_packet blocked[$];
    ajk_osd_packet blocked_soft[$];
    env.program_ok(cfg);

    // BETWEEN THE PACKETS
    add_random_job(cfg, 40_000, synds, softs);
    add_random_job(cfg, 40_000, blocked, blocked_soft);
    env.send_packet(synds[0]);
    env.set_enable(0, 0);
    expect_status_bits(0, 0, 0, "with a syndrome packet held and ENABLE clear");
    env.expect_write(AJK_OSD_REG_GEOMETRY, 32'h0000_1111, 2, "while disabled and not idle", 0);
    env.expect_write(AJK_OSD_REG_MODE, 32'h1, 2, "while disabled and not idle", 0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h1, 2, "to set ENABLE while not idle", 0);
    // The next packet stays offered: a stream source never withdraws tvalid.
    fork
      env.send_packet(blocked[0]);
    join_none
    env.send_packet(softs[0]);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle("after the held job ran with ENABLE clear");
    env.wait_cycles(200);
    if (blocked[0].first_beat_cycle != 0) fail("a syndrome packet was taken with ENABLE clear");
    expect_status_bits(0, 1, 0, "after the held job");

    // RECONFIGURE AND RE-ENABLE
    // The offered packet is taken under the new geometry, and its record follows.
    env.program_ok(next_cfg, 0);
    while (!blocked[0].sent) env.wait_cycles(1);
    env.send_packet(blocked_soft[0]);
    env.wait_drained();
    synds.delete();
    softs.delete();
    for (int n = 0; n < 3; n++) add_random_job(next_cfg, 40_000, synds, softs);
    run(synds, softs);

    // IN THE MIDDLE OF A PACKET
    // A one-beat syndrome packet has no middle, so a long one stands in for it.
    env.program_ok(cfg);
    for (int part = 0; part < 2; part++) begin
      synds.delete();
      softs.delete();
      if (part == 0 && cfg.synd_beats() == 1) begin
        ajk_cols_t err = random_error(cfg, 40_000);
        int values[$];
        soft_values(cfg, err, values);
        add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, AJK_JOB_LONG);
      end else add_random_job(cfg, 40_000, synds, softs);
      if (part == 0) begin
        fork
          env.send_packet(synds[0], 0);
        join_none
        while (synds[0].first_beat_cycle == 0) env.wait_cycles(1);
        env.wait_cycles(2);
        env.set_enable(0, 0);
        env.synd.release_hold = 1;
        while (!synds[0].sent) env.wait_cycles(1);
        env.send_packet(softs[0]);
      end else begin
        env.send_packet(synds[0]);
        fork
          env.send_packet(softs[0], 1);
        join_none
        while (softs[0].first_beat_cycle == 0) env.wait_cycles(1);
        env.wait_cycles(3);
        env.set_enable(0, 0);
        env.soft_in.release_hold = 1;
        while (!softs[0].sent) env.wait_cycles(1);
      end
      if (!synds[0].taken || !softs[0].taken)
        fail($sformatf("a packet started before ENABLE was cleared was not taken (part %0d)", part
             ));
      env.wait_drained();
      env.wait_idle("after a packet finished with ENABLE clear");
      env.program_ok(part == 0 ? next_cfg : cfg);
      synds.delete();
      softs.delete();
      add_random_job(part == 0 ? next_cfg : cfg, 40_000, synds, softs);
      run(synds, softs);
      env.program_ok(cfg);
    end
  endtask
endclass

// A record whose syndrome packet was lost waits in a bank while enabled. Once ENABLE is cleared
// it meets the empty FIFO and is retired at once, the block is idle, and the next job's packet
// waits for ENABLE.
class ajk_osd_test_enable_orphan_record extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("enable_orphan_record", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("orphan_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    env.program_ok(cfg);
    add_random_job(cfg, 40_000, synds, softs);
    void'(synds.pop_back());
    softs[0].after = null;
    add_random_job(cfg, 40_000, synds, softs);
    env.send_packet(softs[0]);
    env.wait_cycles(50);
    expect_status_bits(1, 0, 0, "with a lone record held while enabled");
    env.set_enable(0, 0);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle("after ENABLE was cleared with a lone record");
    if (results_with_error(0, AJK_OSD_JOB_UNPAIRED_SOFT) != 1)
      fail("the lone record was not retired when ENABLE was cleared");
    fork
      env.send_streams(synds, '{softs[1]});
    join_none
    env.wait_cycles(500);
    if (synds[0].first_beat_cycle != 0)
      fail("the next syndrome packet was taken with ENABLE clear and no record held");
    expect_status_bits(0, 1, 0, "with the next job offered while disabled");
    env.program_ok(cfg, 0);
    env.wait_drained();
    synds.delete();
    softs.delete();
    for (int n = 0; n < 2; n++) add_random_job(cfg, 40_000, synds, softs);
    run(synds, softs);
  endtask
endclass

// Gaps on both inputs, tuser noise on later beats, records that arrive before their packets.
class ajk_osd_test_input_gaps extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("input_gaps", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::cluster_two() : random_code("gaps_code");
    ajk_osd_config cfg = full_search(code);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    cfg.random_costs(1, 20);
    env.program_ok(cfg);
    env.synd.gap_pct = 70;
    env.soft_in.gap_pct = 70;
    env.res_mon.ready_pct = 40;
    for (int n = 0; n < 10; n++) add_random_job(cfg, 40_000, synds, softs);
    run(synds, softs);

    // record first, while the FIFO is empty
    for (int n = 0; n < 3; n++) begin
      synds.delete();
      softs.delete();
      add_random_job(cfg, 40_000, synds, softs);
      softs[0].after = null;
      env.send_packet(softs[0]);
      env.wait_cycles($urandom_range(200, 1));
      env.send_packet(synds[0]);
      env.wait_drained();
    end
    env.synd.gap_pct = 20;
    env.soft_in.gap_pct = 20;
    env.res_mon.ready_pct = 70;
  endtask
endclass

// Reset in mid-job, in the middle of a packet on each input, of a result and of a commit,
// each followed by accesses in the first cycle after reset.
class ajk_osd_test_reset_mid_job extends ajk_osd_test;
  process held_record;

  function new(ajk_osd_env env);
    super.new("reset_mid_job", env);
  endfunction

  // Traffic up to the point named by kind, then reset.
  task reset_during(ajk_osd_config cfg, string kind);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    env.program_ok(cfg);
    for (int n = 0; n < 3; n++) begin
      if (kind == "synd_packet" && n == 2 && cfg.synd_beats() == 1) begin
        ajk_cols_t err = random_error(cfg, 40_000);
        int values[$];
        soft_values(cfg, err, values);
        add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, AJK_JOB_LONG);
      end else add_random_job(cfg, 40_000, synds, softs);
    end
    fork
      begin
        case (kind)
          "core": begin
            fork
              env.send_streams(synds[0:1], softs[0:1]);
            join_none
            while (!softs[1].taken) env.wait_cycles(1);
            env.wait_cycles($urandom_range(40, 5));
          end
          "synd_packet": begin
            env.send_streams(synds[0:1], softs[0:1]);
            fork
              env.send_packet(synds[2], 0);
            join_none
            while (synds[2].first_beat_cycle == 0) env.wait_cycles(1);
            env.wait_cycles(2);
          end
          "soft_packet": begin
            env.send_streams(synds[0:1], softs[0:1]);
            env.send_packet(synds[2]);
            fork
              env.send_packet(softs[2], 1);
            join_none
            while (softs[2].first_beat_cycle == 0) env.wait_cycles(1);
            env.wait_cycles(3);
          end
          "commit": begin
            bit [1:0] resp;
            env.set_enable(0);
            fork
              env.write(AJK_OSD_REG_CTRL, 32'h1, resp);
            join_none
            env.wait_cycles($urandom_range(60, 1));
          end
          default: begin
            env.res_mon.ready_pct = 100;
            fork
              env.send_streams(synds, softs);
            join_none
            @(posedge env.clk_if.clk iff env.res_mon.vif.tvalid && env.res_mon.vif.tready);
            env.res_mon.hold = 1;
            env.wait_cycles(2);
          end
        endcase
        env.reset_assert();
        disable fork;
      end
    join
    env.recover();
    env.reset_release($urandom_range(6, 1));
    env.res_mon.hold = 0;
    env.res_mon.ready_pct = 70;
  endtask

  // Confirms on the edge after the first cycle that the stimulus was offered in it.
  task offered_in_first_cycle(bit write, bit read, bit synd, bit record);
    @(posedge env.clk_if.clk);
    if (write && !(env.axil.vif.awvalid && env.axil.vif.wvalid))
      fail("the write was not offered in the first cycle after reset");
    if (read && !env.axil.vif.arvalid)
      fail("the read was not offered in the first cycle after reset");
    if (synd && !env.synd.vif.tvalid)
      fail("the syndrome beat was not offered in the first cycle after reset");
    if (record && !env.soft_in.vif.tvalid)
      fail("the soft beat was not offered in the first cycle after reset");
    if (env.res_mon.vif.tvalid) fail("the result stream is valid in the first cycle after reset");
  endtask

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code("reset_code");
    ajk_osd_config cfg = full_search(code);
    string kinds[5] = '{"core", "synd_packet", "soft_packet", "result", "commit"};
    string accesses[5] = '{"write", "read", "commit", "streams", "all"};
    for (int n = 0; n < 10; n++) begin
      string kind = kinds[n%5];
      string access = accesses[(n+n/5)%5];
      bit write = (access == "write" || access == "all");
      bit read = (access == "read" || access == "all");
      bit commit = (access == "commit");
      bit streams = (access == "streams" || access == "all");
      bit [31:0] data;
      bit [1:0] resp;
      bit [1:0] wresp;
      bit [31:0] cost = 32'($urandom_range(255, 1));
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      $display("[%0d] reset during %s, then %s in the first cycle", env.cycle(), kind, access);
      reset_during(cfg, kind);
      add_random_job(cfg, 40_000, synds, softs);
      softs[0].after = null;
      env.axil.max_delay = 0;
      env.synd.gap_pct = 0;
      env.soft_in.gap_pct = 0;
      // The record stops after its first beat, so that it is never compared beside the offered
      // packet, which ENABLE would then let in. A flush retires it below.
      fork
        if (streams) env.send_packet(synds[0], -1, 1);
        if (streams) begin
          held_record = process::self();
          env.send_packet(softs[0], 0, 1);
        end
      join_none
      // A record is taken while disabled, which ends the idle state that a CFG write needs, so
      // beside the streams the write goes to CTRL, whose answer does not depend on it.
      fork
        if (write && !streams) env.write(AJK_OSD_REG_COST_BASE + 12'h8, cost, wresp);
        if (write && streams) env.write(AJK_OSD_REG_CTRL, 32'h0, wresp);
        if (commit) env.write(AJK_OSD_REG_CTRL, 32'h1, wresp);
        if (read) env.read(AJK_OSD_REG_ID, data, resp);
        offered_in_first_cycle(write || commit, read, streams, streams);
      join
      env.wait_cycles(100);
      if (read && (resp != 0 || data != ajk_osd_dpi_reg_read(32'(AJK_OSD_REG_ID), 1)))
        fail($sformatf("ID read in the first cycle after reset: 0x%08x resp %0d", data, resp));
      if (streams && synds[0].first_beat_cycle != 0)
        fail("a syndrome beat was taken with ENABLE at 0 after reset");
      env.axil.max_delay = 2;
      env.synd.gap_pct = 20;
      env.soft_in.gap_pct = 20;

      // the record taken in the first cycle is closed by a flush and retired
      if (streams) begin
        bit ok;
        int before_flush = env.sb.finished.size();
        if (softs[0].first_beat_cycle == 0)
          fail("the soft beat offered in the first cycle after reset was not taken");
        env.start_flush("of the record taken after reset", ok);
        held_record.kill();
        env.soft_in.lock = new(1);
        env.soft_in.idle();
        if (ok) env.finish_flush("of the record taken after reset");
        while (!env.sb.drained()) env.wait_cycles(1);
        env.wait_idle("after the record offered in the first cycle");
        if (results_with_error(before_flush, AJK_OSD_JOB_UNPAIRED_SOFT) != 1)
          fail("the record offered in the first cycle after reset was not retired");
      end
      expect_status_bits(0, 1, 0, $sformatf("after the reset during %s", kind));
      env.check_counters($sformatf("after the reset during %s", kind));
      env.check_read(AJK_OSD_REG_COST_BASE + 12'h8, "after the first-cycle accesses");
      env.check_read(AJK_OSD_REG_STATUS, "after the first-cycle accesses");

      // the offered packet is taken once the block is enabled, and its record is sent again
      env.program_ok(cfg, 0);
      if (streams) begin
        int values[$];
        while (!synds[0].sent) env.wait_cycles(1);
        for (int q = 0; q < cfg.columns(); q++) values.push_back(softs[0].llr[q]);
        env.send_packet(env.soft_record(cfg, values, softs[0].tag));
      end
      env.wait_drained();

      // the block decodes again
      env.program_ok(cfg);
      synds.delete();
      softs.delete();
      for (int j = 0; j < 2; j++) add_random_job(cfg, 40_000, synds, softs);
      run(synds, softs);
    end
  endtask
endclass

// Random traffic: random codes and searches, packet errors, dropped and duplicated packets on
// both inputs, gaps, backpressure, drains in mid-traffic and resets in mid-traffic. With
// with_flush, the phases that run to their end are also drained at random points.
class ajk_osd_test_random_traffic extends ajk_osd_test;
  bit with_flush;
  bit pause_synd;  // no further syndrome packet is offered
  bit sending;  // send_paced has packets left

  function new(ajk_osd_env env, string name = "random_traffic", bit with_flush = 0);
    super.new(name, env);
    this.with_flush = with_flush;
    watchdog_cycles = 600_000;
  endfunction

  // The sources still owe a record for a packet already taken, or are inside a packet.
  function bit sources_busy(ajk_osd_packet synds[$], ajk_osd_packet softs[$]);
    foreach (synds[n]) if (synds[n].first_beat_cycle != 0 && !synds[n].sent) return 1;
    foreach (softs[n]) begin
      if (softs[n].sent) continue;
      if (softs[n].first_beat_cycle != 0) return 1;
      if (softs[n].after == null || softs[n].after.sent) return 1;
    end
    return 0;
  endfunction

  task wait_sources(ajk_osd_packet synds[$], ajk_osd_packet softs[$], string when);
    longint unsigned start = env.cycle();
    while (sources_busy(synds, softs) && env.cycle() - start < 50_000) env.wait_cycles(1);
    if (sources_busy(synds, softs)) fail($sformatf("the sources did not settle %s", when));
  endtask

  // Both lists in order, with the syndrome source held between packets while pause_synd is set.
  task send_paced(ajk_osd_packet synds[$], ajk_osd_packet softs[$]);
    fork
      foreach (synds[n]) begin
        while (pause_synd) env.wait_cycles(1);
        env.send_packet(synds[n]);
      end
      foreach (softs[n]) begin
        if (softs[n].after != null) wait (softs[n].after.sent);
        env.send_packet(softs[n]);
      end
    join
  endtask

  // The drain of a block alone in traffic: no further syndrome packet offered, ENABLE cleared,
  // the records that the sources owe for packets already taken delivered, as the decoder's
  // DRAINED would ensure, a flush, and ENABLE set again once the block is idle. The syndrome
  // source stops first because a packet offered while a disabled block is about to retire a
  // record may be let in and pair with it, which the interface leaves open.
  task drain_in_traffic(ajk_osd_packet synds[$], ajk_osd_packet softs[$], string when);
    int waiting = 0;
    longint unsigned start = env.cycle();
    pause_synd = 1;
    forever begin
      if (env.synd.lock.try_get()) begin
        env.synd.lock.put();
        break;
      end
      if (env.cycle() - start > 50_000) begin
        fail($sformatf("the syndrome source did not stop %s", when));
        break;
      end
      env.wait_cycles(1);
    end
    env.set_enable(0, 0);
    env.wait_cycles($urandom_range(200, 0));
    wait_sources(synds, softs, when);
    env.flush(when);
    // nothing can reach the block now, so it must be idle once the flush has ended
    begin
      bit [31:0] status;
      env.read_status(status);
      if (!status[AJK_OSD_STAT_IDLE])
        fail($sformatf("STATUS 0x%08x right after the flush %s ended: not idle", status, when));
    end
    wait_sources(synds, softs, when);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle(when);
    foreach (synds[n]) waiting += !synds[n].taken;
    foreach (softs[n]) waiting += !softs[n].taken;
    $display("[%0d] drained %s, %0d packets and records not yet taken", env.cycle(), when, waiting);
    env.set_enable(1);
    pause_synd = 0;
  endtask

  function ajk_code pick_code(int phase);
    case ($urandom_range(
        4, 0
    ))
      0: return ajk_codes::lift_one();
      1: return max_code($sformatf("max_%0d", phase));
      2:
      return (env.max_rows >= 72) ? ajk_codes::gross() : random_code($sformatf("code_%0d", phase));
      3: return rank_deficient_code($sformatf("deficient_%0d", phase));
      default: return random_code($sformatf("code_%0d", phase), $urandom_range(1, 0));
    endcase
  endfunction

  // A good job, or one with a fault, never two faults in a row, so that the FIFO never fills
  // with packets that no record will retire.
  function void add_item(ajk_osd_config cfg, bit fault, ref ajk_osd_packet synds[$],
                         ref ajk_osd_packet softs[$]);
    int kind = fault ? $urandom_range(5, 0) : -1;
    ajk_cols_t err = random_error(cfg, $urandom_range(80_000, 5_000));
    int values[$];
    int synd_error = AJK_JOB_OK;
    int soft_error = AJK_JOB_OK;
    soft_values(cfg, err, values, $urandom_range(2047, 4), $urandom_range(20, 0), $urandom_range(
                1, 0) ? 0 : 4);
    if (kind == 0 && cfg.synd_beats() > 1) synd_error = AJK_JOB_SHORT;
    if (kind == 0 && cfg.synd_beats() == 1) synd_error = AJK_JOB_LONG;
    if (kind == 1) soft_error = $urandom_range(1, 0) ? AJK_JOB_LONG : AJK_JOB_SHORT;
    if (soft_error == AJK_JOB_SHORT && cfg.soft_beats() == 1) soft_error = AJK_JOB_LONG;
    add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, synd_error, soft_error);
    case (kind)
      2: begin
        // dropped syndrome packet
        void'(synds.pop_back());
        softs[$].after = (synds.size() > 0) ? synds[$] : null;
      end
      3: void'(softs.pop_back());  // dropped record
      4: synds.push_back(env.synd_packet(cfg, synds[$].syndrome, synds[$].tag));
      5: begin
        // duplicated record
        ajk_osd_packet copy = env.soft_record(cfg, values, softs[$].tag);
        copy.after = synds[$];
        softs.push_back(copy);
      end
      default: ;
    endcase
  endfunction

  virtual task body();
    for (int phase = 0; phase < 6; phase++) begin
      ajk_code code = pick_code(phase);
      ajk_osd_config cfg = config_of(
          code,
          $urandom_range(
              env.max_singles, 0
          ),
          $urandom_range(
              env.max_lambda, 0
          ),
          $urandom_range(
              1, 0)
      );
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      bit with_reset = (phase % 3 == 2);
      cfg.random_costs(0, 255);
      env.program_ok(cfg);
      env.synd.gap_pct = $urandom_range(60, 0);
      env.soft_in.gap_pct = $urandom_range(60, 0);
      env.res_mon.ready_pct = $urandom_range(100, 20);
      for (int n = 0; n < 10; n++) begin
        add_item(cfg, 0, synds, softs);
        if ($urandom_range(2, 0) == 0) add_item(cfg, 1, synds, softs);
      end
      for (int n = 0; n < 2; n++) add_item(cfg, 0, synds, softs);
      if (phase % 3 == 1 || (with_flush && !with_reset)) begin
        // drained in mid-traffic, then enabled again
        int drains = (phase % 3 == 1 && !with_flush) ? 1 : $urandom_range(3, 1);
        sending = 1;
        fork
          begin
            send_paced(synds, softs);
            sending = 0;
          end
        join_none
        for (int n = 0; n < drains; n++) begin
          env.wait_cycles(with_flush ? $urandom_range(600, 20) : $urandom_range(2_000, 100));
          drain_in_traffic(synds, softs, $sformatf("in random traffic, phase %0d", phase));
        end
        while (sending) env.wait_cycles(1);
        env.wait_drained();
      end else if (!with_reset) run(synds, softs);
      else begin
        fork
          begin
            fork
              env.send_streams(synds, softs);
            join_none
            env.wait_cycles($urandom_range(3_000, 200));
            env.reset_assert();
            disable fork;
          end
        join
        env.recover();
        env.reset_release($urandom_range(6, 1));
        env.res_mon.hold = 0;
        expect_status_bits(0, 1, 0, "after a reset in random traffic");
        env.check_counters("after a reset in random traffic");
      end
    end
    env.synd.gap_pct = 20;
    env.soft_in.gap_pct = 20;
    env.res_mon.ready_pct = 70;
  endtask
endclass
