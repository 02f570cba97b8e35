// Flush and drain of the post-processor alone, and records taken while it is disabled.

// Steps that the flush tests share. Each round ends the same way: either the next job's packet
// or a stray record is offered while the flush runs. The packet is taken only after ENABLE is
// set again, and the record is taken once the flush ends and retired at once. Never both in
// one round: a record being retired is a complete record in a bank, so the ENABLE rule would
// let a packet in beside it.
class ajk_osd_test_flush_case extends ajk_osd_test;
  ajk_osd_config cfg;
  ajk_osd_packet next_synd;  // the next job, offered during the flush or after it
  ajk_osd_packet next_soft;
  ajk_osd_packet stray;  // record offered during the flush, retired after it
  bit offer_record;
  ajk_osd_packet drop_on_flush[$];  // held packets whose sender stops once the flush starts
  process held_synd;
  process held_soft;
  int want_errors[$];  // expected results of the round, in order
  bit [7:0] want_tags[$];
  int first;

  function new(string name, ajk_osd_env env);
    super.new(name, env);
  endfunction

  function void setup();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::gross() : max_code({name, "_code"});
    cfg = full_search(code);
  endfunction

  function void want(int error, bit [7:0] tag);
    want_errors.push_back(error);
    want_tags.push_back(tag);
  endfunction

  // A job whose packet and record are built but not sent.
  function void make_job(ref ajk_osd_packet synd, ref ajk_osd_packet record, input int synd_error = AJK_JOB_OK);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_cols_t err = random_error(cfg, 40_000);
    int values[$];
    soft_values(cfg, err, values);
    add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, synd_error);
    synd = synds[0];
    record = softs[0];
  endfunction

  // A packet with a middle: a one-beat geometry gets a long packet.
  function void make_held_job(ref ajk_osd_packet synd, ref ajk_osd_packet record);
    make_job(synd, record, (cfg.synd_beats() == 1) ? AJK_JOB_LONG : AJK_JOB_OK);
  endfunction

  // Three jobs behind a held result stream: one result in the buffer, one in the output unit and
  // the third job in the core, so that no flush can end until the stream moves.
  task hold_three_jobs();
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    env.res_mon.hold = 1;
    for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs);
    env.send_streams(synds, softs);
    env.wait_cycles((env.max_rows >= 72) ? 4_000 : 1_500);
    expect_status_bits(1, 0, 1, "with three jobs behind held results");
    foreach (synds[n]) want(AJK_OSD_JOB_OK, synds[n].tag);
  endtask

  // Sends a packet up to its first beat and keeps the rest back.
  task start_held(ajk_osd_packet p);
    fork
      begin
        if (p.stream == AJK_OSD_SYND) held_synd = process::self();
        else held_soft = process::self();
        env.send_packet(p, 0, 1);
      end
    join_none
    while (p.first_beat_cycle == 0) env.wait_cycles(1);
    env.wait_cycles(2);
  endtask

  // The sender of a held packet stops, as a source in reset would. Its tvalid is already low.
  task drop_held(ajk_osd_packet p);
    if (p.stream == AJK_OSD_SYND) begin
      if (held_synd != null) held_synd.kill();
      held_synd = null;
      env.synd.lock = new(1);
      env.synd.idle();
    end else begin
      if (held_soft != null) held_soft.kill();
      held_soft = null;
      env.soft_in.lock = new(1);
      env.soft_in.idle();
    end
  endtask

  // ENABLE cleared, then a flush with the next job's packet or a stray record offered while it
  // runs. With held set the result stream stays held for hold_cycles of the flush, which must
  // still run then, and is then read at ready_pct.
  task flush_with_offer(string when, bit held, bit record, int hold_cycles = 300,
                        int ready_pct = 70);
    bit ok;
    bit running;
    ajk_osd_packet unused;
    offer_record = record;
    if (env.enabled) env.set_enable(0, 0);
    make_job(next_synd, next_soft);
    if (offer_record) begin
      make_job(unused, stray);
      stray.after = null;
    end
    env.start_flush(when, ok);
    if (!ok) return;
    foreach (drop_on_flush[n]) drop_held(drop_on_flush[n]);
    drop_on_flush.delete();
    fork
      if (offer_record) env.send_packet(stray);
      else env.send_packet(next_synd);
    join_none
    if (held) begin
      env.wait_cycles(hold_cycles);
      env.poll_flush(when, running);
      if (!running) fail($sformatf("the flush %s ended with three jobs behind held results", when));
      expect_status_bits(0, 0, 1, $sformatf("during the flush %s", when));
      env.res_mon.ready_pct = ready_pct;
      env.res_mon.hold = 0;
    end
    env.finish_flush(when);
    env.res_mon.ready_pct = 70;
    // a refused packet leaves the block idle once the flush has ended
    if (!offer_record) begin
      bit [31:0] status;
      env.read_status(status);
      if (!status[AJK_OSD_STAT_IDLE])
        fail($sformatf("STATUS 0x%08x right after the flush %s ended: not idle", status, when));
    end
  endtask

  // After the flush: a stray record is retired at once, the block is idle, and an offered
  // packet waits for ENABLE. The next job then runs.
  task after_flush(string when);
    if (offer_record) begin
      while (!stray.sent) env.wait_cycles(1);
      want(AJK_OSD_JOB_UNPAIRED_SOFT, stray.tag);
    end
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle(when);
    env.wait_cycles(200);
    if (!offer_record && next_synd.first_beat_cycle != 0)
      fail($sformatf("a syndrome packet was taken with ENABLE 0 after the flush %s", when));
    expect_status_bits(0, 1, 0, $sformatf("after the flush %s", when));
    env.check_read(AJK_OSD_REG_CTRL, $sformatf("after the flush %s", when));
    env.check_counters($sformatf("after the flush %s", when));
    env.program_ok(cfg, 0);
    if (offer_record) env.send_packet(next_synd);
    while (!next_synd.sent) env.wait_cycles(1);
    env.send_packet(next_soft);
    env.wait_drained();
    want(AJK_OSD_JOB_OK, next_synd.tag);
  endtask

  function void start_round();
    first = env.sb.finished.size();
    want_errors.delete();
    want_tags.delete();
  endfunction

  // The results of the round against the interface's order, apart from the scoreboard.
  function void check_round(string when);
    string seen = "";
    string expected = "";
    bit bad = (env.sb.finished.size() - first != want_errors.size());
    for (int n = 0; n < want_errors.size(); n++) begin
      expected = {expected, $sformatf(" %0d/%02x", want_errors[n], want_tags[n])};
      if (first + n < env.sb.finished.size()) begin
        ajk_osd_expect e = env.sb.finished[first+n];
        if (e.error != want_errors[n] || e.tag != want_tags[n]) bad = 1;
      end
    end
    for (int n = first; n < env.sb.finished.size(); n++)
    seen = {seen, $sformatf(" %0d/%02x", env.sb.finished[n].error, env.sb.finished[n].tag)};
    if (bad)
      fail($sformatf("%s: results (error/tag)%s, expected%s", when, seen, expected));
    else $display("[%0d] %s: results (error/tag)%s", env.cycle(), when, seen);
  endfunction

  task good_jobs(int count);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    for (int n = 0; n < count; n++) add_random_job(cfg, 40_000, synds, softs);
    run(synds, softs);
  endtask
