// Cases from the review of the parallel cluster engines, each checked bit-exact against the model.

// Same-row types on a lift that folds into two words, so that every engine of a pass crosses
// the word boundary of the prefix read-ahead and takes its entries at the two-word numbering.
class ajk_test_review_fold2_engines extends ajk_test;
  function new(ajk_env env);
    super.new("review_fold2_engines", env);
  endfunction

  static function ajk_code base(string name, int m);
    ajk_code c = new(name);
    c.set_geometry(12, m, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 0, 2);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 0, 6);
    c.add_slot(0, 1, 6, 0);
    c.set_priors(37);
    return c;
  endfunction

  // Adds legal types in the order found until the code holds want of them.
  static function void add_types(ajk_code c, int want);
    int found[$][6];
    c.candidate_types(found);
    foreach (found[n]) begin
      if (c.type_count >= want) break;
      c.add_type(found[n][0], found[n][1], found[n][2], found[n][3], found[n][4], found[n][5],
                 10 + n % 5, 6 + n % 7);
      if (c.commit_error(1) != AJK_ERR_NONE) c.type_count--;
    end
  endfunction

  task run_code(ajk_code code);
    $display("[%0d] %s", env.cycle(), code.describe());
    $display("  flooding passes of %0d engines, types each: %s", env.engines,
             code.pass_text(env.engines));
    decode_random(code, 6, 5_000, 40_000);
  endtask

  virtual task body();
    int lifts[2] = '{12, 11};
    if (!env.cluster_built) return;
    foreach (lifts[n]) begin
      for (int want = 2; want <= 5; want += 3) begin
        ajk_code code = base($sformatf("fold2_12x%0d_%0d", lifts[n], want), lifts[n]);
        ajk_code layered;
        add_types(code, want);
        code.iter_cap = 12;
        run_code(code);
        layered = code.copy({code.name, "_layered"});
        layered.layered = 1;
        run_code(layered);
      end
    end
  endtask
endclass

// Random codes of three and four block rows, some of them plain, whose types are sorted by
// row pair so that full and partial passes on different row pairs run back to back.
class ajk_test_review_row_pairs extends ajk_test;
  function new(ajk_env env);
    super.new("review_row_pairs", env);
  endfunction

  static function ajk_code random_code(string name);
    ajk_code c;
    int found[$][6];
    forever begin
      int l = $urandom_range(6, 2);
      int m = $urandom_range(6, 1);
      int rows = $urandom_range(4, 3);
      int cols = $urandom_range(5, 2);
      int want = $urandom_range(10, 3);
      c = new(name);
      if (l * m * rows > 144 || l * m * cols > 288) continue;
      c.set_geometry(l, m, rows, cols);
      for (int r = 0; r < rows; r++) begin
        int d = $urandom_range(8, 2);
        for (int k = 0; k < d; k++)
        c.add_slot(r, $urandom_range(cols - 1, 0), $urandom_range(l - 1, 0), $urandom_range(m - 1, 0
                   ));
      end
      if (c.commit_error(1) != AJK_ERR_NONE) continue;
      c.candidate_types(found);
      if (found.size() < 3) continue;
      found.shuffle();
      found.sort() with (item[0] * 4 + item[1]);
      foreach (found[n]) ajk_codes::try_type(c, found[n], want);
      if (c.type_count < 3) continue;
      for (int g = 0; g < 8; g++) c.prior[g] = $urandom_range(80, 8);
      c.iter_cap = $urandom_range(16, 4);
      c.damping  = $urandom_range(8, 0);
      c.layered  = $urandom_range(1, 0);
      return c;
    end
  endfunction

  virtual task body();
    if (!env.cluster_built) return;
    for (int n = 0; n < 6; n++) begin
      ajk_code code = random_code($sformatf("row_pairs_%0d", n));
      $display("[%0d] %s", env.cycle(), code.describe());
      for (int t = 0; t < code.type_count; t++)
      $display("  type %0d: rows %0d %0d, slots %0d %0d / %0d %0d, weights %0d %0d", t,
               code.type_row1[t], code.type_row2[t], code.type_s1a[t], code.type_s1b[t],
               code.type_s2a[t], code.type_s2b[t], code.type_w_rem[t], code.type_w_pair[t]);
      $display("  flooding passes of %0d engines, types each: %s", env.engines,
               code.pass_text(env.engines));
      decode_random(code, 5, 2_000, 30_000);
    end
  endtask
endclass

// Aborts at every cycle offset across the first iterations of a code whose passes fold into two
// words, so that the stop lands on every beat of a pass, on both sides of the word boundary.
class ajk_test_review_abort_fold2 extends ajk_test_abort;
  function new(ajk_env env);
    super.new("review_abort_fold2", env, "fold2");
  endfunction

  virtual task body();
    ajk_job job;
    if (!env.cluster_built) return;
    env.set_backpressure(100);
    code = ajk_test_review_fold2_engines::base("abort_fold2", 12);
    ajk_test_review_fold2_engines::add_types(code, 4);
    code.iter_cap = 40;
    for (int layered = 0; layered < 2; layered++) begin
      code.layered = layered;
      env.program_ok(code);
      $display("%s, passes %s", code.describe(), code.pass_text(env.engines));
      measure_iteration();
      for (int offset = 8; offset < 200; offset += 2) begin
        job = job_with_iterations(code, 12, 100_000, 1);
        job.expect_aborted = 1;
        abort_at_offset(job, offset, job.tag);
        env.wait_drained();
        check_reach(job);
      end
    end
    report_reach();
  endtask
endclass

// A packet that waits at the input while the configuration is committed is taken in the first
// cycle that ENABLE is 1, so its first read beats follow the last pass-table write closely.
class ajk_test_review_commit_then_job extends ajk_test;
  function new(ajk_env env);
    super.new("review_commit_then_job", env);
  endfunction

  task commit_with_waiting_job(ajk_code code);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    bit [1:0] resp;
    ajk_job job;
    if (env.enabled) env.set_enable(0);
    wait_idle();
    code.reg_image(addr, data);
    foreach (addr[n]) env.expect_write(addr[n], data[n], 0, "while idle and disabled");
    if (env.model.load(code) != 0) begin
      fail($sformatf("%s: the model rejects the code", code.name));
      return;
    end
    job = job_with_iterations(code, 3, 30_000);
    env.synd.gap_pct = 0;
    fork
      env.send(job);
      begin
        env.wait_cycles(3);
        env.axil.write(AJK_REG_CTRL, 32'h1, resp);
      end
    join
    if (resp != 2'd0) fail($sformatf("%s: commit answered %0d", code.name, resp));
    env.enabled = 1;
    env.active  = code;
    $display("[%0d] %s: first beat %0d cycles after the commit response", env.cycle(), code.name,
             int'(job.first_beat_cycle) - int'(env.cycle()));
    env.wait_drained();
  endtask

  virtual task body();
    ajk_code codes[$];
    env.set_backpressure(100);
    codes.push_back(ajk_codes::gross(12));
    if (env.cluster_built) begin
      ajk_code fold2 = ajk_test_review_fold2_engines::base("commit_fold2", 12);
      ajk_test_review_fold2_engines::add_types(fold2, 4);
      fold2.iter_cap = 12;
      codes.push_back(ajk_codes::three_type(12));
      codes.push_back(ajk_codes::pass_break(12));
      codes.push_back(fold2);
    end
    foreach (codes[n]) begin
      ajk_code layered = codes[n].copy({codes[n].name, "_layered"});
      layered.layered = 1;
      commit_with_waiting_job(codes[n]);
      commit_with_waiting_job(layered);
    end
  endtask
endclass
