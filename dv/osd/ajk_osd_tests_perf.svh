// Latency, sustained interval and bypass figures against the budgets of the acceptance
// configuration, and the latency at the largest size. Every test prints its figure as one
// FIGURE line.

class ajk_osd_test_perf extends ajk_osd_test;
  function new(string name, ajk_osd_env env);
    super.new(name, env);
  endfunction

  // The decoder's 12 x 6 codes with their identity columns, K = 128, lambda = 16, FORCE = 1.
  function void acceptance(ref ajk_osd_config list[$], input bit forced = 1);
    ajk_code codes[$] = '{ajk_codes::gross(), ajk_codes::cluster_two(), ajk_codes::three_type()};
    list.delete();
    foreach (codes[n])
    list.push_back(config_of(codes[n], AJK_OSD_MAX_SINGLES, AJK_OSD_MAX_LAMBDA, forced));
  endfunction

  function bit acceptance_fits();
    if (env.max_rows >= 72 && env.max_cols >= 216 && env.max_singles >= AJK_OSD_MAX_SINGLES &&
        env.max_lambda >= AJK_OSD_MAX_LAMBDA)
      return 1;
    fail("the acceptance configuration does not fit this build");
    return 0;
  endfunction

  // One job with the core free and the result stream ready; its latency is from the later last
  // beat of its two packets to its last result beat.
  task measure(ajk_osd_config cfg, ajk_rows_t s, int values[$], output int cycles);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_osd_expect e;
    env.wait_drained();
    env.wait_cycles(50);
    env.res_mon.ready_pct = 100;
    add_job(cfg, s, values, synds, softs);
    run(synds, softs, 1);
    e = env.sb.finished[$];
    cycles = e.latency();
    env.res_mon.ready_pct = 70;
  endtask
endclass

class ajk_osd_test_latency extends ajk_osd_test_perf;
  function new(ajk_osd_env env);
    super.new("latency", env);
  endfunction

  virtual task body();
    ajk_osd_config list[$];
    int worst = 0;
    string worst_name = "";
    if (!acceptance_fits()) return;
    acceptance(list);
    foreach (list[n]) begin
      env.program_ok(list[n]);
      for (int j = 0; j < 3; j++) begin
        ajk_cols_t err = random_error(list[n], 30_000);
        int values[$];
        int cycles;
        soft_values(list[n], err, values, 2047, 8);
        measure(list[n], list[n].code.syndrome_of(err), values, cycles);
        if (env.sb.finished[$].bypassed) fail("a job of the latency test was bypassed");
        $display("[%0d] %s: latency %0d cycles", env.cycle(), list[n].name, cycles);
        if (cycles > worst) begin
          worst = cycles;
          worst_name = list[n].name;
        end
      end
    end
    $display("FIGURE osd_latency cycles=%0d bound=%0d config=%s", worst, AJK_OSD_TB_LATENCY,
             worst_name);
    if (worst > AJK_OSD_TB_LATENCY)
      fail($sformatf("latency %0d cycles over the budget of %0d", worst, AJK_OSD_TB_LATENCY));
  endtask
endclass

