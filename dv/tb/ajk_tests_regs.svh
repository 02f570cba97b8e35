// Register map, access rules and commit rules.

class ajk_test_reg_access extends ajk_test;
  function new(ajk_env env);
    super.new("reg_access", env);
  endfunction

  // Every address of the map once, and a sample of the unmapped space.
  local function void addresses(ref bit [11:0] list[$]);
    list.delete();
    for (int a = 0; a < 'h300; a += 4) list.push_back(12'(a));
    for (int n = 0; n < 24; n++) list.push_back(12'($urandom_range('h3FF, 'hC0) * 4));
  endfunction

  task compare_read(bit [11:0] addr, bit idle, string when);
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [31:0] want = env.model.read(addr, idle);
    bit [ 1:0] want_resp = env.model.read_resp(addr);
    env.read_reg(addr, data, resp);
    // The model keeps no output buffers, so DRAINED is taken from the scoreboard.
    if (addr == AJK_REG_STATUS) begin
      data[AJK_STAT_BUSY] = 0;
      want[AJK_STAT_BUSY] = 0;
      want[AJK_STAT_DRAINED] = idle && env.sb.drained();
    end
    if (data != want || resp != want_resp)
      fail($sformatf(
           "read 0x%03x %s: 0x%08x resp %0d, model 0x%08x resp %0d",
           addr,
           when,
           data,
           resp,
           want,
           want_resp
           ));
  endtask

  task compare_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit idle, string when);
    bit [1:0] resp;
    bit [1:0] want = env.model.write(addr, data, strb, idle);
    env.write_reg(addr, data, resp, strb);
    if (resp != want)
      fail($sformatf(
           "write 0x%08x strb %x to 0x%03x %s: resp %0d, model %0d",
           data,
           strb,
           addr,
           when,
           resp,
           want
           ));
    compare_read(addr, idle, when);
  endtask

  virtual task body();
    bit [11:0] list[$];
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] id;
    ajk_code code = ajk_codes::gross(255);
    ajk_job job;
    ajk_job held;

    // RESET VALUES
    env.model.reset();
    id = {
      AJK_ID_MAGIC,
      3'h0,
      3'(env.cluster_built ? env.engines : 0),
      1'(env.soft_built),
      1'(env.cluster_built),
      8'(AJK_TB_LANES)
    };
    env.read_reg(AJK_REG_ID, data, resp);
    if (data != id || resp != 0)
      fail($sformatf("ID 0x%08x resp %0d, expected 0x%08x", data, resp, id));
    if (int'(data[AJK_ID_ENGINES_LSB+:3]) != (env.cluster_built ? env.engines : 0))
      fail($sformatf(
           "ID.CLU_ENGINES %0d in a build of %0d engines, cluster engine %0d",
           data[AJK_ID_ENGINES_LSB+:3],
           env.engines,
           env.cluster_built
           ));
    addresses(list);
    foreach (list[n]) compare_read(list[n], 1, "after reset");

    // WRITES WHILE IDLE AND DISABLED
    foreach (list[n]) begin
      if (list[n] == AJK_REG_CTRL) continue;
      compare_write(list[n], $urandom, 4'hF, 1, "while idle");
    end
    for (int n = 0; n < 40; n++) begin
      bit [3:0] strb = 4'($urandom_range(14, 0));
      compare_write(list[$urandom_range(list.size()-1, 0)], $urandom, strb, 1,
                    "with a partial strobe");
    end
    compare_write(AJK_REG_CTRL, 32'h0000_A502, 4'hF, 1, "abort with no job");
    compare_write(AJK_REG_CTRL, 32'h0000_0001, 4'h1, 1, "enable with a partial strobe");
    compare_write(AJK_REG_CTRL, 32'hFFFF_0000, 4'hF, 1, "unused CTRL bits");

    // WRITE PROTECTION WHILE ENABLED
    env.program_ok(code);
    void'(env.model.load(code));
    env.model.loaded = null;
    compare_write(AJK_REG_GEOMETRY, 32'h0000_1166, 4'hF, 1, "while enabled");
    compare_write(AJK_REG_SLOT_BASE, 32'h0000_0123, 4'hF, 1, "while enabled");
    compare_write(AJK_REG_CTRL, 32'h0000_0001, 4'hF, 1, "ENABLE again while enabled");
    compare_read(AJK_REG_STATUS, 1, "while enabled");

    // NOT IDLE WITH ENABLE CLEARED: a job in the core
    job = job_with_iterations(code, 100, 60_000, 1);
    env.send(job);
    env.wait_cycles(30);
    env.set_enable(0);
    void'(env.model.write(AJK_REG_CTRL, 0, 4'hF, 0));
    compare_write(AJK_REG_DECODE, 32'h0000_0314, 4'hF, 0, "with a job in the core");
    compare_write(AJK_REG_PRIOR_BASE, 32'h0000_0011, 4'hF, 0, "with a job in the core");
    env.expect_write(AJK_REG_CTRL, {16'h0, job.tag, 8'h03}, 2,
                     "to set ENABLE and abort with a job in the core");
    expect_status_bits(0, 1, "with a job in the core and ENABLE cleared");
    expect_drained(0, "with a job in the core and ENABLE cleared");
    env.wait_drained();
    if (job.status_aborted()) fail("a rejected CTRL write took its ABORT bit");
    expect_status_bits(1, 0, "after the job left");
    expect_drained(1, "after the job left");

    // NOT IDLE WITH ENABLE CLEARED: a packet partly received
    env.program_ok(code);
    held = env.random_job(code, 10_000);
    fork
      begin
        bit taken;
        env.synd.send(held, taken, 0);
      end
    join_none
    while (held.first_beat_cycle == 0) env.wait_cycles(1);
    env.set_enable(0);
    env.expect_write(AJK_REG_GEOMETRY, 32'h0000_1166, 2, "with a packet partly received");
    env.expect_write(AJK_REG_CTRL, 32'h1, 2, "to set ENABLE with a packet partly received");
    expect_status_bits(0, 0, "with a packet partly received");
    expect_drained(0, "with a packet partly received");
    env.synd.release_hold = 1;
    env.wait_drained();
    expect_status_bits(1, 0, "after the packet was decoded");

    // READ AND WRITE IN FLIGHT TOGETHER: either order
    for (int n = 0; n < 20; n++) begin
      bit [31:0] old_value = $urandom & 32'h0000_03FF;
      bit [31:0] new_value = $urandom & 32'h0000_03FF;
      bit [11:0] addr = AJK_REG_PRIOR_BASE + 12'(4 * $urandom_range(7, 0));
      bit [ 1:0] wresp;
      env.expect_write(addr, old_value, 0, "before a race");
      fork
        env.write_reg(addr, new_value, wresp);
        begin
          env.wait_cycles($urandom_range(3, 0));
          env.read_reg(addr, data, resp);
        end
      join
      if (data != old_value && data != new_value)
        fail($sformatf(
             "read racing a write of 0x%03x gave 0x%08x, neither 0x%08x nor 0x%08x",
             addr,
             data,
             old_value,
             new_value
             ));
    end

    // STATUS DURING A COMMIT
    begin
      int polls = 0;
      int seen = 0;
      bit done = 0;
      bit [1:0] wresp;
      bit [31:0] status;
      fork
        begin
          env.write_reg(AJK_REG_CTRL, 32'h1, wresp);
          done = 1;
        end
        while (!done) begin
          env.read_reg(AJK_REG_STATUS, status, resp);
          polls++;
          if (status[AJK_STAT_COMMITTING]) begin
            seen++;
            if (status[AJK_STAT_ENABLED] || !status[AJK_STAT_IDLE] || status[AJK_STAT_BUSY])
              fail($sformatf("STATUS 0x%08x while committing", status));
          end
        end
      join
      $display("commit: COMMITTING seen in %0d of %0d STATUS reads", seen, polls);
      if (wresp != 0) fail($sformatf("commit answered %0d", wresp));
      env.read_status(status);
      if (status[AJK_STAT_COMMITTING] || !status[AJK_STAT_ENABLED])
        fail($sformatf("STATUS 0x%08x after the commit", status));
      env.enabled = 1;
      env.set_enable(0);
    end

    // READ AFTER WRITE
    for (int n = 0; n < 20; n++) begin
      bit [31:0] value = $urandom & 32'h0000_0FF7;
      bit [11:0] addr = AJK_REG_SLOT_BASE + 12'(4 * $urandom_range(31, 0));
      env.expect_write(addr, value, 0, "back to back");
      env.read_reg(addr, data, resp);
      if (data != value)
        fail($sformatf("read 0x%03x right after a write: 0x%08x, wrote 0x%08x", addr, data, value));
    end
  endtask
endclass

class ajk_test_commit_rules extends ajk_test;
  function new(ajk_env env);
    super.new("commit_rules", env);
  endfunction

  task expect_code(ajk_code code, int want);
    int got;
    int rules = code.commit_error(env.cluster_built, env.engines);
    if (!env.cluster_built && code.type_count > 0) want = rules;
    if (rules != want)
      fail($sformatf(
           "%s: the commit rules give %0d where the test expects %0d", code.name, rules, want));
    env.configure(code, got, 0);
    if (got != want) fail($sformatf("%s: commit code %0d, expected %0d", code.name, got, want));
    if (got == 0) env.set_enable(0);
  endtask

  // STORAGE PER ENGINE
  // Lift 12 x 12 folds into two words, so a pass takes 16 entries of every engine that has a type
  // in it. Types on rows 1 to 3 name no row of this one-row code, so row 0 stays plain and the
  // first rule that fails after STORAGE is TYPE_SLOTS.
  function ajk_code storage_code(string name, bit plain_row, int types, int row_a, int row_b = -1);
    ajk_code c = ajk_codes::lift_max();
    c.name = name;
    for (int t = 0; t < types; t++) begin
      int r = (row_b >= 0 && t % 2 == 1) ? row_b : row_a;
      if (plain_row) c.add_type(r, (r == 3) ? 1 : r, 0, 1, 0, 1);
      else c.add_type(0, 0, 1, 2, 0, 1);
    end
    return c;
  endfunction

  task storage_edges();
    ajk_code c;
    int past;
    int passes;

    // Sixteen copies of one type on row 0 fill engine 0 exactly with one engine, so commit goes on
    // to TYPE_REPEAT in every build.
    c = storage_code("storage_engine0_full", 0, 16, 0);
    expect_code(c, AJK_ERR_TYPE_REPEAT);

    // Alternating row pairs break every pass, so sixteen passes and the plain row overflow
    // engine 0 whatever the engine count. (3, 1) and (1, 1) differ only in the order of the rows.
    c = storage_code("storage_alternating_rows", 1, 16, 1, 2);
    expect_code(c, AJK_ERR_STORAGE);
    c = storage_code("storage_ordered_rows", 1, 16, 1, 3);
    expect_code(c, AJK_ERR_STORAGE);

    // Layered runs every type as its own pass.
    c = storage_code("storage_layered", 1, 16, 1);
    c.layered = 1;
    expect_code(c, AJK_ERR_STORAGE);

    // Fifteen types of one row pair and one of another: with three engines engine 2 holds five
    // passes, which is its limit of 80 entries.
    c = storage_code("storage_engine2_full", 1, 16, 1);
    c.type_row1[15] = 2;
    c.type_row2[15] = 2;
    expect_code(c, (env.engines == 1) ? AJK_ERR_STORAGE : AJK_ERR_TYPE_SLOTS);

    // Type registers past the sixteenth take a pass each on engine 0. With three engines sixteen
    // types of row 0 make six passes, so 26 registers reach 256 entries and 27 pass them.
    for (int types = 25; types <= 31; types += 1) begin
      c = storage_code($sformatf("storage_%0d_types", types), 0, 16, 0);
      c.type_count = types;
      past = types - 16;
      passes = (16 + env.engines - 1) / env.engines;
      expect_code(c, ((passes + past) * 16 > 256) ? AJK_ERR_STORAGE : AJK_ERR_TYPE_COUNT);
    end
  endtask

  virtual task body();
    ajk_code base = ajk_codes::gross();
    ajk_code c;

    // LIFT
    c = base.copy("lift_l0");
    c.lift_l = 0;
    expect_code(c, AJK_ERR_LIFT);
    c = base.copy("lift_m13");
    c.lift_m = 13;
    expect_code(c, AJK_ERR_LIFT);
    c = ajk_codes::lift_11x11();
    expect_code(c, AJK_ERR_NONE);
    c = ajk_codes::lift_11x11();
    c.name = "lift_12x11";
    c.lift_l = 12;
    expect_code(c, AJK_ERR_NONE);
    c = ajk_codes::lift_11x11();
    c.name = "lift_11x12";
    c.lift_m = 12;
    expect_code(c, AJK_ERR_LIFT);

    // SHAPE
    c = base.copy("rows0");
    c.block_rows = 0;
    expect_code(c, AJK_ERR_SHAPE);
    c = base.copy("rows5");
    c.block_rows = 5;
    expect_code(c, AJK_ERR_SHAPE);
    c = base.copy("cols0");
    c.block_cols = 0;
    expect_code(c, AJK_ERR_SHAPE);
    c = base.copy("cols9");
    c.block_cols = 9;
    expect_code(c, AJK_ERR_SHAPE);

    // SIZE
    c = base.copy("columns");
    c.set_geometry(12, 12, 1, 3);
    expect_code(c, AJK_ERR_SIZE);
    c = base.copy("rows");
    c.set_geometry(12, 12, 2, 2);
    expect_code(c, AJK_ERR_SIZE);

    // SLOT
    c = base.copy("d0");
    c.block_rows = 2;
    expect_code(c, AJK_ERR_SLOT);
    c = base.copy("d9");
    c.row_weight[0] = 9;
    expect_code(c, AJK_ERR_SLOT);
    c = base.copy("slot_bcol");
    c.slot_bcol[0][6] = 3;
    expect_code(c, AJK_ERR_SLOT);
    c = base.copy("slot_x");
    c.slot_x[0][3] = 12;
    expect_code(c, AJK_ERR_SLOT);
    c = base.copy("slot_y");
    c.slot_y[0][4] = 6;
    expect_code(c, AJK_ERR_SLOT);
    c = base.copy("slot_unused_ignored");
    c.slot_bcol[0][7] = 7;
    c.slot_x[0][7] = 15;
    expect_code(c, AJK_ERR_NONE);

    // DUPLICATE, BLOCK_MONO, COL_WEIGHT
    c = base.copy("duplicate");
    c.add_slot(0, 0, 3, 0);
    expect_code(c, AJK_ERR_DUPLICATE);
    c = base.copy("block_mono");
    c.add_slot(0, 0, 5, 5);
    expect_code(c, AJK_ERR_BLOCK_MONO);
    c = ajk_codes::two_row_base("col_weight");
    c.slot_bcol[1][7] = 0;
    c.slot_x[1][7] = 4;
    expect_code(c, AJK_ERR_COL_WEIGHT);
    c = base.copy("slot_before_col_weight");
    c.add_slot(0, 0, 5, 5);
    c.slot_y[0][0] = 7;
    expect_code(c, AJK_ERR_SLOT);

    // STORAGE and TYPE_COUNT
    c = ajk_codes::lift_max(20, 1);
    c.name = "storage";
    for (int t = 1; t < 16; t++) c.add_type(0, 0, 1, 2, 0, 1);
    c.type_count = 17;
    expect_code(c, (env.engines == 1) ? AJK_ERR_STORAGE : AJK_ERR_TYPE_COUNT);

    // The plain-row count is that of the configuration being committed. The code before has no
    // plain row, and with its count the sixteen types would fit in the 256 edge entries exactly.
    c = ajk_codes::lift_max(20, 1);
    c.name = "storage_no_plain_row";
    expect_code(c, AJK_ERR_NONE);
    c = ajk_codes::lift_max();
    c.name = "storage_one_plain_row";
    for (int t = 0; t < 16; t++) c.add_type(1, 1, 0, 1, 0, 1);
    expect_code(c, (env.engines == 1) ? AJK_ERR_STORAGE : AJK_ERR_TYPE_SLOTS);
    storage_edges();

    c = ajk_codes::cluster_one();
    c.name = "type_count";
    c.type_count = 17;
    expect_code(c, AJK_ERR_TYPE_COUNT);

    c = ajk_codes::cluster_one();
    c.name = "type_count";
    c.type_count = 17;
    expect_code(c, AJK_ERR_TYPE_COUNT);

    // TYPE_SLOTS
    c = ajk_codes::cluster_one();
    c.name = "type_row";
    c.type_row2[0] = 1;
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "type_slot_unused";
    c.type_s1b[0] = 7;
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "type_same_slot";
    c.type_s2b[0] = 0;
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "type_bcol";
    c.type_s2b[0] = 3;
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "type_delta";
    c.type_s2b[0] = 2;
    c.type_s1b[0] = 0;
    expect_code(c, AJK_ERR_TYPE_SLOTS);
    c = ajk_codes::cluster_one();
    c.name = "type_same_check";
    c.type_s2a[0] = 1;
    c.type_s2b[0] = 2;
    expect_code(c, AJK_ERR_TYPE_SLOTS);

    // TYPE_SHARE: lift 4 x 1, block 0 = 1 + x + x^2, block 1 = 1 + x^2, delta x^2
    c = new("type_share_third_column");
    c.set_geometry(4, 1, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 1, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 0, 0);
    c.add_slot(0, 1, 2, 0);
    c.add_type(0, 0, 2, 4, 0, 3);
    c.set_priors(30);
    expect_code(c, AJK_ERR_TYPE_SHARE);

    // Lift 4, block 0 = 1 + x^2, block 1 = x + x^3, delta x^2: x^2 = -x^2, so the reversed
    // pairs share the same offset.
    c = new("type_order_two");
    c.set_geometry(4, 1, 1, 2);
    c.add_slot(0, 0, 0, 0);
    c.add_slot(0, 0, 2, 0);
    c.add_slot(0, 1, 1, 0);
    c.add_slot(0, 1, 3, 0);
    c.add_type(0, 0, 1, 3, 0, 2);
    c.set_priors(30);
    expect_code(c, AJK_ERR_TYPE_SHARE);

    // TYPE_REPEAT
    c = ajk_codes::cluster_one();
    c.name = "type_repeat";
    c.add_type(0, 0, 2, 1, 1, 0);
    expect_code(c, AJK_ERR_TYPE_REPEAT);
    c = ajk_codes::cluster_one();
    c.name = "type_mirror_repeat";
    c.add_type(0, 0, 0, 1, 1, 2);
    expect_code(c, AJK_ERR_TYPE_REPEAT);
    c = ajk_codes::cross_row();
    c.name = "type_cross_mirror_repeat";
    c.add_type(1, 0, 0, 2, 1, 3);
    expect_code(c, AJK_ERR_TYPE_REPEAT);
    c = ajk_codes::self_mirror();
    expect_code(c, AJK_ERR_NONE);
    c = ajk_codes::twelve_type();
    expect_code(c, AJK_ERR_NONE);
    c = ajk_codes::sixteen_type();
    expect_code(c, AJK_ERR_NONE);

    // A good commit clears STATUS.ERROR, and the block decodes afterwards.
    decode_random(ajk_codes::gross(), 4, 5_000, 20_000);
  endtask
endclass
