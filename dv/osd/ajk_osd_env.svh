// Bus models, scoreboard and model of the post-processor's testbench, with the steps that tests
// share.

class ajk_osd_env;
  virtual ajk_clk_if clk_if;
  ajk_axil_bfm axil;
  ajk_synd_driver synd;
  ajk_synd_driver soft_in;
  ajk_stream_monitor res_mon;
  ajk_osd_scoreboard sb;
  ajk_scoreboard synd_hook;
  ajk_scoreboard soft_hook;
  ajk_scoreboard res_hook;

  // build
  int max_rows;
  int max_cols;
  int max_singles;
  int max_lambda;

  bit enabled;  // CTRL.ENABLE as the testbench last set it
  ajk_osd_config active;  // last committed configuration
  int errors;
  bit [7:0] tag_counter;

  function new(virtual ajk_clk_if clk_if, virtual ajk_axil_if axil_if, virtual ajk_axis_if synd_if,
               virtual ajk_axis_if soft_if, virtual ajk_axis_if res_if, int max_rows, int max_cols,
               int max_singles, int max_lambda);
    this.clk_if = clk_if;
    this.max_rows = max_rows;
    this.max_cols = max_cols;
    this.max_singles = max_singles;
    this.max_lambda = max_lambda;
    sb = new(clk_if, synd_if, soft_if, max_rows, max_cols);
    synd_hook = new(sb, AJK_OSD_SYND);
    soft_hook = new(sb, AJK_OSD_SOFT);
    res_hook = new(sb, AJK_OSD_SYND);
    axil = new(axil_if);
    synd = new(synd_if, clk_if, synd_hook);
    soft_in = new(soft_if, clk_if, soft_hook);
    res_mon = new("result", 0, res_if, clk_if, res_hook);
    tag_counter = 8'($urandom);
    ajk_osd_dpi_reset(max_rows, max_cols, max_singles, max_lambda);
  endfunction

  task start();
    axil.idle();
    synd.idle();
    soft_in.idle();
    fork
      res_mon.run();
      sb.run();
    join_none
  endtask

  function void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function int error_count();
    return errors + sb.errors;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge clk_if.clk);
  endtask

  function longint unsigned cycle();
    return clk_if.cycle;
  endfunction

  function bit [7:0] new_tag();
    tag_counter = tag_counter + 8'd1;
    return tag_counter;
  endfunction

  // RESET
  // rst_n falls and rises away from the clock edge, and release returns right after the edge
  // on which the logic leaves reset, so that the caller's next transfer lands in the first cycle
  // after reset. A test that kills its senders does so between the two, so that no source
  // withdraws a beat while the block is out of reset.
  task reset_assert();
    @(negedge clk_if.clk);
    clk_if.rst_n = 0;
    sb.clear();
    flush_running = 0;
    sb.set_active(null);
    enabled = 0;
    active = null;
    ajk_osd_dpi_reset(max_rows, max_cols, max_singles, max_lambda);
  endtask

  task reset_release(int low_cycles = 4);
    repeat (low_cycles) @(negedge clk_if.clk);
    clk_if.rst_n = 1;
    repeat (2) @(posedge clk_if.clk);
  endtask

  task reset(int low_cycles = 4);
    reset_assert();
    reset_release(low_cycles);
  endtask

  // Bus models whose threads were killed give up their locks and drive idle.
  function void recover();
    synd.lock = new(1);
    soft_in.lock = new(1);
    axil.write_lock = new(1);
    axil.read_lock = new(1);
    synd.idle();
    soft_in.idle();
    axil.idle();
  endfunction

  // REGISTERS
  // Every write goes to the model too, which answers as the block must. idle tells the model
  // whether the block is idle, which the caller knows from the traffic it has sent.
  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF,
             input bit idle = 1);
    int want;
    bit is_ctrl = (addr == AJK_OSD_REG_CTRL) && (strb == 4'hF);
    // ENABLE reads 1 only once a commit ends, and may read 0 as soon as a write that clears it
    // is taken.
    if (is_ctrl && data[AJK_OSD_CTRL_ENABLE]) sb.enable_off = 0;
    if (is_ctrl && !data[AJK_OSD_CTRL_ENABLE] && !(data[AJK_OSD_CTRL_FLUSH] && enabled))
      sb.enable_maybe_off = 1;
    want = ajk_osd_dpi_reg_write(32'(addr), data, 32'(strb), int'(idle));
    axil.write(addr, data, resp, strb);
    if (resp == AJK_RESP_LOST) return;
    if (int'(resp) != want)
      fail($sformatf(
           "write 0x%08x to 0x%03x (strb 0x%x, idle %0d): response %0d, model %0d",
           data,
           addr,
           strb,
           idle,
           resp,
           want
           ));
    if (is_ctrl) begin
      enabled = ajk_osd_dpi_enabled() != 0;
      sb.enable_off = !enabled;
      sb.enable_maybe_off = !enabled;
    end
  endtask

  task expect_write(bit [11:0] addr, bit [31:0] data, bit [1:0] want, string what = "",
                    bit idle = 1, bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    write(addr, data, resp, strb, idle);
    if (resp != want)
      fail($sformatf(
           "write 0x%08x to 0x%03x %s: response %0d, expected %0d", data, addr, what, resp, want));
  endtask

  // Read data expected from the model, with the counters and STATUS.IDLE and STATUS.BUSY from
  // the scoreboard, which knows them only while no traffic is in flight.
  function bit [31:0] expected_read(bit [11:0] addr, bit idle, bit busy);
    bit [31:0] value = ajk_osd_dpi_reg_read(32'(addr), int'(idle));
    case (addr)
      AJK_OSD_REG_SYND_COUNT: value = 32'(sb.synd_taken);
      AJK_OSD_REG_SOFT_COUNT: value = 32'(sb.soft_taken);
      AJK_OSD_REG_RES_COUNT: value = 32'(sb.results);
      AJK_OSD_REG_BYP_COUNT: value = 32'(sb.bypass_results);
      AJK_OSD_REG_STATUS: begin
        value[AJK_OSD_STAT_IDLE] = idle;
        value[AJK_OSD_STAT_BUSY] = busy;
      end
      default: ;
    endcase
    return value;
  endfunction

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    axil.read(addr, data, resp);
  endtask

  // Reads a register and compares it with the model. STATUS.IDLE and STATUS.BUSY are compared
  // only when check_idle is set.
  task check_read(bit [11:0] addr, string when, bit idle = 1, bit busy = 0, bit check_idle = 1);
    bit [31:0] data;
    bit [31:0] want;
    bit [1:0] resp;
    int want_resp = ajk_osd_dpi_reg_read_resp(32'(addr));
    axil.read(addr, data, resp);
    want = expected_read(addr, idle, busy);
    if (addr == AJK_OSD_REG_STATUS && !check_idle) begin
      data[AJK_OSD_STAT_BUSY:AJK_OSD_STAT_IDLE] = '0;
      want[AJK_OSD_STAT_BUSY:AJK_OSD_STAT_IDLE] = '0;
    end
    if (int'(resp) != want_resp || data != want)
      fail($sformatf(
           "read of 0x%03x %s: 0x%08x resp %0d, expected 0x%08x resp %0d",
           addr,
           when,
           data,
           resp,
           want,
           want_resp
           ));
  endtask

  task read_status(output bit [31:0] status);
    bit [1:0] resp;
    axil.read(AJK_OSD_REG_STATUS, status, resp);
    if (resp != 0) fail($sformatf("STATUS read answered %0d", resp));
  endtask

  task set_enable(bit value, input bit idle = 1);
    expect_write(AJK_OSD_REG_CTRL, 32'(value), 0, "to CTRL", idle);
  endtask

  task check_counters(string when);
    check_read(AJK_OSD_REG_SYND_COUNT, when);
    check_read(AJK_OSD_REG_SOFT_COUNT, when);
    check_read(AJK_OSD_REG_RES_COUNT, when);
    check_read(AJK_OSD_REG_BYP_COUNT, when);
  endtask

  // FLUSH
  // A flush is written with ENABLE 0, then CTRL is read until FLUSH reads 0, with the result
  // stream read as it is. A beat taken between the write's response and a read that still saw
  // FLUSH at 1 fails the test, because the flush certainly ran then.
  bit flush_running;  // from the write's response until FLUSH was read as 0
  longint unsigned flush_start;
  longint unsigned flush_seen;  // issue cycle of the last read that saw FLUSH at 1

  task start_flush(string when, output bit ok);
    bit [1:0] resp;
    ok = 0;
    sb.beat_cycles.delete();
    sb.watch_beats = 1;
    // The block may start the flush, and retire packets, as soon as it takes the write, which
    // can be cycles before the master takes the response.
    fork
      write(AJK_OSD_REG_CTRL, 32'(1 << AJK_OSD_CTRL_FLUSH), resp, 4'hF, 0);
      begin
        @(posedge clk_if.clk iff (axil.vif.awvalid && axil.vif.awready) || !clk_if.rst_n);
        if (!enabled && clk_if.rst_n) sb.flush_request = 1;
      end
    join
    if (resp == AJK_RESP_LOST) return;
    if (resp != 0) begin
      fail($sformatf("FLUSH %s answered %0d", when, resp));
      sb.watch_beats = 0;
      return;
    end
    flush_start = cycle();
    flush_seen = 0;
    flush_running = 1;
    ok = 1;
  endtask

  // Reads CTRL once during a flush; returns FLUSH.
  task poll_flush(string when, output bit running);
    bit [1:0] resp;
    bit [31:0] data;
    longint unsigned issued = cycle();
    axil.read(AJK_OSD_REG_CTRL, data, resp);
    running = 0;
    if (resp == AJK_RESP_LOST) return;
    if (resp != 0 || data[31:2] != 0 || data[AJK_OSD_CTRL_ENABLE])
      fail($sformatf("CTRL reads 0x%08x resp %0d during the flush %s", data, resp, when));
    running = data[AJK_OSD_CTRL_FLUSH];
    if (running) flush_seen = issued;
  endtask

  task finish_flush(string when, int max_cycles = 50_000);
    bit running;
    do begin
      poll_flush(when, running);
      if (!clk_if.rst_n) return;
    end while (running && cycle() - flush_start < max_cycles);
    sb.watch_beats = 0;
    flush_running = 0;
    if (running) fail($sformatf("the flush %s did not end in %0d cycles", when, max_cycles));
    foreach (sb.beat_cycles[n]) begin
      if (sb.beat_cycles[n] >= flush_start && sb.beat_cycles[n] <= flush_seen) begin
        fail($sformatf(
             "a beat was taken at cycle %0d while the flush %s ran (%0d to at least %0d)",
             sb.beat_cycles[n],
             when,
             flush_start,
             flush_seen
             ));
        break;
      end
    end
    $display("[%0d] flush %s ended, FLUSH seen at 1 up to cycle %0d", cycle(), when, flush_seen);
  endtask

  task flush(string when, int max_cycles = 50_000);
    bit ok;
    start_flush(when, ok);
    if (ok) finish_flush(when, max_cycles);
  endtask

  // The drain of a block alone: ENABLE cleared, a flush, and the results read until it ends.
  task drain_alone(string when);
    if (enabled) set_enable(0, 0);
    flush(when);
  endtask

  // Polls STATUS until IDLE, and fails after max_cycles.
  task wait_idle(string when, int max_cycles = 50_000);
    bit [31:0] status;
    longint unsigned start = cycle();
    do begin
      read_status(status);
    end while (!status[AJK_OSD_STAT_IDLE] && cycle() - start < max_cycles);
    if (!status[AJK_OSD_STAT_IDLE]) fail($sformatf("the block did not become idle %s", when));
  endtask

  // Writes the whole configuration with ENABLE at 0, then sets ENABLE. Returns the commit code
  // that the block reported, after checking it against the model and the testbench's own
  // reading of the rules. Without wait_inputs a packet may stay offered, refused while
  // ENABLE is 0, and it is taken once the commit succeeds.
  task configure(ajk_osd_config cfg, output int err, input bit expect_commit = 1,
                 input bit wait_inputs = 1);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    bit [1:0] resp;
    bit [31:0] status;
    int want;
    int own;
    if (wait_inputs) wait_drained();
    else while (!sb.drained()) @(posedge clk_if.clk);
    if (enabled) set_enable(0);
    wait_idle($sformatf("before configuring %s", cfg.name));
    cfg.reg_image(addr, data);
    foreach (addr[n]) expect_write(addr[n], data[n], 0, "while idle and disabled");
    own = cfg.commit_error(max_rows, max_cols, max_singles, max_lambda);
    // packets offered while disabled may complete as soon as the commit ends
    if (own == 0) sb.set_active(cfg);
    write(AJK_OSD_REG_CTRL, 32'h1, resp);
    if (axil.last_write_cycles > AJK_OSD_TB_COMMIT_CYCLES)
      fail($sformatf("%s: commit took %0d cycles", cfg.name, axil.last_write_cycles));
    want = int'(ajk_osd_dpi_reg_read(32'(AJK_OSD_REG_STATUS), 1) >> AJK_OSD_STAT_ERR_LSB) & 'hF;
    if (own != want)
      fail($sformatf(
           "%s: the model reports commit code %0d, the commit rules give %0d", cfg.name, want, own
           ));
    if (resp != ((own == 0) ? 2'd0 : 2'd2))
      fail($sformatf("%s: commit answered %0d, expected code %0d", cfg.name, resp, own));
    read_status(status);
    err = int'(status[AJK_OSD_STAT_ERR_LSB+:4]);
    if (err != own) fail($sformatf("%s: STATUS.ERROR %0d, expected %0d", cfg.name, err, own));
    if (status[AJK_OSD_STAT_ENABLED] != (own == 0))
      fail($sformatf(
           "%s: STATUS.ENABLED %0d after commit code %0d",
           cfg.name,
           status[AJK_OSD_STAT_ENABLED],
           own
           ));
    if (expect_commit && own != 0)
      fail($sformatf("%s: the configuration was meant to commit, code %0d", cfg.name, own));
    enabled = (resp == 0);
    if (enabled) begin
      active = cfg;
      if (sb.active != cfg) sb.set_active(cfg);
      check_model_h(cfg);
    end
  endtask

  task program_ok(ajk_osd_config cfg, bit wait_inputs = 1);
    int err;
    configure(cfg, err, 1, wait_inputs);
    $display("[%0d] committed %s", cycle(), cfg.describe());
  endtask

  // The model's H against the testbench's own column lists.
  function void check_model_h(ajk_osd_config cfg);
    int cols[$];
    int shown = 0;
    if (ajk_osd_dpi_rows() != cfg.rows() || ajk_osd_dpi_cols() != cfg.columns()) begin
      fail($sformatf(
           "%s: the model has %0d x %0d, the testbench %0d x %0d",
           cfg.name,
           ajk_osd_dpi_rows(),
           ajk_osd_dpi_cols(),
           cfg.rows(),
           cfg.columns()
           ));
      return;
    end
    for (int c = 0; c < cfg.rows(); c++) begin
      ajk_cols_t row = '0;
      cfg.code.check_columns(c, cols);
      foreach (cols[n]) row[cols[n]] ^= 1'b1;
      for (int q = 0; q < cfg.columns(); q++) begin
        if (ajk_osd_dpi_h(c, q) != int'(row[q]) && shown++ == 0)
          fail($sformatf("%s: H[%0d][%0d] is %0d in the model", cfg.name, c, q, ajk_osd_dpi_h(c, q)
               ));
      end
    end
  endfunction

  // PACKETS
  function ajk_osd_packet synd_packet(ajk_osd_config cfg, ajk_rows_t s, bit [7:0] tag,
                                      int packet_error = AJK_JOB_OK, int extra_beats = 0);
    ajk_osd_packet p = new(cfg, tag, s, packet_error, extra_beats);
    return p;
  endfunction

  function ajk_osd_packet soft_record(ajk_osd_config cfg, int values[$], bit [7:0] tag,
                                      int packet_error = AJK_JOB_OK, int extra_beats = 0);
    ajk_osd_packet p = new(cfg, tag, '0);
    p.make_soft(values, packet_error, extra_beats);
    return p;
  endfunction

  task send_packet(ajk_osd_packet p, input int hold_beat = -1, input bit no_gaps = 0);
    bit accepted;
    if (p.stream == AJK_OSD_SYND) synd.send(p, accepted, hold_beat, no_gaps);
    else soft_in.send(p, accepted, hold_beat, no_gaps);
    p.sent = 1;
  endtask

  // Sends both lists in order, each on its own stream. A record with after set starts only once
  // that packet is finished, so that its syndrome packet is complete before it is.
  task send_streams(ajk_osd_packet synds[$], ajk_osd_packet softs[$], bit no_gaps = 0);
    fork
      foreach (synds[n]) send_packet(synds[n], -1, no_gaps);
      foreach (softs[n]) begin
        if (softs[n].after != null) wait (softs[n].after.sent);
        send_packet(softs[n], -1, no_gaps);
      end
    join
  endtask

  // Waits until both drivers are free and every expected result has arrived.
  task wait_drained(int max_cycles = 200_000);
    for (int n = 0; n <= max_cycles; n++) begin
      if (sb.drained() && synd.lock.try_get()) begin
        if (soft_in.lock.try_get()) begin
          soft_in.lock.put();
          synd.lock.put();
          if (sb.drained()) return;
        end else synd.lock.put();
      end
      @(posedge clk_if.clk);
    end
    fail($sformatf("%0d results still outstanding after %0d cycles", sb.pending(), max_cycles));
  endtask
endclass
