// Decodes of directed and random codes, orders, syndromes and searches, bit-exact against the
// model.

// Lift 1: H is a plain 4 x 8 matrix, and the searches run past its non-pivot columns.
class ajk_osd_test_decode_lift_one extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("decode_lift_one", env);
  endfunction

  virtual task body();
    ajk_code code = ajk_codes::lift_one();
    ajk_osd_config probe = new(code);
    int nonpivots = code.columns() - probe.rank();
    int searches[6][2] = '{
        '{0, 0},
        '{1, 0},
        '{0, 2},
        '{nonpivots, nonpivots},
        '{nonpivots + 2, nonpivots + 3},
        '{env.max_singles, env.max_lambda}
    };
    foreach (searches[n]) begin
      for (int forced = 1; forced >= 0; forced--) begin
        ajk_osd_config cfg = config_of(
            code,
            searches[n][0] > env.max_singles ? env.max_singles : searches[n][0],
            searches[n][1] > env.max_lambda ? env.max_lambda : searches[n][1],
            forced
        );
        cfg.random_costs(0, 40);
        decode_random(cfg, 8, 50_000, 300_000, 25);
      end
    end
  endtask
endclass

// The decoder's 12 x 6 acceptance codes with their identity columns: 72 rows, 216 columns.
class ajk_osd_test_decode_acceptance extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("decode_acceptance", env);
  endfunction

  virtual task body();
    ajk_code codes[$] = '{
        ajk_codes::gross(),
        ajk_codes::cluster_two(),
        ajk_codes::three_type(),
        ajk_codes::four_type()
    };
    foreach (codes[n]) begin
      ajk_osd_config cfg = full_search(codes[n]);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      if (n % 2 == 1) cfg.random_costs(1, 60);
      decode_random(cfg, 4, 10_000, 40_000, 8);

      // candidates of each kind chosen
      for (int kind = 0; kind < 3; kind++) begin
        for (int j = 0; j < 2; j++) begin
          if (!add_chosen_job(cfg, kind, synds, softs))
            fail($sformatf("%s: no job found whose choice is of kind %0d", cfg.name, kind));
        end
      end
      run(synds, softs);
    end
    begin
      ajk_osd_config cfg = full_search(ajk_codes::gross(), 0);
      cfg.random_costs(1, 255);
      decode_random(cfg, 6, 5_000, 30_000, 4);
    end
  endtask
endclass

// Base matrices of the decoder's case files.
class ajk_osd_test_decode_cases extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("decode_cases", env);
  endfunction

  virtual task body();
    string names[$] = '{
        "toric_6x6",
        "hgp_7x7",
        "lift1_surface5",
        "toric_11x11",
        "gross_144",
        "plain_9x9_layered",
        "commit_lift_11x12"
    };
    int decoded = 0;
    foreach (names[n]) begin
      ajk_code code = ajk_osd_load_case({"dv/tests/cases/", names[n], ".case"}, names[n]);
      ajk_osd_config cfg;
      if (code == null) begin
        fail($sformatf("case %s was not read", names[n]));
        continue;
      end
      if (!fits(code)) continue;
      cfg = config_of(
          code,
          $urandom_range(
              env.max_singles, 0
          ),
          $urandom_range(
              env.max_lambda, 0
          ),
          $urandom_range(
              1, 0)
      );
      cfg.random_costs(1, 30);
      decode_random(cfg, 4, 10_000, 50_000, 10);
      decoded++;
    end
    if (decoded == 0) fail("no case fits this build");
  endtask
endclass

// Random codes of every size class, half of them with rank-deficient H, random searches and
// costs, and syndromes in and outside the image.
class ajk_osd_test_decode_random_codes extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("decode_random_codes", env);
  endfunction

  virtual task body();
    int deficient = 0;
    int outside = 0;
    for (int n = 0; n < 8; n++) begin
      ajk_code code = (n % 2) ? rank_deficient_code(
          $sformatf("random_%0d", n)
      ) : random_code(
          $sformatf("random_%0d", n), n % 4 == 2
      );
      ajk_osd_config cfg = config_of(
          code,
          $urandom_range(
              env.max_singles, 0
          ),
          $urandom_range(
              env.max_lambda, 0
          ),
          $urandom_range(
              1, 0)
      );
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      cfg.random_costs(0, 255);
      env.program_ok(cfg);
      if (cfg.rank() < cfg.rows()) deficient++;
      for (int j = 0; j < 5; j++) begin
        if (j == 4) begin
          ajk_rows_t s = '0;
          ajk_cols_t err = random_error(cfg, 100_000);
          int values[$];
          for (int c = 0; c < cfg.rows(); c++) s[c] = $urandom_range(1, 0);
          outside += !code.in_image(s);
          soft_values(cfg, err, values, 300, 10);
          add_job(cfg, s, values, synds, softs);
        end else add_random_job(cfg, $urandom_range(120_000, 5_000), synds, softs, 10, 500);
      end
      for (int kind = 1; kind < 3; kind++) void'(add_chosen_job(cfg, kind, synds, softs, 100));
      run(synds, softs);
    end
    $display("%0d of 8 codes had rank-deficient H, %0d syndromes lay outside the image", deficient,
             outside);
    if (deficient < 4) fail("fewer than four codes had rank-deficient H");
  endtask
