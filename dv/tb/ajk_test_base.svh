// Base of every test, with the decode steps that several tests share.

class ajk_test;
  string name;
  ajk_env env;
  longint unsigned watchdog_cycles;  // the testbench stops the test past this many cycles

  function new(string name, ajk_env env);
    this.name = name;
    this.env = env;
    watchdog_cycles = 400_000;
  endfunction

  virtual task body();
  endtask

  function void fail(string text);
    env.fail(text);
  endfunction

  // Expected status beat of a job, from the model, before the job is sent.
  function bit [63:0] model_status(ajk_job job, int abort_at = -1);
    bit [63:0] res[$];
    bit [63:0] soft_rec[$];
    if (env.model.expect_job(job, abort_at, res, soft_rec) != 0) return '0;
    return res[0];
  endfunction

  function int model_iterations(ajk_job job);
    bit [63:0] status = model_status(job);
    return int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]);
  endfunction

  // Draws random errors until the model needs at least min_iter iterations, and optionally
  // does not converge.
  function ajk_job job_with_iterations(ajk_code code, int min_iter, int ppm, bit unconverged = 0);
    ajk_job job;
    for (int n = 0; n < 400; n++) begin
      bit [63:0] status;
      job = env.random_job(code, ppm);
      status = model_status(job);
      if (int'(status[AJK_RES_ITER_LSB+:AJK_ITER_W]) >= min_iter &&
          (!unconverged || !status[AJK_RES_CONVERGED]))
        return job;
    end
    fail($sformatf("%s: no error pattern at %0d ppm needs %0d iterations", code.name, ppm, min_iter
         ));
    return job;
  endfunction

  task decode_random(ajk_code code, int jobs, int min_ppm, int max_ppm);
    ajk_job list[$];
    env.program_ok(code);
    for (int n = 0; n < jobs; n++)
      list.push_back(env.random_job(code, $urandom_range(max_ppm, min_ppm)));
    env.run_jobs(list);
  endtask

  task expect_status_bits(bit idle, bit busy, string when);
    bit [31:0] status;
    env.read_status(status);
    if (status[AJK_STAT_IDLE] != idle || status[AJK_STAT_BUSY] != busy)
      fail($sformatf("STATUS 0x%08x %s: expected IDLE %0d, BUSY %0d", status, when, idle, busy));
  endtask

  task expect_drained(bit drained, string when);
    bit [31:0] status;
    env.read_status(status);
    if (status[AJK_STAT_DRAINED] != drained)
      fail($sformatf("STATUS 0x%08x %s: expected DRAINED %0d", status, when, drained));
  endtask

  task wait_idle(int max_cycles = 100_000);
    bit [31:0] status;
    int n = 0;
    do begin
      env.read_status(status);
      n += 8;
    end while (!status[AJK_STAT_IDLE] && n < max_cycles);
    if (!status[AJK_STAT_IDLE]) fail("the block did not become idle");
  endtask

  // Sends a job with the outputs ready and returns cycles from its last syndrome beat to its
  // last result beat.
  task measure_latency(ajk_job job, output int cycles);
    env.wait_drained();
    env.wait_cycles(20);
    env.set_backpressure(100);
    env.synd.gap_pct = 0;
    env.send(job);
    env.wait_drained();
    cycles = int'(job.result_cycle - job.last_beat_cycle);
  endtask

  // Offers a job every AJK_TB_JOB_INTERVAL cycles from start with the outputs ready. A job whose
  // slot has passed is sent as soon as the one before it is taken.
  task offer_at_interval(ajk_job jobs[$], output longint unsigned start);
    env.wait_drained();
    env.set_backpressure(100);
    env.synd.gap_pct = 0;
    env.wait_cycles(10);
    start = env.cycle();
    foreach (jobs[n]) begin
      while (env.cycle() < start + longint'(n) * AJK_TB_JOB_INTERVAL) env.wait_cycles(1);
      env.send(jobs[n]);
    end
    env.wait_drained();
  endtask
endclass
