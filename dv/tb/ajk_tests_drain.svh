// STATUS.DRAINED with each output stream held in turn, and after reset.

class ajk_test_drained_status extends ajk_test_spec;
  function new(ajk_env env);
    super.new("drained_status", env);
  endfunction

  task expect_status(bit idle, bit drained, string when);
    bit [31:0] status;
    env.read_status(status);
    if (status[AJK_STAT_IDLE] != idle || status[AJK_STAT_DRAINED] != drained)
      fail($sformatf("STATUS 0x%08x %s: expected IDLE %0d, DRAINED %0d", status, when, idle,
                     drained));
  endtask

  // Lets the stream take a beat or two of the packet on offer, then holds it again.
  task take_part(ajk_stream_monitor mon);
    mon.hold = 0;
    while (!(mon.vif.tvalid && mon.vif.tready)) env.wait_cycles(1);
    mon.hold = 1;
    env.wait_cycles(2);
  endtask

  // Held streams by index. Verilator 5.052 aborted on an initialized local array of strings
  // here, so the names come from a function.
  function string kind_name(int k);
    case (k)
      0: return "result";
      1: return "soft";
      2: return "both";
      3: return "result_part";
      default: return "soft_part";
    endcase
  endfunction

  virtual task body();
    ajk_code code;
    ajk_job job;
    string kind;
    string when;
    bit hold_res;
    bit hold_soft;
    bit counts;

    code = ajk_codes::gross(40);

    // FIRST READ AFTER RESET
    env.reset($urandom_range(6, 1));
    env.axil.max_delay = 0;
    expect_status(1, 1, "in the first read after reset");
    env.axil.max_delay = 2;
    env.program_ok(code);
    expect_status(1, 1, "enabled with no job");

    for (int k = 0; k < 5; k++) begin
      kind      = kind_name(k);
      hold_res  = (kind != "soft" && kind != "soft_part");
      hold_soft = (kind != "result" && kind != "result_part");
      // Without the soft output only the result counts, so holding the soft stream alone
      // leaves the block drained once the result is read.
      counts    = hold_res || env.soft_built;
      $display("[%0d] held: %s", env.cycle(), kind);

      // DECODING
      job = job_with_iterations(code, 10, 20_000);
      env.set_backpressure(100);
      env.res_mon.hold  = hold_res;
      env.soft_mon.hold = hold_soft;
      fork
        env.send(job);
      join_none
      while (job.last_beat_cycle == 0) env.wait_cycles(1);
      expect_status(0, 0, {"with a job in the core, ", kind, " held"});

      // HELD
      if (hold_res) while (job.offered_cycle == 0) env.wait_cycles(1);
      if (hold_soft && env.soft_built) while (!env.soft_mon.vif.tvalid) env.wait_cycles(1);
      if (!hold_res) while (!job.got_result) env.wait_cycles(1);
      if (!hold_soft && env.soft_built) while (!job.got_soft) env.wait_cycles(1);
      if (kind == "result_part") take_part(env.res_mon);
      if (kind == "soft_part" && env.soft_built) take_part(env.soft_mon);
      env.wait_cycles(20);
      when = {"with the ", kind, " stream held"};
      for (int n = 0; n < 4; n++) begin
        expect_status(1, !counts, when);
        env.wait_cycles($urandom_range(80, 10));
      end

      // ENABLE cleared with the outputs held, as software drains the block
      if (kind == "both") begin
        env.set_enable(0);
        expect_status(1, 0, {when, " and ENABLE cleared"});
      end

      // RELEASED
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      env.wait_drained();
      expect_status(1, 1, {"after the ", kind, " stream was released"});
      if (kind == "both") env.program_ok(code);
    end

    // RESET WITH BOTH STREAMS HELD
    env.res_mon.hold  = 1;
    env.soft_mon.hold = 1;
    job = job_with_iterations(code, 10, 20_000);
    env.send(job);
    while (job.offered_cycle == 0) env.wait_cycles(1);
    expect_status(1, 0, "with both streams held before reset");
    env.reset($urandom_range(6, 1));
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
    env.axil.max_delay = 0;
    expect_status(1, 1, "in the first read after a reset with both streams held");
    env.axil.max_delay = 2;
    expect_silence(200, "after a reset with both streams held");

    // The block decodes again after the reset.
    env.program_ok(code);
    begin
      ajk_job list[$];
      for (int n = 0; n < 2; n++) list.push_back(env.random_job(code, 20_000));
      env.run_jobs(list);
    end
    expect_status(1, 1, "after the jobs behind the reset");
  endtask
endclass
