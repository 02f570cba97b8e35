// Abort, enable, reconfiguration and reset under traffic.

class ajk_test_abort extends ajk_test;
  string   mode;
  ajk_code code;

  function new(string name, ajk_env env, string mode);
    super.new(name, env);
    this.mode = mode;
  endfunction

  // Sends a job and writes the abort a given number of cycles after its last beat is presented
  // (negative: before). Returns the job.
  longint unsigned abort_done_cycle;

  task abort_at_offset(ajk_job job, int offset, bit [7:0] abort_tag);
    env.axil.max_delay = 0;
    env.synd.gap_pct = 0;
    job.abort_ok = (abort_tag == job.tag);
    fork
      env.send(job);
      begin
        env.wait_cycles(job.data.size() + offset);
        env.abort(abort_tag);
        abort_done_cycle = env.cycle();
      end
    join
  endtask

  // ABORT BOUND
  // One iteration is taken as the latency of a job that runs to the cap, divided by the cap
  // and rounded up. That is never below the cycles that an iteration adds, because the latency
  // also holds the start, the final check and the result beats.
  int iteration_cycles;
  int reach_checked;
  int worst_past_iteration = -1000;

  task measure_iteration();
    ajk_job probe = job_with_iterations(code, code.iter_cap, 40_000, 1);
    int cycles;
    measure_latency(probe, cycles);
    iteration_cycles = (cycles + code.iter_cap - 1) / code.iter_cap;
    $display("%s: %0d cycles at the cap of %0d, %0d cycles an iteration", code.name, cycles,
             code.iter_cap, iteration_cycles);
  endtask

  function void check_reach(ajk_job job);
    int past;
    if (!job.status_aborted()) return;
    past = int'(job.result_cycle - abort_done_cycle) - iteration_cycles;
    reach_checked++;
    if (past > worst_past_iteration) worst_past_iteration = past;
    if (past > AJK_TB_ABORT_CYCLES)
      fail($sformatf(
           "%s: aborted result %0d cycles after the abort response, %0d past one iteration of %0d",
           job.describe(),
           job.result_cycle - abort_done_cycle,
           past,
           iteration_cycles
           ));
  endfunction

  function void report_reach();
    if (reach_checked > 0)
      $display("abort: last result beat at most %0d cycles past one iteration after the response, %0d aborted results",
               worst_past_iteration, reach_checked);
  endfunction

  virtual task body();
    ajk_job job;
    ajk_job next;
    ajk_job list[$];
    int hits;
    env.set_backpressure(100);
    case (mode)
      "before_first": begin
        code = ajk_codes::gross(20);
        env.program_ok(code);
        hits = 0;
        for (int offset = -3; offset <= 10; offset++) begin
          job = job_with_iterations(code, 20, 40_000, 1);
          abort_at_offset(job, offset, job.tag);
          env.wait_drained();
          $display("abort %0d cycles after the last beat: aborted %0d at iteration %0d", offset,
                   job.status_aborted(), job.status_iterations());
          if (job.status_aborted() && job.status_iterations() == 0) hits++;
        end
        if (hits == 0) fail("no abort ended a job at the prior check");
      end
      "mid_iteration", "layered": begin
        ajk_code codes[$];
        if (mode == "layered") begin
          code = ajk_codes::cross_row(40);
          code.name = "cross_row_layered";
          code.layered = 1;
          codes.push_back(code);
        end else begin
          codes.push_back(ajk_codes::gross(40));
          codes.push_back(widest_code());
        end
        foreach (codes[c]) begin
          code = codes[c];
          env.program_ok(code);
          measure_iteration();
          for (int n = 0; n < 10; n++) begin
            int offset = $urandom_range(400, 40);
            job = job_with_iterations(code, 40, 40_000, 1);
            job.expect_aborted = 1;
            // Every other job gets a second abort while the first is pending.
            fork
              abort_at_offset(job, offset, job.tag);
              if (n % 2 == 1) begin
                env.wait_cycles(job.data.size() + offset + $urandom_range(6, 1));
                env.abort(job.tag);
              end
            join
            env.wait_drained();
            check_reach(job);
            $display("abort %0d cycles after the last beat: iteration %0d", offset,
                     job.status_iterations());
          end
        end
      end
      // The three types share one pass with three engines or more. Abort writes one cycle apart
      // over the first iterations land in its collect phase, its exchange and its emit phase.
      "cluster_pass": begin
        code = ajk_codes::three_type(40);
        env.program_ok(code);
        $display("%s, passes %s", code.describe(), code.pass_text(env.engines));
        measure_iteration();
        for (int offset = 8; offset < 8 + 3 * 28; offset++) begin
          job = job_with_iterations(code, 40, 40_000, 1);
          job.expect_aborted = 1;
          abort_at_offset(job, offset, job.tag);
          env.wait_drained();
          check_reach(job);
        end
      end
      "in_check": begin
        code = ajk_codes::gross(40);
        env.program_ok(code);
        measure_iteration();
        for (int offset = 100; offset < 160; offset++) begin
          job = job_with_iterations(code, 40, 40_000, 1);
          job.expect_aborted = 1;
          abort_at_offset(job, offset, job.tag);
          env.wait_drained();
          check_reach(job);
        end

        // A job that converges: aborts that land after the converging check has started must
        // leave it converged, earlier ones end it before.
        begin
          ajk_job base;
          int converging;
          int aborted;
          int iterations;
          bit [63:0] status;
          do begin
            base = env.random_job(code, 30_000);
            status = model_status(base);
            iterations = int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]);
          end while (!status[AJK_RES_CONVERGED] || iterations < 4 || iterations > 10);
          converging = 0;
          aborted = 0;
          for (int offset = 0; offset < 30 * iterations; offset += 3) begin
            job = env.syndrome_job(code, base.syndrome);
            abort_at_offset(job, offset, job.tag);
            env.wait_drained();
            if (job.status_aborted()) aborted++;
            else converging++;
          end
          $display("converging job of %0d iterations: %0d aborted, %0d ran to convergence",
                   iterations, aborted, converging);
          if (aborted == 0 || converging == 0)
            fail("the abort sweep over a converging job did not reach both outcomes");
        end
      end
      "result_waiting": begin
        code = ajk_codes::gross(40);
        env.program_ok(code);
        for (int n = 0; n < 4; n++) begin
          // The first job must end well inside the 300 cycles below, so that the next one is
          // in the core, and not still in the input buffer, when its abort arrives.
          for (int tries = 0; tries < 400; tries++) begin
            bit [63:0] status;
            job = env.random_job(code, 5_000);
            status = model_status(job);
            if (status[AJK_RES_CONVERGED] && int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]) <= 6)
              break;
          end
          next = job_with_iterations(code, 40, 40_000, 1);
          next.expect_aborted = 1;
          env.res_mon.hold = 1;
          env.soft_mon.hold = (n % 2 == 0);
          env.send(job);
          env.wait_cycles(300);
          abort_at_offset(next, $urandom_range(200, 30), next.tag);
          env.wait_cycles(400);
          env.res_mon.hold  = 0;
          env.soft_mon.hold = 0;
          env.wait_drained();
        end
      end
      "next_buffered": begin
        code = ajk_codes::gross(40);
        env.program_ok(code);
        for (int n = 0; n < 4; n++) begin
          job = job_with_iterations(code, 40, 40_000, 1);
          next = job_with_iterations(code, 40, 40_000, 1);
          job.abort_ok = 1;
          job.expect_aborted = 1;
          env.send(job);
          env.send(next);
          // The tag of the buffered job is not in the core, so this abort must be ignored.
          env.abort(next.tag);
          env.wait_cycles($urandom_range(200, 20));
          env.abort(job.tag);
          env.wait_drained();
        end
      end
      "wrong_tag": begin
        code = ajk_codes::gross(30);
        env.program_ok(code);
        for (int n = 0; n < 6; n++) list.push_back(job_with_iterations(code, 10, 30_000));
        fork
          env.send_all(list);
          for (int n = 0; n < 40; n++) begin
            bit [7:0] tag = new_unused_tag(list);
            env.wait_cycles($urandom_range(150, 10));
            env.abort(tag);
          end
        join
        env.wait_drained();
      end
      "after_final": begin
        code = ajk_codes::gross(6);
        env.program_ok(code);
        for (int n = 0; n < 3; n++) begin
          job = env.random_job(code, 5_000);
          next = job_with_iterations(code, 6, 40_000, 1);
          env.res_mon.hold = 1;
          env.soft_mon.hold = 1;
          env.send(job);
          env.send(next);
          // next has finished its last check and waits for the output buffers.
          env.wait_cycles(1_500);
          env.abort(next.tag);
          env.wait_cycles(50);
          env.res_mon.hold  = 0;
          env.soft_mon.hold = 0;
          env.wait_drained();
          if (next.status_aborted()) fail("an abort after the final check was taken");
        end
      end
      default: fail($sformatf("unknown abort mode %s", mode));
    endcase
    report_reach();
  endtask

  // 288 columns and 144 checks on a 6 x 6 lift: eight posterior words, four check words and
  // five correction beats, the longest packing and check of any legal code.
  static function ajk_code widest_code();
    ajk_code c = new("widest_6x6");
    c.set_geometry(6, 6, 4, 8);
    for (int r = 0; r < 4; r++) begin
      c.add_slot(r, 2 * r, 0, 0);
      c.add_slot(r, 2 * r + 1, r + 1, 2);
      c.add_slot(r, (2 * r + 2) % 8, 3, r);
      c.add_slot(r, (2 * r + 3) % 8, 5, 4 - r);
    end
    c.set_priors(30);
    c.iter_cap = 40;
    return c;
  endfunction

  function bit [7:0] new_unused_tag(ajk_job list[$]);
    bit [7:0] tag;
    bit used;
    do begin
      tag  = 8'($urandom);
      used = 0;
      foreach (list[n]) if (list[n].tag == tag) used = 1;
    end while (used);
    return tag;
  endfunction
