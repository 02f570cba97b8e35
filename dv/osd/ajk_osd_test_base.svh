// Base of every post-processor test, with the job and code builders that tests share.

class ajk_osd_test;
  string name;
  ajk_osd_env env;
  longint unsigned watchdog_cycles;  // the testbench stops the test past this many cycles
  bit skip_final_counters;  // the test leaves packets in the block on purpose

  function new(string name, ajk_osd_env env);
    this.name = name;
    this.env = env;
    watchdog_cycles = 400_000;
  endfunction

  virtual task body();
  endtask

  function void fail(string text);
    env.fail(text);
  endfunction

  // CONFIGURATIONS
  function ajk_osd_config config_of(ajk_code code, int singles, int lambda, bit forced = 1);
    ajk_osd_config cfg = new(code, singles, lambda, forced);
    return cfg;
  endfunction

  // The largest search of the build.
  function ajk_osd_config full_search(ajk_code code, bit forced = 1);
    return config_of(code, env.max_singles, env.max_lambda, forced);
  endfunction

  function bit fits(ajk_code code);
    return code.rows() <= env.max_rows && code.columns() <= env.max_cols;
  endfunction

  // A random base matrix that passes every commit rule and fits the build. With
  // identity set, the last block column is the identity, as for syndrome-error columns.
  function ajk_code random_code(string name, bit identity = 0, int max_lift = 12);
    ajk_code c;
    forever begin
      int l = $urandom_range(max_lift, 1);
      int m = $urandom_range(max_lift, 1);
      int lm = l * m;
      int rows;
      int cols;
      ajk_osd_config probe;
      if (lm > env.max_rows || lm * (identity ? 2 : 1) > env.max_cols) continue;
      rows = $urandom_range(4, 1);
      cols = $urandom_range(8, identity ? 2 : 1);
      while (rows * lm > env.max_rows && rows > 1) rows--;
      while (cols * lm > env.max_cols && cols > 1) cols--;
      if (identity && (rows != 1 || cols < 2)) continue;
      c = new(name);
      c.set_geometry(l, m, rows, cols);
      for (int r = 0; r < rows; r++) begin
        int d = $urandom_range(identity ? 7 : 8, 1);
        for (int k = 0; k < d; k++)
        c.add_slot(r, $urandom_range(cols - (identity ? 2 : 1), 0), $urandom_range(l - 1, 0),
                   $urandom_range(m - 1, 0));
        if (identity) c.add_slot(r, cols - 1, 0, 0);
      end
      probe = new(c);
      if (probe.commit_error(env.max_rows, env.max_cols, env.max_singles, env.max_lambda) == 0)
        return c;
    end
  endfunction

  // A random code whose H has rank below its row count.
  function ajk_code rank_deficient_code(string name);
    for (int n = 0; n < 400; n++) begin
      ajk_code c = random_code(name, 0, 6);
      ajk_osd_config probe = new(c);
      if (probe.rank() < c.rows() && c.rows() > 1) return c;
    end
    fail("no rank-deficient code found");
    return random_code(name);
  endfunction

  // The largest code of the build: 144 x 288 at full size.
  function ajk_code max_code(string name);
    ajk_code c = new(name);
    int lm = env.max_rows / 4;
    int l = 1;
    for (int n = 1; n <= 12; n++) if (lm % n == 0 && lm / n <= 12) l = n;
    c.set_geometry(l, lm / l, 4, 8);
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 8; k++)
      c.add_slot(r, k, $urandom_range(l - 1, 0), $urandom_range(lm / l - 1, 0));
    end
    return c;
  endfunction

  // JOBS
  function ajk_cols_t random_error(ajk_osd_config cfg, int ppm);
    ajk_cols_t e = '0;
    for (int q = 0; q < cfg.columns(); q++) e[q] = ($urandom_range(999_999, 0) < ppm);
    return e;
  endfunction

  // Soft values as a BP decoder leaves them: the sign follows the error except on a share of
  // flipped columns, and magnitudes are drawn from 1 to max_magnitude, or from a few levels
  // when levels is set, which makes ties likely.
  function void soft_values(ajk_osd_config cfg, ajk_cols_t err, ref int values[$],
                            input int max_magnitude = 2047, input int flip_pct = 5,
                            input int levels = 0);
    values.delete();
    for (int q = 0; q < cfg.columns(); q++) begin
      int magnitude = (levels > 0) ? 1 + ($urandom_range(
          levels - 1, 0
      ) * max_magnitude) / levels : $urandom_range(
          max_magnitude, 1
      );
      bit negative = err[q] ^ ($urandom_range(99, 0) < flip_pct);
      values.push_back(negative ? -magnitude : magnitude);
    end
  endfunction

  // Adds one job to the send lists: its syndrome packet, and its record after it.
  function void add_job(ajk_osd_config cfg, ajk_rows_t s, int values[$],
                        ref ajk_osd_packet synds[$], ref ajk_osd_packet softs[$],
                        input int synd_error = AJK_JOB_OK, input int soft_error = AJK_JOB_OK,
                        input int synd_extra = 0, input int soft_extra = 0);
    bit [7:0] tag = env.new_tag();
    ajk_osd_packet synd = env.synd_packet(cfg, s, tag, synd_error, synd_extra);
    ajk_osd_packet record = env.soft_record(cfg, values, tag, soft_error, soft_extra);
    record.after = synd;
    synds.push_back(synd);
    softs.push_back(record);
  endfunction

  // A job for a random error of the given rate, with noisy soft values.
  function void add_random_job(ajk_osd_config cfg, int ppm, ref ajk_osd_packet synds[$],
                               ref ajk_osd_packet softs[$], input int flip_pct = 5,
                               input int max_magnitude = 2047, input int levels = 0);
    ajk_cols_t err = random_error(cfg, ppm);
    int values[$];
    soft_values(cfg, err, values, max_magnitude, flip_pct, levels);
    add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs);
  endfunction

  // STIMULUS CHOSEN WITH THE MODEL
  // Status beat that the model gives for a job under cfg, which must be the committed
  // configuration. Used only to pick stimulus; the scoreboard asks the model again.
  function bit [63:0] model_status(ajk_osd_config cfg, ajk_rows_t s, int values[$]);
    ajk_osd_dpi_job_clear();
    for (int c = 0; c < cfg.rows(); c++) ajk_osd_dpi_set_syndrome(c, int'(s[c]));
    for (int q = 0; q < cfg.columns(); q++) ajk_osd_dpi_set_soft(q, values[q]);
    ajk_osd_dpi_run();
    return ajk_osd_dpi_status(0);
  endfunction

  // Adds a job whose chosen candidate is e0 (kind 0), a single (1) or a pair (2), drawn from
  // random errors and noisy soft values. Returns 0 when none was found.
  function bit add_chosen_job(ajk_osd_config cfg, int kind, ref ajk_osd_packet synds[$],
                              ref ajk_osd_packet softs[$], input int tries = 300);
    for (int n = 0; n < tries; n++) begin
      ajk_cols_t err = random_error(cfg, $urandom_range(150_000, 10_000));
      ajk_rows_t s = cfg.code.syndrome_of(err);
      int values[$];
      bit [63:0] status;
      int index;
      soft_values(cfg, err, values, $urandom_range(2047, 8), $urandom_range(40, 5), $urandom_range(
                  1, 0) ? 0 : 6);
      status = model_status(cfg, s, values);
      if (!status[AJK_OSD_RES_OSD]) continue;
      index = int'(status[AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W]);
      if ((kind == 0 && index == 0) || (kind == 1 && index > 0 && index <= cfg.singles) ||
          (kind == 2 && index > cfg.singles)) begin
        add_job(cfg, s, values, synds, softs);
        return 1;
      end
    end
    return 0;
  endfunction

  task run(ajk_osd_packet synds[$], ajk_osd_packet softs[$], bit no_gaps = 0);
    env.send_streams(synds, softs, no_gaps);
    env.wait_drained();
  endtask

  task decode_random(ajk_osd_config cfg, int jobs, int min_ppm, int max_ppm, int flip_pct = 5);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    env.program_ok(cfg);
    for (int n = 0; n < jobs; n++)
      add_random_job(cfg, $urandom_range(max_ppm, min_ppm), synds, softs, flip_pct);
    run(synds, softs);
  endtask

  task expect_status_bits(bit enabled, bit idle, bit busy, string when);
    bit [31:0] status;
    env.read_status(status);
    if (status[AJK_OSD_STAT_ENABLED] != enabled || status[AJK_OSD_STAT_IDLE] != idle ||
        status[AJK_OSD_STAT_BUSY] != busy)
      fail($sformatf(
           "STATUS 0x%08x %s: expected ENABLED %0d, IDLE %0d, BUSY %0d",
           status,
           when,
           enabled,
           idle,
           busy
           ));
  endtask

  // Counts of the results that the scoreboard has checked since the given index.
  function int results_with_error(int from, int error);
    int count = 0;
    for (int n = from; n < env.sb.finished.size(); n++)
    count += (env.sb.finished[n].error == error);
    return count;
  endfunction

  function int decoded_since(int from);
    int count = 0;
    for (int n = from; n < env.sb.finished.size(); n++)
    count += (env.sb.finished[n].error == AJK_OSD_JOB_OK);
    return count;
  endfunction
endclass
