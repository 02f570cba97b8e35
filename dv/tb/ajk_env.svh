// Bus models, scoreboard and model of one testbench, with the steps that tests share.

class ajk_env;
  virtual ajk_clk_if clk_if;
  ajk_axil_bfm axil;
  ajk_synd_driver synd;
  ajk_stream_monitor res_mon;
  ajk_stream_monitor soft_mon;
  ajk_scoreboard sb;
  ajk_ref_model model;
  bit cluster_built;
  bit soft_built;
  int engines;  // CLU_ENGINES of the build
  bit enabled;  // CTRL.ENABLE as the testbench last set it
  ajk_code active;  // last committed code
  int errors;
  int sends_in_flight;
  bit [7:0] tag_counter;
  ajk_coverage cov;

  function new(virtual ajk_clk_if clk_if, virtual ajk_axil_if axil_if, virtual ajk_axis_if synd_if,
               virtual ajk_axis_if res_if, virtual ajk_axis_if soft_if, bit cluster_built,
               bit soft_built, int engines);
    this.clk_if = clk_if;
    this.cluster_built = cluster_built;
    this.soft_built = soft_built;
    this.engines = engines;
    model = new(AJK_TB_LANES, cluster_built, soft_built, engines);
    sb = new(model, soft_built);
    axil = new(axil_if);
    synd = new(synd_if, clk_if, sb);
    res_mon = new("result", 0, res_if, clk_if, sb);
    soft_mon = new("soft", 1, soft_if, clk_if, sb);
    tag_counter = 8'($urandom);
    cov = new(this);
  endfunction

  task start();
    axil.idle();
    synd.idle();
    fork
      res_mon.run();
      soft_mon.run();
      cov.run();
      watch_input();
    join_none
  endtask

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function int error_count();
    return errors + sb.errors;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge clk_if.clk);
  endtask

  function longint unsigned cycle();
    return clk_if.cycle;
  endfunction

  function bit [7:0] new_tag();
    tag_counter = tag_counter + 8'd1;
    return tag_counter;
  endfunction

  // RESET
  // rst_n falls and rises away from the clock edge, and the task returns right after the
  // edge on which the logic leaves reset, so that the caller's next transfer lands in the first
  // cycle after reset.
  task reset(int low_cycles = 4);
    @(negedge clk_if.clk);
    clk_if.rst_n = 0;
    sb.flush();
    enabled = 0;
    active  = null;
    repeat (low_cycles) @(negedge clk_if.clk);
    clk_if.rst_n = 1;
    repeat (2) @(posedge clk_if.clk);
  endtask

  // Bus models whose threads were killed give up their locks and drive idle.
  function void recover();
    synd.lock = new(1);
    axil.write_lock = new(1);
    axil.read_lock = new(1);
    synd.idle();
    axil.idle();
  endfunction

  // REGISTERS
  task write_reg(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp,
                 input bit [3:0] strb = 4'hF);
    axil.write(addr, data, resp, strb);
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    axil.read(addr, data, resp);
  endtask

  task expect_write(bit [11:0] addr, bit [31:0] data, bit [1:0] want, string what = "");
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != want)
      fail($sformatf(
           "write 0x%08x to 0x%03x %s: response %0d, expected %0d", data, addr, what, resp, want));
  endtask

  task read_status(output bit [31:0] status);
    bit [1:0] resp;
    axil.read(AJK_REG_STATUS, status, resp);
    if (resp != 0) fail($sformatf("STATUS read answered %0d", resp));
  endtask

  task set_enable(bit value);
    expect_write(AJK_REG_CTRL, 32'(value), 0, "to CTRL");
    if (value == 0) enabled = 0;
  endtask

  task abort(bit [7:0] tag);
    bit [1:0] resp;
    axil.write(AJK_REG_CTRL, {16'h0, tag, 6'h0, 1'b1, enabled}, resp);
    if (resp != 0 && resp != AJK_RESP_LOST) fail($sformatf("abort write answered %0d", resp));
  endtask

  // Writes the whole configuration with ENABLE at 0, then sets ENABLE. Returns the commit code
  // that the block reported, after checking it against the model and the testbench's own
  // reading of the rules.
  task configure(ajk_code code, output int err, input bit expect_commit = 1);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    bit [1:0] resp;
    bit [31:0] status;
    int want;
    int own;
    if (enabled) set_enable(0);
    code.reg_image(addr, data);
    foreach (addr[n]) expect_write(addr[n], data[n], 0, "while idle and disabled");
    want = model.load(code);
    own  = code.commit_error(cluster_built, engines);
    if (own != want)
      fail($sformatf(
           "%s: the model reports commit code %0d, the commit rules give %0d", code.name, want, own
           ));
    axil.write(AJK_REG_CTRL, 32'h1, resp);
    if (axil.last_write_cycles > AJK_TB_COMMIT_CYCLES)
      fail($sformatf("%s: commit took %0d cycles", code.name, axil.last_write_cycles));
    if (resp != ((want == 0) ? 2'd0 : 2'd2))
      fail($sformatf("%s: commit answered %0d, expected code %0d", code.name, resp, want));
    read_status(status);
    err = int'(status[AJK_STAT_ERR_LSB+:4]);
    if (err != want) fail($sformatf("%s: STATUS.ERROR %0d, expected %0d", code.name, err, want));
    if (status[AJK_STAT_ENABLED] != (want == 0))
      fail($sformatf(
           "%s: STATUS.ENABLED %0d after commit code %0d", code.name, status[AJK_STAT_ENABLED], want
           ));
    if (expect_commit && want != 0)
      fail($sformatf("%s: the code was meant to commit, code %0d", code.name, want));
    enabled = (resp == 0);
    if (enabled) active = code;
  endtask

  task program_ok(ajk_code code);
    int err;
    configure(code, err);
  endtask

  // JOBS
  function ajk_cols_t random_error(ajk_code code, int ppm);
    ajk_cols_t e = '0;
    for (int c = 0; c < code.columns(); c++) e[c] = ($urandom_range(999_999, 0) < ppm);
    return e;
  endfunction

  function ajk_job make_job(ajk_code code, ajk_cols_t err, int packet_error = AJK_JOB_OK,
                            int extra_beats = 0);
    ajk_rows_t s = code.syndrome_of(err);
    ajk_job job;
    if (model.syndrome_of(code, err) != s)
      fail($sformatf("%s: the model and the testbench disagree on H times an error", code.name));
    job = new(code, new_tag(), s, packet_error, extra_beats);
    return job;
  endfunction

  function ajk_job random_job(ajk_code code, int ppm);
    return make_job(code, random_error(code, ppm));
  endfunction

  function ajk_job syndrome_job(ajk_code code, ajk_rows_t s);
    ajk_job job = new(code, new_tag(), s);
    return job;
  endfunction

  task send(ajk_job job);
    bit accepted;
    synd.send(job, accepted);
  endtask

  // Sends in the background; the driver keeps packets in call order.
  task send_all(ajk_job jobs[$]);
    foreach (jobs[n]) send(jobs[n]);
  endtask

  task wait_drained(int max_cycles = 200_000);
    int n = 0;
    while (!(sb.drained() && synd.lock.try_get())) begin
      @(posedge clk_if.clk);
      n++;
      if (n > max_cycles) begin
        fail($sformatf("%0d jobs still without a result after %0d cycles", sb.pending(), max_cycles
             ));
        return;
      end
    end
    synd.lock.put();
  endtask

  // Decode a list of jobs with random backpressure and wait for every result.
  task run_jobs(ajk_job jobs[$]);
    send_all(jobs);
    wait_drained();
  endtask

  // NEXT JOB
  // With ENABLE at 1 tready is low only while the input buffer is full, so the first cycle with
  // tready after a packet's last beat shows the core taking that job.
  task watch_input();
    forever begin
      @(posedge clk_if.clk);
      if (!clk_if.rst_n) continue;
      foreach (sb.res_queue[n]) begin
        ajk_job job = sb.res_queue[n];
        if (job.last_beat_cycle == 0 || job.taken_cycle != 0) continue;
        if (!enabled) job.take_unmeasured = 1;
        else if (synd.vif.tready && clk_if.cycle > job.last_beat_cycle)
          job.taken_cycle = clk_if.cycle;
      end
    end
  endtask

  // Cycles from the later of a job's last beat and the first offer of the previous job's result
  // to the input buffer seen free, over every checked job that allows the measure.
  function void check_next_job();
    int samples = 0;
    longint worst = -1000;
    ajk_job worst_job;
    foreach (sb.finished[n]) begin
      ajk_job job = sb.finished[n];
      longint unsigned start;
      longint delay;
      if (job.previous == null || job.take_unmeasured || job.taken_cycle == 0 ||
          job.previous.offered_cycle == 0)
        continue;
      start = (job.previous.offered_cycle > job.last_beat_cycle) ? job.previous.offered_cycle :
          job.last_beat_cycle;
      delay = longint'(job.taken_cycle) - longint'(start);
      samples++;
      if (delay > worst) begin
        worst = delay;
        worst_job = job;
      end
    end
    if (samples == 0) return;
    $display("next job: input buffer free at most %0d cycles after the previous result was offered or the last beat came, %0d jobs",
             worst, samples);
    if (worst > AJK_TB_NEXT_JOB_CYCLES)
      fail($sformatf("%s: taken %0d cycles after the previous result was offered, bound %0d",
                     worst_job.describe(), worst, AJK_TB_NEXT_JOB_CYCLES));
  endfunction

  function void set_backpressure(int ready_pct);
    res_mon.ready_pct  = ready_pct;
    soft_mon.ready_pct = ready_pct;
  endfunction
endclass