// Jobs back to back with every job eliminating, inputs offered without gaps and the result
// stream always ready. The interval is the mean spacing of the results after the first. A
// second run offers a job every budget interval and requires that no input beat waits.
class ajk_osd_test_interval extends ajk_osd_test_perf;
  function new(ajk_osd_env env);
    super.new("interval", env);
  endfunction

  virtual task body();
    ajk_osd_config list[$];
    ajk_osd_config cfg;
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    int jobs = 10;
    int first;
    int interval;
    int stalls = 0;
    if (!acceptance_fits()) return;
    acceptance(list);
    cfg = list[0];
    env.program_ok(cfg);
    env.res_mon.ready_pct = 100;

    // BACK TO BACK
    for (int n = 0; n < jobs; n++) add_random_job(cfg, 30_000, synds, softs, 8);
    first = env.sb.finished.size();
    run(synds, softs, 1);
    for (int n = first; n < env.sb.finished.size(); n++)
      if (env.sb.finished[n].bypassed) fail("a job of the interval test was bypassed");
    interval = int'(env.sb.finished[$].result_cycle - env.sb.finished[first+1].result_cycle) /
        (jobs - 2);
    $display("FIGURE osd_interval cycles=%0d bound=%0d config=%s", interval, AJK_OSD_TB_INTERVAL,
             cfg.name);
    if (interval > AJK_OSD_TB_INTERVAL)
      fail($sformatf("interval %0d cycles over the budget of %0d", interval, AJK_OSD_TB_INTERVAL));

    // PACED AT THE BUDGET: no input beat waits
    synds.delete();
    softs.delete();
    for (int n = 0; n < jobs; n++) add_random_job(cfg, 30_000, synds, softs, 8);
    for (int n = 0; n < jobs; n++) begin
      fork
        automatic int k = n;
        begin
          env.send_packet(synds[k], -1, 1);
          env.send_packet(softs[k], -1, 1);
        end
      join_none
      env.wait_cycles(AJK_OSD_TB_INTERVAL);
    end
    env.wait_drained();
    foreach (synds[n]) stalls += synds[n].stall_cycles + softs[n].stall_cycles;
    $display("FIGURE osd_paced_stalls cycles=%0d bound=0 interval=%0d config=%s", stalls,
             AJK_OSD_TB_INTERVAL, cfg.name);
    if (stalls != 0)
      fail($sformatf(
           "inputs offered a job every %0d cycles waited %0d cycles", AJK_OSD_TB_INTERVAL, stalls));
    env.res_mon.ready_pct = 70;
  endtask
endclass

// Bypassed jobs with the core free: FORCE clear and a hard decision that satisfies the
// syndrome.
class ajk_osd_test_bypass_latency extends ajk_osd_test_perf;
  function new(ajk_osd_env env);
    super.new("bypass_latency", env);
  endfunction

  virtual task body();
    ajk_osd_config list[$];
    int worst = 0;
    if (!acceptance_fits()) return;
    acceptance(list, 0);
    foreach (list[n]) begin
      env.program_ok(list[n]);
      for (int j = 0; j < 4; j++) begin
        ajk_cols_t err = random_error(list[n], 30_000);
        int values[$];
        int cycles;
        soft_values(list[n], err, values, 2047, 0);
        measure(list[n], list[n].code.syndrome_of(err), values, cycles);
        if (!env.sb.finished[$].bypassed) fail("a job of the bypass test was not bypassed");
        if (cycles > worst) worst = cycles;
      end
    end
    $display("FIGURE osd_bypass cycles=%0d bound=%0d config=%s", worst, AJK_OSD_TB_BYPASS,
             list[0].name);
    if (worst > AJK_OSD_TB_BYPASS)
      fail($sformatf("bypass latency %0d cycles over the budget of %0d", worst, AJK_OSD_TB_BYPASS));
  endtask
endclass

// The latency at 144 rows and 288 columns, reported without a bound.
class ajk_osd_test_latency_max extends ajk_osd_test_perf;
  function new(ajk_osd_env env);
    super.new("latency_max", env);
  endfunction

  virtual task body();
    ajk_code codes[$] = '{ajk_codes::lift_max(), max_code("max_code")};
    int worst = 0;
    foreach (codes[n]) begin
      ajk_osd_config cfg = full_search(codes[n]);
      env.program_ok(cfg);
      for (int j = 0; j < 2; j++) begin
        ajk_cols_t err = random_error(cfg, 30_000);
        int values[$];
        int cycles;
        soft_values(cfg, err, values, 2047, 8);
        measure(cfg, cfg.code.syndrome_of(err), values, cycles);
        if (cycles > worst) worst = cycles;
      end
    end
    $display("FIGURE osd_latency_max cycles=%0d rows=%0d columns=%0d", worst, env.max_rows,
             env.max_cols);
  endtask
endclass
