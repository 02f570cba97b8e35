// Resets that cut a commit or a register write short in the middle of traffic.

// Steps that both tests share: a pending write driven on the bus directly, and the accesses of
// the first cycle after reset.
class ajk_test_reset_ops extends ajk_test_spec;
  function new(string name, ajk_env env);
    super.new(name, env);
  endfunction

  // DRIVEN WRITES
  // Offers a write with the address, the data or both. With both it waits for the handshake,
  // and with hold_response it keeps bready low until bvalid is seen and returns the response.
  // It returns with the write lock held, which the reset's recover gives back.
  task pending_write(bit [11:0] addr, bit [31:0] data, bit give_address, bit give_data,
                     bit hold_response, output bit [1:0] resp);
    virtual ajk_axil_if vif = env.axil.vif;
    int n = 0;
    resp = AJK_RESP_LOST;
    env.axil.write_lock.get();
    vif.awaddr  <= addr;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.bready  <= 0;
    vif.awvalid <= give_address;
    vif.wvalid  <= give_data;
    if (!(give_address && give_data)) return;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!(vif.awvalid && vif.awready) && n < 200);
    if (n >= 200) fail($sformatf("a write to 0x%03x was not taken", addr));
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    if (!hold_response) return;
    n = 0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!vif.bvalid && n < 4_000);
    if (!vif.bvalid) fail($sformatf("no response to a write to 0x%03x", addr));
    else resp = vif.bresp;
  endtask

  // One write whose address and data come gap cycles apart, the given channel first, starting
  // in the calling cycle. Returns the response.
  task split_write(bit [11:0] addr, bit [31:0] data, bit data_first, int gap,
                   output bit [1:0] resp);
    virtual ajk_axil_if vif = env.axil.vif;
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;
    env.axil.write_lock.get();
    vif.awaddr  <= addr;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.bready  <= 1;
    vif.awvalid <= !data_first;
    vif.wvalid  <= data_first;
    while (!(aw_done && w_done) && n < 200) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      n++;
      vif.awvalid <= !aw_done && (!data_first || n >= gap);
      vif.wvalid  <= !w_done && (data_first || n >= gap);
    end
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    resp = AJK_RESP_LOST;
    n = 0;
    while (aw_done && w_done && n < 200) begin
      @(posedge vif.clk);
      n++;
      if (vif.bvalid) begin
        resp = vif.bresp;
        break;
      end
    end
    if (resp == AJK_RESP_LOST)
      fail($sformatf("a write to 0x%03x with its channels %0d cycles apart got no response",
                     addr, gap));
    vif.bready <= 0;
    env.axil.write_lock.put();
  endtask

  // FIRST CYCLE AFTER RESET
  // A write, a read and a syndrome beat, all offered in the cycle after reset ends. The write
  // is split when split_gap > 0, with its data first when data_first is set. The syndrome must
  // wait for ENABLE and is decoded once the code commits. Every answer comes from the model,
  // which starts from its reset state.
  task first_cycle(ajk_code code, bit [11:0] write_addr, bit [31:0] write_data,
                   bit [11:0] read_addr, int split_gap, bit data_first, string when);
    bit [31:0] data;
    bit [ 1:0] rresp;
    bit [ 1:0] wresp;
    bit [ 1:0] want;
    bit [31:0] want_data;
    ajk_job job = env.random_job(code, 20_000);
    env.model.reset();
    want_data = env.model.read(read_addr, 1);
    if (read_addr == AJK_REG_STATUS) want_data[AJK_STAT_DRAINED] = 1;
    want = env.model.write(write_addr, write_data, 4'hF, 1);
    env.axil.max_delay = 0;
    env.synd.gap_pct = 0;
    fork
      env.send(job);
    join_none
    fork
      if (split_gap > 0) split_write(write_addr, write_data, data_first, split_gap, wresp);
      else env.axil.write(write_addr, write_data, wresp);
      env.axil.read(read_addr, data, rresp);
      begin
        @(posedge env.clk_if.clk);
        if (split_gap > 0) begin
          if (env.axil.vif.awvalid == data_first || env.axil.vif.wvalid != data_first)
            fail({"the split write was not offered in the first cycle ", when});
        end else if (!(env.axil.vif.awvalid && env.axil.vif.wvalid)) begin
          fail({"the write was not offered in the first cycle ", when});
        end
        if (!env.axil.vif.arvalid) fail({"the read was not offered in the first cycle ", when});
        if (!env.synd.vif.tvalid)
          fail({"the syndrome beat was not offered in the first cycle ", when});
      end
    join
    env.wait_cycles(60);
    if (wresp != want)
      fail($sformatf("write 0x%08x to 0x%03x in the first cycle %s: resp %0d, model %0d",
                     write_data, write_addr, when, wresp, want));
    if (rresp != 0 || data != want_data)
      fail($sformatf("read 0x%03x in the first cycle %s: 0x%08x resp %0d, model 0x%08x",
                     read_addr, when, data, rresp, want_data));
    if (job.first_beat_cycle != 0) fail({"a syndrome beat was taken with ENABLE at 0 ", when});
    env.axil.max_delay = 2;
    compare_map(1, when);
    expect_silence(300, when);

    env.program_ok(code);
    env.wait_drained();
    if (!job.checked) fail({"the packet offered in the first cycle was not decoded ", when});
    env.synd.gap_pct = 20;
  endtask
endclass

// A commit cut short while the results of earlier jobs are held on the output streams and a
// syndrome packet waits for ENABLE. STATUS.ERROR holds the code of a failed commit before.
class ajk_test_reset_in_commit extends ajk_test_reset_ops;
  function new(ajk_env env);
    super.new("reset_in_commit", env);
  endfunction

  virtual task body();
    ajk_code traffic = ajk_codes::gross(40);
    ajk_code code = env.cluster_built ? ajk_codes::sixteen_type() : ajk_codes::lift_max();
    ajk_code bad = ajk_codes::gross();
    int landed = 0;
    bad.name = "gross_lift0";
    bad.lift_l = 0;
    for (int round = 0; round < 4; round++) begin
      bit [11:0] addr[$];
      bit [31:0] value[$];
      bit committing = 0;
      bit answered = 0;
      int err;
      int jobs_in_flight;
      ajk_job held;
      ajk_job waiting;
      ajk_job list[$];
      string when = $sformatf("after a reset in a commit, round %0d", round);

      // RESULTS LEFT ON THE STREAMS
      // Round 0 holds both streams, round 1 the soft stream, round 2 the result stream, and
      // round 3 takes part of the result before holding it.
      env.program_ok(traffic);
      env.set_backpressure(100);
      env.res_mon.hold = (round != 1) || !env.soft_built;
      env.soft_mon.hold = env.soft_built && (round != 2);
      if (round == 3) env.res_mon.hold = 0;
      held = quick_job(traffic, 6);
      env.send(held);
      if (round == 3) begin
        while (!(env.res_mon.vif.tvalid && env.res_mon.vif.tready)) env.wait_cycles(1);
        env.res_mon.hold = 1;
      end
      while (held.offered_cycle == 0) env.wait_cycles(1);
      env.set_enable(0);
      wait_idle();
      expect_drained(0, $sformatf("idle with ENABLE cleared and a result held, round %0d", round));

      // A FAILED COMMIT, THEN THE COMMIT THAT RESET CUTS
      env.configure(bad, err, 0);
      if (err != AJK_ERR_LIFT) fail($sformatf("commit of %s gave code %0d", bad.name, err));
      code.reg_image(addr, value);
      foreach (addr[n]) env.expect_write(addr[n], value[n], 0, "before the commit");
      waiting = env.random_job(code, 20_000);
      env.axil.max_delay = 0;
      fork
        begin
          fork
            begin
              bit [1:0] resp;
              env.axil.write(AJK_REG_CTRL, 32'h0000_A501, resp);
              answered = 1;
            end
            env.send(waiting);
          join_none
          for (int polls = 0; polls < 100 && !committing; polls++) begin
            bit [31:0] status;
            bit [ 1:0] resp;
            env.axil.read(AJK_REG_STATUS, status, resp);
            committing = status[AJK_STAT_COMMITTING];
          end
          env.wait_cycles($urandom_range(3 * round, 0));
          jobs_in_flight = env.sb.pending();
          reset_assert();
          disable fork;
        end
      join
      if (committing && !answered) landed++;
      if (!answered && waiting.first_beat_cycle != 0)
        fail("a packet was taken while the commit ran");
      $display("[%0d] round %0d: reset with %0d records held, COMMITTING seen %0d, commit answered %0d",
               env.cycle(), round, jobs_in_flight, committing, answered);
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      reset_offered($urandom_range(6, 1));

      // FIRST CYCLE, THEN THE CUT CONFIGURATION COMMITS AND DECODES
      first_cycle(code, AJK_REG_PRIOR_BASE + 12'(4 * round), 32'($urandom_range(1023, 1)),
                  AJK_REG_STATUS, 0, 0, when);
      list.delete();
      for (int n = 0; n < 3; n++) list.push_back(env.random_job(code, 20_000));
      env.run_jobs(list);
    end
    $display("%0d of 4 resets landed in a commit before its response", landed);
    if (landed == 0) fail("no reset landed in a commit before its response");
  endtask
endclass

// A register write cut short by reset in the middle of traffic: taken with its response held,
// taken and reset before the response, and with only its address or only its data given.
class ajk_test_reset_in_write extends ajk_test_reset_ops;
  bit stop_traffic;

  function new(ajk_env env);
    super.new("reset_in_write", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::gross(40);
    string kinds[7] = '{"ctrl_response_held", "refused_response_held", "cfg_response_held",
                        "ctrl_before_response", "cfg_before_response", "address_only",
                        "data_only"};
    foreach (kinds[k]) begin
      bit [11:0] addr;
      bit [31:0] data = $urandom;
      bit [ 1:0] resp;
      bit [ 1:0] want;
      bit give_address = (kinds[k] != "data_only");
      bit give_data = (kinds[k] != "address_only");
      bit hold_response = (kinds[k] == "ctrl_response_held" ||
                           kinds[k] == "refused_response_held" ||
                           kinds[k] == "cfg_response_held");
      bit idle_write = (kinds[k] == "cfg_response_held" || kinds[k] == "cfg_before_response");
      int jobs_in_flight;
      string when = {"after a reset in a write, ", kinds[k]};
      ajk_job held;

      // TRAFFIC
      // A write to a CFG register is taken only while the block is disabled and idle, so
      // those rounds hold a result on each stream instead of decoding.
      env.program_ok(code);
      env.set_backpressure($urandom_range(100, 40));
      env.synd.gap_pct = $urandom_range(30, 0);
      stop_traffic = 0;
      if (idle_write) begin
        env.res_mon.hold  = 1;
        env.soft_mon.hold = 1;
        held = quick_job(code, 6);
        env.send(held);
        while (held.offered_cycle == 0) env.wait_cycles(1);
        void'(env.model.write(AJK_REG_CTRL, 32'h0, 4'hF, 0));
        env.set_enable(0);
        wait_idle();
      end
      if (kinds[k] == "ctrl_response_held" || kinds[k] == "ctrl_before_response") begin
        addr = AJK_REG_CTRL;
        data = {16'h0, 8'($urandom), 8'h01};
      end else begin
        addr = AJK_REG_PRIOR_BASE + 12'(4 * $urandom_range(7, 0));
      end
      want = env.model.write(addr, data, 4'hF, idle_write);

      fork
        begin
          fork
            while (!stop_traffic && !idle_write) env.send(env.random_job(code, 30_000));
          join_none
          env.wait_cycles($urandom_range(600, 100));
          pending_write(addr, data, give_address, give_data, hold_response, resp);
          // A write taken without a held response is reset before bvalid can rise.
          if (hold_response || !(give_address && give_data)) env.wait_cycles($urandom_range(8, 1));
          jobs_in_flight = env.sb.pending();
          reset_assert();
          disable fork;
        end
      join
      $display("[%0d] %s: reset with %0d records outstanding", env.cycle(), kinds[k],
               jobs_in_flight);
      if (hold_response && resp != want)
        fail($sformatf("write 0x%08x to 0x%03x (%s): resp %0d, model %0d", data, addr, kinds[k],
                       resp, want));
      if (jobs_in_flight == 0) fail($sformatf("%s: no job in flight at the reset", kinds[k]));
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      reset_offered($urandom_range(6, 1));

      // FIRST CYCLE
      // After a half-given write the other channel comes first, to another register, so that a
      // kept address or data word would land where it shows.
      if (kinds[k] == "address_only" || kinds[k] == "data_only")
        first_cycle(code, addr ^ 12'h01C, $urandom, addr, 3, give_address, when);
      else first_cycle(code, AJK_REG_DECODE, $urandom, addr, 0, 0, when);
    end
  endtask
endclass