endclass

class ajk_test_enable_mid_packet extends ajk_test;
  function new(ajk_env env);
    super.new("enable_mid_packet", env);
  endfunction

  virtual task body();
    ajk_code first = ajk_codes::gross();
    ajk_code second = ajk_codes::lift_one();
    ajk_job held;
    ajk_job waiting;
    ajk_job list[$];
    env.program_ok(first);
    for (int round = 0; round < 2; round++) begin
      held = env.random_job(first, 20_000);
      fork
        begin
          bit taken;
          env.synd.send(held, taken, 0);
        end
      join_none
      while (held.first_beat_cycle == 0) env.wait_cycles(1);
      env.set_enable(0);
      env.expect_write(AJK_REG_GEOMETRY, 32'h0000_1111, 2, "with a packet partly received");
      env.wait_cycles($urandom_range(50, 1));
      env.synd.release_hold = 1;
      env.wait_drained();

      // A packet offered while ENABLE is 0 waits for the commit.
      env.program_ok(second);
      env.set_enable(0);
      waiting = env.random_job(second, 100_000);
      fork
        env.send(waiting);
      join_none
      env.wait_cycles(100);
      if (env.sb.pending() != 0) fail("a packet was accepted while ENABLE was 0");
      env.expect_write(AJK_REG_CTRL, 32'h1, 0, "to enable again");
      env.enabled = 1;
      env.wait_drained();
      list.delete();
      for (int n = 0; n < 4; n++) list.push_back(env.random_job(second, 100_000));
      env.run_jobs(list);
      env.program_ok(first);
    end
  endtask
endclass

class ajk_test_reconfig_soft_waiting extends ajk_test;
  function new(ajk_env env);
    super.new("reconfig_soft_waiting", env);
  endfunction

  virtual task body();
    ajk_code first = ajk_codes::gross();
    ajk_code second = ajk_codes::lift_max();
    ajk_job job;
    ajk_job list[$];
    for (int round = 0; round < 2; round++) begin
      env.program_ok(round == 0 ? first : second);
      job = env.random_job(round == 0 ? first : second, 20_000);
      env.soft_mon.hold = env.soft_built;
      env.res_mon.hold = !env.soft_built;
      env.send(job);
      wait_idle();
      env.wait_cycles(100);
      if (job.got_result && job.got_soft) fail("the held record was taken before reconfiguration");
      env.program_ok(round == 0 ? second : first);
      list.delete();
      for (int n = 0; n < 3; n++)
      list.push_back(env.random_job(round == 0 ? second : first, 20_000));
      fork
        env.send_all(list);
      join_none
      env.wait_cycles(2_000);
      env.soft_mon.hold = 0;
      env.res_mon.hold  = 0;
      env.wait_drained();
    end
  endtask
endclass

// Traffic with random backpressure, aborts and resets. After each reset every port is used in
// the first cycle after reset ends.
class ajk_test_reset_traffic extends ajk_test;
  bit with_aborts;
  bit stop_traffic;  // a member, so that the forked senders see it change

  function new(string name, ajk_env env, bit with_aborts);
    super.new(name, env);
    this.with_aborts = with_aborts;
  endfunction

  task first_cycle_access(ajk_code code);
    bit [31:0] data;
    bit [1:0] resp;
    bit [1:0] wresp;
    ajk_job job = env.random_job(code, 20_000);
    bit [11:0] addr[$];
    bit [31:0] image[$];
    code.reg_image(addr, image);
    env.axil.max_delay = 0;
    env.set_backpressure(100);
    fork
      env.axil.write(AJK_REG_GEOMETRY, image[0], wresp);
      env.axil.read(AJK_REG_ID, data, resp);
      env.send(job);
    join_none
    env.wait_cycles(40);
    if (wresp != 0) fail($sformatf("write in the first cycle after reset answered %0d", wresp));
    if (resp != 0 || data[31:16] != AJK_ID_MAGIC)
      fail($sformatf("ID read in the first cycle after reset: 0x%08x resp %0d", data, resp));
    if (env.sb.pending() != 0) fail("a syndrome was accepted with ENABLE at 0 after reset");
    env.program_ok(code);
    env.wait_drained();
    env.axil.max_delay = 2;
  endtask

  local function ajk_code pick_code(int round);
    ajk_code pool [$];
    ajk_code code;
    pool.push_back(ajk_codes::gross(20));
    pool.push_back(ajk_codes::lift_one(10));
    if (env.cluster_built) pool.push_back(ajk_codes::cluster_one(20));
    if (!with_aborts) return pool[round%pool.size()];
    pool.push_back(ajk_codes::lift_max(12));
    if (env.cluster_built) pool.push_back(ajk_codes::cross_row(12));
    pool.push_back(ajk_codes::random_plain($sformatf("random_%0d", round)));
    code = pool[$urandom_range(pool.size()-1, 0)].copy();
    code.iter_cap = $urandom_range(24, 2);
    code.damping = $urandom_range(6, 0);
    code.layered = $urandom_range(1, 0);
    return code;
  endfunction

  local function ajk_job traffic_job(ajk_code code);
    ajk_job job;
    int kind = AJK_JOB_OK;
    if (with_aborts && $urandom_range(9, 0) == 0) kind = AJK_JOB_LONG;
    if (with_aborts && $urandom_range(9, 0) == 0 && code.synd_beats() > 1) kind = AJK_JOB_SHORT;
    job = env.make_job(
        code,
        env.random_error(
            code, $urandom_range(40_000, 2_000)
        ),
        kind,
        (kind == AJK_JOB_SHORT) ? $urandom_range(
            code.synd_beats() - 1, 1
        ) : $urandom_range(
            2, 1)
    );
    job.abort_ok = with_aborts;
    return job;
  endfunction

  // Each round runs traffic, then either resets in the middle of it or stops the sender,
  // drains and moves on to the next configuration.
  virtual task body();
    for (int round = 0; round < 6; round++) begin
      ajk_code code = pick_code(round);
      int span = $urandom_range(4_000, 500);
      bit do_reset = !with_aborts || (round % 2 == 0);
      $display("[%0d] round %0d: %s, %s", env.cycle(), round, code.describe(),
               do_reset ? "reset" : "drain");
      stop_traffic = 0;
      env.program_ok(code);
      env.set_backpressure($urandom_range(100, 30));
      env.synd.gap_pct = $urandom_range(40, 0);
      fork
        begin
          fork
            while (!stop_traffic) env.send(traffic_job(code));
            if (with_aborts) begin
              while (!stop_traffic) begin
                env.wait_cycles($urandom_range(300, 20));
                if (env.sb.res_queue.size() > 0)
                  env.abort(env.sb.res_queue[$urandom_range(env.sb.res_queue.size()-1, 0)].tag);
              end
            end
          join_none
          env.wait_cycles(span);
          if (do_reset) begin
            env.reset($urandom_range(6, 1));
            disable fork;
          end else begin
            stop_traffic = 1;
            wait fork;
          end
        end
      join
      if (do_reset) begin
        env.recover();
        first_cycle_access(code);
      end else begin
        env.wait_drained();
      end
    end
  endtask
endclass
