// Long random traffic over random codes of every legal class, with everything else at once.

class ajk_test_soak extends ajk_test;
  bit with_resets;
  int target_jobs;

  // code of the running batch and its knobs
  ajk_code code;
  int error_pct;  // packet errors
  int abort_gap;  // mean cycles between abort writes
  int read_gap;
  int write_gap;
  int hold_gap;
  int syndrome_mix[4];  // weights of zero, light, heavy and random syndromes
  longint unsigned job_bound;  // cycles that one job of the code may take at most

  // traffic state
  bit batch_done;
  ajk_job sending;
  bit [7:0] last_tag;
  ajk_job accepted_jobs[$];
  bit dropped[int];  // job ids whose results a reset dropped
  int hold_epoch;  // counts holds, so that an abort check can tell whether one came between

  // progress watchdog
  longint unsigned last_progress;
  longint unsigned held_since;
  int last_packets;

  // tallies
  int sent;
  int accepted;
  int flushed;
  int batches;
  int resets;
  int commits;
  int aborts_right;
  int aborts_wrong;
  int reads;
  int refused_writes;
  int busy_windows;
  int reach_checks;
  int code_kinds[string];  // committed codes by class, for the summary

  function new(string name, ajk_env env, bit with_resets);
    super.new(name, env);
    this.with_resets = with_resets;
    target_jobs = with_resets ? 1_000 : 3_000;
    void'($value$plusargs("SOAK_JOBS=%d", target_jobs));

    // The progress watchdog below catches a hang within one job's bound. This limit only ends
    // a run that the testbench itself has stalled.
    watchdog_cycles = longint'(target_jobs) * 2_000 + 2_000_000;
  endfunction

  // RANDOM CODES
  local function int modulo(int a, int n);
    return ((a % n) + n) % n;
  endfunction

  local function void pick_lift(output int l, output int m);
    case ($urandom_range(11, 0))
      0: begin
        l = 1;
        m = 1;
      end
      1: begin
        l = 12;
        m = 12;
      end
      2: begin
        l = 12;
        m = 11;
      end
      3: begin
        l = $urandom_range(12, 1);
        m = 1;
      end
      4, 5, 6, 7: begin
        l = $urandom_range(6, 1);
        m = $urandom_range(6, 1);
      end
      default: begin
        do begin
          l = $urandom_range(12, 1);
          m = $urandom_range(12, 1);
        end while (l * m > AJK_TB_LANES);
      end
    endcase
  endfunction

  // Adds a slot when the row has room and the slot keeps the code legal. Returns the slot.
  local function int try_slot(ajk_code c, int r, int bcol, int x, int y);
    int in_block = 0;
    int in_col = 0;
    if (c.row_weight[r] >= AJK_MAX_SLOTS) return -1;
    for (int k = 0; k < c.row_weight[r]; k++) begin
      if (c.slot_bcol[r][k] == bcol && c.slot_x[r][k] == x && c.slot_y[r][k] == y) return k;
      in_block += (c.slot_bcol[r][k] == bcol);
    end
    for (int q = 0; q < c.block_rows; q++) begin
      for (int k = 0; k < c.row_weight[q]; k++) in_col += (c.slot_bcol[q][k] == bcol);
    end
    if (in_block >= AJK_MAX_BLOCK_MONO || in_col >= AJK_MAX_COL_WEIGHT) return -1;
    c.add_slot(r, bcol, x, y);
    return c.row_weight[r] - 1;
  endfunction

  // Copies two slots of row r1 into row r2 shifted by one offset, which makes a 4-cycle
  // between the rows (or within a row when r1 = r2).
  local function void plant_cycle(ajk_code c, int r1, int r2);
    int k1;
    int k2;
    int dx;
    int dy;
    if (c.row_weight[r1] < 2) return;
    k1 = $urandom_range(c.row_weight[r1] - 1, 0);
    do k2 = $urandom_range(c.row_weight[r1] - 1, 0); while (k2 == k1);
    dx = $urandom_range(c.lift_l - 1, 0);
    dy = $urandom_range(c.lift_m - 1, 0);
    if (r1 == r2 && dx == 0 && dy == 0) return;
    void'(try_slot(c, r2, c.slot_bcol[r1][k1], modulo(c.slot_x[r1][k1] - dx, c.lift_l),
                   modulo(c.slot_y[r1][k1] - dy, c.lift_m)));
    void'(try_slot(c, r2, c.slot_bcol[r1][k2], modulo(c.slot_x[r1][k2] - dx, c.lift_l),
                   modulo(c.slot_y[r1][k2] - dy, c.lift_m)));
  endfunction

  // Rules 10 and 11 for one type, as the algorithm notes state them.
  local function bit type_fits(ajk_code c, int r1, int r2, int a1, int b1, int a2, int b2);
    int dx;
    int dy;
    if (c.slot_bcol[r1][a1] != c.slot_bcol[r2][a2] || c.slot_bcol[r1][b1] != c.slot_bcol[r2][b2])
      return 0;
    dx = modulo(c.slot_x[r1][a1] - c.slot_x[r2][a2], c.lift_l);
    dy = modulo(c.slot_y[r1][a1] - c.slot_y[r2][a2], c.lift_m);
    if (modulo(c.slot_x[r1][b1] - c.slot_x[r2][b2], c.lift_l) != dx ||
        modulo(c.slot_y[r1][b1] - c.slot_y[r2][b2], c.lift_m) != dy)
      return 0;
    if (r1 == r2 && dx == 0 && dy == 0) return 0;
    for (int k1 = 0; k1 < c.row_weight[r1]; k1++) begin
      for (int k2 = 0; k2 < c.row_weight[r2]; k2++) begin
        if (c.slot_bcol[r1][k1] == c.slot_bcol[r2][k2] &&
            modulo(c.slot_x[r1][k1] - c.slot_x[r2][k2], c.lift_l) == dx &&
            modulo(c.slot_y[r1][k1] - c.slot_y[r2][k2], c.lift_m) == dy &&
            !(k1 == a1 && k2 == a2) && !(k1 == b1 && k2 == b2))
          return 0;
      end
    end
    return 1;
  endfunction

  local function int pick_weight();
    case ($urandom_range(3, 0))
      0: return $urandom_range(31, 0) - 32;
      1: return $urandom_range(31, 0);
      default: return $urandom_range(16, 4);
    endcase
  endfunction

  local function void add_types(ajk_code c);
    int found[$][6];
    int want;
    bit grouped = $urandom_range(1, 0);
    for (int r1 = 0; r1 < c.block_rows; r1++) begin
      for (int r2 = 0; r2 < c.block_rows; r2++) begin
        for (int a1 = 0; a1 < c.row_weight[r1]; a1++) begin
          for (int b1 = a1 + 1; b1 < c.row_weight[r1]; b1++) begin
            for (int a2 = 0; a2 < c.row_weight[r2]; a2++) begin
              for (int b2 = 0; b2 < c.row_weight[r2]; b2++) begin
                if (a2 != b2 && type_fits(c, r1, r2, a1, b1, a2, b2))
                  found.push_back('{r1, r2, a1, b1, a2, b2});
              end
            end
          end
        end
      end
    end
    if (found.size() == 0) return;
    found.shuffle();

    // Grouped codes write the types of one row pair at adjacent indices, so that flooding
    // passes fill up. The others keep the shuffled order, which breaks passes.
    if (grouped) found.sort() with (item[0] * 4 + item[1]);
    want = ($urandom_range(3, 0) == 0) ? AJK_MAX_TYPES : $urandom_range(6, 1);
    foreach (found[n]) begin
      if (c.type_count >= want) break;
      c.add_type(found[n][0], found[n][1], found[n][2], found[n][3], found[n][4], found[n][5],
                 pick_weight(), pick_weight());
      if (c.commit_error(1) != AJK_ERR_NONE) c.type_count--;
    end
  endfunction

  local function void pick_priors(ajk_code c);
    int style = $urandom_range(5, 0);
    for (int g = 0; g < AJK_MAX_BLOCK_COLS; g++) begin
      case (style)
        0: c.prior[g] = ($urandom_range(2, 0) == 0) ? -512 : 511;
        1: c.prior[g] = $urandom_range(3, 0);
        2: c.prior[g] = $urandom_range(1023, 0) - 512;
        3: c.prior[g] = ($urandom_range(1, 0) == 0) ? 511 : $urandom_range(60, 10);
        default: c.prior[g] = $urandom_range(80, 8);
      endcase
    end
  endfunction

  // A cluster code of the library with its types permuted and thinned, and random weights,
  // priors and decode settings. The library codes hold the most types, up to sixteen.
  local function ajk_code library_code(string name);
    ajk_code base;
    ajk_code c;
    int order[$];
    int keep;
    case ($urandom_range(7, 0))
      0, 1: base = ajk_codes::sixteen_type();
      2: base = ajk_codes::twelve_type();
      3: base = ajk_codes::four_type();
      4: base = ajk_codes::three_type();
      5: base = ajk_codes::overlapping();
      6: base = ajk_codes::lift_max(20, 1);
      default: base = ajk_codes::self_mirror();
    endcase
    for (int t = 0; t < base.type_count; t++) order.push_back(t);
    if ($urandom_range(1, 0)) order.shuffle();
    keep = ($urandom_range(1, 0) == 0) ? base.type_count : $urandom_range(base.type_count, 1);
    c = base.copy(name);
    c.type_count = 0;
    for (int n = 0; n < keep; n++) begin
      int t = order[n];
      c.add_type(base.type_row1[t], base.type_row2[t], base.type_s1a[t], base.type_s1b[t],
                 base.type_s2a[t], base.type_s2b[t], pick_weight(), pick_weight());
    end
    return c;
  endfunction

  function ajk_code random_code(string name);
    ajk_code c;
    if (env.cluster_built && $urandom_range(2, 0) == 0) begin
      c = library_code(name);
      pick_settings(c);
      if (c.commit_error(1) == AJK_ERR_NONE) return c;
      fail($sformatf("%s: a library code with fewer types does not commit", c.describe()));
    end
    forever begin
      int l;
      int m;
      int s;
      int rows;
      int cols;
      pick_lift(l, m);
      s = (l * m <= AJK_TB_LANES) ? 1 : 2;
      rows = AJK_CHECK_WORDS / s;
      while (rows * l * m > AJK_MAX_ROWS) rows--;
      cols = AJK_POST_WORDS / s;
      while (cols * l * m > AJK_MAX_COLUMNS) cols--;
      c = new(name);
      c.set_geometry(l, m, $urandom_range(rows, 1), $urandom_range(cols, 1));
      for (int r = 0; r < c.block_rows; r++) begin
        int d = ($urandom_range(3, 0) == 0) ? AJK_MAX_SLOTS : $urandom_range(AJK_MAX_SLOTS, 1);
        for (int tries = 0; tries < 40 && c.row_weight[r] < d; tries++)
          void'(try_slot(c, r, $urandom_range(c.block_cols - 1, 0), $urandom_range(l - 1, 0),
                         $urandom_range(m - 1, 0)));
      end
      if (env.cluster_built && $urandom_range(2, 0) != 0) begin
        for (int n = $urandom_range(8, 1); n > 0; n--)
          plant_cycle(c, $urandom_range(c.block_rows - 1, 0), $urandom_range(c.block_rows - 1, 0));
      end
      if (c.commit_error(1) != AJK_ERR_NONE) continue;
      if (env.cluster_built && $urandom_range(4, 0) != 0) add_types(c);
      pick_settings(c);
      if (c.commit_error(1) == AJK_ERR_NONE) return c;
    end
  endfunction

  // Caps near the top of the 8-bit field go only to codes with short iterations.
  local function void pick_settings(ajk_code c);
    pick_priors(c);
    c.damping = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(15, 0);
    c.layered = $urandom_range(1, 0);
    case ($urandom_range(11, 0))
      0: c.iter_cap = 0;
      1, 2: c.iter_cap = $urandom_range(40, 20);
      3: begin
        c.iter_cap = 20;
        if (iteration_bound(c) <= 200)
          c.iter_cap = $urandom_range(1, 0) ? 255 : $urandom_range(254, 128);
      end
      default: c.iter_cap = $urandom_range(10, 1);
    endcase
  endfunction

  // Cycles that one iteration of a code may take: every pass reads and re-reads its words,
  // and a layered pass drains as well. The margins are test limits, not targets.
  local function longint unsigned iteration_bound(ajk_code c);
    int sizes[$];
    int types = env.cluster_built ? c.type_count : 0;
    c.cluster_passes(types, env.engines, sizes);
    return longint'(c.plain_rows(types) + sizes.size()) * (4 * c.fold() * AJK_MAX_SLOTS + 60);
  endfunction

  // JOBS
  local function ajk_job random_job(bit allow_errors = 1);
    ajk_job job;
    int kind = AJK_JOB_OK;
    int extra = 0;
    int beats = code.synd_beats();
    int pick = $urandom_range(syndrome_mix[0] + syndrome_mix[1] + syndrome_mix[2] +
                              syndrome_mix[3] - 1, 0);
    if (allow_errors && $urandom_range(99, 0) < error_pct) begin
      if (beats > 1 && $urandom_range(1, 0)) begin
        kind  = AJK_JOB_SHORT;
        extra = $urandom_range(beats - 1, 1);
      end else begin
        kind  = AJK_JOB_LONG;
        extra = $urandom_range(3, 1);
      end
    end
    if (pick < syndrome_mix[0]) begin
      job = new(code, env.new_tag(), '0, kind, extra);
    end else if (pick < syndrome_mix[0] + syndrome_mix[1]) begin
      job = env.make_job(code, env.random_error(code, $urandom_range(30_000, 1_000)), kind, extra);
    end else if (pick < syndrome_mix[0] + syndrome_mix[1] + syndrome_mix[2]) begin
      job = env.make_job(code, env.random_error(code, $urandom_range(300_000, 50_000)), kind,
                         extra);
    end else begin
      ajk_rows_t s = '0;
      int density = $urandom_range(100, 1);
      for (int c = 0; c < code.rows(); c++) s[c] = ($urandom_range(99, 0) < density);
      job = new(code, env.new_tag(), s, kind, extra);
    end
    // Tags need not be unique, and a pending abort must not outlive its job.
    if ($urandom_range(19, 0) == 0) job.tag = last_tag;
    last_tag = job.tag;
    return job;
  endfunction

  task send_job(ajk_job job);
    bit taken;
    sending = job;
    sent++;
    env.synd.send(job, taken);
    sending = null;
    if (taken) begin
      accepted++;
      accepted_jobs.push_back(job);
    end
  endtask

  // PROGRESS WATCHDOG
  // While a job is in the block or a packet is offered with ENABLE set, a packet must leave or
  // a syndrome beat must be taken within the bound of the code, unless an output is held.
  task watch_progress();
    forever begin
      int packets;
      bit waiting;
      @(posedge env.clk_if.clk);
      packets = env.res_mon.packets + env.soft_mon.packets;
      waiting = env.sb.pending() > 0 || (env.synd.vif.tvalid && env.enabled);
      if (!env.res_mon.hold && !env.soft_mon.hold) held_since = env.cycle();
      if (env.cycle() - held_since > 4 * job_bound) begin
        $error("TEST FAILED %s: the testbench held an output for %0d cycles", name,
               4 * job_bound);
        $finish;
      end
      if (packets != last_packets || !waiting || env.res_mon.hold || env.soft_mon.hold ||
          !env.clk_if.rst_n || (env.synd.vif.tvalid && env.synd.vif.tready)) begin
        last_packets  = packets;
        last_progress = env.cycle();
      end else if (env.cycle() - last_progress > job_bound) begin
        $display("hang: %0d jobs without a result, syndrome tvalid %0d tready %0d",
                 env.sb.pending(), env.synd.vif.tvalid, env.synd.vif.tready);
        foreach (env.sb.res_queue[n]) $display("  waiting: %s", job_text(env.sb.res_queue[n]));
        if (sending != null) $display("  offered: %s", job_text(sending));
        $display("%s", code_text(code));
        $error("TEST FAILED %s: cycle watchdog, no progress for %0d cycles", name, job_bound);
        $finish;
      end
    end
  endtask

  // REPORTS
  function string code_text(ajk_code c);
    string text = c.describe();
    text = {text, "\n  priors"};
    foreach (c.prior[g]) text = {text, $sformatf(" %0d", c.prior[g])};
    for (int r = 0; r < c.block_rows; r++) begin
      text = {text, $sformatf("\n  row %0d:", r)};
      for (int k = 0; k < c.row_weight[r]; k++)
        text = {text, $sformatf(" (%0d x%0d y%0d)", c.slot_bcol[r][k], c.slot_x[r][k],
                                c.slot_y[r][k])};
    end
    for (int t = 0; t < c.type_count; t++)
      text = {text, $sformatf("\n  type %0d: rows %0d %0d, slots %0d %0d / %0d %0d,", t,
                              c.type_row1[t], c.type_row2[t], c.type_s1a[t], c.type_s1b[t],
                              c.type_s2a[t], c.type_s2b[t]),
              $sformatf(" weights %0d %0d", c.type_w_rem[t], c.type_w_pair[t])};
    return text;
  endfunction

  function string job_text(ajk_job job);
    string text = $sformatf("%s, %0d beats, syndrome", job.describe(), job.data.size());
    for (int w = job.code.synd_beats() - 1; w >= 0; w--)
      text = {text, $sformatf(" %016x", job.syndrome[64*w+:64])};
    return {text, $sformatf(", abort allowed %0d", job.abort_ok)};
  endfunction

  // ABORTS
  // Only the two oldest jobs without a result can be in the core. A later one waits in the
  // input buffer for the whole write, so an abort of its tag must be ignored.
  local function void allow_abort(bit [7:0] tag);
    foreach (env.sb.res_queue[n]) begin
      if (n <= 1 && env.sb.res_queue[n].tag == tag) env.sb.res_queue[n].abort_ok = 1;
    end
  endfunction

  local function bit [7:0] unused_tag();
    bit [7:0] tag;
    bit used;
    do begin
      tag  = 8'($urandom);
      used = (sending != null && sending.tag == tag);
      foreach (env.sb.res_queue[n]) if (env.sb.res_queue[n].tag == tag) used = 1;
      for (int k = 0; k <= 4; k++) if (8'(env.tag_counter + k) == tag) used = 1;
    end while (used);
    return tag;
  endfunction

  // The oldest job without a result is in the core once every earlier record has left and
  // no result is offered. An abort of that job must end it within a few iterations.
  task abort_once();
    ajk_job target = null;
    bit [7:0] tag;
    bit in_core;
    int pick = $urandom_range(9, 0);
    int epoch = hold_epoch;
    if (pick < 6 && env.sb.res_queue.size() > 0)
      target = env.sb.res_queue[$urandom_range(env.sb.res_queue.size() - 1, 0)];
    else if (pick < 7 && sending != null) target = sending;
    tag = (target != null) ? target.tag : unused_tag();
    in_core = target != null && env.sb.res_queue[0] == target &&
        (!env.soft_built || env.sb.soft_queue[0] == target) && !env.res_mon.vif.tvalid &&
        !env.res_mon.hold && !env.soft_mon.hold && target.last_beat_cycle != 0 &&
        env.cycle() > target.last_beat_cycle + 4;
    allow_abort(tag);
    env.abort(tag);
    allow_abort(tag);
    @(posedge env.clk_if.clk);
    allow_abort(tag);
    if (target == null) aborts_wrong++;
    else aborts_right++;
    if (in_core && hold_epoch == epoch && env.sb.res_queue.size() > 0 &&
        env.sb.res_queue[0] == target) begin
      longint unsigned written = env.cycle();
      fork
        reach_check(target, written, epoch);
      join_none
    end
  endtask

  // The abort bound of the interface holds with the outputs ready, so every cycle in which an
  // output stream holds a valid beat without tready is added to it.
  task reach_check(ajk_job job, longint unsigned written, int epoch);
    longint unsigned reach = iteration_bound(job.code) + AJK_TB_ABORT_CYCLES;
    while (!job.checked && env.cycle() < written + reach + 2_000 && env.clk_if.rst_n) begin
      @(posedge env.clk_if.clk);
      if ((env.res_mon.vif.tvalid && !env.res_mon.vif.tready) ||
          (env.soft_mon.vif.tvalid && !env.soft_mon.vif.tready))
        reach++;
    end
    if (!job.checked || hold_epoch != epoch) return;
    reach_checks++;
    if (!job.status_aborted() && !job.status_converged() && job.packet_error == AJK_JOB_OK &&
        job.result_cycle > written + reach)
      fail($sformatf(
           "%s: abort written at cycle %0d, result %0d cycles later without ABORTED (%s)",
           job.describe(),
           written,
           job.result_cycle - written,
           job.code.describe()
           ));
  endtask

  // REGISTER TRAFFIC
  local function void pick_reg(output bit [11:0] addr);
    bit [11:0] image_addr[$];
    bit [31:0] image_data[$];
    case ($urandom_range(9, 0))
      0: addr = AJK_REG_ID;
      1: addr = AJK_REG_STATUS;
      2: addr = 12'($urandom_range('h3FF, 'hC0) * 4);
      3: addr = 12'($urandom_range('hFFF, 0));
      default: begin
        code.reg_image(image_addr, image_data);
        addr = image_addr[$urandom_range(image_addr.size() - 1, 0)];
      end
    endcase
  endfunction

  task read_once();
    bit [11:0] addr;
    bit [31:0] data;
    bit [31:0] want;
    bit [1:0] resp;
    bit [1:0] want_resp;
    pick_reg(addr);
    env.read_reg(addr, data, resp);
    if (resp == AJK_RESP_LOST) return;
    if (env.model.loaded != env.active) void'(env.model.load(env.active));
    want = env.model.read(addr, 0);
    want_resp = env.model.read_resp(addr);
    reads++;
    // IDLE and BUSY follow the traffic, and the abort writes leave their tag in CTRL.
    if (addr == AJK_REG_STATUS) begin
      data = data & 32'hF1;
      want = want & 32'hF1;
    end
    if (addr == AJK_REG_CTRL) begin
      data = data & 32'h1;
      want = want & 32'h1;
    end
    if (data != want || resp != want_resp)
      fail($sformatf(
           "read 0x%03x during traffic: 0x%08x resp %0d, model 0x%08x resp %0d",
           addr,
           data,
           resp,
           want,
           want_resp
           ));
  endtask

  // A write to any register but CTRL, with the model's answer for a block that is not idle.
  task refused_write(bit idle);
    bit [11:0] addr;
    bit [31:0] data = $urandom;
    bit [1:0] resp;
    bit [1:0] want;
    do pick_reg(addr); while (addr == AJK_REG_CTRL);
    if (env.enabled && env.model.loaded != env.active) void'(env.model.load(env.active));
    want = env.model.write(addr, data, 4'hF, idle);
    env.write_reg(addr, data, resp);
    if (resp == AJK_RESP_LOST) return;
    refused_writes++;
    if (resp != want)
      fail($sformatf(
           "write 0x%08x to 0x%03x while %s: resp %0d, model %0d",
           data,
           addr,
           env.enabled ? "enabled" : "disabled and busy",
           resp,
           want
           ));
  endtask

  // BACKPRESSURE
  task hold_outputs();
    int which = $urandom_range(2, 0);
    hold_epoch++;
    env.res_mon.hold  = (which != 1);
    env.soft_mon.hold = (which != 0);
    env.wait_cycles($urandom_range(900, 20));
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
  endtask

  // BATCH
  local function void pick_knobs();
    error_pct = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(12, 1);
    abort_gap = $urandom_range(600, 30);
    read_gap = $urandom_range(400, 20);
    write_gap = $urandom_range(1_500, 100);
    hold_gap = $urandom_range(2_000, 100);
    syndrome_mix = '{$urandom_range(4, 0), $urandom_range(8, 1), $urandom_range(3, 0),
                     $urandom_range(2, 0)};
    env.set_backpressure(($urandom_range(3, 0) == 0) ? 100 : $urandom_range(100, 15));
    env.synd.gap_pct = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(50, 1);
    env.axil.max_delay = $urandom_range(3, 0);
  endfunction

  task batch(int jobs);
    batch_done = 0;
    fork
      begin
        for (int n = 0; n < jobs; n++) begin
          // Bursts without gaps put first beats in the cycle after the previous packet's last.
          if ($urandom_range(19, 0) == 0)
            env.synd.gap_pct = ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(50, 1);
          send_job(random_job());
        end
        batch_done = 1;
      end
      while (!batch_done) begin
        env.wait_cycles($urandom_range(2 * abort_gap, 1));
        if (!batch_done) abort_once();
      end
      while (!batch_done) begin
        env.wait_cycles($urandom_range(2 * read_gap, 1));
        if (!batch_done) read_once();
      end
      while (!batch_done) begin
        env.wait_cycles($urandom_range(2 * write_gap, 1));
        if (!batch_done) refused_write(0);
      end
      while (!batch_done) begin
        env.wait_cycles($urandom_range(2 * hold_gap, 1));
        if (!batch_done) hold_outputs();
      end
    join
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
  endtask

  // Two jobs with the result stream held: the first result waits in its buffer and the second
  // job stays in the block, so the block cannot be idle until the hold ends.
  task busy_window();
    ajk_job first = random_job(0);
    ajk_job second = random_job(0);
    bit [31:0] status;
    bit [31:0] data;
    bit [1:0] resp;
    bit [1:0] want;
    env.wait_drained(int'(4 * job_bound));
    busy_windows++;
    hold_epoch++;
    env.res_mon.hold = 1;
    env.soft_mon.hold = $urandom_range(1, 0);
    send_job(first);
    send_job(second);

    // The second job is in the core once the next-job bound has passed since the first result
    // was offered, and stays there while that result is held.
    env.wait_cycles($urandom_range(60, 1));
    env.read_status(status);
    if (status[AJK_STAT_IDLE] || !status[AJK_STAT_ENABLED])
      fail($sformatf("STATUS 0x%08x with a result held and a job behind it", status));
    while (first.offered_cycle == 0 && env.clk_if.rst_n) env.wait_cycles(1);
    while (env.cycle() <= first.offered_cycle + AJK_TB_NEXT_JOB_CYCLES) env.wait_cycles(1);
    env.read_status(status);
    if (!status[AJK_STAT_BUSY] || status[AJK_STAT_IDLE] || !status[AJK_STAT_ENABLED])
      fail($sformatf("STATUS 0x%08x %0d cycles after the held result was offered",
                     status, env.cycle() - first.offered_cycle));
    if (env.model.loaded != env.active) void'(env.model.load(env.active));
    refused_write(0);

    // ENABLE falls with the job still in the block, then a commit is refused. The refused
    // write also asks for an abort of the second job, which must change nothing either.
    void'(env.model.write(AJK_REG_CTRL, 32'h0, 4'hF, 0));
    env.set_enable(0);
    refused_write(0);
    data = {16'h0, second.tag, 8'h3};
    want = env.model.write(AJK_REG_CTRL, data, 4'hF, 0);
    env.write_reg(AJK_REG_CTRL, data, resp);
    commits++;
    if (resp != want) fail($sformatf("commit while busy answered %0d, model %0d", resp, want));
    env.read_reg(AJK_REG_CTRL, data, resp);
    if (data != env.model.read(AJK_REG_CTRL, 0) || resp != 0)
      fail($sformatf("CTRL 0x%08x after a refused commit, model 0x%08x", data,
                     env.model.read(AJK_REG_CTRL, 0)));
    env.read_status(status);
    if (status[AJK_STAT_ENABLED] || status[AJK_STAT_IDLE] ||
        int'(status[AJK_STAT_ERR_LSB+:4]) != 0)
      fail($sformatf("STATUS 0x%08x after a commit refused while busy", status));

    env.wait_cycles($urandom_range(300, 1));
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
    env.wait_drained(int'(4 * job_bound));
    wait_idle();
    env.expect_write(AJK_REG_CTRL, 32'h1, 0, "to commit again once idle");
    commits++;
    env.enabled = 1;
  endtask

  // Every result has been taken, so the last job was packed long ago.
  task check_idle();
    bit [31:0] status;
    env.read_status(status);
    if (!status[AJK_STAT_IDLE] || status[AJK_STAT_BUSY] || status[AJK_STAT_COMMITTING])
      fail($sformatf("STATUS 0x%08x with every result taken", status));
  endtask

  // The last job's records stay held while the next code is committed.
  task reconfigure_held(ajk_code next);
    ajk_job job = random_job(0);
    hold_epoch++;
    env.res_mon.hold  = 1;
    env.soft_mon.hold = $urandom_range(1, 0);
    send_job(job);
    wait_idle();
    commit_code(next);
    env.wait_cycles($urandom_range(200, 1));
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
  endtask

  task commit_code(ajk_code next);
    longint unsigned bound;
    code = next;
    env.program_ok(code);
    commits++;
    tally(code);
    bound = longint'(code.iter_cap + 2) * iteration_bound(code) + 3_000;
    if (bound > job_bound) job_bound = bound;
    pick_knobs();
  endtask

  local function void count_kind(string kind);
    code_kinds[kind] = code_kinds.exists(kind) ? code_kinds[kind] + 1 : 1;
  endfunction

  local function void tally(ajk_code c);
    int sizes[$];
    int types = env.cluster_built ? c.type_count : 0;
    bit two_rows = 0;
    bit mirror = 0;
    bit idle = 0;
    bit full = 0;
    if (c.lift_size() == 1) count_kind("lift_one");
    else if (c.lift_l == AJK_MAX_LIFT && c.lift_m == AJK_MAX_LIFT) count_kind("lift_max");
    else count_kind((c.fold() == 2) ? "fold_two" : "fold_one");
    count_kind(c.layered ? "layered" : "flooding");
    count_kind($sformatf("rows_%0d", c.block_rows));
    if (types == 0) count_kind("plain");
    else if (types <= 3) count_kind("types_1_3");
    else if (types < AJK_MAX_TYPES) count_kind("types_4_15");
    else count_kind("types_16");
    for (int t = 0; t < types; t++) begin
      if (c.type_row1[t] != c.type_row2[t]) two_rows = 1;
      if (c.type_self_mirror(t)) mirror = 1;
    end
    c.cluster_passes(types, env.engines, sizes);
    foreach (sizes[p]) begin
      if (sizes[p] < env.engines) idle = 1;
      if (sizes[p] == env.engines && env.engines > 1) full = 1;
    end
    if (two_rows) count_kind("cross_row");
    if (mirror) count_kind("self_mirror");
    if (idle) count_kind("engine_idle");
    if (full) count_kind("pass_full");
    if (c.damping == 15) count_kind("damping_max");
    if (c.iter_cap == 0) count_kind("cap_zero");
    if (c.prior[0] == 511 || c.prior[0] == -512) count_kind("prior_saturating");
  endfunction

  // RESET
  // Aims: 0 anywhere, 1 between two beats of a packet, 2 with a result held, 3 with a job in
  // the core.
  task aim_reset(int aim);
    int n = 0;
    if (aim == 2) begin
      hold_epoch++;
      env.res_mon.hold = 1;
    end
    while (n < 20_000) begin
      @(posedge env.clk_if.clk);
      n++;
      case (aim)
        1: if (env.synd.vif.tvalid && env.synd.vif.tready && !env.synd.vif.tlast) return;
        2: if (env.res_mon.vif.tvalid && n > 50) return;
        3: if (env.sb.res_queue.size() > 0 && $urandom_range(29, 0) == 0) return;
        default: if ($urandom_range(999, 0) == 0) return;
      endcase
    end
  endtask

  // Every port is used in the first cycle after reset: a register write and read, and a
  // syndrome beat that must wait for ENABLE.
  task first_cycle_access(ajk_code next);
    bit [11:0] image_addr[$];
    bit [31:0] image_data[$];
    bit [31:0] id;
    bit [1:0] read_resp;
    bit [1:0] write_resp = AJK_RESP_LOST;
    int pick;
    ajk_job job;
    code = next;
    job = random_job(0);
    next.reg_image(image_addr, image_data);
    pick = $urandom_range(image_addr.size() - 1, 0);
    env.axil.max_delay = 0;
    fork
      env.axil.write(image_addr[pick], image_data[pick], write_resp);
      env.axil.read(AJK_REG_ID, id, read_resp);
      send_job(job);
    join_none
    env.wait_cycles(40);
    if (write_resp != 0)
      fail($sformatf("write to 0x%03x in the first cycle after reset answered %0d",
                     image_addr[pick], write_resp));
    if (read_resp != 0 || id[31:16] != AJK_ID_MAGIC)
      fail($sformatf("ID read in the first cycle after reset: 0x%08x resp %0d", id, read_resp));
    if (env.sb.pending() != 0) fail("a syndrome was accepted with ENABLE at 0 after reset");
    commit_code(next);
    env.wait_drained(int'(4 * job_bound));
  endtask

  task reset_batch(int jobs, ajk_code next);
    int aim = $urandom_range(3, 0);
    if (aim == 1 && code.synd_beats() < 2) aim = 3;
    fork
      begin
        fork
          batch(jobs);
        join_none
        aim_reset(aim);
        $display("[%0d] reset, aim %0d, %0d jobs in the block", env.cycle(), aim,
                 env.sb.res_queue.size());
        env.reset($urandom_range(6, 1));
        disable fork;
      end
    join
    resets++;
    env.recover();
    env.res_mon.hold  = 0;
    env.soft_mon.hold = 0;
    sending = null;
    foreach (accepted_jobs[n]) begin
      if (!accepted_jobs[n].checked && !dropped.exists(accepted_jobs[n].id)) begin
        dropped[accepted_jobs[n].id] = 1;
        flushed++;
      end
    end
    first_cycle_access(next);
  endtask

  // TEST
  virtual task body();
    int per_batch;
    ajk_code next;
    job_bound = 20_000;
    fork
      watch_progress();
    join_none
    commit_code(random_code("soak_0"));
    while (accepted < target_jobs) begin
      batches++;
      per_batch = (code.iter_cap > 40) ? $urandom_range(12, 4) : $urandom_range(120, 20);
      $display("[%0d] batch %0d, %0d jobs accepted: %s, passes %s", env.cycle(), batches,
               accepted, code.describe(), code.pass_text(env.engines));
      next = random_code($sformatf("soak_%0d", batches));
      if (with_resets && $urandom_range(1, 0) == 0) begin
        reset_batch(per_batch, next);
        continue;
      end
      batch(per_batch);
      if ($urandom_range(3, 0) == 0) busy_window();
      env.wait_drained(int'(4 * job_bound));
      check_idle();
      if ($urandom_range(3, 0) == 0) reconfigure_held(next);
      else commit_code(next);
    end
    env.wait_drained(int'(4 * job_bound));
    account();
  endtask

  // Every accepted job has exactly one checked result, unless a reset dropped it.
  function void account();
    int checked = 0;
    foreach (accepted_jobs[n]) begin
      ajk_job job = accepted_jobs[n];
      if (dropped.exists(job.id)) continue;
      if (job.checked) checked++;
      else fail($sformatf("%s: accepted, but no result was checked", job.describe()));
    end
    if (checked + flushed != accepted || env.sb.finished.size() != checked)
      fail($sformatf(
           "accounting: %0d jobs accepted, %0d checked, %0d dropped by reset, %0d checked in all",
           accepted,
           checked,
           flushed,
           env.sb.finished.size()
           ));
    $display("%0d jobs sent, %0d accepted, %0d dropped by %0d resets, %0d batches, %0d commits",
             sent, accepted, flushed, resets, batches, commits);
    $display("%0d aborts of jobs in the block, %0d of other tags, %0d abort reach checks",
             aborts_right, aborts_wrong, reach_checks);
    $display("%0d register reads, %0d refused writes, %0d busy windows", reads, refused_writes,
             busy_windows);
    begin
      string text = "committed codes:";
      foreach (code_kinds[kind]) text = {text, $sformatf(" %s %0d", kind, code_kinds[kind])};
      $display("%s", text);
    end
  endfunction
endclass