endclass

// A packet whose record was lost, flushed behind held results and alone.
class ajk_osd_test_flush_lone_packet extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_lone_packet", env);
  endfunction

  virtual task body();
    setup();
    env.program_ok(cfg);
    for (int round = 0; round < 2; round++) begin
      ajk_osd_packet lone;
      ajk_osd_packet lost;
      string when = (round == 0) ? "of a lone packet behind held results" : "of a lone packet";
      start_round();
      if (round == 0) hold_three_jobs();
      make_job(lone, lost);
      env.send_packet(lone);
      want(AJK_OSD_JOB_UNPAIRED_SYND, lone.tag);
      flush_with_offer(when, round == 0, round == 1);
      after_flush(when);
      check_round(when);
    end
    good_jobs(2);
  endtask
endclass

// A record whose packet was lost: first held while the core is busy and then flushed, then
// retired at once when ENABLE is cleared, with a flush of the idle block after it.
class ajk_osd_test_flush_lone_record extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_lone_record", env);
  endfunction

  virtual task body();
    ajk_osd_packet lost;
    ajk_osd_packet lone;
    int retired_before;
    string when = "of a lone record behind held results";
    setup();
    env.program_ok(cfg);

    // BUSY CORE
    start_round();
    hold_three_jobs();
    make_job(lost, lone);
    lone.after = null;
    env.send_packet(lone);
    want(AJK_OSD_JOB_UNPAIRED_SOFT, lone.tag);
    flush_with_offer(when, 1, 0);
    after_flush(when);
    check_round(when);

    // IDLE CORE
    when = "of an idle block after a lone record";
    start_round();
    make_job(lost, lone);
    lone.after = null;
    env.send_packet(lone);
    env.wait_cycles(100);
    expect_status_bits(1, 0, 0, "with a lone record held while enabled");
    retired_before = env.sb.finished.size();
    env.set_enable(0, 0);
    want(AJK_OSD_JOB_UNPAIRED_SOFT, lone.tag);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle("after ENABLE was cleared with a lone record");
    if (env.sb.finished.size() != retired_before + 1)
      fail("the lone record was not retired when ENABLE was cleared");
    flush_with_offer(when, 0, 1);
    after_flush(when);
    check_round(when);
    good_jobs(2);
  endtask
