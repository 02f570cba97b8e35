// Functional cover points, sampled from what the environment sees at the ports.

typedef class ajk_env;

class ajk_coverage;
  ajk_env env;
  int engines;  // CLU_ENGINES of the build

  // configuration under sample
  int lift_class;  // 0 lift 1, 1 one word, 2 two words, 3 maximum lift
  int max_row_weight;
  int block_rows;
  int type_count;
  int pass_types;  // types in the fullest flooding or layered pass
  int pass_count;
  bit engine_idle;  // some pass leaves an engine without a type
  bit cross_row;
  bit self_mirror;
  bit layered;
  int damping;
  int iter_cap;

  // CONFIGURATION
  covergroup cg_config;
    cp_lift: coverpoint lift_class {
      bins lift_one = {0};
      bins fold_one = {1};
      bins fold_two = {2};
      bins lift_max = {3};
    }
    cp_row_weight: coverpoint max_row_weight {
      bins low = {[1 : 4]};
      bins mid = {[5 : 6]};
      bins seven = {7};
      bins full = {8};
    }
    cp_block_rows: coverpoint block_rows {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    cp_pass_types: coverpoint pass_types {
      bins one = {1};
      bins two = {2};
      bins three = {3};
    }
    cp_engine_idle: coverpoint engine_idle iff (type_count > 0) {
      bins idle = {1};
      bins all_busy = {0};
    }
    cp_pass_count: coverpoint pass_count iff (type_count > 0) {
      bins one = {1};
      bins several = {[2 : 16]};
    }
    cp_cross_row: coverpoint cross_row {bins yes = {1};}
    cp_self_mirror: coverpoint self_mirror {bins yes = {1};}
    cp_layered: coverpoint layered {
      bins flooding = {0};
      bins layered = {1};
    }
    cp_types: coverpoint (type_count > 0) {
      bins plain = {0};
      bins cluster = {1};
    }
    cp_damping: coverpoint damping {
      bins none = {0};
      bins some = {[1 : 14]};
      bins max = {15};
    }
    cp_cap: coverpoint iter_cap {
      bins zero = {0};
      bins short_cap = {[1 : 19]};
      bins twenty = {20};
      bins long_cap = {[21 : 255]};
    }
    x_schedule: cross cp_layered, cp_types;
  endgroup

  // JOB OUTCOMES
  int outcome;  // see outcome_of
  int abort_point;  // 0 prior check, 1 flooding iteration, 2 layered iteration, 3 check at the cap

  covergroup cg_outcome;
    cp_outcome: coverpoint outcome {
      bins converged_zero = {0};
      bins converged_early = {1};
      bins converged_at_cap = {2};
      bins residual_after_cap = {3};
      bins aborted = {4};
      bins short_packet = {5};
      bins long_packet = {6};
    }
    cp_abort_point: coverpoint abort_point iff (outcome == 4) {
      bins prior_check = {0};
      bins flooding_iteration = {1};
      bins layered_iteration = {2};
      bins cap_check = {3};
    }
  endgroup

  // ABORT REQUESTS
  int abort_kind;

  covergroup cg_abort;
    cp_abort: coverpoint abort_kind {
      bins wrong_tag = {0};
      bins job_buffered = {1};
      bins taken = {2};
      bins converged_after_request = {3};
      bins late = {4};
      bins second_request = {5};
    }
  endgroup

  // STREAM CONDITIONS
  int stream_event;

  covergroup cg_stream;
    cp_event: coverpoint stream_event {
      bins result_held_next_job = {0};
      bins soft_held_next_job = {1};
      bins back_to_back_jobs = {2};
      bins input_full = {3};
      bins reset_job_in_block = {4};
      bins reset_mid_packet = {5};
      bins reset_result_held = {6};
      bins write_first_cycle = {7};
      bins read_first_cycle = {8};
      bins syndrome_first_cycle = {9};
    }
  endgroup

  function new(ajk_env env);
    this.env = env;
    engines  = env.engines;
    cg_config = new();
    cg_outcome = new();
    cg_abort = new();
    cg_stream = new();
  endfunction

  // CONFIGURATION SAMPLE
  // Passes follow the commit's grouping rule: in flooding a type joins the open pass when it
  // names the same two rows and the pass has fewer than CLU_ENGINES types, and in layered every
  // type is a pass of its own.
  function void sample_config(ajk_code code);
    int sizes[$];
    int open_row1 = -1;
    int open_row2 = -1;
    type_count = env.cluster_built ? code.type_count : 0;
    if (code.lift_size() == 1) lift_class = 0;
    else if (code.lift_l == AJK_MAX_LIFT && code.lift_m == AJK_MAX_LIFT) lift_class = 3;
    else lift_class = code.fold();
    max_row_weight = 0;
    for (int r = 0; r < code.block_rows; r++)
      if (code.row_weight[r] > max_row_weight) max_row_weight = code.row_weight[r];
    block_rows = code.block_rows;
    layered = code.layered;
    damping = code.damping;
    iter_cap = code.iter_cap;

    cross_row = 0;
    self_mirror = 0;
    for (int t = 0; t < type_count; t++) begin
      if (code.type_row1[t] != code.type_row2[t]) cross_row = 1;
      if (code.type_self_mirror(t)) self_mirror = 1;
      if (!layered && sizes.size() > 0 && code.type_row1[t] == open_row1 &&
          code.type_row2[t] == open_row2 && sizes[$] < engines)
        sizes[$] = sizes[$] + 1;
      else begin
        sizes.push_back(1);
        open_row1 = code.type_row1[t];
        open_row2 = code.type_row2[t];
      end
    end
    pass_count = sizes.size();
    pass_types = 0;
    engine_idle = 0;
    foreach (sizes[n]) begin
      if (sizes[n] > pass_types) pass_types = sizes[n];
      if (sizes[n] < engines) engine_idle = 1;
    end
    cg_config.sample();
  endfunction

  // OUTCOME SAMPLE
  function void sample_outcome(ajk_job job);
    int iterations;
    int cap = job.code.iter_cap;
    if (job.res_beats.size() == 0) return;
    iterations = job.status_iterations();
    if (job.packet_error == AJK_JOB_SHORT) outcome = 5;
    else if (job.packet_error == AJK_JOB_LONG) outcome = 6;
    else if (job.status_aborted()) outcome = 4;
    else if (job.status_converged() && iterations == 0) outcome = 0;
    else if (job.status_converged()) outcome = (iterations < cap) ? 1 : 2;
    else outcome = 3;
    if (iterations == cap) abort_point = 3;
    else if (iterations == 0) abort_point = 0;
    else abort_point = job.code.layered ? 2 : 1;
    cg_outcome.sample();
  endfunction

  function void sample_abort(int kind);
    abort_kind = kind;
    cg_abort.sample();
  endfunction

  function void sample_stream(int kind);
    stream_event = kind;
    cg_stream.sample();
  endfunction

  // MONITOR
  int abort_requests[int];  // by job id, requests written while the job was in the core
  int outcomes_seen;

  // Classifies a CTRL write with ABORT set against the jobs that have no result yet. A job has
  // left the input buffer when it is the oldest, or the second oldest while the result of the
  // oldest is offered. A request for a job in the core is judged when its result arrives.
  function void abort_written(bit [7:0] tag, bit result_offered);
    int position = -1;
    foreach (env.sb.res_queue[n]) begin
      if (position < 0 && env.sb.res_queue[n].tag == tag) position = n;
    end
    if (position < 0) sample_abort(0);
    else if (position > 1 || (position == 1 && !result_offered)) sample_abort(1);
    else if (env.sb.res_queue[position].packet_error == AJK_JOB_OK) begin
      int id = env.sb.res_queue[position].id;
      abort_requests[id] = abort_requests.exists(id) ? abort_requests[id] + 1 : 1;
    end
  endfunction

  function void job_finished(ajk_job job);
    sample_outcome(job);
    if (!abort_requests.exists(job.id)) return;
    if (job.status_aborted()) sample_abort(2);
    else if (job.status_converged()) sample_abort(3);
    else sample_abort(4);
    if (abort_requests[job.id] > 1) sample_abort(5);
    abort_requests.delete(job.id);
  endfunction

  task run();
    ajk_code last_config = null;
    bit res_held = 0;
    bit soft_held = 0;
    bit input_full = 0;
    bit mid_packet = 0;
    bit last_beat = 0;
    bit [11:0] write_addr;
    bit [31:0] write_data;
    bit have_addr = 0;
    bit have_data = 0;
    int cycles_out_of_reset = 0;

    // state of the cycle before, for a reset that lands between clock edges
    bit job_in_block = 0;
    bit result_waiting = 0;

    forever begin
      @(posedge env.clk_if.clk);

      // RESET
      if (!env.clk_if.rst_n) begin
        if (cycles_out_of_reset > 0) begin
          if (job_in_block) sample_stream(4);
          if (mid_packet) sample_stream(5);
          if (result_waiting) sample_stream(6);
        end
        cycles_out_of_reset = 0;
        mid_packet = 0;
        last_beat = 0;
        have_addr = 0;
        have_data = 0;
        abort_requests.delete();
        continue;
      end

      // The logic leaves reset on the second edge after rst_n rises, so a transfer that is
      // valid at the third edge was offered in the first cycle after reset.
      cycles_out_of_reset++;
      if (cycles_out_of_reset == 3) begin
        if (env.axil.vif.awvalid || env.axil.vif.wvalid) sample_stream(7);
        if (env.axil.vif.arvalid) sample_stream(8);
        if (env.synd.vif.tvalid) sample_stream(9);
      end

      // CONFIGURATION AND RESULTS
      if (env.active != last_config) begin
        last_config = env.active;
        if (last_config != null) sample_config(last_config);
      end
      while (outcomes_seen < env.sb.finished.size()) begin
        job_finished(env.sb.finished[outcomes_seen]);
        outcomes_seen++;
      end

      // OUTPUT BACKPRESSURE
      if (env.res_mon.vif.tvalid && !env.res_mon.vif.tready && env.sb.res_queue.size() > 1) begin
        if (!res_held) sample_stream(0);
        res_held = 1;
      end else res_held = 0;
      if (env.soft_mon.vif.tvalid && !env.soft_mon.vif.tready && env.sb.soft_queue.size() > 1)
      begin
        if (!soft_held) sample_stream(1);
        soft_held = 1;
      end else soft_held = 0;

      // SYNDROME INPUT
      if (env.synd.vif.tvalid && !env.synd.vif.tready && !mid_packet && env.enabled) begin
        if (!input_full) sample_stream(3);
        input_full = 1;
      end else input_full = 0;
      if (env.synd.vif.tvalid && !mid_packet && last_beat) sample_stream(2);
      if (env.synd.vif.tvalid && env.synd.vif.tready) begin
        mid_packet = !env.synd.vif.tlast;
        last_beat  = env.synd.vif.tlast;
      end else last_beat = 0;

      // ABORT WRITES
      if (env.axil.vif.awvalid && env.axil.vif.awready) begin
        write_addr = env.axil.vif.awaddr;
        have_addr  = 1;
      end
      if (env.axil.vif.wvalid && env.axil.vif.wready) begin
        write_data = env.axil.vif.wdata;
        have_data  = 1;
      end
      if (env.axil.vif.bvalid && env.axil.vif.bready) begin
        if (have_addr && have_data && write_addr == AJK_REG_CTRL &&
            write_data[AJK_CTRL_ABORT] && env.axil.vif.bresp == 0)
          abort_written(write_data[AJK_CTRL_ATAG_LSB+:8], env.res_mon.vif.tvalid);
        have_addr = 0;
        have_data = 0;
      end

      job_in_block = env.sb.res_queue.size() > 0;
      result_waiting = env.res_mon.vif.tvalid && !env.res_mon.vif.tready;
    end
  endtask
endclass
