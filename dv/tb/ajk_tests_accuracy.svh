// Failure counts of the block against the double-precision and plain-BP models on a case file.

class ajk_test_accuracy extends ajk_test;
  string case_dir;
  string seed_name;
  string case_names[$];
  int rates_ppm[$];
  int trial_counts[$];

  // error stream
  longint unsigned state;

  function new(string name, ajk_env env);
    string case_name = "gross_144";
    int ppm = 4_000;
    int trials = 10_000;
    longint unsigned total = 0;
    super.new(name, env);
    case_dir  = "dv/tests/cases";
    seed_name = "reduced";
    void'($value$plusargs("ACC_CASE_DIR=%s", case_dir));
    void'($value$plusargs("ACC_SEED=%s", seed_name));
    if (name == "accuracy_reduced") begin
      add_run("gross_144", 4_000, 2_000);
      add_run("cluster_one_type", 4_000, 2_000);
    end else begin
      void'($value$plusargs("ACC_CASE=%s", case_name));
      void'($value$plusargs("ACC_RATE_PPM=%d", ppm));
      void'($value$plusargs("ACC_TRIALS=%d", trials));
      add_run(case_name, ppm, trials);
    end

    // A decode at the cap takes under 600 cycles, so 1,000 a trial leaves room for the
    // configuration and the drain.
    foreach (trial_counts[n]) total += longint'(trial_counts[n]);
    watchdog_cycles = 1_000 * total + 400_000;
  endfunction

  function void add_run(string case_name, int ppm, int trials);
    case_names.push_back(case_name);
    rates_ppm.push_back(ppm);
    trial_counts.push_back(trials);
  endfunction

  // CASE FILE
  // Rebuilds the register fields of a case from its writes, and checks that the register
  // image of the result gives back every write.
  function bit load_case(string case_name, output ajk_code code, ref ajk_cols_t logical[$]);
    string path = {case_dir, "/", case_name, ".case"};
    bit [11:0] addr[$];
    bit [31:0] data[$];
    int err = ajk_dpi_load_case(path);
    env.model.loaded = null;
    code = new(case_name);
    logical.delete();
    if (err != 0) begin
      fail($sformatf("%s: case does not load or commit (%0d)", path, err));
      return 0;
    end
    for (int n = 0; n < ajk_dpi_case_writes(); n++) begin
      apply_write(code, 12'(ajk_dpi_case_write_addr(n)), ajk_dpi_case_write_data(n));
    end
    code.reg_image(addr, data);
    for (int n = 0; n < ajk_dpi_case_writes(); n++) begin
      bit found = 0;
      foreach (addr[k]) begin
        if (addr[k] == 12'(ajk_dpi_case_write_addr(n)) && data[k] == ajk_dpi_case_write_data(n))
          found = 1;
      end
      if (!found) begin
        fail($sformatf("%s: write to 0x%03x not in the rebuilt image", path,
                       ajk_dpi_case_write_addr(n)));
        return 0;
      end
    end
    for (int op = 0; op < ajk_dpi_case_logicals(); op++) begin
      ajk_cols_t word = '0;
      for (int w = 0; w < AJK_CORR_BEATS; w++) word[64*w+:64] = ajk_dpi_case_logical_word(op, w);
      logical.push_back(word);
    end
    if (logical.size() == 0) begin
      fail($sformatf("%s: no logical operators", path));
      return 0;
    end
    return 1;
  endfunction

  function void apply_write(ajk_code code, bit [11:0] addr, bit [31:0] data);
    if (addr == AJK_REG_GEOMETRY) begin
      code.set_geometry(int'(data[3:0]), int'(data[7:4]), int'(data[10:8]), int'(data[15:12]));
    end else if (addr == AJK_REG_DECODE) begin
      code.iter_cap = int'(data[7:0]);
      code.damping  = int'(data[11:8]);
      code.layered  = data[16];
    end else if (addr == AJK_REG_TYPES) begin
      code.type_count = int'(data[4:0]);
    end else if (addr >= AJK_REG_ROW_BASE && addr < AJK_REG_ROW_BASE + 12'h10) begin
      code.row_weight[(addr-AJK_REG_ROW_BASE)/4] = int'(data[3:0]);
    end else if (addr >= AJK_REG_PRIOR_BASE && addr < AJK_REG_PRIOR_BASE + 12'h20) begin
      code.prior[(addr-AJK_REG_PRIOR_BASE)/4] = int'($signed(data[9:0]));
    end else if (addr >= AJK_REG_SLOT_BASE && addr < AJK_REG_SLOT_BASE + 12'h80) begin
      int r = (addr - AJK_REG_SLOT_BASE) / 32;
      int k = ((addr - AJK_REG_SLOT_BASE) % 32) / 4;
      code.slot_bcol[r][k] = int'(data[2:0]);
      code.slot_x[r][k] = int'(data[7:4]);
      code.slot_y[r][k] = int'(data[11:8]);
    end else if (addr >= AJK_REG_TYPE_BASE && addr < AJK_REG_TYPE_BASE + 12'h80) begin
      int t = (addr - AJK_REG_TYPE_BASE) / 8;
      if (addr[2]) begin
        code.type_w_rem[t]  = int'($signed(data[5:0]));
        code.type_w_pair[t] = int'($signed(data[13:8]));
      end else begin
        code.type_row1[t] = int'(data[1:0]);
        code.type_row2[t] = int'(data[3:2]);
        code.type_s1a[t]  = int'(data[6:4]);
        code.type_s1b[t]  = int'(data[10:8]);
        code.type_s2a[t]  = int'(data[14:12]);
        code.type_s2b[t]  = int'(data[18:16]);
      end
    end else begin
      fail($sformatf("case write to 0x%03x maps no configuration register", addr));
    end
  endfunction

  // ERROR STREAM
  // xorshift64* seeded from a hash of the seed name, case and rate, so that both simulators
  // draw the same errors.
  function void seed_stream(string case_name, int ppm);
    string key = $sformatf("%s/%s/%0d", seed_name, case_name, ppm);
    state = 64'hCBF29CE484222325;
    for (int n = 0; n < key.len(); n++) begin
      state ^= longint'(key[n]);
      state *= 64'h100000001B3;
    end
    if (state == 0) state = 1;
  endfunction

  function bit draw(int ppm);
    longint unsigned x;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    x = (state * 64'h2545F4914F6CDD1D) >> 11;
    return (x % 1_000_000) < longint'(ppm);
  endfunction

  function ajk_cols_t draw_error(ajk_code code, int ppm);
    ajk_cols_t e = '0;
    for (int c = 0; c < code.columns(); c++) e[c] = draw(ppm);
    return e;
  endfunction

  // FAILURES
  function bit failure(ajk_code code, ajk_rows_t s, ajk_cols_t x, ajk_cols_t e,
                       ajk_cols_t logical[$]);
    ajk_cols_t residue = e ^ x;
    if (code.syndrome_of(x) != s) return 1;
    foreach (logical[op]) begin
      if (^(logical[op] & residue)) return 1;
    end
    return 0;
  endfunction

  function ajk_cols_t beats_correction(ajk_code code, bit [63:0] beats[$]);
    ajk_cols_t x = '0;
    for (int c = 0; c < code.columns(); c++) begin
      if (1 + c / 64 < beats.size()) x[c] = beats[1+c/64][c%64];
    end
    return x;
  endfunction

  function bit same_beats(bit [63:0] got[$], bit [63:0] want[$]);
    if (got.size() != want.size()) return 0;
    foreach (got[k]) begin
      if (got[k] !== want[k]) return 0;
    end
    return 1;
  endfunction

  // One decode of a reference model on its own configuration; returns the result beats.
  function void model_decode(ajk_ref_model model, ajk_code code, ajk_rows_t s, bit [7:0] tag,
                             int mode, ref bit [63:0] beats[$]);
    beats.delete();
    if (model.loaded != code && model.load(code) != 0) begin
      fail($sformatf("%s: the model refused the configuration", code.name));
      return;
    end
    ajk_dpi_clear_syndrome();
    for (int w = 0; w < AJK_SYND_BEATS; w++) begin
      bit [63:0] word = '0;
      for (int b = 0; b < 64; b++) begin
        if (64 * w + b < AJK_MAX_ROWS) word[b] = s[64*w+b];
      end
      ajk_dpi_set_syndrome(w, word);
    end
    if (ajk_dpi_decode(mode, int'(tag), -1) != 0) begin
      fail($sformatf("%s: the model refused the job", code.name));
      return;
    end
    for (int k = 0; k < ajk_dpi_res_beats(); k++) beats.push_back(ajk_dpi_res_beat(k));
  endfunction

  // ONE CASE AT ONE RATE
  task run(string case_name, int ppm, int trials);
    ajk_code code;
    ajk_code plain;
    ajk_ref_model plain_model;
    ajk_cols_t logical[$];
    ajk_job jobs[$];
    ajk_cols_t errors[$];
    bit [63:0] fixed_beats[$][$];
    bit [63:0] beats[$];
    real p = real'(ppm) / 1.0e6;
    int prior;
    int count_rtl = 0;
    int count_fixed = 0;
    int count_double = 0;
    int count_plain = 0;
    int differ = 0;
    int missing = 0;
    int sb_errors = env.sb.errors;
    longint unsigned start;
    bit target_met;

    if (!load_case(case_name, code, logical)) return;

    // Priors follow the rate, as in the model's own accuracy run.
    prior = int'($ln((1.0 - p) / p) * 8.0);
    if (prior > 511) prior = 511;
    code.set_priors(prior);
    code.name = $sformatf("%s_p%0d", case_name, ppm);
    // The model's plain BP is the fixed-point model of the build without the cluster engine,
    // which in that build is env.model itself. The double-precision model takes its priors from
    // PRIOR (eighths), as the testbench passes it no exact prior.
    plain = code.copy({code.name, "_plain"});
    plain_model = new(AJK_TB_LANES, 0, env.soft_built);
    env.model.loaded = null;

    env.program_ok(code);
    env.wait_drained();
    env.set_backpressure(100);
    env.synd.gap_pct = 0;
    seed_stream(case_name, ppm);
    start = env.cycle();

    // Send back to back. The model runs between packets take no simulated time.
    for (int trial = 0; trial < trials; trial++) begin
      ajk_cols_t e = draw_error(code, ppm);
      ajk_job job = env.make_job(code, e);

      model_decode(env.model, code, job.syndrome, job.tag, AJK_MODE_FIXED, beats);
      fixed_beats.push_back(beats);
      count_fixed += failure(code, job.syndrome, beats_correction(code, beats), e, logical);
      if (env.cluster_built) begin
        model_decode(env.model, code, job.syndrome, job.tag, AJK_MODE_DOUBLE, beats);
        count_double += failure(code, job.syndrome, beats_correction(code, beats), e, logical);

        // The plain model shares the DPI state, so both wrappers reload after it.
        plain_model.loaded = null;
        model_decode(plain_model, plain, job.syndrome, job.tag, AJK_MODE_FIXED, beats);
        count_plain += failure(plain, job.syndrome, beats_correction(plain, beats), e, logical);
        env.model.loaded = null;
      end

      jobs.push_back(job);
      errors.push_back(e);
      env.send(job);
    end
    env.wait_drained(2_000 + 1_000 * trials);

    foreach (jobs[n]) begin
      if (!jobs[n].got_result) begin
        missing++;
        continue;
      end
      if (!same_beats(jobs[n].res_beats, fixed_beats[n])) differ++;
      count_rtl += failure(code, jobs[n].syndrome, jobs[n].correction(), errors[n], logical);
    end
    differ += missing;

    // RESULT
    // The plain-BP build has no failure target, only bit-exactness against its model.
    target_met = 10 * ((count_rtl > count_double) ? count_rtl - count_double :
                   count_double - count_rtl) <= count_double + 30;
    if (env.cluster_built)
      $display(
          "ACCURACY %s p %.4f prior %0d trials %0d rtl %0d fixed %0d double %0d plain %0d differ %0d cycles %0d %s",
          case_name, p, prior, trials, count_rtl, count_fixed, count_double, count_plain, differ,
          longint'(env.cycle() - start), target_met ? "met" : "MISSED");
    else
      $display("ACCURACY_PLAIN %s p %.4f prior %0d trials %0d rtl %0d model %0d differ %0d cycles %0d",
               case_name, p, prior, trials, count_rtl, count_fixed, differ,
               longint'(env.cycle() - start));
    if (differ != 0 || env.sb.errors != sb_errors)
      fail($sformatf("%s at p = %.4f: %0d results differ, %0d missing, %0d scoreboard errors",
                     case_name, p, differ, missing, env.sb.errors - sb_errors));
    if (env.cluster_built && !target_met)
      fail($sformatf("%s at p = %.4f: %0d failures against %0d of the double-precision model",
                     case_name, p, count_rtl, count_double));
  endtask

  virtual task body();
    foreach (case_names[n]) run(case_names[n], rates_ppm[n], trial_counts[n]);
  endtask
endclass
