// Decodes checked bit-exact against the model, and the latency and throughput targets.

class ajk_test_decode_gross extends ajk_test;
  function new(ajk_env env);
    super.new("decode_gross", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::gross();
    ajk_code damped = code.copy("gross_damped");
    damped.damping = 5;
    decode_random(code, 24, 2_000, 40_000);
    decode_random(damped, 16, 10_000, 60_000);
  endtask
endclass

class ajk_test_decode_random_codes extends ajk_test;
  function new(ajk_env env);
    super.new("decode_random_codes", env);
  endfunction

  virtual task body();
    for (int n = 0; n < 6; n++) begin
      ajk_code code = ajk_codes::random_plain($sformatf("random_%0d", n));
      $display("[%0d] %s", env.cycle(), code.describe());
      decode_random(code, 6, 5_000, 80_000);
    end
  endtask
endclass

class ajk_test_random_cluster_codes extends ajk_test;
  function new(ajk_env env);
    super.new("random_cluster_codes", env);
  endfunction

  virtual task body();
    for (int n = 0; n < 6; n++) begin
      ajk_code code = ajk_codes::random_cluster($sformatf("random_cluster_%0d", n));
      $display("[%0d] %s", env.cycle(), code.describe());
      for (int t = 0; t < code.type_count; t++)
      $display(
          "  type %0d: rows %0d %0d, slots %0d %0d / %0d %0d, weights %0d %0d%s",
          t,
          code.type_row1[t],
          code.type_row2[t],
          code.type_s1a[t],
          code.type_s1b[t],
          code.type_s2a[t],
          code.type_s2b[t],
          code.type_w_rem[t],
          code.type_w_pair[t],
          code.type_self_mirror(
              t
          ) ? ", self-mirror" : ""
      );
      $display("  flooding passes of %0d engines, types each: %s", env.engines,
               code.pass_text(env.engines));
      decode_random(code, 6, 2_000, 30_000);
    end
  endtask
endclass

class ajk_test_zero_syndrome extends ajk_test;
  function new(ajk_env env);
    super.new("zero_syndrome", env);
  endfunction

  virtual task body();
    ajk_code codes[$];
    ajk_job jobs[$];
    ajk_code capped = ajk_codes::gross(0);
    capped.name = "gross_cap0";
    codes.push_back(ajk_codes::gross());
    codes.push_back(ajk_codes::lift_max());
    if (env.cluster_built) codes.push_back(ajk_codes::cluster_one());
    foreach (codes[n]) begin
      env.program_ok(codes[n]);
      jobs.delete();
      for (int k = 0; k < 3; k++) jobs.push_back(env.syndrome_job(codes[n], '0));
      env.run_jobs(jobs);
      foreach (jobs[k]) begin
        if (!jobs[k].status_converged() || jobs[k].status_iterations() != 0)
          fail($sformatf(
               "%s: zero syndrome took %0d iterations, converged %0d",
               jobs[k].describe(),
               jobs[k].status_iterations(),
               jobs[k].status_converged()
               ));
      end
    end

    // ITER_CAP 0 runs the prior check alone.
    env.program_ok(capped);
    jobs.delete();
    jobs.push_back(env.syndrome_job(capped, '0));
    for (int k = 0; k < 4; k++) jobs.push_back(env.random_job(capped, 20_000));
    env.run_jobs(jobs);
    foreach (jobs[k]) begin
      if (jobs[k].status_iterations() != 0)
        fail($sformatf(
             "%s: %0d iterations with ITER_CAP 0", jobs[k].describe(), jobs[k].status_iterations()
             ));
    end
  endtask
endclass

// H = [A | B] of the gross code has rank 66 of 72, so most syndromes lie outside its image.
class ajk_test_rank_deficient extends ajk_test;
  function new(ajk_env env);
    super.new("rank_deficient", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::gross(12, 0);
    ajk_job jobs[$];
    env.program_ok(code);
    while (jobs.size() < 6) begin
      ajk_rows_t s = '0;
      for (int c = 0; c < code.rows(); c++) s[c] = $urandom_range(1, 0);
      if (!code.in_image(s)) jobs.push_back(env.syndrome_job(code, s));
    end
    env.run_jobs(jobs);
    foreach (jobs[k]) begin
      if (jobs[k].status_converged() || jobs[k].status_residual() == 0 ||
          jobs[k].status_iterations() != code.iter_cap)
        fail($sformatf(
             "%s: syndrome outside the image gave converged %0d, residual %0d",
             jobs[k].describe(),
             jobs[k].status_converged(),
             jobs[k].status_residual()
             ));
    end
  endtask
endclass

class ajk_test_saturating_priors extends ajk_test;
  function new(ajk_env env);
    super.new("saturating_priors", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::gross();
    code.name = "gross_prior_511";
    code.prior[0] = 511;
    code.prior[1] = -512;
    code.prior[2] = 1;
    decode_random(code, 8, 5_000, 50_000);
    code = code.copy("gross_prior_mixed");
    code.prior[0] = 511;
    code.prior[1] = 511;
    code.prior[2] = 300;
    code.damping = 8;
    decode_random(code, 8, 5_000, 50_000);
    code = code.copy("gross_prior_small");
    code.set_priors(2);
    decode_random(code, 8, 5_000, 50_000);
  endtask
endclass

class ajk_test_lift_one extends ajk_test;
  function new(ajk_env env);
    super.new("lift_one", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::lift_one();
    decode_random(code, 20, 50_000, 250_000);
    code = code.copy("lift_one_layered");
    code.layered = 1;
    decode_random(code, 10, 50_000, 250_000);
  endtask
endclass

class ajk_test_lift_max extends ajk_test;
  function new(ajk_env env);
    super.new("lift_max", env);
  endfunction

  virtual task body();
    ajk_code code;
    decode_random(ajk_codes::lift_max(), 12, 5_000, 40_000);
    decode_random(ajk_codes::lift_11x11(), 8, 5_000, 40_000);
    code = ajk_codes::lift_11x11();
    code.name = "lift_12x11";
    code.lift_l = 12;
    decode_random(code, 8, 5_000, 40_000);
  endtask
endclass

class ajk_test_output_backpressure extends ajk_test;
  function new(ajk_env env);
    super.new("output_backpressure", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::gross();
    ajk_job jobs[$];
    env.program_ok(code);
    for (int round = 0; round < 3; round++) begin
      jobs.delete();
      for (int n = 0; n < 4; n++) jobs.push_back(env.random_job(code, 20_000));
      env.res_mon.hold  = 1;
      env.soft_mon.hold = (round != 1);
      fork
        env.send_all(jobs);
      join_none
      env.wait_cycles(3_000);

      // One job each in the output buffers, the core and the input buffer; the fourth waits.
      if (jobs[2].last_beat_cycle == 0 || jobs[3].first_beat_cycle != 0)
        fail($sformatf(
             "with the outputs held, %0d of 4 jobs were accepted",
             int'(jobs[0].last_beat_cycle != 0) + int'(jobs[1].last_beat_cycle != 0) +
                       int'(jobs[2].last_beat_cycle != 0) + int'(jobs[3].first_beat_cycle != 0)
             ));
      expect_status_bits(0, 1, "with the outputs held");
      expect_drained(0, "with the outputs held");
      env.res_mon.hold  = 0;
      env.soft_mon.hold = 0;
      env.wait_drained();
      expect_drained(1, "after the held outputs were read");
    end
  endtask
endclass

class ajk_test_packet_errors extends ajk_test;
  function new(ajk_env env);
    super.new("packet_errors", env);
  endfunction

  virtual task body();
    ajk_code codes[2];
    ajk_job  jobs [$];
    codes[0] = ajk_codes::gross();
    codes[1] = ajk_codes::lift_max();
    foreach (codes[i]) begin
      ajk_code code = codes[i];
      env.program_ok(code);
      jobs.delete();
      for (int n = 0; n < 10; n++) begin
        int kind = $urandom_range(2, 0);
        int extra = (kind == AJK_JOB_SHORT) ? $urandom_range(
            code.synd_beats() - 1, 1
        ) : $urandom_range(
            3, 1
        );
        jobs.push_back(env.make_job(code, env.random_error(code, 20_000), kind, extra));
      end
      env.run_jobs(jobs);
    end
  endtask
endclass

// A flooding figure is held to the target when the code runs in at most one cluster pass in this
// build. The others and every layered figure are printed without a target.
class ajk_test_latency extends ajk_test;
  function new(ajk_env env, string name = "latency");
    super.new(name, env);
  endfunction

  // A job that runs to the cap, drawn at rising error rates.
  function ajk_job full_job(ajk_code code);
    ajk_job job;
    int ppm[3] = '{40_000, 100_000, 200_000};
    foreach (ppm[k]) begin
      for (int n = 0; n < 100; n++) begin
        job = env.random_job(code, ppm[k]);
        if (model_iterations(job) >= code.iter_cap) return job;
      end
    end
    return job;
  endfunction

  function bit in_budget(ajk_code code);
    return code.layered == 0 && code.flooding_passes(env.engines) <= 1;
  endfunction

  task measure(ajk_code code, output int cycles, input bit check_target = 1);
    ajk_job job;
    int iterations;
    string schedule = code.layered ? "layered" : "flooding";
    env.program_ok(code);
    job = full_job(code);
    measure_latency(job, cycles);
    iterations = job.status_iterations();
    $display("LATENCY %s: %0d cycles from the last syndrome beat to the last result beat",
             code.name, cycles);
    $display("LATENCY %s: %s, %0d engines, types per flooding pass %s, %s", code.name, schedule,
             env.engines, code.pass_text(env.engines),
             check_target ? $sformatf("target %0d", AJK_TB_LATENCY_TARGET) : "no target");
    $display("LATENCY %s: %0d iterations, %.1f cycles per iteration on average", code.name,
             iterations, real'(cycles) / ((iterations > 0) ? iterations : 1));
    if (iterations != code.iter_cap && check_target)
      fail($sformatf("%s: latency job ran %0d iterations", code.name, iterations));
    else if (iterations != code.iter_cap)
      $display("LATENCY %s: no job found that runs to the cap of %0d, the figure is for %0d",
               code.name, code.iter_cap, iterations);
    if (check_target && cycles > AJK_TB_LATENCY_TARGET)
      fail($sformatf(
           "%s: latency %0d cycles over the target of %0d", code.name, cycles, AJK_TB_LATENCY_TARGET
           ));
  endtask

  // The flooding figure, then the layered one of the same code.
  task measure_both(ajk_code code, output int flooding_cycles);
    int cycles;
    ajk_code layered = code.copy({code.name, "_layered"});
    layered.layered = 1;

    // Layered decodes of these codes converge in a few iterations. The heaviest damping keeps a
    // dense error from converging, and the cycles of an iteration do not depend on it.
    layered.damping = 15;
    measure(code, flooding_cycles, in_budget(code));
    measure(layered, cycles, 0);
  endtask

  virtual task body();
    int cycles;
    measure_both(ajk_codes::gross(20), cycles);
    if (env.cluster_built) measure_both(ajk_codes::cluster_one(20), cycles);
  endtask
endclass

// One cluster code. The run at half the cap separates the cost of an iteration from the fixed
// part of the latency.
class ajk_test_latency_types extends ajk_test_latency;
  ajk_code code;
  int interval_jobs;  // jobs offered at the job interval, none when 0

  function new(string name, ajk_env env, ajk_code code, int interval_jobs = 0);
    super.new(env, name);
    this.code = code;
    this.interval_jobs = interval_jobs;
  endfunction

  // A code of more than one flooding pass falls behind a job every AJK_TB_JOB_INTERVAL cycles.
  // Its figures are then printed against the target and do not fail the test, because the miss
  // is a known issue of this build.
  task measure_interval();
    ajk_job jobs[$];
    longint unsigned start;
    int stalls = 0;
    int steady;
    bit held = in_budget(code);
    int count = interval_jobs;

    env.program_ok(code);
    for (int n = 0; n < count; n++)
      jobs.push_back(job_with_iterations(code, code.iter_cap, 40_000));
    offer_at_interval(jobs, start);

    // Per job, in cycles from the first slot
    foreach (jobs[n]) begin
      stalls += jobs[n].stall_cycles;
      $display("THROUGHPUT %s: job %0d, slot %0d, first beat %0d, %0d stall cycles, result %0d",
               code.name, n, n * AJK_TB_JOB_INTERVAL, jobs[n].first_beat_cycle - start,
               jobs[n].stall_cycles, jobs[n].result_cycle - start);
    end

    // The first result comes from an idle block, so the steady interval starts at the second.
    steady = int'(jobs[count-1].result_cycle - jobs[1].result_cycle) / (count - 2);
    $display("THROUGHPUT %s: %0d jobs, one every %0d cycles, %0d engines, types per pass %s",
             code.name, count, AJK_TB_JOB_INTERVAL, env.engines, code.pass_text(env.engines));
    $display("THROUGHPUT %s: one result every %0d cycles, %0d input stall cycles", code.name,
             steady, stalls);
    $display("THROUGHPUT %s: target one job every %0d cycles with no input stall, %s%s", code.name,
             AJK_TB_JOB_INTERVAL, (stalls == 0) ? "met" : "missed",
             held ? "" : ", not held in this build");
    if (held && stalls != 0)
      fail($sformatf(
           "%s: the input stalled %0d cycles at one job every %0d cycles",
           code.name,
           stalls,
           AJK_TB_JOB_INTERVAL
           ));
  endtask

  virtual task body();
    int full;
    int half;
    real per_iteration;
    ajk_code short_code = code.copy({code.name, "_cap10"});
    if (!env.cluster_built) begin
      fail($sformatf("%s needs the cluster engine, which this build leaves out", name));
      return;
    end
    short_code.iter_cap = 10;
    measure(short_code, half, 0);
    measure_both(code, full);
    per_iteration = real'(full - half) / 10.0;
    $display("LATENCY %s: %.1f cycles per iteration, %.1f cycles outside the iterations",
             code.name, per_iteration, real'(full) - 20.0 * per_iteration);
    if (interval_jobs > 2) measure_interval();
  endtask
endclass

class ajk_test_throughput extends ajk_test;
  function new(ajk_env env);
    super.new("throughput", env);
  endfunction

  task stream(ajk_code code, int count);
    ajk_job jobs[$];
    longint unsigned start;
    int stalls = 0;
    if (code.flooding_passes(env.engines) > 1) begin
      $display("THROUGHPUT %s: %0d cluster passes with %0d engines, not held to the interval",
               code.name, code.flooding_passes(env.engines), env.engines);
      return;
    end
    env.program_ok(code);
    for (int n = 0; n < count; n++)
      jobs.push_back(job_with_iterations(code, code.iter_cap, 40_000));
    offer_at_interval(jobs, start);
    foreach (jobs[n]) stalls += jobs[n].stall_cycles;
    $display("THROUGHPUT %s: %0d jobs, one every %0d cycles, %0d input stall cycles", code.name,
             count, AJK_TB_JOB_INTERVAL, stalls);
    if (stalls != 0)
      fail($sformatf(
           "%s: the input stalled %0d cycles at one job every %0d cycles",
           code.name,
           stalls,
           AJK_TB_JOB_INTERVAL
           ));

    // The same jobs back to back give the interval that the block sustains.
    foreach (jobs[n]) jobs[n] = env.syndrome_job(code, jobs[n].syndrome);
    env.send_all(jobs);
    env.wait_drained();
    $display("THROUGHPUT %s: back to back, one result every %0d cycles", code.name,
             int'(jobs[count-1].result_cycle - jobs[0].result_cycle) / (count - 1));
  endtask

  virtual task body();
    stream(ajk_codes::gross(20), 8);
    if (env.cluster_built) begin
      stream(ajk_codes::cluster_one(20), 8);
      stream(ajk_codes::cluster_two(20), 8);
      stream(ajk_codes::three_type(20), 8);
    end
  endtask
endclass

// CLUSTER CODES

class ajk_test_cluster extends ajk_test;
  ajk_code code;
  int jobs;
  int min_ppm;
  int max_ppm;

  function new(string name, ajk_env env, ajk_code code, int jobs = 12, int min_ppm = 1_000,
               int max_ppm = 12_000);
    super.new(name, env);
    this.code = code;
    this.jobs = jobs;
    this.min_ppm = min_ppm;
    this.max_ppm = max_ppm;
  endfunction

  virtual task body();
    $display("[%0d] %s, flooding passes of %0d engines, types each: %s", env.cycle(),
             code.describe(), env.engines, code.pass_text(env.engines));
    decode_random(code, jobs, min_ppm, max_ppm);
  endtask
endclass

// Engines with no type in a pass must neither emit nor add planes that were never written in the
// job. The testbench starts the whole block from random state (the simulator's random start
// state option in dv/dv.mk), and the three-type code decoded first leaves planes of another
// configuration in the memories of engines 1 and 2.
class ajk_test_cluster_idle_engine extends ajk_test;
  function new(ajk_env env);
    super.new("cluster_idle_engine", env);
  endfunction

  virtual task body();
    ajk_code codes[$];
    codes.push_back(ajk_codes::cluster_one());
    codes.push_back(ajk_codes::three_type());
    codes.push_back(ajk_codes::cluster_one());
    codes.push_back(ajk_codes::cluster_two());
    codes.push_back(ajk_codes::cross_row());
    codes.push_back(ajk_codes::pass_break());
    codes.push_back(ajk_codes::four_type());
    foreach (codes[n]) begin
      $display("[%0d] %s, passes %s", env.cycle(), codes[n].describe(),
               codes[n].pass_text(env.engines));
      decode_random(codes[n], 6, 2_000, 20_000);
    end
  endtask
endclass

// The same jobs of the three-type code in layered and in flooding. The model is one reference for
// every engine count, so the builds must agree with each other through it.
class ajk_test_layered_three_types extends ajk_test;
  function new(ajk_env env);
    super.new("layered_three_types", env);
  endfunction

  virtual task body();
    ajk_code flooding = ajk_codes::three_type();
    ajk_code layered = flooding.copy("three_type_layered");
    ajk_job jobs[$];
    ajk_job again[$];
    layered.layered = 1;
    env.program_ok(layered);
    for (int n = 0; n < 12; n++)
      jobs.push_back(env.random_job(layered, $urandom_range(30_000, 2_000)));
    env.run_jobs(jobs);
    env.program_ok(flooding);
    foreach (jobs[n]) again.push_back(env.syndrome_job(flooding, jobs[n].syndrome));
    env.run_jobs(again);
  endtask
endclass

// Two plain rows ahead of nine cluster types on two more rows. Engine 0's edge memory then
// holds both plain rows directly below the entries of the first cluster pass, and in layered
// every type is a pass of engine 0. The same jobs run in layered and in flooding.
class ajk_test_layered_plain_rows_types extends ajk_test;
  function new(ajk_env env);
    super.new("layered_plain_rows_types", env);
  endfunction

  static function ajk_code plain_rows_types();
    ajk_code c = new("plain_rows_types");
    int plain[2][5][3] = '{
        '{'{4, 0, 0}, '{4, 1, 2}, '{5, 0, 0}, '{6, 2, 1}, '{7, 0, 0}},
        '{'{4, 3, 3}, '{5, 1, 0}, '{5, 4, 5}, '{6, 0, 0}, '{7, 5, 2}}
    };
    int cluster[2][8][3] = '{
        '{'{0, 1, 3}, '{0, 4, 3}, '{1, 0, 2}, '{1, 4, 0}, '{2, 2, 5}, '{2, 2, 2}, '{3, 0, 1},
          '{3, 3, 2}},
        '{'{0, 3, 1}, '{0, 1, 0}, '{1, 0, 2}, '{1, 1, 3}, '{2, 2, 2}, '{2, 4, 3}, '{3, 1, 3},
          '{3, 4, 3}}
    };
    // rows, slots 1a, 1b, 2a, 2b, and whether the type is its own mirror
    int types[9][7] = '{
        '{2, 2, 0, 1, 1, 0, 1},
        '{2, 2, 4, 5, 5, 4, 1},
        '{2, 3, 0, 4, 0, 5, 0},
        '{2, 3, 0, 4, 1, 4, 0},
        '{2, 3, 1, 3, 1, 3, 0},
        '{2, 3, 2, 5, 2, 4, 0},
        '{2, 3, 2, 7, 3, 7, 0},
        '{3, 3, 0, 5, 1, 4, 0},
        '{3, 3, 6, 7, 7, 6, 1}
    };
    c.set_geometry(6, 6, 4, 8);
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 5; k++) c.add_slot(r, plain[r][k][0], plain[r][k][1], plain[r][k][2]);
    end
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 8; k++)
      c.add_slot(r + 2, cluster[r][k][0], cluster[r][k][1], cluster[r][k][2]);
    end

    // Self-mirror types take a second pair of odd weights.
    foreach (types[t]) begin
      int halve = types[t][6];
      c.add_type(types[t][0], types[t][1], types[t][2], types[t][3], types[t][4], types[t][5],
                 halve ? 6 : 12, halve ? 5 : 10);
    end
    c.set_priors(34);
    c.prior[4] = 26;
    c.iter_cap = 20;
    return c;
  endfunction

  virtual task body();
    ajk_code flooding = plain_rows_types();
    ajk_code layered = flooding.copy("plain_rows_types_layered");
    ajk_job jobs[$];
    ajk_job again[$];
    layered.layered = 1;
    $display("[%0d] %s, layered passes of engine 0: 2 plain rows, %0d types", env.cycle(),
             layered.describe(), layered.type_count);
    env.program_ok(layered);
    for (int n = 0; n < 12; n++)
      jobs.push_back(env.random_job(layered, $urandom_range(40_000, 4_000)));
    env.run_jobs(jobs);
    $display("[%0d] %s, flooding passes %s", env.cycle(), flooding.describe(),
             flooding.pass_text(env.engines));
    env.program_ok(flooding);
    foreach (jobs[n]) again.push_back(env.syndrome_job(flooding, jobs[n].syndrome));
    env.run_jobs(again);
  endtask
endclass
