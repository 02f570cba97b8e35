// Rows of the post-processor's conflicts table and soft-input rules that other tests leave open.

// Expected results of a test, in order, as the interface's pairing rules give them.
class ajk_osd_spec_flow_test extends ajk_osd_test;
  int want_errors[$];
  bit [7:0] want_tags[$];
  ajk_osd_packet want_synds[$];  // the packet each result must come from, or null
  int first;

  function new(string name, ajk_osd_env env);
    super.new(name, env);
  endfunction

  function void start_round();
    first = env.sb.finished.size();
    want_errors.delete();
    want_tags.delete();
    want_synds.delete();
  endfunction

  function void want(int error, bit [7:0] tag, ajk_osd_packet synd = null);
    want_errors.push_back(error);
    want_tags.push_back(tag);
    want_synds.push_back(synd);
  endfunction

  function void check_round(string when);
    string seen = "";
    string expected = "";
    bit bad = (env.sb.finished.size() - first != want_errors.size());
    for (int n = 0; n < want_errors.size(); n++) begin
      expected = {expected, $sformatf(" %0d/%02x", want_errors[n], want_tags[n])};
      if (first + n < env.sb.finished.size()) begin
        ajk_osd_expect e = env.sb.finished[first+n];
        if (e.error != want_errors[n] || e.tag != want_tags[n]) bad = 1;
        if (want_synds[n] != null && e.synd != want_synds[n]) begin
          fail($sformatf("%s: result %0d was not taken from the packet the rules pair", when, n));
        end
      end
    end
    for (int n = first; n < env.sb.finished.size(); n++)
    seen = {seen, $sformatf(" %0d/%02x", env.sb.finished[n].error, env.sb.finished[n].tag)};
    if (bad) fail($sformatf("%s: results (error/tag)%s, expected%s", when, seen, expected));
    else $display("[%0d] %s: results (error/tag)%s", env.cycle(), when, seen);
  endfunction

  // A syndrome in the image of H that differs from avoid, with its soft values.
  function ajk_rows_t other_syndrome(ajk_osd_config cfg, ajk_rows_t avoid, ref int values[$]);
    for (int n = 0; n < 200; n++) begin
      ajk_cols_t err = random_error(cfg, 80_000);
      ajk_rows_t s = cfg.code.syndrome_of(err);
      if (s != avoid) begin
        soft_values(cfg, err, values);
        return s;
      end
    end
    fail("no second syndrome found");
    return avoid;
  endfunction
endclass