endclass

// The largest code of the build (144 x 288 at full size), with the largest search.
class ajk_osd_test_decode_max extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("decode_max", env);
    watchdog_cycles = 600_000;
  endfunction

  virtual task body();
    ajk_code codes[$];
    codes.push_back(max_code("max_code"));
    if (env.max_rows >= 144 && env.max_cols >= 288) begin
      codes.push_back(ajk_codes::sixteen_type());
      codes.push_back(ajk_codes::lift_max());
    end
    foreach (codes[n]) begin
      ajk_osd_config cfg = full_search(codes[n]);
      if (!cfg.fits(env.max_rows, env.max_cols)) begin
        fail($sformatf("%s does not fit the build", cfg.describe()));
        continue;
      end
      cfg.random_costs(1, 255);
      decode_random(cfg, 3, 5_000, 30_000, 8);
    end

    // every cost at 255 and heavy errors, so that a candidate's cost is near its 16-bit limit
    begin
      ajk_osd_config cfg = full_search(codes[0]);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      foreach (cfg.cost[c]) cfg.cost[c] = 255;
      env.program_ok(cfg);
      for (int n = 0; n < 3; n++) add_random_job(cfg, 500_000, synds, softs, 30, 100);
      run(synds, softs);
    end
  endtask
endclass