endclass

// A packet partly received when the flush starts: first with its record complete, so that the
// closed packet pairs with it, then alone.
class ajk_osd_test_flush_partial_packet extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_partial_packet", env);
  endfunction

  virtual task body();
    setup();
    env.program_ok(cfg);
    for (int round = 0; round < 2; round++) begin
      ajk_osd_packet partial;
      ajk_osd_packet record;
      string when = (round == 0) ? "of a partial packet with its record" :
          "of a partial packet alone";
      start_round();
      if (round == 0) hold_three_jobs();
      make_held_job(partial, record);
      start_held(partial);
      if (round == 0) begin
        record.after = null;
        env.send_packet(record);
        want(AJK_OSD_JOB_SYND_SHORT, partial.tag);
      end else want(AJK_OSD_JOB_UNPAIRED_SYND, partial.tag);
      drop_on_flush.push_back(partial);
      env.set_enable(0, 0);
      env.wait_cycles(100);
      if (env.sb.finished.size() != first)
        fail($sformatf("a result left before the flush %s", when));
      flush_with_offer(when, round == 0, round == 0);
      after_flush(when);
      check_round(when);
    end
    good_jobs(2);
  endtask
endclass

// A record partly received when the flush starts: first with its packet in the FIFO, then with
// a packet of another tag, which the closed record does not match.
class ajk_osd_test_flush_partial_record extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_partial_record", env);
  endfunction

  virtual task body();
    setup();
    env.program_ok(cfg);
    for (int round = 0; round < 2; round++) begin
      ajk_osd_packet synd;
      ajk_osd_packet record;
      ajk_osd_packet other;
      ajk_osd_packet partial;
      string when = (round == 0) ? "of a partial record with its packet" :
          "of a partial record and a packet of another tag";
      start_round();
      if (round == 0) hold_three_jobs();
      make_job(synd, record);
      env.send_packet(synd);
      if (round == 0) begin
        partial = record;
        want(AJK_OSD_JOB_SOFT_SHORT, synd.tag);
      end else begin
        make_job(other, partial);
        want(AJK_OSD_JOB_UNPAIRED_SOFT, partial.tag);
        want(AJK_OSD_JOB_UNPAIRED_SYND, synd.tag);
      end
      partial.after = null;
      start_held(partial);
      drop_on_flush.push_back(partial);
      env.set_enable(0, 0);
      env.wait_cycles(100);
      if (env.sb.finished.size() != first)
        fail($sformatf("a result left before the flush %s", when));
      flush_with_offer(when, round == 0, round == 1);
      after_flush(when);
      check_round(when);
    end
    good_jobs(2);
  endtask
endclass