// Two syndrome packets of one tag in the FIFO, with different syndromes: the record of that
// tag pairs with the older one. The newer one is then retired by a record of another tag
// (round 0), paired by a second record of the tag (round 1), or left behind an older packet
// that is long (round 2).
class ajk_osd_test_spec_same_tag extends ajk_osd_spec_flow_test;
  function new(ajk_osd_env env);
    super.new("spec_same_tag", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(max_code("same_tag_code"));
    env.program_ok(cfg);
    for (int round = 0; round < 3; round++) begin
      bit [7:0] tag = env.new_tag();
      int older_values[$];
      int newer_values[$];
      int other_values[$];
      ajk_rows_t older_s = other_syndrome(cfg, '1, older_values);
      ajk_rows_t newer_s = other_syndrome(cfg, older_s, newer_values);
      ajk_rows_t other_s = other_syndrome(cfg, '1, other_values);
      ajk_osd_packet older = env.synd_packet(
          cfg, older_s, tag, (round == 2) ? AJK_JOB_LONG : AJK_JOB_OK
      );
      ajk_osd_packet newer = env.synd_packet(cfg, newer_s, tag);
      ajk_osd_packet other = env.synd_packet(cfg, other_s, env.new_tag());
      ajk_osd_packet records[$];
      string when = $sformatf("round %0d with two packets of tag 0x%02x", round, tag);
      start_round();
      records.push_back(env.soft_record(cfg, older_values, tag));
      if (round == 1) records.push_back(env.soft_record(cfg, newer_values, tag));
      records.push_back(env.soft_record(cfg, other_values, other.tag));

      env.send_packet(older);
      env.send_packet(newer);
      env.send_packet(other);
      env.wait_cycles(20);
      foreach (records[n]) env.send_packet(records[n]);
      env.wait_drained();

      want((round == 2) ? AJK_OSD_JOB_SYND_LONG : AJK_OSD_JOB_OK, tag, older);
      if (round == 1) want(AJK_OSD_JOB_OK, tag, newer);
      else want(AJK_OSD_JOB_UNPAIRED_SYND, tag, newer);
      want(AJK_OSD_JOB_OK, other.tag, other);
      check_round(when);
    end
  endtask
endclass

// A soft record offered once the write that starts a commit has been taken: its first beat must
// wait for the commit's response. After a good commit the record waits in a bank and pairs
// with its packet; after a failed commit the block is disabled and retires it at once.
class ajk_osd_test_spec_record_commit extends ajk_osd_spec_flow_test;
  function new(ajk_osd_env env);
    super.new("spec_record_commit", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(max_code("record_commit_code"));
    ajk_osd_config bad_search = config_of(cfg.code, env.max_singles + 1, 0);
    bad_search.name = "record_commit_bad_search";
    for (int round = 0; round < 4; round++) begin
      bit good = (round % 2 == 0);
      ajk_osd_config next = good ? cfg : bad_search;
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_osd_packet record;
      bit [11:0] addr[$];
      bit [31:0] data[$];
      bit [1:0] resp;
      bit early = 0;
      longint unsigned taken_cycle = 0;
      longint unsigned answer_cycle = 0;
      string when = $sformatf("round %0d, %s commit", round, good ? "good" : "failing");
      start_round();

      if (env.enabled) env.set_enable(0);
      env.wait_idle($sformatf("before the commit of %s", when));
      next.reg_image(addr, data);
      foreach (addr[n]) env.expect_write(addr[n], data[n], 0, "while idle and disabled");
      if (good) env.sb.set_active(cfg);
      add_random_job(cfg, 40_000, synds, softs);
      record = softs[0];
      record.after = null;

      fork
        env.write(AJK_OSD_REG_CTRL, 32'h1, resp);
        begin
          @(posedge env.clk_if.clk iff (env.axil.vif.awvalid && env.axil.vif.awready));
          taken_cycle = env.cycle();
          fork
            env.send_packet(record, -1, 1);
          join_none
          forever begin
            @(posedge env.clk_if.clk);
            if (env.axil.vif.bvalid) break;
            if (env.soft_in.vif.tvalid && env.soft_in.vif.tready) early = 1;
          end
          answer_cycle = env.cycle();
        end
      join
      $display("[%0d] %s: CTRL write taken at %0d, answered %0d at %0d", env.cycle(), when,
               taken_cycle, resp, answer_cycle);
      if (early)
        fail($sformatf(
             "%s: a soft beat was taken while the commit ran (from %0d to %0d)",
             when,
             taken_cycle,
             answer_cycle
             ));
      if (resp != (good ? 2'd0 : 2'd2)) fail($sformatf("%s: the commit answered %0d", when, resp));

      if (good) begin
        env.active = cfg;
        while (!record.sent) env.wait_cycles(1);
        env.wait_cycles(20);
        env.send_packet(synds[0]);
        want(AJK_OSD_JOB_OK, record.tag, synds[0]);
      end else want(AJK_OSD_JOB_UNPAIRED_SOFT, record.tag);
      env.wait_drained();
      check_round(when);
    end

    // the block decodes after the last failed commit
    env.program_ok(cfg);
    begin
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      for (int n = 0; n < 2; n++) add_random_job(cfg, 40_000, synds, softs);
      run(synds, softs);
    end
  endtask
endclass

// ENABLE cleared while a complete record waits for its packet and the core holds a job. The
// record is not compared before the core is free, so more records wait than the FIFO holds
// packets, and its packet must be taken although ENABLE is 0. The two then form a job. In the
// last round no packet follows, and the record is retired once the core is free.
class ajk_osd_test_spec_disabled_record_busy extends ajk_osd_spec_flow_test;
  function new(ajk_osd_env env);
    super.new("spec_disabled_record_busy", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(max_code("disabled_busy_code"));
    bit [31:0] status;
    env.program_ok(cfg);
    for (int round = 0; round < 3; round++) begin
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_osd_packet late_synd[$];
      ajk_osd_packet late_soft[$];
      bit lone = (round == 2);
      string when = $sformatf("round %0d%s", round, lone ? ", record alone" : "");
      start_round();

      // three jobs behind held results: the third stays in the core
      env.res_mon.hold = 1;
      for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs);
      env.send_streams(synds, softs);
      env.wait_cycles((env.max_rows >= 72) ? 4_000 : 1_500);
      env.read_status(status);
      if (!status[AJK_OSD_STAT_BUSY])
        fail($sformatf("%s: STATUS 0x%08x, the core holds no job", when, status));

      // the next job's record first, then ENABLE cleared, then its packet
      add_random_job(cfg, 40_000, late_synd, late_soft);
      late_soft[0].after   = null;
      env.sb.defer_pairing = 1;
      env.send_packet(late_soft[0]);
      env.wait_cycles(10);
      env.set_enable(0, 0);
      if (!lone) begin
        fork
          env.send_packet(late_synd[0]);
        join_none
        for (int n = 0; n < 500 && !late_synd[0].taken; n++) env.wait_cycles(1);
        if (!late_synd[0].taken)
          fail($sformatf("%s: the packet of a waiting record was refused while ENABLE was 0", when
               ));
        env.wait_cycles(1);
      end else begin
        env.wait_cycles(200);
        expect_status_bits(0, 0, 1, $sformatf("%s, with the record waiting", when));
      end
      env.sb.defer_pairing = 0;
      env.res_mon.hold = 0;
      env.wait_drained();
      env.wait_idle(when);
      foreach (synds[n]) want(AJK_OSD_JOB_OK, synds[n].tag, synds[n]);
      if (lone) want(AJK_OSD_JOB_UNPAIRED_SOFT, late_soft[0].tag);
      else want(AJK_OSD_JOB_OK, late_synd[0].tag, late_synd[0]);
      check_round(when);
      env.program_ok(cfg);
    end
  endtask
endclass

// Both order banks are free again once their jobs have entered the elimination chain or been
// bypassed, so with a job held in the core by a full result path two lone records are taken
// and a third waits. Their packets follow, and every job runs once the results move. Round 0
// eliminates with FORCE set, round 1 bypasses every job.
class ajk_osd_test_spec_banks_busy extends ajk_osd_spec_flow_test;
  function new(ajk_osd_env env);
    super.new("spec_banks_busy", env);
  endfunction

  virtual task body();
    for (int round = 0; round < 2; round++) begin
      bit forced = (round == 0);
      int flip_pct = forced ? 5 : 0;
      ajk_osd_config cfg = full_search(max_code("banks_busy_code"), forced);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_osd_packet late_synds[$];
      ajk_osd_packet late_softs[$];
      ajk_osd_packet none[$];
      bit [31:0] status;
      string when = forced ? "with eliminating jobs" : "with bypassed jobs";
      env.program_ok(cfg);
      start_round();

      env.res_mon.hold = 1;
      for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs, flip_pct);
      env.send_streams(synds, softs);
      env.wait_cycles((env.max_rows >= 72) ? 4_000 : 1_500);
      env.read_status(status);
      if (!status[AJK_OSD_STAT_BUSY])
        fail($sformatf("%s: STATUS 0x%08x, the core holds no job", when, status));

      for (int n = 0; n < 3; n++) begin
        add_random_job(cfg, 40_000, late_synds, late_softs, flip_pct);
        late_softs[n].after = null;
      end
      // The job in the core keeps its bank until its result is in the output unit's register
      env.send_packet(late_softs[0]);
      fork
        env.send_packet(late_softs[1]);
      join_none
      env.wait_cycles(300);
      if (late_softs[1].first_beat_cycle != 0)
        fail($sformatf("%s: a second record was taken while the job in the core keeps its bank",
                       when));

      env.res_mon.hold = 0;
      for (int n = 0; n < 5_000 && !late_softs[1].taken; n++) env.wait_cycles(1);
      if (!late_softs[1].taken)
        fail($sformatf("%s: a second record was refused after the results moved", when));
      fork
        env.send_packet(late_softs[2]);
      join_none
      env.send_streams(late_synds, none);
      env.wait_drained();
      foreach (synds[n]) want(AJK_OSD_JOB_OK, synds[n].tag, synds[n]);
      foreach (late_synds[n]) want(AJK_OSD_JOB_OK, late_synds[n].tag, late_synds[n]);
      check_round(when);
      if (!forced && env.sb.bypass_results < 6)
        fail($sformatf("%s: not every job was bypassed", when));
    end
  endtask
endclass
