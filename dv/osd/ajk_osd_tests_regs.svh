// Register access, commit rules and counters.

class ajk_osd_test_reg_access extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("reg_access", env);
  endfunction

  function void mapped(ref bit [11:0] list[$]);
    list = '{
        AJK_OSD_REG_ID,
        AJK_OSD_REG_CTRL,
        AJK_OSD_REG_STATUS,
        AJK_OSD_REG_GEOMETRY,
        AJK_OSD_REG_CAPACITY,
        AJK_OSD_REG_MODE,
        AJK_OSD_REG_SEARCH,
        AJK_OSD_REG_SYND_COUNT,
        AJK_OSD_REG_SOFT_COUNT,
        AJK_OSD_REG_RES_COUNT,
        AJK_OSD_REG_BYP_COUNT
    };
    for (int r = 0; r < 4; r++) list.push_back(AJK_OSD_REG_ROW_BASE + 12'(4 * r));
    for (int r = 0; r < 4; r++)
    for (int k = 0; k < 8; k++) list.push_back(AJK_OSD_REG_SLOT_BASE + 12'(32 * r + 4 * k));
    for (int c = 0; c < 8; c++) list.push_back(AJK_OSD_REG_COST_BASE + 12'(4 * c));
  endfunction

  function void cfg_registers(ref bit [11:0] list[$]);
    list = '{AJK_OSD_REG_GEOMETRY, AJK_OSD_REG_MODE, AJK_OSD_REG_SEARCH};
    for (int r = 0; r < 4; r++) list.push_back(AJK_OSD_REG_ROW_BASE + 12'(4 * r));
    for (int r = 0; r < 4; r++)
    for (int k = 0; k < 8; k++) list.push_back(AJK_OSD_REG_SLOT_BASE + 12'(32 * r + 4 * k));
    for (int c = 0; c < 8; c++) list.push_back(AJK_OSD_REG_COST_BASE + 12'(4 * c));
  endfunction

  task compare_map(string when, bit idle = 1, bit busy = 0, bit check_idle = 1);
    bit [11:0] list[$];
    mapped(list);
    foreach (list[n]) env.check_read(list[n], when, idle, busy, check_idle);
  endtask

  virtual task body();
    bit [11:0] list[$];
    bit [11:0] unmapped[$];
    bit [11:0] read_only[$] = '{
        AJK_OSD_REG_ID,
        AJK_OSD_REG_STATUS,
        AJK_OSD_REG_CAPACITY,
        AJK_OSD_REG_SYND_COUNT,
        AJK_OSD_REG_SOFT_COUNT,
        AJK_OSD_REG_RES_COUNT,
        AJK_OSD_REG_BYP_COUNT
    };
    bit [31:0] data;
    bit [1:0] resp;
    ajk_osd_config cfg = full_search(ajk_codes::lift_one());
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];

    // ID, CAPACITY AND RESET VALUES
    compare_map("after reset");
    env.read(AJK_OSD_REG_ID, data, resp);
    if (data[31:16] != AJK_OSD_ID_MAGIC || resp != 0)
      fail($sformatf("ID reads 0x%08x, resp %0d", data, resp));
    env.read(AJK_OSD_REG_CAPACITY, data, resp);
    if (data[AJK_OSD_CAP_ROWS_LSB+:8] != env.max_rows ||
        data[AJK_OSD_CAP_SINGLES_LSB+:8] != env.max_singles ||
        data[AJK_OSD_CAP_COLS_LSB+:9] != env.max_cols ||
        data[AJK_OSD_CAP_LAMBDA_LSB+:5] != env.max_lambda || data[31:30] != 0)
      fail($sformatf(
           "CAPACITY reads 0x%08x for %0d rows, %0d columns, K %0d, lambda %0d",
           data,
           env.max_rows,
           env.max_cols,
           env.max_singles,
           env.max_lambda
           ));

    // CFG REGISTERS WHILE DISABLED AND IDLE
    cfg_registers(list);
    foreach (list[n]) env.expect_write(list[n], $urandom, 0, "with random bits");
    compare_map("after random writes");
    foreach (list[n]) env.expect_write(list[n], 32'hFFFF_FFFF, 0, "with every bit set");
    compare_map("after writes of ones");

    // SLVERR RULES
    unmapped = '{
        12'h010,
        12'h014,
        12'h01C,
        12'h040,
        12'h044,
        12'h05C,
        12'h200,
        12'h204,
        12'h2FC,
        12'h308,
        12'h31C,
        12'h340,
        12'h37C,
        12'h390,
        12'h3FC,
        12'hFFC,
        12'h00D,
        12'h302,
        12'h321,
        12'h387
    };
    foreach (unmapped[n]) begin
      env.expect_write(unmapped[n], $urandom, 2, "to an offset that maps no register");
      env.check_read(unmapped[n], "of an offset that maps no register");
    end
    foreach (list[n]) begin
      bit [3:0] strb = 4'($urandom_range(14, 0));
      env.expect_write(list[n], $urandom, 2, "with a partial strobe", 1, strb);
    end
    env.expect_write(AJK_OSD_REG_CTRL, 32'h1, 2, "with a partial strobe", 1, 4'h7);
    foreach (read_only[n]) env.expect_write(read_only[n], $urandom, 2, "to a read-only register");
    compare_map("after refused writes");

    // CTRL WHILE DISABLED
    env.expect_write(AJK_OSD_REG_CTRL, 32'hFFFF_FFFC, 0, "with ENABLE and FLUSH 0 and other bits set");
    env.check_read(AJK_OSD_REG_CTRL, "after a write of other bits");

    // CFG WRITES WHILE ENABLED
    env.program_ok(cfg);
    foreach (list[n]) env.expect_write(list[n], $urandom, 2, "while enabled");
    env.expect_write(AJK_OSD_REG_CTRL, 32'h1, 0, "with ENABLE already set");
    compare_map("after refused writes while enabled");

    // READ AND WRITE IN FLIGHT TOGETHER
    env.set_enable(0);
    for (int n = 0; n < 8; n++) begin
      bit [11:0] addr = list[$urandom_range(list.size()-1, 0)];
      bit [31:0] old_value = env.expected_read(addr, 1, 0);
      bit [31:0] value = $urandom;
      bit [31:0] after_write;
      bit [ 1:0] wresp;
      fork
        env.write(addr, value, wresp);
        env.read(addr, data, resp);
      join
      after_write = env.expected_read(addr, 1, 0);
      if (resp != 0 || (data != old_value && data != after_write))
        fail($sformatf(
             "read of 0x%03x beside a write: 0x%08x, expected 0x%08x or 0x%08x",
             addr,
             data,
             old_value,
             after_write
             ));
      env.check_read(addr, "after a write beside a read");
    end

    // NOT IDLE: a syndrome packet waits for its record
    env.program_ok(cfg);
    add_random_job(cfg, 100_000, synds, softs);
    env.send_packet(synds[0]);
    env.wait_cycles(20);
    env.set_enable(0, 0);
    compare_map("with a syndrome packet held", 0, 0);
    foreach (list[n]) env.expect_write(list[n], $urandom, 2, "while disabled and not idle", 0);
    env.expect_write(AJK_OSD_REG_CTRL, 32'h1, 2, "to set ENABLE while not idle", 0);
    compare_map("after refused writes while not idle", 0, 0);
    env.send_packet(softs[0]);
    env.wait_drained();
    env.wait_idle("after the held job");
    env.check_counters("after one job");
    compare_map("after one job");

    // BUSY WHILE A JOB RUNS
    // STATUS is polled from the record's last beat to the result: BUSY must be seen, and
    // IDLE is 0 whenever BUSY is 1.
    synds.delete();
    softs.delete();
    begin
      ajk_osd_config big = full_search(max_code("busy_code"));
      bit seen_busy = 0;
      env.program_ok(big);
      add_random_job(big, 40_000, synds, softs);
      fork
        env.send_streams(synds, softs, 1);
      join_none
      while (!softs[0].taken) env.wait_cycles(1);
      while (!env.sb.drained()) begin
        bit [31:0] status;
        env.read_status(status);
        if (status[AJK_OSD_STAT_BUSY]) seen_busy = 1;
        if (status[AJK_OSD_STAT_BUSY] && status[AJK_OSD_STAT_IDLE])
          fail($sformatf("STATUS 0x%08x: IDLE and BUSY both set", status));
      end
      if (!seen_busy) fail("STATUS.BUSY was never seen while a job ran");
      env.wait_drained();
    end

    // COUNTERS
    synds.delete();
    softs.delete();
    cfg = full_search(ajk_codes::lift_one(), 0);
    env.program_ok(cfg);
    for (int n = 0; n < 6; n++) add_random_job(cfg, 150_000, synds, softs, (n % 2) ? 0 : 30);
    begin
      int values[$];
      for (int q = 0; q < cfg.columns(); q++) values.push_back(1);
      softs.push_back(env.soft_record(cfg, values, env.new_tag()));
    end
    add_random_job(cfg, 150_000, synds, softs);
    run(synds, softs);
    env.check_counters("after bypassed, decoded and unpaired jobs");
    if (env.sb.bypass_results == 0) fail("no job was bypassed, so BYP_COUNT was not exercised");
  endtask
endclass

class ajk_osd_test_commit_rules extends ajk_osd_test;
  function new(ajk_osd_env env);
    super.new("commit_rules", env);
  endfunction

  // Lift 2 x 2, two block rows and four block columns: 8 rows and 16 columns, legal in both
  // builds.
  function ajk_code base_code(string name);
    ajk_code c = new(name);
    c.set_geometry(2, 2, 2, 4);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 1, 1, 0);
    c.add_slot(0, 2, 0, 1);
    c.add_slot(1, 0, 1, 1);
    c.add_slot(1, 1, 0, 0);
    c.add_slot(1, 3, 1, 1);
    return c;
  endfunction

  // One configuration for every way of failing each rule, and some that fail two rules.
  function void cases(ref ajk_osd_config list[$]);
    ajk_osd_config cfg;
    ajk_code c;
    int big = (env.max_rows >= 144) ? 12 : 4;

    int lifts[3] = '{0, 13, 15};
    int block_rows[3] = '{0, 5, 7};
    int block_cols[3] = '{0, 9, 15};

    // LIFT
    foreach (lifts[n]) begin
      c = base_code($sformatf("lift_l_%0d", lifts[n]));
      c.lift_l = lifts[n];
      list.push_back(config_of(c, 0, 0));
      c = base_code($sformatf("lift_m_%0d", lifts[n]));
      c.lift_m = lifts[n];
      list.push_back(config_of(c, 0, 0));
    end

    // SHAPE
    foreach (block_rows[n]) begin
      c = base_code($sformatf("block_rows_%0d", block_rows[n]));
      c.block_rows = block_rows[n];
      list.push_back(config_of(c, 0, 0));
    end
    foreach (block_cols[n]) begin
      c = base_code($sformatf("block_cols_%0d", block_cols[n]));
      c.block_cols = block_cols[n];
      list.push_back(config_of(c, 0, 0));
    end

    // SIZE
    c = base_code("size_rows");
    c.set_geometry(big, big, 2, 1);
    list.push_back(config_of(c, 0, 0));
    c = base_code("size_cols");
    c.set_geometry(big, big, 1, 3);
    list.push_back(config_of(c, 0, 0));
    begin
      ajk_code from_case = ajk_osd_load_case(
          "dv/tests/cases/commit_size_rows.case", "case_commit_size_rows"
      );
      if (from_case == null) fail("dv/tests/cases/commit_size_rows.case was not read");
      else list.push_back(config_of(from_case, 0, 0));
      from_case =
          ajk_osd_load_case("dv/tests/cases/commit_lift_11x12.case", "case_commit_lift_11x12");
      if (from_case == null) fail("dv/tests/cases/commit_lift_11x12.case was not read");
      else list.push_back(config_of(from_case, 0, 0));
    end

    // SLOT
    c = base_code("slot_row_empty");
    c.row_weight[1] = 0;
    list.push_back(config_of(c, 0, 0));
    c = base_code("slot_row_nine");
    c.row_weight[0] = 9;
    list.push_back(config_of(c, 0, 0));
    c = base_code("slot_row_fifteen");
    c.row_weight[1] = 15;
    list.push_back(config_of(c, 0, 0));
    c = base_code("slot_block_col");
    c.slot_bcol[1][2] = 4;
    list.push_back(config_of(c, 0, 0));
    c = base_code("slot_x");
    c.slot_x[0][1] = 2;
    list.push_back(config_of(c, 0, 0));
    c = base_code("slot_y");
    c.slot_y[1][0] = 15;
    list.push_back(config_of(c, 0, 0));

    // DUPLICATE
    c = base_code("duplicate");
    c.add_slot(1, 3, 1, 1);
    list.push_back(config_of(c, 0, 0));

    // BLOCK_MONO
    c = base_code("block_mono");
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(0, 0, 1, 1);
    list.push_back(config_of(c, 0, 0));

    // COL_WEIGHT
    c = base_code("col_weight");
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 0, 1);
    c.add_slot(1, 0, 0, 1);
    list.push_back(config_of(c, 0, 0));

    // SEARCH
    list.push_back(config_of(base_code("search_k"), env.max_singles + 1, 0));
    list.push_back(config_of(base_code("search_lambda"), 0, env.max_lambda + 1));
    list.push_back(config_of(base_code("search_both_max"), 255, 31));

    // TWO RULES: the first in table order is reported
    c = base_code("shape_and_search");
    c.block_cols = 0;
    list.push_back(config_of(c, 255, 0));
    c = base_code("slot_and_duplicate");
    c.add_slot(1, 3, 1, 1);
    c.slot_x[0][0] = 3;
    list.push_back(config_of(c, 0, 0));
    c = base_code("duplicate_and_col_weight");
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(1, 0, 0, 1);
    list.push_back(config_of(c, 0, 0));
    c = base_code("lift_and_size");
    c.set_geometry(13, 12, 4, 8);
    list.push_back(config_of(c, 0, 0));

    // LEGAL: unused rows and slots hold any value, and the largest search is accepted
    c = base_code("unused_fields");
    c.row_weight[2] = 15;
    c.row_weight[3] = 9;
    c.slot_bcol[0][5] = 7;
    c.slot_x[1][7] = 15;
    c.slot_y[3][2] = 14;
    list.push_back(config_of(c, env.max_singles, env.max_lambda));
  endfunction

  virtual task body();
    ajk_osd_config list[$];
    int seen[int];
    int err;
    cases(list);
    foreach (list[n]) begin
      int own = list[n].commit_error(env.max_rows, env.max_cols, env.max_singles, env.max_lambda);
      $display("[%0d] commit %s, expected code %0d", env.cycle(), list[n].name, own);
      env.configure(list[n], err, 0);
      seen[err] = 1;
      if (err == 0) begin
        // a good commit clears ERROR, and jobs decode with it
        ajk_osd_packet synds[$];
        ajk_osd_packet softs[$];
        for (int j = 0; j < 2; j++) add_random_job(list[n], 100_000, synds, softs, 20);
        run(synds, softs);
        env.set_enable(0);
      end
      env.check_read(AJK_OSD_REG_STATUS, $sformatf("after the commit of %s", list[n].name));
    end
    for (int code = 0; code <= 8; code++)
      if (!seen.exists(code)) fail($sformatf("no commit reported code %0d", code));

    // STATUS read beside a commit: COMMITTING is 1 while it runs, and 0 once it answered
    begin
      ajk_osd_config cfg = full_search(max_code("commit_status_code"));
      bit [11:0] addr[$];
      bit [31:0] data[$];
      bit [1:0] resp;
      bit done = 0;
      int reads = 0;
      int committing = 0;
      cfg.reg_image(addr, data);
      foreach (addr[n]) env.expect_write(addr[n], data[n], 0, "before a commit");
      env.sb.set_active(cfg);
      fork
        begin
          env.write(AJK_OSD_REG_CTRL, 32'h1, resp);
          done = 1;
        end
        while (!done) begin
          bit [31:0] status;
          bit [ 1:0] read_resp;
          env.read(AJK_OSD_REG_STATUS, status, read_resp);
          if (!done) begin
            reads++;
            committing += status[AJK_OSD_STAT_COMMITTING];
          end
        end
      join
      $display("[%0d] commit answered after %0d cycles, COMMITTING seen in %0d of %0d STATUS reads",
               env.cycle(), env.axil.last_write_cycles, committing, reads);
      if (resp != 0) fail("the commit beside STATUS reads was refused");
      if (env.axil.last_write_cycles > 16 && committing == 0)
        fail("STATUS.COMMITTING was never seen during a commit");
      env.active = cfg;
      env.check_read(AJK_OSD_REG_STATUS, "after the commit beside STATUS reads");
    end
  endtask
endclass