// The result stream held through a flush that retires two lone packets, a partial packet and a
// partial record that completes one of them; every result then leaves in order.
class ajk_osd_test_flush_backpressure extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_backpressure", env);
  endfunction

  virtual task body();
    ajk_osd_packet lone[2];
    ajk_osd_packet records[2];
    ajk_osd_packet partial;
    ajk_osd_packet partial_record;
    string when = "behind a held result stream";
    setup();
    env.program_ok(cfg);
    start_round();
    hold_three_jobs();
    for (int n = 0; n < 2; n++) begin
      make_job(lone[n], records[n]);
      env.send_packet(lone[n]);
    end
    make_held_job(partial, partial_record);
    start_held(partial);
    records[1].after = null;
    start_held(records[1]);
    drop_on_flush.push_back(partial);
    drop_on_flush.push_back(records[1]);
    want(AJK_OSD_JOB_UNPAIRED_SYND, lone[0].tag);
    want(AJK_OSD_JOB_SOFT_SHORT, lone[1].tag);
    want(AJK_OSD_JOB_UNPAIRED_SYND, partial.tag);
    flush_with_offer(when, 1, 0, 2_000, 20);
    after_flush(when);
    check_round(when);
    good_jobs(2);
  endtask
endclass

// FLUSH refused while enabled and together with ENABLE; while a flush runs, a second FLUSH is
// answered OKAY, and ENABLE, a CFG write and a CTRL write of 0 change nothing.
class ajk_osd_test_flush_refused extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_refused", env);
  endfunction

  virtual task body();
    ajk_osd_packet lone;
    ajk_osd_packet lost;
    bit ok;
    bit running;
    bit [31:0] cost = 32'($urandom_range(255, 1));
    string when = "with writes while it runs";
    setup();
    env.program_ok(cfg);

    // WHILE ENABLED
    env.expect_write(AJK_OSD_REG_CTRL, 32'h2, 2, "with FLUSH while enabled", 1);
    env.check_read(AJK_OSD_REG_CTRL, "after FLUSH was refused while enabled");
    env.expect_write(AJK_OSD_REG_CTRL, 32'h3, 2, "with FLUSH and ENABLE while enabled", 1);
    env.check_read(AJK_OSD_REG_CTRL, "after FLUSH and ENABLE were refused while enabled");
    expect_status_bits(1, 1, 0, "after the refused flushes while enabled");
    good_jobs(1);

    // BOTH BITS WHILE DISABLED
    env.set_enable(0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h3, 2, "with FLUSH and ENABLE while disabled", 1);
    env.check_read(AJK_OSD_REG_CTRL, "after FLUSH and ENABLE were refused while disabled");
    env.check_read(AJK_OSD_REG_STATUS, "after FLUSH and ENABLE were refused while disabled");
    env.check_counters("after the refused flushes");

    // WRITES WHILE A FLUSH RUNS
    env.program_ok(cfg);
    start_round();
    hold_three_jobs();
    make_job(lone, lost);
    env.send_packet(lone);
    want(AJK_OSD_JOB_UNPAIRED_SYND, lone.tag);
    env.set_enable(0, 0);
    env.start_flush(when, ok);
    if (!ok) return;
    env.wait_cycles(100);
    env.poll_flush(when, running);
    if (!running) fail("the flush ended with three jobs behind held results");
    env.expect_write(AJK_OSD_REG_CTRL, 32'h2, 0, "with FLUSH while a flush runs", 0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h1, 2, "with ENABLE while a flush runs", 0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h3, 2, "with FLUSH and ENABLE while a flush runs", 0);
    env.expect_write(AJK_OSD_REG_COST_BASE + 12'h8, cost, 2, "while a flush runs", 0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h0, 0, "with FLUSH 0 while a flush runs", 0);
    env.poll_flush(when, running);
    if (!running) fail("the flush ended after the writes, with results still held");
    expect_status_bits(0, 0, 1, "after the writes during the flush");
    env.check_read(AJK_OSD_REG_COST_BASE + 12'h8, "after the refused CFG write during the flush");
    env.res_mon.hold = 0;
    env.finish_flush(when);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle(when);
    expect_status_bits(0, 1, 0, "after the flush with writes");
    env.check_read(AJK_OSD_REG_CTRL, "after the flush with writes");
    env.check_counters("after the flush with writes");
    check_round(when);
    env.program_ok(cfg);
    good_jobs(2);
  endtask
endclass

// Reset in the middle of a flush, then every port in the first cycle after reset: a CTRL write
// and read, a syndrome packet that ENABLE keeps out, and a record that is taken. The record is
// held after its first beat, so that it is never compared beside the offered packet, and a
// second flush closes it and retires it.
class ajk_osd_test_flush_reset extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_reset", env);
  endfunction

  // Confirms on the edge after the first cycle that every access was offered in it.
  task offered_in_first_cycle();
    @(posedge env.clk_if.clk);
    if (!(env.axil.vif.awvalid && env.axil.vif.wvalid))
      fail("the write was not offered in the first cycle after reset");
    if (!env.axil.vif.arvalid) fail("the read was not offered in the first cycle after reset");
    if (!env.synd.vif.tvalid) fail("the syndrome beat was not offered in the first cycle after reset");
    if (!env.soft_in.vif.tvalid) fail("the soft beat was not offered in the first cycle after reset");
    if (env.res_mon.vif.tvalid) fail("the result stream is valid in the first cycle after reset");
  endtask

  virtual task body();
    setup();
    for (int round = 0; round < 2; round++) begin
      ajk_osd_packet lone;
      ajk_osd_packet lost;
      ajk_osd_packet partial;
      ajk_osd_packet partial_record;
      ajk_osd_packet synd;
      ajk_osd_packet record;
      ajk_osd_packet unused;
      ajk_osd_packet first_record;
      bit [31:0] data;
      bit [1:0] resp;
      bit [1:0] wresp;
      bit ok;
      bit running;
      string when = "cut by reset";
      env.program_ok(cfg);
      hold_three_jobs();
      make_job(lone, lost);
      env.send_packet(lone);
      make_held_job(partial, partial_record);
      start_held(partial);
      env.set_enable(0, 0);
      fork
        begin
          env.start_flush(when, ok);
          env.wait_cycles($urandom_range(120, 20));
          if (ok) env.poll_flush(when, running);
          if (!ok || !running) fail("the flush was not running when reset asserted");
          env.reset_assert();
          disable fork;
        end
      join
      if (held_synd != null) held_synd.kill();
      held_synd = null;
      env.recover();
      env.res_mon.hold = 0;

      // FIRST CYCLE AFTER RESET
      start_round();
      make_job(synd, record);
      make_job(unused, first_record);
      first_record.after = null;
      env.reset_release($urandom_range(6, 1));
      env.axil.max_delay = 0;
      env.synd.gap_pct = 0;
      env.soft_in.gap_pct = 0;
      fork
        env.send_packet(synd, -1, 1);
        begin
          held_soft = process::self();
          env.send_packet(first_record, 0, 1);
        end
      join_none
      fork
        env.write(AJK_OSD_REG_CTRL, 32'h0, wresp);
        env.read(AJK_OSD_REG_CTRL, data, resp);
        offered_in_first_cycle();
      join
      env.axil.max_delay = 2;
      env.synd.gap_pct = 20;
      env.soft_in.gap_pct = 20;
      if (wresp != 0) fail($sformatf("CTRL write in the first cycle after reset answered %0d", wresp));
      if (resp != 0 || data != 0)
        fail($sformatf("CTRL read in the first cycle after reset: 0x%08x resp %0d", data, resp));
      while (first_record.first_beat_cycle == 0) env.wait_cycles(1);
      env.wait_cycles(100);
      expect_status_bits(0, 0, 0, "with a record partly received after reset");

      // SECOND FLUSH
      // The record finds no configuration, so its result has no correction beats.
      when = "of the record taken after reset";
      env.start_flush(when, ok);
      drop_held(first_record);
      if (ok) env.finish_flush(when);
      want(AJK_OSD_JOB_UNPAIRED_SOFT, first_record.tag);
      while (!env.sb.drained()) env.wait_cycles(1);
      env.wait_idle(when);
      env.wait_cycles(100);
      if (synd.first_beat_cycle != 0) fail("a syndrome packet was taken with ENABLE 0 after reset");
      expect_status_bits(0, 1, 0, "after the reset during a flush");
      env.check_read(AJK_OSD_REG_CTRL, "after the reset during a flush");
      env.check_counters("after the reset during a flush");

      // the offered packet is taken once the block is enabled, and decodes with its record
      env.program_ok(cfg, 0);
      while (!synd.sent) env.wait_cycles(1);
      env.send_packet(record);
      env.wait_drained();
      want(AJK_OSD_JOB_OK, synd.tag);
      check_round("after a reset during a flush");
      good_jobs(2);
    end
  endtask
endclass

// A disabled block takes lone records without holding tready low and retires each at once,
// whatever its length. A record waits while a syndrome packet is partly received, and pairs
// with it. A later job of a retired record's tag then decodes with its own values.
class ajk_osd_test_disabled_record_retired extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("disabled_record_retired", env);
  endfunction

  virtual task body();
    ajk_osd_packet lost[4];
    ajk_osd_packet lone[4];
    ajk_osd_packet partial;
    ajk_osd_packet record;
    bit [7:0] first_tag;
    string when = "with records while disabled";
    setup();
    env.program_ok(cfg);
    good_jobs(1);

    // LONE RECORDS WHILE DISABLED AND IDLE
    start_round();
    env.set_enable(0);
    expect_status_bits(0, 1, 0, "disabled before the lone records");
    for (int n = 0; n < 4; n++) begin
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_cols_t err = random_error(cfg, 40_000);
      int values[$];
      soft_values(cfg, err, values);
      add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs, AJK_JOB_OK,
              (n == 2) ? AJK_JOB_LONG : (n == 3) ? AJK_JOB_SHORT : AJK_JOB_OK, 0,
              (n == 2) ? 3 : (n == 3) ? 1 : 0);
      lost[n] = synds[0];
      lone[n] = softs[0];
      lone[n].after = null;
      want(AJK_OSD_JOB_UNPAIRED_SOFT, lone[n].tag);
    end
    first_tag = lone[0].tag;
    env.send_packet(lone[0], -1, 1);
    // ENABLE never gates a record, so it goes in as fast as into an enabled block
    if (lone[0].stall_cycles > 16)
      fail($sformatf("the lone record stalled %0d cycles while disabled", lone[0].stall_cycles));
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle("after a lone record while disabled");
    for (int n = 1; n < 4; n++) env.send_packet(lone[n], -1, 1);
    while (!env.sb.drained()) env.wait_cycles(1);
    env.wait_idle(when);
    expect_status_bits(0, 1, 0, when);
    env.check_counters(when);
    check_round(when);

    // A PARTLY RECEIVED PACKET KEEPS THE RECORD
    when = "with a record while a packet is partly received";
    env.program_ok(cfg);
    start_round();
    make_held_job(partial, record);
    start_held(partial);
    record.after = null;
    env.send_packet(record);
    env.set_enable(0, 0);
    env.wait_cycles(200);
    if (env.sb.finished.size() != first)
      fail("the record was retired while its packet was partly received");
    env.synd.release_hold = 1;
    while (!partial.sent) env.wait_cycles(1);
    env.wait_drained();
    want((cfg.synd_beats() == 1) ? AJK_OSD_JOB_SYND_LONG : AJK_OSD_JOB_OK, partial.tag);
    env.wait_idle(when);
    check_round(when);

    // A JOB OF A RETIRED RECORD'S TAG
    when = "of a job with the tag of a retired record";
    env.program_ok(cfg);
    start_round();
    begin
      ajk_cols_t err = random_error(cfg, 40_000);
      int values[$];
      ajk_osd_packet synd;
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      soft_values(cfg, err, values);
      synd = env.synd_packet(cfg, cfg.code.syndrome_of(err), first_tag);
      record = env.soft_record(cfg, values, first_tag);
      record.after = synd;
      synds.push_back(synd);
      softs.push_back(record);
      run(synds, softs);
      want(AJK_OSD_JOB_OK, first_tag);
    end
    check_round(when);
  endtask
endclass

// Records delivered after a flush and before the re-enable are retired, and a later job of the
// same tag decodes with its own values: once after a flush that retired the record's packet,
// once after a flush of an idle block.
class ajk_osd_test_flush_stale_record extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_stale_record", env);
  endfunction

  virtual task body();
    setup();
    env.program_ok(cfg);
    good_jobs(1);
    for (int round = 0; round < 2; round++) begin
      ajk_osd_packet lone;
      ajk_osd_packet late;
      ajk_osd_packet synd;
      ajk_osd_packet record;
      string when = (round == 0) ? "with a stale record of a retired packet" :
          "with a stale record after a flush of an idle block";
      start_round();
      make_job(lone, late);
      late.after = null;
      if (round == 0) begin
        env.send_packet(lone);
        want(AJK_OSD_JOB_UNPAIRED_SYND, lone.tag);
      end
      env.set_enable(0, 0);
      env.flush(when);
      env.wait_cycles(50);
      env.send_packet(late);
      want(AJK_OSD_JOB_UNPAIRED_SOFT, late.tag);
      while (!env.sb.drained()) env.wait_cycles(1);
      env.wait_idle(when);
      expect_status_bits(0, 1, 0, when);
      env.check_counters(when);

      // the same tag again, with a new syndrome and new soft values
      env.program_ok(cfg);
      begin
        ajk_cols_t err = random_error(cfg, 40_000);
        int values[$];
        ajk_osd_packet synds[$];
        ajk_osd_packet softs[$];
        soft_values(cfg, err, values);
        synd = env.synd_packet(cfg, cfg.code.syndrome_of(err), late.tag);
        record = env.soft_record(cfg, values, late.tag);
        record.after = synd;
        synds.push_back(synd);
        softs.push_back(record);
        run(synds, softs);
        want(AJK_OSD_JOB_OK, late.tag);
      end
      check_round(when);
    end
    good_jobs(2);
  endtask
endclass

// ENABLE is 0 and a packet of the next job is offered while the block pairs a record with the
// packet before it, and a flush is written a few cycles after that record's last beat. The
// offered packet opens a new job and stays out. In half the rounds a lone record waits behind
// held results as well, which lets the packet in: the flush must then retire it. Either way the
// block is idle once the flush has ended.
class ajk_osd_test_flush_after_pairing extends ajk_osd_test_flush_case;
  function new(ajk_osd_env env);
    super.new("flush_after_pairing", env);
  endfunction

  virtual task body();
    setup();
    env.program_ok(cfg);
    good_jobs(1);
    for (int round = 0; round < 4; round++) begin
      ajk_osd_packet synd;
      ajk_osd_packet record;
      ajk_osd_packet next;
      ajk_osd_packet next_record;
      ajk_osd_packet lost;
      ajk_osd_packet lone;
      bit [31:0] status;
      bit with_lone = (round >= 2);
      int delay = 2 * (round % 2);
      bit taken;
      string when = $sformatf("%0d cycles after a record paired while disabled%s", delay,
                              with_lone ? ", behind held results and a lone record" : "");
      start_round();
      make_job(synd, record);
      make_job(lost, lone);
      make_job(next, next_record);
      if (with_lone) hold_three_jobs();
      env.send_packet(synd);
      env.set_enable(0, 0);
      fork
        env.send_packet(next, -1, 1);
      join_none
      env.wait_cycles(20);

      // Behind held results a bank may stay taken, so the records go in once the stream moves.
      lone.after = null;
      record.after = with_lone ? lone : null;
      fork
        if (with_lone) env.send_packet(lone, -1, 1);
        env.send_packet(record, -1, 1);
      join_none
      if (with_lone) begin
        want(AJK_OSD_JOB_UNPAIRED_SOFT, lone.tag);
        env.wait_cycles(200);
        env.res_mon.hold = 0;
      end
      want(AJK_OSD_JOB_OK, synd.tag);
      while (!record.sent) env.wait_cycles(1);
      env.wait_cycles(delay);
      env.flush(when);
      env.read_status(status);
      if (!status[AJK_OSD_STAT_IDLE])
        fail($sformatf("STATUS 0x%08x right after the flush %s ended: not idle", status, when));
      while (!env.sb.drained()) env.wait_cycles(1);
      env.wait_cycles(100);
      taken = next.first_beat_cycle != 0;
      if (taken && !with_lone)
        fail($sformatf("the next job's packet was taken with ENABLE 0, %s", when));
      if (taken) want(AJK_OSD_JOB_UNPAIRED_SYND, next.tag);
      env.wait_idle(when);
      env.check_counters(when);
      env.program_ok(cfg, 0);
      if (!taken) begin
        while (!next.sent) env.wait_cycles(1);
        env.send_packet(next_record);
        env.wait_drained();
        want(AJK_OSD_JOB_OK, next.tag);
      end
      check_round(when);
    end
  endtask
endclass