// Orders with ties: equal values, all equal, all zero, values at the ends of the range.
class ajk_osd_test_order_ties extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("order_ties", env);
  endfunction

  virtual task body();
    ajk_code codes[$] = '{
        (env.max_rows >= 72) ? ajk_codes::gross() : random_code("ties_code", 0, 4),
        max_code("ties_max_code")
    };
    foreach (codes[c]) begin
      ajk_osd_config cfg = full_search(codes[c]);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      cfg.random_costs(1, 9);
      env.program_ok(cfg);
      for (int pattern = 0; pattern < 8; pattern++) begin
        ajk_cols_t err = random_error(cfg, 40_000);
        int values[$];
        int level = $urandom_range(2047, 1);
        for (int q = 0; q < cfg.columns(); q++) begin
          case (pattern)
            0: values.push_back(level);  // all equal and positive
            1: values.push_back(-level);  // all equal and negative
            2: values.push_back(0);  // all zero
            3: values.push_back(err[q] ? -2047 : 2047);
            4: values.push_back(($urandom_range(1, 0) ? -2047 : 2047));
            5: values.push_back(err[q] ? -2048 : 2047);
            6: values.push_back(int'($urandom_range(4, 0)) - 2);  // five levels about zero
            default: values.push_back((err[q] ? -1 : 1) * (1 + 100 * $urandom_range(2, 0)));
          endcase
        end
        add_job(cfg, cfg.code.syndrome_of(err), values, synds, softs);
      end
      for (int n = 0; n < 4; n++) add_random_job(cfg, 40_000, synds, softs, 10, 2047, 3);
      run(synds, softs);
    end
  endtask
endclass

// Zero syndrome, a syndrome outside the image of a rank-deficient H, and the all-ones syndrome.
class ajk_osd_test_syndrome_edges extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("syndrome_edges", env);
  endfunction

  virtual task body();
    ajk_code code = rank_deficient_code("edges_code");
    int outside = 0;
    for (int forced = 0; forced <= 1; forced++) begin
      ajk_osd_config cfg = full_search(code, forced);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      int values[$];
      ajk_rows_t ones = '0;
      cfg.random_costs(1, 20);
      env.program_ok(cfg);

      // zero syndrome: hard decision zero, then a hard decision with ones
      soft_values(cfg, '0, values, 2047, 0);
      add_job(cfg, '0, values, synds, softs);
      soft_values(cfg, '0, values, 2047, 20);
      add_job(cfg, '0, values, synds, softs);

      // outside the image
      for (int n = 0; n < 200 && outside < 2 * (forced + 1); n++) begin
        ajk_rows_t s = '0;
        for (int c = 0; c < cfg.rows(); c++) s[c] = $urandom_range(1, 0);
        if (code.in_image(s)) continue;
        soft_values(cfg, random_error(cfg, 50_000), values, 1000, 10);
        add_job(cfg, s, values, synds, softs);
        outside++;
      end

      for (int c = 0; c < cfg.rows(); c++) ones[c] = 1'b1;
      soft_values(cfg, random_error(cfg, 300_000), values, 800, 10);
      add_job(cfg, ones, values, synds, softs);
      run(synds, softs);
    end
    if (outside == 0) fail("no syndrome outside the image was found");
  endtask
endclass

// K and lambda at 0, at the build's maxima and above the number of non-pivot columns.
class ajk_osd_test_search_limits extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("search_limits", env);
  endfunction

  virtual task body();
    ajk_code codes[$] = '{ajk_codes::lift_one(), random_code("search_code", 0, 3)};
    foreach (codes[c]) begin
      ajk_osd_config probe = new(codes[c]);
      int nonpivots = probe.columns() - probe.rank();
      int searches[7][2] = '{
          '{0, 0},
          '{env.max_singles, 0},
          '{0, env.max_lambda},
          '{env.max_singles, env.max_lambda},
          '{nonpivots - 1, nonpivots},
          '{nonpivots, nonpivots + 1},
          '{nonpivots + 5, nonpivots + 5}
      };
      foreach (searches[n]) begin
        int k = searches[n][0];
        int l = searches[n][1];
        ajk_osd_config cfg;
        if (k < 0 || k > env.max_singles || l > env.max_lambda) continue;
        cfg = config_of(codes[c], k, l);
        cfg.random_costs(0, 30);
        decode_random(cfg, 5, 50_000, 250_000, 20);
        begin
          ajk_osd_packet synds[$];
          ajk_osd_packet softs[$];
          for (int kind = 1; kind < 3; kind++) void'(add_chosen_job(cfg, kind, synds, softs, 100));
          run(synds, softs);
        end
      end
    end
  endtask
endclass

// FORCE clear and set on the same jobs: a hard decision that satisfies the syndrome is bypassed
// only without FORCE.
class ajk_osd_test_bypass_force extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("bypass_force", env);
  endfunction

  virtual task body();
    ajk_code code = (env.max_rows >= 72) ? ajk_codes::cluster_two() : random_code("bypass_code");
    ajk_cols_t errors[$];
    int flips[$];
    int values[10][$];
    int bypassed_before;
    for (int n = 0; n < 10; n++) begin
      ajk_osd_config probe = new(code);
      int v[$];
      errors.push_back(random_error(probe, 30_000));
      flips.push_back((n % 3 == 0) ? 10 : 0);
      soft_values(probe, errors[n], v, 2047, flips[n]);
      values[n] = v;
    end
    for (int forced = 0; forced <= 1; forced++) begin
      ajk_osd_config cfg = full_search(code, forced);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      cfg.random_costs(1, 50);
      env.program_ok(cfg);
      bypassed_before = env.sb.bypass_results;
      foreach (errors[n]) add_job(cfg, cfg.code.syndrome_of(errors[n]), values[n], synds, softs);
      run(synds, softs);
      if (forced && env.sb.bypass_results != bypassed_before)
        fail("a job was bypassed with FORCE set");
      if (!forced && env.sb.bypass_results == bypassed_before)
        fail("no job was bypassed with FORCE clear");
      env.check_counters($sformatf("after the jobs with FORCE %0d", forced));
    end

    // bypassed and eliminating jobs of the largest code behind a held result stream, so that
    // a bypassed result waits while the banks refill
    begin
      ajk_osd_config cfg = full_search(max_code("bypass_max_code"), 0);
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      cfg.random_costs(1, 50);
      env.program_ok(cfg);
      for (int n = 0; n < 8; n++) add_random_job(cfg, 30_000, synds, softs, (n % 2) ? 0 : 10);
      env.res_mon.hold = 1;
      fork
        env.send_streams(synds, softs);
      join_none
      env.wait_cycles(4_000);
      env.res_mon.hold = 0;
      env.wait_drained();
    end
  endtask
endclass
