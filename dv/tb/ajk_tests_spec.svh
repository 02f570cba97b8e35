// Register map edges, aimed resets, packet lengths and ignored aborts.

// Steps that the tests below share: the register map read back, and a reset with a transfer
// offered on every input while rst_n is low.
class ajk_test_spec extends ajk_test;
  function new(string name, ajk_env env);
    super.new(name, env);
  endfunction

  // Offsets that map a register, by the model's decode of the map
  function void mapped(ref bit [11:0] list[$]);
    list.delete();
    for (int a = 0; a < 'h300; a += 4) begin
      if (env.model.read_resp(12'(a)) == 0) list.push_back(12'(a));
    end
  endfunction

  // Every register against the model, STATUS without BUSY and COMMITTING
  task compare_map(bit idle, string when);
    bit [11:0] list[$];
    bit [31:0] data;
    bit [31:0] want;
    bit [ 1:0] resp;
    int shown = 0;
    mapped(list);
    foreach (list[n]) begin
      want = env.model.read(list[n], idle);
      env.read_reg(list[n], data, resp);
      if (list[n] == AJK_REG_STATUS) begin
        data = data & 32'h0000_00F3;
        want = want & 32'h0000_00F3;
      end
      if ((data != want || resp != 0) && shown++ < 8)
        fail($sformatf(
             "read 0x%03x %s: 0x%08x resp %0d, model 0x%08x", list[n], when, data, resp, want));
    end
  endtask

  // The register image as the block reads it now
  task snapshot(ref bit [31:0] image[bit [11:0]]);
    bit [11:0] list[$];
    bit [31:0] data;
    bit [ 1:0] resp;
    mapped(list);
    image.delete();
    foreach (list[n]) begin
      if (list[n] == AJK_REG_STATUS) continue;
      env.read_reg(list[n], data, resp);
      image[list[n]] = data;
    end
  endtask

  task compare_snapshot(bit [31:0] image[bit [11:0]], string when);
    bit [31:0] data;
    bit [ 1:0] resp;
    int shown = 0;
    foreach (image[a]) begin
      env.read_reg(a, data, resp);
      if ((data != image[a] || resp != 0) && shown++ < 8)
        fail($sformatf("read 0x%03x %s: 0x%08x resp %0d, held 0x%08x", a, when, data, resp,
                       image[a]));
    end
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] want, string when);
    bit [31:0] data;
    bit [ 1:0] resp;
    env.read_reg(addr, data, resp);
    if (data != want || resp != 0)
      fail($sformatf("read 0x%03x %s: 0x%08x resp %0d, expected 0x%08x", addr, when, data, resp,
                     want));
  endtask

  // RESET WITH OFFERS
  // Drops rst_n at a falling edge. The caller kills its own traffic right after this returns.
  task reset_assert();
    @(negedge env.clk_if.clk);
    env.clk_if.rst_n = 0;
    env.sb.flush();
    env.enabled = 0;
    env.active  = null;
  endtask

  // Holds rst_n low for low_cycles with valid on every input channel and ready on both output
  // streams, counts transfers, then releases rst_n. Returns right after the edge on which the
  // logic leaves reset, like the environment's own reset.
  task reset_offered(int low_cycles);
    int taken = 0;
    env.recover();
    env.set_backpressure(100);
    env.axil.vif.awvalid = 1;
    env.axil.vif.awaddr  = AJK_REG_PRIOR_BASE;
    env.axil.vif.wvalid  = 1;
    env.axil.vif.wdata   = 32'h0000_0155;
    env.axil.vif.wstrb   = 4'hF;
    env.axil.vif.bready  = 1;
    env.axil.vif.arvalid = 1;
    env.axil.vif.araddr  = AJK_REG_ID;
    env.axil.vif.rready  = 1;
    env.synd.vif.tvalid  = 1;
    env.synd.vif.tdata   = {$urandom, $urandom};
    env.synd.vif.tuser   = 8'($urandom);
    env.synd.vif.tlast   = 0;
    repeat (low_cycles) begin
      @(posedge env.clk_if.clk);
      if (env.axil.vif.awready || env.axil.vif.wready || env.axil.vif.arready ||
          env.axil.vif.bvalid || env.axil.vif.rvalid || env.synd.vif.tready ||
          env.res_mon.vif.tvalid || env.soft_mon.vif.tvalid)
        taken++;
    end
    if (taken != 0) fail($sformatf("a port was ready or valid in %0d cycles of reset", taken));
    @(negedge env.clk_if.clk);
    env.recover();
    env.clk_if.rst_n = 1;
    repeat (2) @(posedge env.clk_if.clk);
  endtask

  // Nothing comes out of a block that reset emptied, with both outputs ready.
  task expect_silence(int cycles, string when);
    int results = env.res_mon.packets;
    int records = env.soft_mon.packets;
    env.set_backpressure(100);
    env.wait_cycles(cycles);
    if (env.res_mon.packets != results || env.soft_mon.packets != records)
      fail($sformatf("%0d result and %0d soft packets came out %s", env.res_mon.packets - results,
                     env.soft_mon.packets - records, when));
  endtask

  // A converging job of a few iterations, by the model
  function ajk_job quick_job(ajk_code code, int max_iterations);
    ajk_job job;
    for (int tries = 0; tries < 400; tries++) begin
      bit [63:0] status;
      job = env.random_job(code, 5_000);
      status = model_status(job);
      if (status[AJK_RES_CONVERGED] && int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]) <= max_iterations)
        return job;
    end
    fail($sformatf("%s: no job converges within %0d iterations", code.name, max_iterations));
    return job;
  endfunction
