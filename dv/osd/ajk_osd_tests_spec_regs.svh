// Register map, register rules and reset of the post-processor, checked against the interface.

// The map as the interface's register table gives it, typed in apart from the package's
// constants and the model, and the contents that the table's rules predict.
class ajk_osd_spec_test extends ajk_osd_test;
  localparam bit [11:0] OFFSET_ID = 12'h000;
  localparam bit [11:0] OFFSET_CTRL = 12'h004;
  localparam bit [11:0] OFFSET_STATUS = 12'h008;
  localparam bit [11:0] OFFSET_GEOMETRY = 12'h00C;
  localparam bit [11:0] OFFSET_CAPACITY = 12'h018;
  localparam bit [11:0] OFFSET_ROW = 12'h020;
  localparam bit [11:0] OFFSET_SLOT = 12'h100;
  localparam bit [11:0] OFFSET_MODE = 12'h300;
  localparam bit [11:0] OFFSET_SEARCH = 12'h304;
  localparam bit [11:0] OFFSET_COST = 12'h320;
  localparam bit [11:0] OFFSET_SYND_COUNT = 12'h380;
  localparam bit [11:0] OFFSET_SOFT_COUNT = 12'h384;
  localparam bit [11:0] OFFSET_RES_COUNT = 12'h388;
  localparam bit [11:0] OFFSET_BYP_COUNT = 12'h38C;

  localparam bit [1:0] OKAY = 2'd0;
  localparam bit [1:0] SLVERR = 2'd2;

  localparam bit [31:0] ID_VALUE = 32'hA6D5_0000;
  localparam bit [31:0] STATUS_ENABLED = 32'h1;
  localparam bit [31:0] STATUS_IDLE = 32'h2;
  localparam bit [31:0] STATUS_BUSY = 32'h4;
  localparam bit [31:0] STATUS_COMMITTING = 32'h8;
  localparam int STATUS_ERROR_LSB = 4;

  // commit error codes used here
  localparam int CODE_LIFT = 1;
  localparam int CODE_SEARCH = 8;

  typedef enum int {
    READ_ONLY,
    CONTROL,
    CONFIG
  } access_e;

  bit [11:0] offsets[$];
  access_e access[$];
  bit [31:0] writable[$];  // bits that a CONFIG register stores
  string names[$];
  int index_of[bit [11:0]];

  // expected contents
  bit [31:0] config_value[bit [11:0]];
  bit [31:0] want_ctrl;
  bit [31:0] want_status;
  bit [31:0] want_count[4];  // SYND_COUNT, SOFT_COUNT, RES_COUNT, BYP_COUNT

  function new(string name, ajk_osd_env env);
    super.new(name, env);
    build_map();
    clear_expected();
  endfunction

  // MAP
  local function void add(bit [11:0] offset, access_e kind, bit [31:0] mask, string name);
    index_of[offset] = offsets.size();
    offsets.push_back(offset);
    access.push_back(kind);
    writable.push_back(mask);
    names.push_back(name);
  endfunction

  function void build_map();
    add(OFFSET_ID, READ_ONLY, 0, "ID");
    add(OFFSET_CTRL, CONTROL, 32'h3, "CTRL");
    add(OFFSET_STATUS, READ_ONLY, 0, "STATUS");
    add(OFFSET_GEOMETRY, CONFIG, 32'h0000_F7FF, "GEOMETRY");
    add(OFFSET_CAPACITY, READ_ONLY, 0, "CAPACITY");
    for (int r = 0; r < 4; r++)
    add(OFFSET_ROW + 12'(4 * r), CONFIG, 32'h0000_000F, $sformatf("ROW[%0d]", r));
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 8; k++)
      add(OFFSET_SLOT + 12'(32 * r + 4 * k), CONFIG, 32'h0000_0FF7, $sformatf("SLOT[%0d][%0d]", r, k
          ));
    end
    add(OFFSET_MODE, CONFIG, 32'h0000_0001, "MODE");
    add(OFFSET_SEARCH, CONFIG, 32'h0000_1FFF, "SEARCH");
    for (int c = 0; c < 8; c++)
    add(OFFSET_COST + 12'(4 * c), CONFIG, 32'h0000_00FF, $sformatf("COST[%0d]", c));
    add(OFFSET_SYND_COUNT, READ_ONLY, 0, "SYND_COUNT");
    add(OFFSET_SOFT_COUNT, READ_ONLY, 0, "SOFT_COUNT");
    add(OFFSET_RES_COUNT, READ_ONLY, 0, "RES_COUNT");
    add(OFFSET_BYP_COUNT, READ_ONLY, 0, "BYP_COUNT");
  endfunction

  function bit mapped(bit [11:0] offset);
    return index_of.exists(offset);
  endfunction

  function string name_of(bit [11:0] offset);
    return mapped(offset) ? names[index_of[offset]] : $sformatf("0x%03x", offset);
  endfunction

  function bit is_config(bit [11:0] offset);
    return mapped(offset) && access[index_of[offset]] == CONFIG;
  endfunction

  // EXPECTED CONTENTS
  function void clear_expected();
    foreach (offsets[n]) if (access[n] == CONFIG) config_value[offsets[n]] = 0;
    want_ctrl   = 0;
    want_status = STATUS_IDLE;
    foreach (want_count[n]) want_count[n] = 0;
  endfunction

  function bit [31:0] capacity();
    return 32'(env.max_rows) | (32'(env.max_singles) << 8) | (32'(env.max_cols) << 16) |
        (32'(env.max_lambda) << 25);
  endfunction

  function bit [31:0] expected(bit [11:0] offset);
    case (offset)
      OFFSET_ID: return ID_VALUE;
      OFFSET_CTRL: return want_ctrl;
      OFFSET_STATUS: return want_status;
      OFFSET_CAPACITY: return capacity();
      OFFSET_SYND_COUNT: return want_count[0];
      OFFSET_SOFT_COUNT: return want_count[1];
      OFFSET_RES_COUNT: return want_count[2];
      OFFSET_BYP_COUNT: return want_count[3];
      default: return config_value.exists(offset) ? config_value[offset] : 32'h0;
    endcase
  endfunction

  function bit [31:0] status_of(bit enabled, bit idle, bit busy, int error);
    return (enabled ? STATUS_ENABLED : 0) | (idle ? STATUS_IDLE : 0) | (busy ? STATUS_BUSY : 0) |
        (32'(error) << STATUS_ERROR_LSB);
  endfunction

  // The configuration's register image becomes the expected contents.
  function void expect_image(ajk_osd_config cfg);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    cfg.reg_image(addr, data);
    foreach (addr[n]) config_value[addr[n]] = data[n] & writable[index_of[addr[n]]];
  endfunction

  // ACCESSES
  task read_expect(bit [11:0] offset, bit [31:0] want, bit [1:0] want_resp, string when);
    bit [31:0] data;
    bit [ 1:0] resp;
    env.read(offset, data, resp);
    if (resp != want_resp || data != want)
      fail($sformatf(
           "read of %s %s: 0x%08x resp %0d, expected 0x%08x resp %0d",
           name_of(
               offset
           ),
           when,
           data,
           resp,
           want,
           want_resp
           ));
  endtask

  task check_map(string when);
    foreach (offsets[n]) read_expect(offsets[n], expected(offsets[n]), OKAY, when);
  endtask

  task check_status(string when);
    read_expect(OFFSET_STATUS, want_status, OKAY, when);
  endtask

  // A write that the interface answers with want_resp. The expected contents follow the
  // interface's outcome, not the response seen, so that a write taken in error shows on the
  // next read.
  task write_expect(bit [11:0] offset, bit [31:0] data, bit [1:0] want_resp, string when,
                    bit idle = 1, bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    env.write(offset, data, resp, strb, idle);
    if (resp != want_resp)
      fail($sformatf(
           "write 0x%08x to %s %s (WSTRB 0x%x): response %0d, expected %0d",
           data,
           name_of(
               offset
           ),
           when,
           strb,
           resp,
           want_resp
           ));
    if (want_resp == OKAY && is_config(offset))
      config_value[offset] = data & writable[index_of[offset]];
  endtask

  // A commit by the CTRL write that sets ENABLE, answered within the commit limit.
  task commit_expect(bit [1:0] want_resp, string when, bit idle = 1);
    write_expect(OFFSET_CTRL, 32'h1, want_resp, when, idle);
    if (env.axil.last_write_cycles > AJK_OSD_TB_COMMIT_CYCLES)
      fail($sformatf("commit %s answered after %0d cycles", when, env.axil.last_write_cycles));
  endtask

  task commit_config(ajk_osd_config cfg);
    env.program_ok(cfg);
    expect_image(cfg);
    want_ctrl   = 32'h1;
    want_status = status_of(1, 1, 0, 0);
  endtask

  // The register image of cfg, written with the responses of a disabled, idle block.
  task write_image(ajk_osd_config cfg);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    cfg.reg_image(addr, data);
    foreach (addr[n]) write_expect(addr[n], data[n], OKAY, $sformatf("of %s", cfg.name));
  endtask
endclass

// Every offset of the 12-bit space, every field of every register, every strobe, and the write
// handshake, from reset values to a reset that clears them again.
class ajk_osd_test_spec_reg_map extends ajk_osd_spec_test;
  function new(ajk_osd_env env);
    super.new("spec_reg_map", env);
  endfunction

  // Confirms on the edge after the first cycle that the read was offered in it.
  task read_offered_first(string what);
    @(posedge env.clk_if.clk);
    if (!env.axil.vif.arvalid)
      fail($sformatf("the %s read was not offered in the first cycle after reset", what));
  endtask

  // A write whose address and data arrive lead cycles apart, with its response held for hold
  // cycles. AWREADY and WREADY must rise together, and only once both are present.
  task split_write(bit [11:0] offset, bit [31:0] data, bit address_first, int lead, int hold);
    virtual ajk_axil_if vif = env.axil.vif;
    string first = address_first ? "address" : "data";
    int model_resp = ajk_osd_dpi_reg_write(32'(offset), data, 32'hF, 1);
    int waited = 0;
    env.axil.write_lock.get();
    @(posedge vif.clk);
    vif.awaddr <= offset;
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    vif.bready <= 0;
    if (address_first) vif.awvalid <= 1;
    else vif.wvalid <= 1;
    repeat (lead) begin
      @(posedge vif.clk);
      if (vif.awready || vif.wready)
        fail($sformatf(
             "write to %s: AWREADY %0d, WREADY %0d with only its %s offered",
             name_of(
                 offset
             ),
             vif.awready,
             vif.wready,
             first
             ));
    end
    vif.awvalid <= 1;
    vif.wvalid  <= 1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (vif.awready != vif.wready)
        fail($sformatf(
             "write to %s: AWREADY %0d and WREADY %0d differ",
             name_of(
                 offset
             ),
             vif.awready,
             vif.wready
             ));
    end while (!(vif.awready && vif.wready) && waited < 100);
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    if (waited >= 100) fail($sformatf("write to %s not taken in 100 cycles", name_of(offset)));
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.bvalid && waited < 300);
    repeat (hold) begin
      @(posedge vif.clk);
      if (!vif.bvalid)
        fail($sformatf("write to %s: BVALID dropped before BREADY", name_of(offset)));
    end
    vif.bready <= 1;
    while (!vif.bvalid && waited < 300) begin
      @(posedge vif.clk);
      waited++;
    end
    @(posedge vif.clk);
    if (!vif.bvalid || int'(vif.bresp) != model_resp || vif.bresp != OKAY)
      fail($sformatf(
           "write to %s with its %s first: BVALID %0d, BRESP %0d, model %0d",
           name_of(
               offset
           ),
           first,
           vif.bvalid,
           vif.bresp,
           model_resp
           ));
    vif.bready <= 0;
    env.axil.write_lock.put();
    config_value[offset] = data & writable[index_of[offset]];
  endtask

  // A read whose data is left waiting for hold cycles.
  task held_read(bit [11:0] offset, int hold);
    virtual ajk_axil_if vif = env.axil.vif;
    int waited = 0;
    env.axil.read_lock.get();
    @(posedge vif.clk);
    vif.arvalid <= 1;
    vif.araddr  <= offset;
    vif.rready  <= 0;
    do @(posedge vif.clk); while (!vif.arready && ++waited < 100);
    vif.arvalid <= 0;
    do @(posedge vif.clk); while (!vif.rvalid && ++waited < 200);
    repeat (hold) begin
      @(posedge vif.clk);
      if (!vif.rvalid) fail($sformatf("read of %s: RVALID dropped before RREADY", name_of(offset)));
    end
    vif.rready <= 1;
    @(posedge vif.clk);
    if (!vif.rvalid || vif.rresp != OKAY || vif.rdata != expected(offset))
      fail($sformatf(
           "held read of %s: RVALID %0d, 0x%08x resp %0d, expected 0x%08x",
           name_of(
               offset
           ),
           vif.rvalid,
           vif.rdata,
           vif.rresp,
           expected(
               offset
           )
           ));
    vif.rready <= 0;
    env.axil.read_lock.put();
  endtask

  // A second write offered while the first one's response waits must not be taken before that
  // response is, because the slave handles one write at a time. Both land.
  task write_behind_response(bit [11:0] first, bit [31:0] first_data, bit [11:0] second,
                             bit [31:0] second_data, int hold);
    virtual ajk_axil_if vif = env.axil.vif;
    int waited = 0;
    void'(ajk_osd_dpi_reg_write(32'(first), first_data, 32'hF, 1));
    void'(ajk_osd_dpi_reg_write(32'(second), second_data, 32'hF, 1));
    env.axil.write_lock.get();
    @(posedge vif.clk);
    vif.awvalid <= 1;
    vif.awaddr  <= first;
    vif.wvalid  <= 1;
    vif.wdata   <= first_data;
    vif.wstrb   <= 4'hF;
    vif.bready  <= 0;
    do @(posedge vif.clk); while (!(vif.awready && vif.wready) && ++waited < 100);
    vif.awaddr <= second;
    vif.wdata  <= second_data;
    waited = 0;
    do @(posedge vif.clk); while (!vif.bvalid && ++waited < 300);
    repeat (hold) begin
      @(posedge vif.clk);
      if (vif.awready || vif.wready)
        fail($sformatf(
             "a write to %s was taken while the response of a write to %s waited",
             name_of(
                 second
             ),
             name_of(
                 first
             )
             ));
    end
    vif.bready <= 1;
    @(posedge vif.clk);
    if (!vif.bvalid || vif.bresp != OKAY)
      fail($sformatf("write to %s: BVALID %0d, BRESP %0d", name_of(first), vif.bvalid, vif.bresp));
    waited = 0;
    while (!(vif.awvalid && vif.awready) &&
    waited++
    < 100) begin
      if (vif.bvalid && vif.bready) vif.bready <= 0;
      @(posedge vif.clk);
    end
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 1;
    waited = 0;
    do @(posedge vif.clk); while (!vif.bvalid && ++waited < 300);
    if (vif.bresp != OKAY)
      fail($sformatf("write to %s behind another: BRESP %0d", name_of(second), vif.bresp));
    vif.bready <= 0;
    env.axil.write_lock.put();
    config_value[first]  = first_data & writable[index_of[first]];
    config_value[second] = second_data & writable[index_of[second]];
  endtask

  // The same for reads: a second read waits until the first one's data is taken.
  task read_behind_data(bit [11:0] first, bit [11:0] second, int hold);
    virtual ajk_axil_if vif = env.axil.vif;
    int waited = 0;
    bit [31:0] first_data;
    env.axil.read_lock.get();
    @(posedge vif.clk);
    vif.arvalid <= 1;
    vif.araddr  <= first;
    vif.rready  <= 0;
    do @(posedge vif.clk); while (!vif.arready && ++waited < 100);
    vif.araddr <= second;
    waited = 0;
    do @(posedge vif.clk); while (!vif.rvalid && ++waited < 300);
    repeat (hold) begin
      @(posedge vif.clk);
      if (vif.arready)
        fail($sformatf(
             "a read of %s was taken while the data of a read of %s waited",
             name_of(
                 second
             ),
             name_of(
                 first
             )
             ));
    end
    vif.rready <= 1;
    @(posedge vif.clk);
    first_data = vif.rdata;
    if (!vif.rvalid || first_data != expected(first))
      fail($sformatf(
           "read of %s: 0x%08x, expected 0x%08x", name_of(first), first_data, expected(first)));
    waited = 0;
    while (!(vif.arvalid && vif.arready) && waited++ < 100) @(posedge vif.clk);
    vif.arvalid <= 0;
    waited = 0;
    do @(posedge vif.clk); while (!vif.rvalid && ++waited < 300);
    if (vif.rdata != expected(second) || vif.rresp != OKAY)
      fail($sformatf(
           "read of %s behind another: 0x%08x resp %0d, expected 0x%08x",
           name_of(
               second
           ),
           vif.rdata,
           vif.rresp,
           expected(
               second
           )
           ));
    vif.rready <= 0;
    env.axil.read_lock.put();
  endtask

  virtual task body();
    // FIRST CYCLE AFTER RESET
    env.axil.max_delay = 0;
    fork
      read_expect(OFFSET_STATUS, STATUS_IDLE, OKAY, "in the first cycle after reset");
      read_offered_first("STATUS");
    join
    env.axil.max_delay = 2;

    // RESET VALUES
    check_map("after reset");

    // EVERY WORD OFFSET
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (!mapped(12'(offset)))
        read_expect(12'(offset), 0, SLVERR, "of an offset that maps no register");
    end
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (!mapped(12'(offset)))
        write_expect(12'(offset), $urandom, SLVERR, "to an offset that maps no register");
    end
    check_map("after writes to offsets that map no register");

    // UNALIGNED OFFSETS
    // CTRL's neighbours get ENABLE or FLUSH, which would show as a commit code or an error.
    foreach (offsets[n]) begin
      for (int b = 1; b < 4; b++) begin
        bit [11:0] offset = offsets[n] + 12'(b);
        bit [31:0] data = (access[n] == CONTROL) ? 32'(b) : ($urandom | 32'h1);
        read_expect(offset, 0, SLVERR, $sformatf("of %s + %0d", names[n], b));
        write_expect(offset, data, SLVERR, $sformatf("to %s + %0d", names[n], b));
      end
    end
    check_map("after accesses to unaligned offsets");

    // FIELDS OF EVERY CONFIG REGISTER
    foreach (offsets[n]) begin
      if (access[n] != CONFIG) continue;
      for (int b = 0; b < 32; b++) begin
        write_expect(offsets[n], 32'h1 << b, OKAY, "with one bit set");
        read_expect(offsets[n], expected(offsets[n]), OKAY, $sformatf("after a write of bit %0d", b
                    ));
      end
      write_expect(offsets[n], 32'hFFFF_FFFF, OKAY, "with every bit set");
      read_expect(offsets[n], writable[n], OKAY, "after a write of every bit");
      write_expect(offsets[n], 32'h0, OKAY, "of zero");
      read_expect(offsets[n], 32'h0, OKAY, "after a write of zero");
    end

    // Nonzero contents everywhere, so that a refused write that changes a field shows.
    foreach (offsets[n]) begin
      if (access[n] == CONFIG)
        write_expect(offsets[n], $urandom | 32'h0000_0101, OKAY, "with random bits");
    end
    check_map("after random writes");

    // READ-ONLY REGISTERS
    foreach (offsets[n]) begin
      if (access[n] != READ_ONLY) continue;
      write_expect(offsets[n], 32'hFFFF_FFFF, SLVERR, "to a read-only register");
      write_expect(offsets[n], $urandom, SLVERR, "to a read-only register");
      write_expect(offsets[n], 32'h0, SLVERR, "to a read-only register");
    end
    check_map("after writes to read-only registers");

    // PARTIAL STROBES
    // CTRL gets ENABLE and FLUSH in turn, every other register the inverse of its contents.
    foreach (offsets[n]) begin
      for (int strb = 0; strb < 15; strb++) begin
        bit [31:0] data = (access[n] == CONTROL) ? 32'(1 + strb % 2) : ~expected(offsets[n]);
        write_expect(offsets[n], data, SLVERR, "with a partial strobe", 1, 4'(strb));
      end
    end
    for (int strb = 0; strb < 15; strb++)
      write_expect(12'h3F0, $urandom, SLVERR, "to an offset that maps no register", 1, 4'(strb));
    check_map("after writes with partial strobes");

    // CTRL BITS OTHER THAN ENABLE AND FLUSH
    write_expect(OFFSET_CTRL, 32'hFFFF_FFFC, OKAY, "with only unused bits set");
    check_map("after a CTRL write of unused bits");

    // WRITE HANDSHAKE AND HELD RESPONSES
    split_write(OFFSET_COST + 12'h4, 32'h0000_00A5, 1, 6, 5);
    split_write(OFFSET_SEARCH, 32'hFFFF_E0C3, 0, 6, 12);
    split_write(OFFSET_SLOT + 12'h64, 32'h0000_0B73, 1, 1, 0);
    held_read(OFFSET_COST + 12'h4, 9);
    held_read(OFFSET_ID, 3);
    write_behind_response(OFFSET_COST + 12'h8, 32'h0000_003C, OFFSET_MODE, 32'h0, 7);
    read_behind_data(OFFSET_SEARCH, OFFSET_CAPACITY, 7);
    check_map("after writes with split channels and accesses behind waiting responses");

    // A READ AND A WRITE OF DIFFERENT REGISTERS TOGETHER
    for (int n = 0; n < 6; n++) begin
      bit [11:0] target = OFFSET_COST + 12'(4 * $urandom_range(7, 0));
      bit [11:0] other = OFFSET_SLOT + 12'(4 * $urandom_range(31, 0));
      bit [31:0] value = $urandom;
      bit [31:0] want = expected(other);
      fork
        write_expect(target, value, OKAY, "beside a read of another register");
        read_expect(other, want, OKAY, "beside a write of another register");
      join
    end
    check_map("after reads beside writes");

    // RESET CLEARS EVERY WRITABLE REGISTER
    env.reset();
    clear_expected();
    env.axil.max_delay = 0;
    fork
      read_expect(OFFSET_GEOMETRY, 32'h0, OKAY, "in the first cycle after the second reset");
      read_offered_first("GEOMETRY");
    join
    env.axil.max_delay = 2;
    check_map("after a reset that follows writes");
  endtask
endclass

// CTRL and STATUS through failed and good commits, a job in the core with ENABLE set and clear,
// the counters in numbers, and a reset that clears ERROR and the counters.
class ajk_osd_test_spec_ctrl_rules extends ajk_osd_spec_test;
  function new(ajk_osd_env env);
    super.new("spec_ctrl_rules", env);
  endfunction

  virtual task body();
    ajk_osd_config cfg = full_search(max_code("spec_code"));
    ajk_osd_config bad_search = config_of(cfg.code, env.max_singles + 1, 0);
    ajk_osd_config no_force = full_search(cfg.code, 0);
    ajk_osd_packet synds[$];
    ajk_osd_packet softs[$];
    ajk_osd_packet record;

    // FAILED COMMIT AFTER RESET: the zero geometry breaks the LIFT rule
    commit_expect(SLVERR, "of the reset configuration");
    want_status = status_of(0, 1, 0, CODE_LIFT);
    check_map("after a failed commit");

    // ERROR STAYS THROUGH OTHER WRITES AND A FLUSH
    write_expect(OFFSET_COST + 12'hC, 32'h5A, OKAY, "after a failed commit");
    write_expect(OFFSET_CTRL, 32'h0, OKAY, "of zero after a failed commit");
    env.flush("of an idle block after a failed commit");
    check_map("after writes and a flush that follow a failed commit");

    // A LATER FAILURE REPLACES THE CODE
    bad_search.name = "spec_bad_search";
    write_image(bad_search);
    commit_expect(SLVERR, "with K above the build's largest");
    want_status = status_of(0, 1, 0, CODE_SEARCH);
    check_map("after a commit that broke the SEARCH rule");

    // ENABLE 0 TO 1 WHILE NOT IDLE: a record is partly received
    begin
      int values[$];
      soft_values(cfg, random_error(cfg, 40_000), values);
      record = env.soft_record(cfg, values, env.new_tag());
    end
    fork
      env.send_packet(record, 0, 1);
    join_none
    while (record.first_beat_cycle == 0) env.wait_cycles(1);
    env.wait_cycles(4);
    want_status = status_of(0, 0, 0, CODE_SEARCH);
    check_status("with a record partly received after a failed commit");
    commit_expect(SLVERR, "while a record is partly received", 0);
    write_expect(OFFSET_COST, 32'h33, SLVERR, "while a record is partly received", 0);
    write_expect(OFFSET_MODE, 32'h0, SLVERR, "while a record is partly received", 0);
    check_map("after refused writes while a record is partly received");

    // the record completes and is retired at once, as the block is disabled
    env.soft_in.release_hold = 1;
    while (!record.sent) env.wait_cycles(1);
    env.wait_drained();
    env.wait_idle("after the lone record");
    want_status = status_of(0, 1, 0, CODE_SEARCH);
    want_count  = '{0, 1, 1, 0};
    check_map("after the lone record was retired");
    if (results_with_error(0, AJK_OSD_JOB_UNPAIRED_SOFT) != 1)
      fail("the record taken while disabled was not retired with UNPAIRED_SOFT");

    // A GOOD COMMIT CLEARS ERROR
    commit_config(cfg);
    check_map("after a good commit");
    write_expect(OFFSET_CTRL, 32'h1, OKAY, "with ENABLE already set");
    write_expect(OFFSET_CTRL, 32'hFFFF_FFFD, OKAY, "with ENABLE and unused bits set");
    check_map("after CTRL writes with ENABLE already set");

    // A JOB IN THE CORE: three jobs behind a held result stream
    env.res_mon.hold = 1;
    for (int n = 0; n < 3; n++) add_random_job(cfg, 40_000, synds, softs);
    fork
      env.send_streams(synds, softs);
    join_none
    while (!softs[2].taken) env.wait_cycles(1);
    env.wait_cycles((env.max_rows >= 72) ? 4_000 : 1_500);
    want_status = status_of(1, 0, 1, 0);
    check_status("with a job in the core behind held results");
    write_expect(OFFSET_CTRL, 32'h1, OKAY, "with ENABLE already set and a job in the core", 0);
    write_expect(OFFSET_COST + 12'h4, 32'h77, SLVERR, "while enabled and busy", 0);
    write_expect(OFFSET_MODE, 32'h0, SLVERR, "while enabled and busy", 0);
    want_count = '{3, 4, 1, 0};
    check_status("after writes while enabled and busy");

    // ENABLE cleared with the job in the core
    write_expect(OFFSET_CTRL, 32'h0, OKAY, "to clear ENABLE with a job in the core", 0);
    want_ctrl   = 32'h0;
    want_status = status_of(0, 0, 1, 0);
    check_status("after ENABLE was cleared with a job in the core");
    write_expect(OFFSET_COST + 12'h4, 32'h77, SLVERR, "while disabled and busy", 0);
    write_expect(OFFSET_MODE, 32'h0, SLVERR, "while disabled and busy", 0);
    write_expect(OFFSET_GEOMETRY, 32'h0000_1111, SLVERR, "while disabled and busy", 0);
    commit_expect(SLVERR, "while disabled and busy", 0);
    check_map("after refused writes while disabled and busy");
    env.res_mon.hold = 0;
    env.wait_drained();
    env.wait_idle("after the held jobs");
    want_status = status_of(0, 1, 0, 0);
    want_count  = '{3, 4, 4, 0};
    check_map("after the held jobs");

    // COUNTERS WITH A BYPASS AND AN ERROR RESULT
    // Soft values with no flipped sign make the hard decision the error, which satisfies the
    // syndrome, so the job is bypassed without FORCE. The long packet's result has OSD = 0 and
    // ERROR set, which BYP_COUNT leaves out.
    commit_config(no_force);
    synds.delete();
    softs.delete();
    add_random_job(no_force, 60_000, synds, softs, 0);
    begin
      ajk_cols_t err = random_error(no_force, 60_000);
      int values[$];
      soft_values(no_force, err, values, 2047, 0);
      add_job(no_force, no_force.code.syndrome_of(err), values, synds, softs, AJK_JOB_LONG);
    end
    run(synds, softs);
    want_count = '{5, 6, 6, 1};
    check_map("after a bypassed job and a SYND_LONG result");

    // RESET CLEARS ERROR AND THE COUNTERS
    write_expect(OFFSET_CTRL, 32'h0, OKAY, "to clear ENABLE");
    env.wait_idle("after the bypassed job");
    write_expect(OFFSET_GEOMETRY, 32'h0, OKAY, "of zero");
    commit_expect(SLVERR, "of a zero geometry");
    want_ctrl   = 32'h0;
    want_status = status_of(0, 1, 0, CODE_LIFT);
    check_map("after a failed commit with traffic behind it");
    env.reset();
    clear_expected();
    check_map("after a reset that follows a failed commit and traffic");
  endtask
endclass

// Reset against register accesses: inputs offered through reset, a write and a read cut before
// their responses, a lone address or data beat, and a commit cut by reset after a failed one.
class ajk_osd_test_spec_reset_access extends ajk_osd_spec_test;
  function new(ajk_osd_env env);
    super.new("spec_reset_access", env);
  endfunction

  // No ready or valid output while rst_n is low.
  task watch_quiet(ref bit stop);
    while (!stop) begin
      @(posedge env.clk_if.clk);
      if (env.clk_if.rst_n) continue;
      if (env.axil.vif.awready || env.axil.vif.wready || env.axil.vif.bvalid ||
          env.axil.vif.arready || env.axil.vif.rvalid || env.synd.vif.tready ||
          env.soft_in.vif.tready || env.res_mon.vif.tvalid)
        fail("a ready or valid output is high while rst_n is low");
    end
  endtask

  // Waits up to limit cycles for a response on the channel; returns whether one came.
  task response_seen(bit write, int limit, output bit seen);
    virtual ajk_axil_if vif = env.axil.vif;
    seen = 0;
    repeat (limit) begin
      @(posedge vif.clk);
      if (write ? vif.bvalid : vif.rvalid) seen = 1;
    end
  endtask

  // Drives a write, and returns once AWREADY and WREADY were seen; BREADY stays low.
  task take_write(bit [11:0] offset, bit [31:0] data);
    virtual ajk_axil_if vif = env.axil.vif;
    int waited = 0;
    vif.awvalid <= 1;
    vif.awaddr  <= offset;
    vif.wvalid  <= 1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.bready  <= 0;
    do @(posedge vif.clk); while (!(vif.awready && vif.wready) && ++waited < 100);
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    if (waited >= 100) fail($sformatf("write to %s not taken", name_of(offset)));
  endtask

  task release_and_check(string when);
    bit seen;
    env.reset_release($urandom_range(5, 2));
    env.axil.vif.bready <= 1;
    env.axil.vif.rready <= 1;
    response_seen(1, 40, seen);
    if (seen) fail($sformatf("a write response came after reset %s", when));
    @(negedge env.clk_if.clk);
    env.axil.idle();
    clear_expected();
    check_map($sformatf("after reset %s", when));
  endtask

  virtual task body();
    virtual ajk_axil_if vif = env.axil.vif;
    bit stop = 0;
    bit seen;
    int waited;
    fork
      watch_quiet(stop);
    join_none

    // EVERY INPUT OFFERED THROUGH RESET
    // The streams are withdrawn in the cycle rst_n rises, before the logic leaves reset, so
    // that no beat is taken. The write and the read stay offered and are handled normally.
    env.reset_assert();
    void'(ajk_osd_dpi_reg_write(32'(OFFSET_COST + 12'h4), 32'h5A, 32'hF, 1));
    vif.awvalid = 1;
    vif.awaddr = OFFSET_COST + 12'h4;
    vif.wvalid = 1;
    vif.wdata = 32'h0000_005A;
    vif.wstrb = 4'hF;
    vif.bready = 1;
    vif.arvalid = 1;
    vif.araddr = OFFSET_ID;
    vif.rready = 1;
    env.synd.vif.tvalid = 1;
    env.synd.vif.tlast = 1;
    env.synd.vif.tuser = env.new_tag();
    env.soft_in.vif.tvalid = 1;
    env.soft_in.vif.tuser = env.new_tag();
    repeat (4) @(negedge env.clk_if.clk);
    env.clk_if.rst_n = 1;
    env.synd.idle();
    env.soft_in.idle();
    begin
      bit write_done = 0;
      bit read_done = 0;
      waited = 0;
      while (!(write_done && read_done) && waited < 100) begin
        @(posedge vif.clk);
        waited++;
        if (vif.awvalid && vif.awready) vif.awvalid <= 0;
        if (vif.wvalid && vif.wready) vif.wvalid <= 0;
        if (vif.arvalid && vif.arready) vif.arvalid <= 0;
        if (vif.bvalid && vif.bready) begin
          write_done = 1;
          if (vif.bresp != OKAY)
            fail($sformatf("write offered through reset answered %0d", vif.bresp));
        end
        if (vif.rvalid && vif.rready) begin
          read_done = 1;
          if (vif.rresp != OKAY || vif.rdata != ID_VALUE)
            fail($sformatf("ID read offered through reset: 0x%08x resp %0d", vif.rdata, vif.rresp));
        end
      end
      if (!(write_done && read_done))
        fail($sformatf(
             "accesses offered through reset: write answered %0d, read answered %0d",
             write_done,
             read_done
             ));
    end
    @(negedge vif.clk);
    env.axil.idle();
    config_value[OFFSET_COST+12'h4] = 32'h5A;
    check_map("after accesses offered through reset");
    if (env.sb.synd_taken != 0 || env.sb.soft_taken != 0)
      fail("a stream beat offered during reset was taken");

    // WRITE TAKEN, RESET BEFORE ITS RESPONSE IS TAKEN
    take_write(OFFSET_COST + 12'h8, 32'hA5);
    env.reset_assert();
    release_and_check("cut a write before its response was offered");
    take_write(OFFSET_SEARCH, 32'h0000_0304);
    waited = 0;
    while (!vif.bvalid && waited++ < 50) @(posedge vif.clk);
    if (!vif.bvalid) fail("the SEARCH write was not answered in 50 cycles");
    env.reset_assert();
    release_and_check("cut a write while its response was offered");

    // READ TAKEN, RESET BEFORE ITS RESPONSE
    vif.arvalid <= 1;
    vif.araddr  <= OFFSET_CAPACITY;
    vif.rready  <= 0;
    waited = 0;
    do @(posedge vif.clk); while (!vif.arready && ++waited < 100);
    vif.arvalid <= 0;
    env.reset_assert();
    env.reset_release($urandom_range(5, 2));
    vif.rready <= 1;
    response_seen(0, 40, seen);
    if (seen) fail("a read response came after reset cut the read");
    @(negedge vif.clk);
    env.axil.idle();

    // LONE ADDRESS OR DATA AT RESET: the first write after reset is its own
    for (int lone = 0; lone < 2; lone++) begin
      bit [11:0] first_offset = OFFSET_COST + 12'(lone ? 12'h10 : 12'h14);
      bit [31:0] first_data = lone ? 32'h33 : 32'h77;
      if (lone) begin
        vif.wvalid <= 1;
        vif.wdata  <= 32'h99;
        vif.wstrb  <= 4'hF;
      end else begin
        vif.awvalid <= 1;
        vif.awaddr  <= OFFSET_COST + 12'h18;
      end
      repeat (5) @(posedge vif.clk);
      env.reset_assert();
      env.axil.idle();
      env.reset_release($urandom_range(5, 2));
      clear_expected();
      env.axil.max_delay = 0;
      write_expect(first_offset, first_data, OKAY, "as the first write after reset");
      env.axil.max_delay = 2;
      check_map($sformatf("after a lone %s at reset", lone ? "data beat" : "address"));
    end

    // COMMIT CUT BY RESET AFTER A FAILED COMMIT
    // ERROR must read 0 after the reset although the earlier commit failed.
    begin
      ajk_osd_config cfg = full_search(max_code("spec_reset_code"));
      bit answered;
      commit_expect(SLVERR, "of the zero geometry");
      want_status = status_of(0, 1, 0, CODE_LIFT);
      check_status("after a failed commit");
      write_image(cfg);
      take_write(OFFSET_CTRL, 32'h1);
      answered = vif.bvalid;
      env.reset_assert();
      $display("[%0d] reset one cycle into a commit, response %0s", env.cycle(),
               answered ? "already offered" : "not yet offered");
      release_and_check("cut a commit");
    end

    // ASYNCHRONOUS ASSERTION
    // rst_n falls just after a rising edge, with a result offered and a syndrome packet half
    // taken, and every ready and valid output must be 0 by the falling edge.
    begin
      ajk_osd_config cfg = full_search(max_code("spec_async_code"));
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      bit [7:0] at_edge;
      bit [7:0] half_cycle;
      env.program_ok(cfg);
      env.res_mon.hold = 1;
      for (int n = 0; n < 2; n++) add_random_job(cfg, 40_000, synds, softs);
      env.send_packet(synds[0]);
      env.send_packet(softs[0]);
      env.wait_cycles(1_000);
      fork
        env.send_packet(synds[1], 0, 1);
      join_none
      while (synds[1].first_beat_cycle == 0) env.wait_cycles(1);
      env.wait_cycles(3);
      @(posedge env.clk_if.clk);
      at_edge = outputs();
      env.clk_if.rst_n = 0;
      @(negedge env.clk_if.clk);
      half_cycle = outputs();
      $display("[%0d] ready and valid outputs 0b%08b before rst_n fell, 0b%08b half a cycle later",
               env.cycle(), at_edge, half_cycle);
      if (!at_edge[7] || !at_edge[5])
        fail("the case was not reached: no result offered or no beat ready");
      if (half_cycle != 0)
        fail($sformatf("outputs 0b%08b still high half a cycle after rst_n fell", half_cycle));
      env.reset_assert();
      env.recover();
      env.reset_release($urandom_range(5, 2));
      env.res_mon.hold = 0;
      clear_expected();
      check_map("after an asynchronous reset in traffic");
    end

    stop = 1;
    env.wait_cycles(2);
  endtask

  // res tvalid, soft tready, synd tready, rvalid, arready, bvalid, wready, awready
  function bit [7:0] outputs();
    return {
      env.res_mon.vif.tvalid,
      env.soft_in.vif.tready,
      env.synd.vif.tready,
      env.axil.vif.rvalid,
      env.axil.vif.arready,
      env.axil.vif.bvalid,
      env.axil.vif.wready,
      env.axil.vif.awready
    };
  endfunction
endclass