endclass

class ajk_test_reg_rules_edges extends ajk_test_spec;
  function new(ajk_env env);
    super.new("reg_rules_edges", env);
  endfunction

  task write_against_model(bit [11:0] addr, bit [31:0] data, string when);
    bit [1:0] resp;
    bit [1:0] want = env.model.write(addr, data, 4'hF, 1);
    env.write_reg(addr, data, resp);
    if (resp != want)
      fail($sformatf(
           "write 0x%08x to 0x%03x %s: resp %0d, model %0d", data, addr, when, resp, want));
  endtask

  // One write driven on the bus directly, its second channel valid gap cycles after the first
  task split_write(bit [11:0] addr, bit [31:0] value, bit data_first, int gap);
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;
    virtual ajk_axil_if vif = env.axil.vif;
    env.axil.write_lock.get();
    vif.awaddr  <= addr;
    vif.wdata   <= value;
    vif.wstrb   <= 4'hF;
    vif.awvalid <= !data_first;
    vif.wvalid  <= data_first;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      n++;
      vif.awvalid <= !aw_done && (!data_first || n >= gap);
      vif.wvalid  <= !w_done && (data_first || n >= gap);
      if (n > 200) begin
        fail($sformatf("a write with its channels %0d cycles apart was not taken", gap));
        break;
      end
    end
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 1;
    n = 0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!vif.bvalid && n < 200);
    if (!vif.bvalid || vif.bresp != 0)
      fail($sformatf("a write with its channels %0d cycles apart: bvalid %0d bresp %0d", gap,
                     vif.bvalid, vif.bresp));
    vif.bready <= 0;
    env.axil.write_lock.put();
  endtask

  task refused_writes(bit [31:0] image[bit [11:0]], string when);
    foreach (image[a]) begin
      if (a == AJK_REG_CTRL) continue;
      if (!env.cluster_built && a >= AJK_REG_TYPE_BASE) continue;
      if (!env.cluster_built && a == AJK_REG_TYPES) continue;
      env.expect_write(a, ~image[a], 2, when);
    end
    env.expect_write(AJK_REG_STATUS, 32'hFFFF_FFFF, 2, when);
  endtask

  virtual task body();
    bit [11:0] list[$];
    bit [11:0] probes[13] = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020,
                              12'h044, 12'h104, 12'h17C, 12'h200, 12'h204, 12'h27C};
    bit [11:0] code_addr[$];
    bit [31:0] code_data[$];
    bit [31:0] image[bit [11:0]];
    bit [31:0] data;
    bit [ 1:0] resp;
    ajk_code code;
    ajk_code bad;
    ajk_job job;
    ajk_job parked;
    ajk_job queued;
    ajk_job held;

    // KNOWN IMAGE
    env.model.reset();
    mapped(list);
    foreach (list[n]) begin
      if (list[n] == AJK_REG_ID || list[n] == AJK_REG_CTRL || list[n] == AJK_REG_STATUS)
        continue;
      write_against_model(list[n], $urandom, "while idle");
    end
    compare_map(1, "after the image");

    // MISALIGNED OFFSETS
    foreach (probes[n]) begin
      for (int k = 1; k < 4; k++) begin
        bit [11:0] addr = probes[n] + 12'(k);
        write_against_model(addr, 32'h0000_5A01 | ($urandom & 32'hFFFF_0F00), "misaligned");
        env.read_reg(addr, data, resp);
        if (resp != env.model.read_resp(addr) || data != 0)
          fail($sformatf("misaligned read 0x%03x: 0x%08x resp %0d", addr, data, resp));
      end
    end
    compare_map(1, "after misaligned writes");

    // UNMAPPED OFFSETS
    env.axil.max_delay = 0;
    for (int a = 0; a < 'h1000; a += 4) begin
      if (env.model.read_resp(12'(a)) == 0) continue;
      write_against_model(12'(a), $urandom, "unmapped");
    end
    env.axil.max_delay = 2;
    compare_map(1, "after every unmapped offset was written");

    // FAILED COMMIT STORES ABORT_TAG
    bad = ajk_codes::gross();
    bad.name = "gross_lift0";
    bad.lift_l = 0;
    env.model.reset();
    begin
      bit [11:0] addr[$];
      bit [31:0] value[$];
      bad.reg_image(addr, value);
      foreach (addr[n]) write_against_model(addr[n], value[n], "of a bad code");
    end
    write_against_model(AJK_REG_CTRL, 32'h0000_3C01, "that fails its commit");
    compare_map(1, "after a failed commit");
    expect_reg(AJK_REG_CTRL, 32'h0000_3C00, "after a failed commit");

    // REFUSED ENABLE WITH A JOB IN THE CORE
    code = ajk_codes::gross(40);
    env.program_ok(code);
    env.set_backpressure(100);
    job = job_with_iterations(code, 40, 40_000, 1);
    env.send(job);
    env.wait_cycles(30);
    env.expect_write(AJK_REG_CTRL, 32'h0000_1100, 0, "to clear ENABLE with a job in the core");
    env.enabled = 0;
    env.expect_write(AJK_REG_CTRL, {16'h0, job.tag, 8'h03}, 2,
                     "to set ENABLE and ABORT with a job in the core");
    expect_reg(AJK_REG_CTRL, 32'h0000_1100, "after a refused enable");
    env.read_status(data);
    if (data[AJK_STAT_ENABLED] || data[AJK_STAT_ERR_LSB+:4] != 0)
      fail($sformatf("STATUS 0x%08x after a refused enable", data));
    env.expect_write(AJK_REG_GEOMETRY, 32'h0000_1166, 2, "with a job in the core");
    code.reg_image(code_addr, code_data);
    expect_reg(code_addr[0], code_data[0], "after a refused GEOMETRY write");
    env.wait_drained();
    if (job.status_aborted()) fail("a refused CTRL write took its ABORT bit");

    // ABORT WITH ENABLE CLEARED
    // CTRL is always writable, so an abort written with ENABLE at 0 is taken.
    env.program_ok(code);
    job = job_with_iterations(code, 40, 40_000, 1);
    job.abort_ok = 1;
    job.expect_aborted = 1;
    env.send(job);
    env.wait_cycles(40);
    env.expect_write(AJK_REG_CTRL, 32'h0000_0000, 0, "to clear ENABLE with a job in the core");
    env.enabled = 0;
    env.expect_write(AJK_REG_CTRL, {16'h0, job.tag, 8'h02}, 0, "to abort with ENABLE at 0");
    expect_reg(AJK_REG_CTRL, {16'h0, job.tag, 8'h00}, "after an abort with ENABLE at 0");
    env.wait_drained();

    // WRITE CHANNELS APART
    // Address and data arrive up to 20 cycles apart in either order. The response must wait
    // for both, which the port checker asserts, and the write must land.
    for (int n = 0; n < 8; n++) begin
      bit [11:0] addr = AJK_REG_PRIOR_BASE + 12'(4 * (n % 8));
      bit [31:0] value = $urandom & 32'h0000_03FF;
      split_write(addr, value, n % 2, 1 + 3 * n);
      expect_reg(addr, value, "after a write whose channels came apart");
    end

    // EVERY CFG REGISTER WHILE NOT IDLE
    // A result held in the output buffers keeps the next job in the core after its end and a
    // third in the input buffer.
    env.program_ok(code);
    env.res_mon.hold = 1;
    env.soft_mon.hold = 1;
    held = quick_job(code, 6);
    parked = quick_job(code, 10);
    queued = job_with_iterations(code, 40, 40_000, 1);
    env.send(held);
    env.send(parked);
    env.send(queued);
    env.wait_cycles(800);
    if (queued.last_beat_cycle == 0) fail("the third job was not taken into the input buffer");
    snapshot(image);
    refused_writes(image, "while enabled and not idle");
    compare_snapshot(image, "after CFG writes while enabled and not idle");

    // ENABLE written 1 again must not commit, so COMMITTING stays 0 throughout.
    begin
      bit done = 0;
      bit [1:0] wresp;
      bit [31:0] status;
      fork
        begin
          env.write_reg(AJK_REG_CTRL, 32'h0000_2201, wresp);
          done = 1;
        end
        while (!done) begin
          env.read_reg(AJK_REG_STATUS, status, resp);
          if (status[AJK_STAT_COMMITTING] || !status[AJK_STAT_ENABLED])
            fail($sformatf("STATUS 0x%08x while ENABLE was written 1 again", status));
        end
      join
      if (wresp != 0) fail($sformatf("ENABLE written 1 again, not idle: resp %0d", wresp));
      image[AJK_REG_CTRL] = 32'h0000_2201;
    end
    env.expect_write(AJK_REG_CTRL, 32'h0000_4400, 0, "to clear ENABLE, not idle");
    env.enabled = 0;
    image[AJK_REG_CTRL] = 32'h0000_4400;
    refused_writes(image, "while disabled and not idle");
    env.expect_write(AJK_REG_CTRL, 32'h0000_7701, 2, "to set ENABLE, not idle");
    compare_snapshot(image, "after writes while disabled and not idle");
    expect_status_bits(0, 1, "with jobs held in the block");
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
    env.wait_drained();
    expect_status_bits(1, 0, "after the held jobs left");

    // A PACKET PARTLY RECEIVED
    code = ajk_codes::lift_max();
    env.program_ok(code);
    job = env.random_job(code, 10_000);
    fork
      begin
        bit taken;
        env.synd.send(job, taken, 0);
      end
    join_none
    while (job.first_beat_cycle == 0) env.wait_cycles(1);
    env.expect_write(AJK_REG_CTRL, 32'h0000_6600, 0, "to clear ENABLE with a packet started");
    env.enabled = 0;
    snapshot(image);
    refused_writes(image, "with a packet partly received");
    env.expect_write(AJK_REG_CTRL, 32'h0000_5501, 2, "to set ENABLE with a packet started");
    compare_snapshot(image, "after writes with a packet partly received");
    expect_status_bits(0, 0, "with a packet partly received");
    env.synd.release_hold = 1;
    env.wait_drained();
    expect_status_bits(1, 0, "after the packet was decoded");

    // EARLIEST CFG WRITE AFTER A JOB
    // GEOMETRY of another code is written back to back from the moment ENABLE is cleared. The
    // first write answered OKAY marks the block idle, and the job must still be reported under
    // the configuration it was decoded with, with its records held or not.
    code = ajk_codes::gross(40);
    for (int round = 0; round < 4; round++) begin
      ajk_code other = ajk_codes::lift_max();
      int refused = 0;
      bit [1:0] wresp;
      other.reg_image(code_addr, code_data);
      env.program_ok(code);
      env.res_mon.hold = (round % 2 == 1);
      env.soft_mon.hold = (round >= 2);
      job = job_with_iterations(code, 2 + 4 * round, 30_000);
      env.send(job);
      env.expect_write(AJK_REG_CTRL, 32'h0, 0, "to clear ENABLE behind a job");
      env.enabled = 0;
      env.axil.max_delay = 0;
      do begin
        env.write_reg(code_addr[0], code_data[0], wresp);
        if (wresp != 0) refused++;
      end while (wresp != 0 && refused < 20_000);
      env.axil.max_delay = 2;
      if (wresp != 0) fail("GEOMETRY writes were refused long after the job ended");
      expect_status_bits(1, 0, "once a CFG write was taken");
      foreach (code_addr[n]) env.expect_write(code_addr[n], code_data[n], 0, "once idle");
      $display("round %0d: %0d GEOMETRY writes refused before the block was idle", round, refused);
      env.wait_cycles(200);
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      env.wait_drained();
    end

    // ITERATION CAP 255
    // Syndromes outside the image of the rank-deficient H run to the largest cap.
    code = ajk_codes::gross(255, 0);
    code.name = "gross_ab_cap255";
    env.program_ok(code);
    for (int n = 0; n < 2; n++) begin
      ajk_rows_t s;
      do begin
        s = '0;
        for (int c = 0; c < code.rows(); c++) s[c] = $urandom_range(1, 0);
      end while (code.in_image(s));
      job = env.syndrome_job(code, s);
      env.send(job);
      env.wait_drained();
      if (job.status_iterations() != 255 || job.status_converged())
        fail($sformatf("%s: %0d iterations at cap 255, converged %0d", job.describe(),
                       job.status_iterations(), job.status_converged()));
    end
    decode_random(ajk_codes::gross(), 4, 5_000, 20_000);
  endtask
endclass

// Resets aimed at a packet between two beats, at results held by backpressure with jobs behind
// them, and at a commit in progress. After each, every register reads its reset value, nothing
// comes out, and the block decodes again.
class ajk_test_reset_aimed extends ajk_test_spec;
  function new(ajk_env env);
    super.new("reset_aimed", env);
  endfunction

  task after_reset(ajk_code code, string point);
    ajk_job list[$];
    env.model.reset();
    compare_map(1, {"after a reset ", point});
    expect_silence(300, {"after a reset ", point});
    env.program_ok(code);
    for (int n = 0; n < 3; n++) list.push_back(env.random_job(code, 20_000));
    env.run_jobs(list);
  endtask

  virtual task body();
    ajk_code code;
    ajk_job job;
    ajk_job list[$];
    ajk_job restart;
    int landed;

    // BETWEEN TWO BEATS
    // After the reset the framing starts again at the next beat, so a packet of two beats on
    // a code of three is short.
    code = ajk_codes::lift_max();
    for (int beat = 0; beat < 2; beat++) begin
      env.program_ok(code);
      env.set_backpressure(100);
      job = env.random_job(code, 10_000);
      fork
        begin
          fork
            begin
              bit taken;
              env.synd.send(job, taken, beat, 1);
            end
          join_none
          while (job.first_beat_cycle == 0) env.wait_cycles(1);
          env.wait_cycles(4);
          reset_assert();
          disable fork;
        end
      join
      reset_offered($urandom_range(6, 2));
      env.model.reset();
      compare_map(1, $sformatf("after beat %0d of a packet", beat));
      expect_silence(300, "after a reset in the middle of a packet");
      env.program_ok(code);
      restart = env.make_job(code, env.random_error(code, 10_000), AJK_JOB_SHORT, 1);
      list.delete();
      list.push_back(restart);
      list.push_back(env.random_job(code, 10_000));
      list.push_back(env.random_job(code, 10_000));
      env.run_jobs(list);
    end

    // RESULTS HELD
    // One job in the output buffers, one in the core, one in the input buffer and a fourth
    // offered. The first round holds both streams. The others hold one, and the record of the
    // first job on the other stream must leave before the reset, because the two streams have
    // independent backpressure.
    code = ajk_codes::gross(40);
    for (int round = 0; round < 3; round++) begin
      int results = env.res_mon.packets;
      int records = env.soft_mon.packets;
      env.program_ok(code);
      env.set_backpressure(100);
      env.res_mon.hold = (round != 1) || !env.soft_built;
      env.soft_mon.hold = env.soft_built && (round != 2);
      list.delete();
      list.push_back(quick_job(code, 6));
      for (int n = 0; n < 3; n++) list.push_back(job_with_iterations(code, 40, 40_000, 1));
      fork
        begin
          fork
            env.send_all(list);
          join_none
          while (list[2].last_beat_cycle == 0) env.wait_cycles(1);
          env.wait_cycles($urandom_range(400, 50));
          if (!env.res_mon.hold && env.res_mon.packets == results)
            fail("no result left while only the soft stream was held");
          if (env.soft_built && !env.soft_mon.hold && env.soft_mon.packets == records)
            fail("no soft record left while only the result stream was held");
          reset_assert();
          disable fork;
        end
      join
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      reset_offered($urandom_range(6, 1));
      after_reset(code, "with results held");
    end

    // A PULSE BETWEEN TWO EDGES
    // rst_n falls just after a rising edge and rises at the falling edge, so no clock edge sees
    // it low. The asynchronous reset must still act, with jobs in the core and results held.
    for (int round = 0; round < 2; round++) begin
      env.program_ok(code);
      env.set_backpressure(100);
      env.res_mon.hold = 1;
      env.soft_mon.hold = 1;
      list.delete();
      list.push_back(quick_job(code, 6));
      for (int n = 0; n < 3; n++) list.push_back(job_with_iterations(code, 40, 40_000, 1));
      fork
        begin
          fork
            env.send_all(list);
          join_none
          while (list[2].last_beat_cycle == 0) env.wait_cycles(1);
          env.wait_cycles($urandom_range(200, 20));
          @(posedge env.clk_if.clk);
          env.clk_if.rst_n = 0;
          env.sb.flush();
          env.enabled = 0;
          env.active = null;
          disable fork;
        end
      join
      env.recover();
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      @(negedge env.clk_if.clk);
      env.clk_if.rst_n = 1;
      repeat (2) @(posedge env.clk_if.clk);
      after_reset(code, "by a pulse between two edges");
    end

    // COMMIT IN PROGRESS
    // STATUS is polled until it shows the commit, and the reset follows a few cycles later.
    code = ajk_codes::sixteen_type();
    if (!env.cluster_built) code = ajk_codes::lift_max();
    landed = 0;
    for (int round = 0; round < 3; round++) begin
      bit [11:0] addr[$];
      bit [31:0] value[$];
      bit committing = 0;
      if (env.enabled) env.set_enable(0);
      code.reg_image(addr, value);
      foreach (addr[n]) env.expect_write(addr[n], value[n], 0, "before a commit");
      env.axil.max_delay = 0;
      fork
        begin
          fork
            begin
              bit [1:0] resp;
              env.axil.write(AJK_REG_CTRL, 32'h0000_0001, resp);
            end
          join_none
          for (int polls = 0; polls < 100 && !committing; polls++) begin
            bit [31:0] status;
            bit [ 1:0] resp;
            env.axil.read(AJK_REG_STATUS, status, resp);
            committing = status[AJK_STAT_COMMITTING];
          end
          env.wait_cycles(2 * round);
          reset_assert();
          disable fork;
        end
      join
      env.axil.max_delay = 2;
      if (committing) landed++;
      reset_offered(3);
      after_reset(code, "during a commit");
    end
    $display("%0d of 3 resets landed while STATUS showed a commit", landed);
    if (landed == 0) fail("no reset landed while STATUS showed a commit");
  endtask
endclass

// A transfer in the first cycle after reset, on each port alone and on all together. Each reset
// lands with jobs in the block and results held.
class ajk_test_reset_first_cycle extends ajk_test_spec;
  function new(ajk_env env);
    super.new("reset_first_cycle", env);
  endfunction

  // Results held, one job in the core and one in the input buffer, then reset.
  task busy_reset(ajk_code code);
    ajk_job list[$];
    env.program_ok(code);
    env.res_mon.hold = 1;
    env.soft_mon.hold = 1;
    list.push_back(quick_job(code, 6));
    for (int n = 0; n < 2; n++) list.push_back(job_with_iterations(code, 40, 40_000, 1));
    fork
      begin
        fork
          env.send_all(list);
        join_none
        while (list[2].last_beat_cycle == 0) env.wait_cycles(1);
        env.wait_cycles($urandom_range(100, 10));
        reset_assert();
        disable fork;
      end
    join
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
    env.axil.max_delay = 0;
    env.synd.gap_pct = 0;
    reset_offered($urandom_range(5, 1));
  endtask

  // Confirms on the edge after the first cycle that the stimulus was offered in it.
  task offered_in_first_cycle(bit write, bit read, bit syndrome);
    @(posedge env.clk_if.clk);
    if (write && !(env.axil.vif.awvalid && env.axil.vif.wvalid))
      fail("the write was not offered in the first cycle after reset");
    if (read && !env.axil.vif.arvalid) fail("the read was not offered in the first cycle after reset");
    if (syndrome && !env.synd.vif.tvalid)
      fail("the syndrome beat was not offered in the first cycle after reset");
    if (env.res_mon.vif.tvalid || env.soft_mon.vif.tvalid)
      fail("an output stream is valid in the first cycle after reset");
  endtask

  virtual task body();
    ajk_code code = ajk_codes::gross(40);
    string kinds[5] = '{"write", "read", "commit", "syndrome", "all"};
    foreach (kinds[k]) begin
      bit [31:0] data;
      bit [1:0] resp;
      bit [1:0] wresp;
      bit [1:0] want;
      bit [31:0] prior = 32'($urandom_range(1023, 1));
      ajk_job job = env.random_job(code, 20_000);
      bit write = (kinds[k] == "write" || kinds[k] == "all");
      bit read = (kinds[k] == "read" || kinds[k] == "all");
      bit commit = (kinds[k] == "commit");
      bit syndrome = (kinds[k] == "syndrome" || kinds[k] == "all");
      $display("[%0d] first cycle after reset: %s", env.cycle(), kinds[k]);
      busy_reset(code);
      env.model.reset();
      if (write) want = env.model.write(AJK_REG_PRIOR_BASE + 12'h8, prior, 4'hF, 1);
      if (commit) want = env.model.write(AJK_REG_CTRL, 32'h0000_5A01, 4'hF, 1);
      fork
        if (syndrome) env.send(job);
      join_none
      fork
        if (write) env.axil.write(AJK_REG_PRIOR_BASE + 12'h8, prior, wresp);
        if (commit) env.axil.write(AJK_REG_CTRL, 32'h0000_5A01, wresp);
        if (read) env.axil.read(AJK_REG_ID, data, resp);
        offered_in_first_cycle(write || commit, read, syndrome);
      join
      env.wait_cycles(60);
      if ((write || commit) && wresp != want)
        fail($sformatf("%s in the first cycle after reset: resp %0d, model %0d", kinds[k], wresp,
                       want));
      if (read && (resp != 0 || data != env.model.read(AJK_REG_ID, 1)))
        fail($sformatf("ID read in the first cycle after reset: 0x%08x resp %0d", data, resp));
      if (syndrome && job.first_beat_cycle != 0)
        fail("a syndrome beat was taken with ENABLE at 0 after reset");
      env.axil.max_delay = 2;
      expect_drained(1, $sformatf("in the first STATUS read after a reset with results held, %s",
                                  kinds[k]));
      compare_map(1, $sformatf("after a %s in the first cycle", kinds[k]));

      // The offered packet waits for the commit and is then decoded.
      env.program_ok(code);
      env.wait_drained();
      if (syndrome && !job.checked) fail("the packet offered after reset was not decoded");
      env.synd.gap_pct = 20;
    end
  endtask
endclass

// Aborts that must be ignored: a job with a packet error, a tag written while no job holds it,
// a later CTRL write after a taken request, and a request for a job whose end left the next job
// of the same tag in the input buffer.
class ajk_test_abort_ignored extends ajk_test_spec;
  function new(ajk_env env);
    super.new("abort_ignored", env);
  endfunction

  task abort_after(ajk_job job, int offset);
    fork
      env.send(job);
      begin
        env.wait_cycles(job.data.size() + offset);
        env.abort(job.tag);
      end
    join
  endtask

  virtual task body();
    ajk_code code = ajk_codes::gross(40);
    ajk_job job;
    ajk_job later;
    ajk_job held;
    ajk_job first;
    ajk_job second;
    int offsets[8] = '{-1, 0, 1, 2, 4, 8, 16, 40};
    int iterations;
    int aborted;
    env.program_ok(code);
    env.set_backpressure(100);
    env.axil.max_delay = 0;
    env.synd.gap_pct = 0;

    // PACKET ERRORS
    // A later job with the same tag shows that nothing was left pending.
    for (int kind = AJK_JOB_SHORT; kind <= AJK_JOB_LONG; kind++) begin
      foreach (offsets[n]) begin
        job = env.make_job(code, env.random_error(code, 20_000), kind, 1);
        abort_after(job, offsets[n]);
        env.wait_drained();
        later = job_with_iterations(code, 40, 40_000, 1);
        later.tag = job.tag;
        env.send(later);
        env.wait_drained();
      end
    end

    // A packet error behind a job in the core, aborted while it waits.
    for (int n = 0; n < 4; n++) begin
      first = job_with_iterations(code, 40, 40_000, 1);
      job = env.make_job(code, env.random_error(code, 20_000),
                         (n % 2 == 0) ? AJK_JOB_SHORT : AJK_JOB_LONG, 1 + n / 2);
      env.send(first);
      abort_after(job, $urandom_range(100, 0));
      env.wait_drained();
    end

    // NO JOB HOLDS THE TAG
    for (int n = 0; n < 4; n++) begin
      bit [7:0] tag = env.new_tag();
      if (n % 2 == 0) begin
        env.abort(tag);
      end else begin
        first = job_with_iterations(code, 40, 40_000, 1);
        fork
          env.send(first);
          begin
            env.wait_cycles($urandom_range(200, 10));
            env.abort(tag);
          end
        join
        env.wait_drained();
      end
      later = job_with_iterations(code, 40, 40_000, 1);
      later.tag = tag;
      env.send(later);
      env.wait_drained();
    end

    // ABORT carried by the write that commits, with the block idle
    for (int n = 0; n < 2; n++) begin
      bit [7:0] tag = env.new_tag();
      env.set_enable(0);
      env.expect_write(AJK_REG_CTRL, {16'h0, tag, 8'h03}, 0, "to commit with ABORT set");
      env.enabled = 1;
      later = job_with_iterations(code, 40, 40_000, 1);
      later.tag = tag;
      env.send(later);
      env.wait_drained();
    end

    // A LATER CTRL WRITE LEAVES A TAKEN REQUEST
    // Right after the abort, CTRL is written again with another ABORT_TAG: with ABORT for a
    // tag that no job holds, without ABORT, or clearing ENABLE. The first request stays taken.
    for (int n = 0; n < 12; n++) begin
      bit [7:0] other;
      job = job_with_iterations(code, 40, 40_000, 1);
      job.abort_ok = 1;
      job.expect_aborted = 1;
      other = job.tag ^ 8'h5A;
      fork
        env.send(job);
        begin
          env.wait_cycles(job.data.size() + $urandom_range(300, 20));
          env.abort(job.tag);
          case (n % 3)
            0: env.abort(other);
            1: env.expect_write(AJK_REG_CTRL, {16'h0, other, 8'h01}, 0, "after an abort");
            default: begin
              env.expect_write(AJK_REG_CTRL, {16'h0, other, 8'h00}, 0, "after an abort");
              env.enabled = 0;
            end
          endcase
        end
      join
      env.wait_drained();
      if (!env.enabled) env.program_ok(code);
    end

    // REQUEST CLEARED AT THE END OF ITS JOB
    // A result held in the output buffers keeps first in the core after its final check, and
    // second, of the same tag, in the input buffer until every abort write has ended.
    begin
      bit [63:0] status;
      do begin
        first = env.random_job(code, 30_000);
        status = model_status(first);
        iterations = int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]);
      end while (!status[AJK_RES_CONVERGED] || iterations < 4 || iterations > 10);
    end
    aborted = 0;
    for (int offset = 0; offset < 30 * iterations + 60; offset += 11) begin
      held = quick_job(code, 6);
      job = env.syndrome_job(code, first.syndrome);
      job.abort_ok = 1;
      second = job_with_iterations(code, 40, 40_000, 1);
      second.tag = job.tag;
      env.res_mon.hold = 1;
      env.soft_mon.hold = 1;
      env.send(held);
      fork
        begin
          env.send(job);
          env.send(second);
        end
        begin
          while (job.last_beat_cycle == 0) env.wait_cycles(1);
          env.wait_cycles(offset);
          env.abort(job.tag);
          env.wait_cycles($urandom_range(6, 1));
          env.abort(job.tag);
          env.wait_cycles(600);
          env.res_mon.hold  = 0;
          env.soft_mon.hold = 0;
        end
      join
      env.wait_drained();
      if (job.status_aborted()) aborted++;
      if (second.status_aborted())
        fail($sformatf("%s: aborted by a request for the job before it, offset %0d",
                       second.describe(), offset));
    end
    $display("abort sweep over a converging job: %0d aborted", aborted);
  endtask
endclass

// Packets of every wrong length up to a few beats, and long packets whose beat count reaches
// powers of two and the tag range, on codes of one, two and three beats. Each gets the result
// of its packet error, and good packets between them decode.
class ajk_test_packet_lengths extends ajk_test_spec;
  function new(ajk_env env);
    super.new("packet_lengths", env);
  endfunction

  virtual task body();
    ajk_code codes[3];
    int extras[$] = {1, 2, 3, 4, 5, 6, 7, 8, 13, 15, 16, 17, 29, 31, 32, 33, 61, 63, 64, 65, 127,
                     128, 129, 253, 255, 256, 257};
    codes[0] = ajk_codes::lift_one();
    codes[1] = ajk_codes::gross();
    codes[2] = ajk_codes::lift_max();
    env.set_backpressure(70);
    foreach (codes[i]) begin
      ajk_code code = codes[i];
      ajk_job list[$];
      $display("[%0d] %s, %0d beats a packet", env.cycle(), code.describe(), code.synd_beats());
      env.program_ok(code);
      for (int short_by = 1; short_by < code.synd_beats(); short_by++) begin
        list.push_back(env.make_job(code, env.random_error(code, 20_000), AJK_JOB_SHORT, short_by));
        list.push_back(env.random_job(code, 20_000));
      end
      foreach (extras[n]) begin
        list.push_back(env.make_job(code, env.random_error(code, 20_000), AJK_JOB_LONG, extras[n]));
        if (n % 3 == 0) list.push_back(env.random_job(code, 20_000));
      end
      env.run_jobs(list);
    end
  endtask
endclass

// Configurations that break two commit rules at once, so that the code of the earlier rule in
// the table must be reported. The type rules are ordered across types: a later type that fails
// an earlier rule wins over an earlier type that fails a later one.
class ajk_test_commit_order extends ajk_test_spec;
  function new(ajk_env env);
    super.new("commit_order", env);
  endfunction

  task expect_code(ajk_code code, int want);
    int got;
    int rules = code.commit_error(env.cluster_built, env.engines);
    if (!env.cluster_built && code.type_count > 0) want = rules;
    if (rules != want)
      fail($sformatf(
           "%s: the commit rules give %0d where the test expects %0d", code.name, rules, want));
    env.configure(code, got, 0);
    if (got != want) fail($sformatf("%s: commit code %0d, expected %0d", code.name, got, want));
    if (got == 0) env.set_enable(0);
  endtask

  // Lift 4 x 1, block 0 = 1 + x + x^2, block 1 = 1 + x^2, and a type whose checks share a third
  // column.
  function ajk_code share_code(string name);
    ajk_code c = new(name);
    c.set_geometry(4, 1, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 2, 0);
    c.add_type(0, 0, 2, 4, 0, 3);
    c.set_priors(30);
    return c;
  endfunction

  virtual task body();
    ajk_code c;

    // GEOMETRY AND SLOTS
    c = ajk_codes::gross();
    c.name = "lift_and_shape";
    c.lift_l = 0;
    c.block_rows = 0;
    expect_code(c, AJK_ERR_LIFT);
    c = ajk_codes::gross();
    c.name = "shape_and_size";
    c.block_rows = 5;
    expect_code(c, AJK_ERR_SHAPE);
    c = ajk_codes::gross();
    c.name = "size_and_slot";
    c.set_geometry(12, 12, 1, 3);
    c.row_weight[0] = 9;
    expect_code(c, AJK_ERR_SIZE);
    c = ajk_codes::gross();
    c.name = "slot_and_duplicate";
    c.add_slot(0, 0, 3, 0);
    c.slot_y[0][1] = 6;
    expect_code(c, AJK_ERR_SLOT);
    c = ajk_codes::gross();
    c.name = "duplicate_and_block_mono";
    c.add_slot(0, 0, 3, 0);
    expect_code(c, AJK_ERR_DUPLICATE);
    c = ajk_codes::gross(20, 0);
    c.name = "block_mono_and_col_weight";
    c.add_slot(0, 0, 5, 5);
    c.add_slot(0, 0, 6, 5);
    expect_code(c, AJK_ERR_BLOCK_MONO);

    // TYPES
    c = share_code("share_then_bad_slots");
    c.add_type(0, 0, 0, 0, 1, 1);
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = share_code("share_then_repeat");
    c.add_type(0, 0, 2, 4, 0, 3);
    expect_code(c, AJK_ERR_TYPE_SHARE);
    c = ajk_codes::cluster_one();
    c.name = "repeat_then_bad_slots";
    c.add_type(0, 0, 2, 1, 1, 0);
    c.add_type(0, 0, 0, 0, 1, 1);
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "count_and_repeat";
    for (int t = 1; t < 17; t++) c.add_type(0, 0, 1, 2, 0, 1);
    expect_code(c, AJK_ERR_TYPE_COUNT);

    // A good commit clears STATUS.ERROR, and the block decodes afterwards.
    decode_random(ajk_codes::gross(), 4, 5_000, 20_000);
  endtask
endclass
