// Chained test: the decoder feeding the post-processor, each checked against its own model.

`timescale 1ns / 1ps

module tb_chain;
  `include "ajk_defs.vh"
  `include "ajk_osd_defs.vh"
  `include "ajk_dpi.svh"
  `include "ajk_osd_dpi.svh"

  localparam integer LANES = 121;
  localparam integer CLU_ENGINES = 3;
  localparam integer MAX_ROWS = AJK_OSD_MAX_ROWS;
  localparam integer MAX_COLS = AJK_OSD_MAX_COLS;
  localparam integer MAX_SINGLES = AJK_OSD_MAX_SINGLES;
  localparam integer MAX_LAMBDA = AJK_OSD_MAX_LAMBDA;
  localparam integer WATCHDOG = 400_000;  // cycles for the whole run
  localparam integer DRAIN_LIMIT = 40_000;  // cycles for both blocks to drain
  localparam integer CODE_WIDE = 0;  // a 12 x 6 code with its syndrome-error columns
  localparam integer CODE_SMALL = 1;  // lift 1
  localparam bit [1:0] RESP_LOST = 2'd3;

  string case_path[2] = '{"dv/tests/cases/gross_144.case", "dv/tests/cases/lift1_surface5.case"};

  // CLOCK AND RESETS
  logic clk = 1'b0;
  longint unsigned cycle = 0;

  always #0.87 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  ajk_clk_if dec_clk_if (.clk(clk));
  ajk_clk_if osd_clk_if (.clk(clk));

  ajk_axil_if dec_axil (
      .clk  (clk),
      .rst_n(dec_clk_if.rst_n)
  );
  ajk_axil_if osd_axil (
      .clk  (clk),
      .rst_n(osd_clk_if.rst_n)
  );
  ajk_axis_if src (
      .clk  (clk),
      .rst_n(1'b1)
  );
  ajk_axis_if dec_synd (
      .clk  (clk),
      .rst_n(dec_clk_if.rst_n)
  );
  ajk_axis_if osd_synd (
      .clk  (clk),
      .rst_n(osd_clk_if.rst_n)
  );
  ajk_axis_if dec_res (
      .clk  (clk),
      .rst_n(dec_clk_if.rst_n)
  );
  ajk_axis_if soft_link (
      .clk  (clk),
      .rst_n(dec_clk_if.rst_n)
  );
  ajk_axis_if osd_res (
      .clk  (clk),
      .rst_n(osd_clk_if.rst_n)
  );

  // DECODER
  ajk_top #(
      .LANES             (LANES),
      .CLUSTER_ENABLE    (1),
      .SOFT_OUTPUT_ENABLE(1),
      .CLU_ENGINES       (CLU_ENGINES)
  ) u_dec (
      .clk               (clk),
      .rst_n             (dec_clk_if.rst_n),
      .s_axil_awvalid    (dec_axil.awvalid),
      .s_axil_awready    (dec_axil.awready),
      .s_axil_awaddr     (dec_axil.awaddr),
      .s_axil_awprot     (dec_axil.awprot),
      .s_axil_wvalid     (dec_axil.wvalid),
      .s_axil_wready     (dec_axil.wready),
      .s_axil_wdata      (dec_axil.wdata),
      .s_axil_wstrb      (dec_axil.wstrb),
      .s_axil_bvalid     (dec_axil.bvalid),
      .s_axil_bready     (dec_axil.bready),
      .s_axil_bresp      (dec_axil.bresp),
      .s_axil_arvalid    (dec_axil.arvalid),
      .s_axil_arready    (dec_axil.arready),
      .s_axil_araddr     (dec_axil.araddr),
      .s_axil_arprot     (dec_axil.arprot),
      .s_axil_rvalid     (dec_axil.rvalid),
      .s_axil_rready     (dec_axil.rready),
      .s_axil_rdata      (dec_axil.rdata),
      .s_axil_rresp      (dec_axil.rresp),
      .s_axis_synd_tvalid(dec_synd.tvalid),
      .s_axis_synd_tready(dec_synd.tready),
      .s_axis_synd_tdata (dec_synd.tdata),
      .s_axis_synd_tuser (dec_synd.tuser),
      .s_axis_synd_tlast (dec_synd.tlast),
      .m_axis_res_tvalid (dec_res.tvalid),
      .m_axis_res_tready (dec_res.tready),
      .m_axis_res_tdata  (dec_res.tdata),
      .m_axis_res_tuser  (dec_res.tuser),
      .m_axis_res_tlast  (dec_res.tlast),
      .m_axis_soft_tvalid(soft_link.tvalid),
      .m_axis_soft_tready(soft_link.tready),
      .m_axis_soft_tdata (soft_link.tdata),
      .m_axis_soft_tuser (soft_link.tuser),
      .m_axis_soft_tlast (soft_link.tlast)
  );

  // POST-PROCESSOR
  ajk_osd_top #(
      .MAX_ROWS   (MAX_ROWS),
      .MAX_COLS   (MAX_COLS),
      .MAX_SINGLES(MAX_SINGLES),
      .MAX_LAMBDA (MAX_LAMBDA)
  ) u_osd (
      .clk               (clk),
      .rst_n             (osd_clk_if.rst_n),
      .s_axil_awvalid    (osd_axil.awvalid),
      .s_axil_awready    (osd_axil.awready),
      .s_axil_awaddr     (osd_axil.awaddr),
      .s_axil_awprot     (osd_axil.awprot),
      .s_axil_wvalid     (osd_axil.wvalid),
      .s_axil_wready     (osd_axil.wready),
      .s_axil_wdata      (osd_axil.wdata),
      .s_axil_wstrb      (osd_axil.wstrb),
      .s_axil_bvalid     (osd_axil.bvalid),
      .s_axil_bready     (osd_axil.bready),
      .s_axil_bresp      (osd_axil.bresp),
      .s_axil_arvalid    (osd_axil.arvalid),
      .s_axil_arready    (osd_axil.arready),
      .s_axil_araddr     (osd_axil.araddr),
      .s_axil_arprot     (osd_axil.arprot),
      .s_axil_rvalid     (osd_axil.rvalid),
      .s_axil_rready     (osd_axil.rready),
      .s_axil_rdata      (osd_axil.rdata),
      .s_axil_rresp      (osd_axil.rresp),
      .s_axis_synd_tvalid(osd_synd.tvalid),
      .s_axis_synd_tready(osd_synd.tready),
      .s_axis_synd_tdata (osd_synd.tdata),
      .s_axis_synd_tuser (osd_synd.tuser),
      .s_axis_synd_tlast (osd_synd.tlast),
      .s_axis_soft_tvalid(soft_link.tvalid),
      .s_axis_soft_tready(soft_link.tready),
      .s_axis_soft_tdata (soft_link.tdata),
      .s_axis_soft_tuser (soft_link.tuser),
      .s_axis_soft_tlast (soft_link.tlast),
      .m_axis_res_tvalid (osd_res.tvalid),
      .m_axis_res_tready (osd_res.tready),
      .m_axis_res_tdata  (osd_res.tdata),
      .m_axis_res_tuser  (osd_res.tuser),
      .m_axis_res_tlast  (osd_res.tlast)
  );

  // PORT RULES OF THE DECODER
  ajk_tb_port_checker #(
      .SOFT_OUTPUT_ENABLE(1)
  ) u_dec_port_checker (
      .clk        (clk),
      .rst_n      (dec_clk_if.rst_n),
      .awvalid    (dec_axil.awvalid),
      .awready    (dec_axil.awready),
      .wvalid     (dec_axil.wvalid),
      .wready     (dec_axil.wready),
      .bvalid     (dec_axil.bvalid),
      .bready     (dec_axil.bready),
      .bresp      (dec_axil.bresp),
      .arvalid    (dec_axil.arvalid),
      .arready    (dec_axil.arready),
      .rvalid     (dec_axil.rvalid),
      .rready     (dec_axil.rready),
      .rdata      (dec_axil.rdata),
      .rresp      (dec_axil.rresp),
      .synd_tvalid(dec_synd.tvalid),
      .synd_tready(dec_synd.tready),
      .res_tvalid (dec_res.tvalid),
      .res_tready (dec_res.tready),
      .res_tdata  (dec_res.tdata),
      .res_tuser  (dec_res.tuser),
      .res_tlast  (dec_res.tlast),
      .soft_tvalid(soft_link.tvalid),
      .soft_tready(soft_link.tready),
      .soft_tdata (soft_link.tdata),
      .soft_tuser (soft_link.tuser),
      .soft_tlast (soft_link.tlast)
  );

  // BROADCASTER
  // Each output takes the current beat once, and the post-processor gets the
  // first beat of a packet only after the decoder has taken it. A block in
  // reset drops the rest of a packet that is under way for it, and the other
  // block still gets all of it. A packet that no block has taken a beat of
  // waits while the decoder is in reset, and no packet is offered while
  // either block is in reset. So the decoder loses at most three jobs whose
  // packets the post-processor holds, and its FIFO keeps room for the packet
  // whose record retires them.
  localparam integer DEC = 0;
  localparam integer OSD = 1;

  logic [1:0] bc_taken;  // the output has taken the current beat
  logic [1:0] bc_drop;  // the output drops the rest of the current packet
  logic       bc_offered;  // the current packet's first beat has been offered
  logic       bc_under_way;  // a beat of the current packet has been taken
  logic       bc_hold;
  logic [1:0] bc_sink_reset;
  logic [1:0] bc_valid;
  logic [1:0] bc_ready;
  logic [1:0] bc_fire;
  logic [1:0] bc_done;

  assign bc_sink_reset = {!osd_clk_if.rst_n, !dec_clk_if.rst_n};
  assign bc_ready = {osd_synd.tready, dec_synd.tready};
  assign bc_hold = !bc_offered && (bc_sink_reset != 2'b00);

  always_comb begin
    bc_valid[DEC] = src.tvalid && !bc_hold && !bc_taken[DEC] && !bc_drop[DEC] && !bc_sink_reset[DEC];
    bc_valid[OSD] = src.tvalid && !bc_hold && !bc_taken[OSD] && !bc_drop[OSD] && !bc_sink_reset[OSD] &&
        (bc_under_way || bc_taken[DEC] || bc_drop[DEC]);
    bc_fire = bc_valid & bc_ready;
    bc_done[DEC] = !bc_hold && (bc_taken[DEC] || bc_drop[DEC] || bc_fire[DEC] ||
                                (bc_sink_reset[DEC] && bc_under_way));
    bc_done[OSD] = !bc_hold && (bc_taken[OSD] || bc_drop[OSD] || bc_fire[OSD] || bc_sink_reset[OSD]);
  end

  assign src.tready      = src.tvalid && (&bc_done);
  assign dec_synd.tvalid = bc_valid[DEC];
  assign osd_synd.tvalid = bc_valid[OSD];
  assign dec_synd.tdata  = src.tdata;
  assign osd_synd.tdata  = src.tdata;
  assign dec_synd.tuser  = src.tuser;
  assign osd_synd.tuser  = src.tuser;
  assign dec_synd.tlast  = src.tlast;
  assign osd_synd.tlast  = src.tlast;

  always @(posedge clk) begin
    if (bc_sink_reset[DEC] && bc_under_way) bc_drop[DEC] <= 1'b1;
    if (bc_sink_reset[OSD] && (bc_offered || bc_under_way)) bc_drop[OSD] <= 1'b1;
    if (src.tvalid && !bc_hold) bc_offered <= 1'b1;
    if (bc_fire != 2'b00) bc_under_way <= 1'b1;
    if (src.tvalid && src.tready) begin
      bc_taken <= 2'b00;
      if (src.tlast) begin
        bc_drop <= 2'b00;
        bc_offered <= 1'b0;
        bc_under_way <= 1'b0;
      end else begin
        bc_under_way <= 1'b1;
      end
    end else if (src.tvalid) begin
      bc_taken <= bc_taken | bc_fire;
    end
  end

  initial begin
    bc_taken = 2'b00;
    bc_drop = 2'b00;
    bc_offered = 1'b0;
    bc_under_way = 1'b0;
  end

  // RANDOM NUMBERS
  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return rnd_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  // CONFIGURATION
  int code_now;
  int rows;
  int cols;
  bit [31:0] osd_mode;
  bit [31:0] osd_search;
  bit [7:0] osd_cost[8];

  function automatic int synd_beats();
    return (rows + 63) / 64;
  endfunction

  function automatic int soft_beats();
    return (cols + 3) / 4;
  endfunction

  function automatic int corr_beats();
    return (cols + 63) / 64;
  endfunction

  // The offsets of the decoder that the post-processor shares
  function automatic bit shared_offset(bit [11:0] addr);
    return addr == AJK_OSD_REG_GEOMETRY || (addr >= AJK_OSD_REG_ROW_BASE && addr < AJK_OSD_REG_ROW_BASE + 16) ||
        (addr >= AJK_OSD_REG_SLOT_BASE && addr < AJK_OSD_REG_SLOT_BASE + 128);
  endfunction

  // REGISTER ACCESS
  task automatic axil_write(virtual ajk_axil_if bus, bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    bus.awvalid <= 1'b1;
    bus.awaddr  <= addr;
    bus.awprot  <= 3'd0;
    bus.wvalid  <= 1'b1;
    bus.wdata   <= data;
    bus.wstrb   <= 4'hF;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!bus.rst_n) break;
      if (bus.awvalid && bus.awready) begin
        aw_done = 1;
        bus.awvalid <= 1'b0;
      end
      if (bus.wvalid && bus.wready) begin
        w_done = 1;
        bus.wvalid <= 1'b0;
      end
    end
    bus.awvalid <= 1'b0;
    bus.wvalid  <= 1'b0;
    resp = RESP_LOST;
    if (!bus.rst_n) return;
    bus.bready <= 1'b1;
    do @(posedge clk); while (!(bus.bvalid && bus.bready) && bus.rst_n);
    if (bus.rst_n) resp = bus.bresp;
    bus.bready <= 1'b0;
  endtask

  task automatic axil_read(virtual ajk_axil_if bus, bit [11:0] addr, output bit [31:0] data);
    bus.arvalid <= 1'b1;
    bus.araddr  <= addr;
    bus.arprot  <= 3'd0;
    do @(posedge clk); while (!bus.arready && bus.rst_n);
    bus.arvalid <= 1'b0;
    data = '0;
    if (!bus.rst_n) return;
    bus.rready <= 1'b1;
    do @(posedge clk); while (!(bus.rvalid && bus.rready) && bus.rst_n);
    data = bus.rdata;
    bus.rready <= 1'b0;
  endtask

  function automatic void axil_idle(virtual ajk_axil_if bus);
    bus.awvalid = 1'b0;
    bus.awaddr  = '0;
    bus.awprot  = '0;
    bus.wvalid  = 1'b0;
    bus.wdata   = '0;
    bus.wstrb   = '0;
    bus.bready  = 1'b0;
    bus.arvalid = 1'b0;
    bus.araddr  = '0;
    bus.arprot  = '0;
    bus.rready  = 1'b0;
  endfunction

  // POST-PROCESSOR STATE SEEN BY SOFTWARE
  bit              osd_disabled = 1;  // ENABLE of the post-processor is not known to be 1
  int              osd_corr_beats = 0;  // correction beats of its committed configuration
  int              osd_synd_beats = 0;  // syndrome beats of a packet, by the same
  int              osd_soft_beats = 0;  // record beats, by the same
  int              osd_in_expect = 0;  // beats expected of the packet being received
  int              link_osd_expect = 0;  // beats expected of the record being received
  bit              osd_commit_pending = 0;  // the enabling write is under way
  bit              osd_committed = 0;
  longint unsigned last_osd_soft_cycle = 0;  // last record beat it took
  int              osd_refused_writes = 0;
  int              osd_synd_count = 0;  // packets taken or closed since its reset
  int              osd_soft_count = 0;  // records, by the same
  int              osd_res_count = 0;  // results sent, by the same
  bit       [63:0] link_osd_beats[$];
  bit       [ 7:0] link_osd_tag;

  // CHECK COUNTS
  int checks_passed = 0;
  int checks_failed = 0;

  function automatic void fail(string what);
    checks_failed++;
    $error("FAIL at cycle %0d: %s", cycle, what);
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  // Case writes, kept after the model has loaded the case
  bit [11:0] case_addr[$];
  bit [31:0] case_data[$];

  // Loads the code into the decoder model and keeps its register writes
  function automatic void load_code(int code);
    int err;
    ajk_dpi_reset(LANES, 1, 1, CLU_ENGINES);
    err = ajk_dpi_load_case(case_path[code]);
    if (err != 0) fail($sformatf("decoder model refused %s with code %0d", case_path[code], err));
    case_addr.delete();
    case_data.delete();
    for (int n = 0; n < ajk_dpi_case_writes(); n++) begin
      case_addr.push_back(12'(ajk_dpi_case_write_addr(n)));
      case_data.push_back(ajk_dpi_case_write_data(n));
    end
    code_now = code;
    rows = ajk_dpi_checks();
    cols = ajk_dpi_columns();
  endfunction

  task automatic configure_decoder();
    bit [1:0] resp;
    foreach (case_addr[n]) begin
      axil_write(dec_axil, case_addr[n], case_data[n], resp);
      if (resp != 2'd0) fail($sformatf("decoder write 0x%03x answered %0d", case_addr[n], resp));
    end
    axil_write(dec_axil, AJK_REG_CTRL, 32'h1, resp);
    if (resp != 2'd0) fail($sformatf("decoder commit answered %0d", resp));
  endtask

  function automatic void osd_commit_seen();
    if (osd_committed) return;
    osd_committed = 1;
    osd_disabled = 0;
    osd_corr_beats = corr_beats();
    osd_synd_beats = synd_beats();
    osd_soft_beats = soft_beats();
  endfunction

  task automatic configure_osd();
    bit [1:0] resp;
    bit [11:0] addr[$];
    bit [31:0] data[$];
    int model_resp;
    foreach (case_addr[n]) begin
      if (shared_offset(case_addr[n])) begin
        addr.push_back(case_addr[n]);
        data.push_back(case_data[n]);
      end
    end
    addr.push_back(AJK_OSD_REG_MODE);
    data.push_back(osd_mode);
    addr.push_back(AJK_OSD_REG_SEARCH);
    data.push_back(osd_search);
    for (int c = 0; c < 8; c++) begin
      addr.push_back(AJK_OSD_REG_COST_BASE + 12'(4 * c));
      data.push_back(32'(osd_cost[c]));
    end
    ajk_osd_dpi_reset(MAX_ROWS, MAX_COLS, MAX_SINGLES, MAX_LAMBDA);
    osd_committed = 0;
    addr.push_back(AJK_OSD_REG_CTRL);
    data.push_back(32'h1);
    foreach (addr[n]) begin
      osd_commit_pending = (addr[n] == AJK_OSD_REG_CTRL);
      osd_write_retried(addr[n], data[n], resp);
      osd_commit_pending = 0;
      model_resp = ajk_osd_dpi_reg_write(32'(addr[n]), data[n], 32'hF, 1);
      if (resp != 2'(model_resp))
        fail($sformatf("post-processor write 0x%03x answered %0d, model %0d", addr[n], resp, model_resp));
    end
    if (resp == 2'd0) osd_commit_seen();
    if (ajk_osd_dpi_rows() != rows || ajk_osd_dpi_cols() != cols) begin
      fail($sformatf(
           "post-processor model has %0d x %0d, decoder model %0d x %0d",
           ajk_osd_dpi_rows(),
           ajk_osd_dpi_cols(),
           rows,
           cols
           ));
    end
  endtask

  // SYNDROME SOURCE
  typedef struct {
    bit [7:0]  tag;
    bit [63:0] beats[$];
  } packet_t;

  packet_t       src_q            [$];
  int            src_beat = 0;  // beat of the packet on offer
  bit            src_busy = 0;  // a packet is taken from the queue and not yet sent
  int            gap_pct = 10;
  bit      [7:0] next_tag = 8'h10;
  int            jobs_sent = 0;

  // Queues one job: a random error of the given rate gives the syndrome.
  // Unless clean is set, one packet in about twelve is short or long.
  function automatic void queue_job(bit [7:0] tag, int ppm, bit clean);
    packet_t p;
    int beats = synd_beats();
    int pick = clean ? 2 : rnd_range(0, 23);
    bit [63:0] word;
    ajk_dpi_random_error(rnd(), ppm);
    ajk_dpi_syndrome_of_error();
    if (pick == 0 && beats > 1) beats = beats - 1;
    else if (pick == 1) beats = beats + 1;
    for (int k = 0; k < beats; k++) begin
      word = (k < AJK_SYND_BEATS) ? ajk_dpi_get_syndrome(k) : 64'd0;
      for (int b = 0; b < 64; b++) if (64 * k + b >= rows) word[b] = rnd() >> 31;
      p.beats.push_back(word);
    end
    p.tag = tag;
    src_q.push_back(p);
    jobs_sent++;
  endfunction

  function automatic void queue_jobs(int count, int ppm, bit clean = 0);
    for (int n = 0; n < count; n++) begin
      queue_job(next_tag, ppm, clean);
      next_tag++;
    end
  endfunction

  initial begin
    src.tvalid = 1'b0;
    src.tdata  = '0;
    src.tuser  = '0;
    src.tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (src_q.size() != 0) begin
        automatic packet_t p = src_q.pop_front();
        src_busy = 1;
        for (int k = 0; k < p.beats.size(); k++) begin
          while (rnd_range(0, 99) < gap_pct) @(posedge clk);
          src_beat = k;
          src.tvalid <= 1'b1;
          src.tdata  <= p.beats[k];
          src.tuser  <= (k == 0) ? p.tag : 8'(rnd());
          src.tlast  <= (k == p.beats.size() - 1);
          do @(posedge clk); while (!src.tready);
          src.tvalid <= 1'b0;
          src.tdata  <= {rnd(), rnd()};
          src.tlast  <= 1'b0;
        end
        src_busy = 0;
      end
    end
  end

  // DECODER EXPECTATIONS
  typedef struct {
    bit [7:0]  tag;
    bit [63:0] res[$];
    bit [63:0] record[$];
  } dec_job_t;

  dec_job_t dec_res_q[$];
  dec_job_t dec_soft_q[$];
  bit [63:0] soft_model[bit [7:0]][$];  // the decoder model's record of the newest job of a tag
  bit [63:0] dec_in_beats[$];
  bit [7:0] dec_in_tag;

  function automatic void decoder_packet(bit [7:0] tag, bit [63:0] beats[$]);
    dec_job_t j;
    int error = (beats.size() < synd_beats()) ? AJK_JOB_SHORT : (beats.size() > synd_beats()) ? AJK_JOB_LONG : AJK_JOB_OK;
    j.tag = tag;
    if (error != AJK_JOB_OK) begin
      ajk_dpi_packet_error(int'(tag), error);
    end else begin
      ajk_dpi_clear_syndrome();
      for (int k = 0; k < AJK_SYND_BEATS; k++) begin
        bit [63:0] word = (k < beats.size()) ? beats[k] : 64'd0;
        for (int b = 0; b < 64; b++) if (64 * k + b >= rows) word[b] = 1'b0;
        ajk_dpi_set_syndrome(k, word);
      end
      if (ajk_dpi_decode(AJK_MODE_FIXED, int'(tag), -1) != 0)
        fail($sformatf("decoder model refused job 0x%02x", tag));
    end
    for (int k = 0; k < ajk_dpi_res_beats(); k++) j.res.push_back(ajk_dpi_res_beat(k));
    for (int k = 0; k < ajk_dpi_soft_beats(); k++) j.record.push_back(ajk_dpi_soft_beat(k));
    dec_res_q.push_back(j);
    dec_soft_q.push_back(j);
    soft_model[tag] = j.record;
  endfunction

  function automatic void compare_beats(string what, bit [7:0] tag, bit [63:0] got[$], bit [7:0] got_user[$],
                                        bit [63:0] want[$]);
    bit bad = 0;
    if (got.size() != want.size()) begin
      fail($sformatf("%s 0x%02x: %0d beats, expected %0d", what, tag, got.size(), want.size()));
      return;
    end
    foreach (got[k]) begin
      if (got[k] !== want[k]) begin
        fail($sformatf("%s 0x%02x beat %0d: 0x%016x, expected 0x%016x", what, tag, k, got[k], want[k]));
        bad = 1;
      end
      if (got_user[k] !== tag) begin
        fail($sformatf("%s 0x%02x beat %0d: tuser 0x%02x", what, tag, k, got_user[k]));
        bad = 1;
      end
    end
    if (!bad) pass();
  endfunction

  // POST-PROCESSOR EXPECTATIONS
  // Packets and records as the post-processor took them since its reset, and
  // results predicted by the pairing rule, one record at a time.
  typedef struct {
    bit [7:0]  tag;
    int        error;
    bit        alone;  // the block was not enabled when the record was complete
    int        corr;  // correction beats of the committed configuration then
    bit [63:0] beats[$];
  } osd_in_t;

  typedef struct {
    bit [7:0]  tag;
    string     kind;
    bit [63:0] beats[$];
  } osd_exp_t;

  osd_in_t         osd_synd_q             [$];
  osd_in_t         osd_soft_q             [$];
  osd_exp_t        osd_exp_q              [$];
  bit       [63:0] osd_in_beats           [$];
  bit       [ 7:0] osd_in_tag;
  int              unpaired_soft_seen = 0;
  int              unpaired_synd_seen = 0;
  int              short_record_seen = 0;
  bit              flush_pending = 0;  // a flush was written and is not yet in the model
  bit        [7:0] watch_tag;
  bit              watch_decoded = 0;
  int              decoded_seen = 0;
  int              unsolved_seen = 0;
  int              bypassed_seen = 0;

  function automatic osd_exp_t error_result(bit [7:0] tag, bit [2:0] code, string kind, int corr = -1);
    osd_exp_t e;
    e.tag  = tag;
    e.kind = kind;
    e.beats.push_back(64'(tag) | (64'(code) << AJK_OSD_RES_ERR_LSB));
    for (int k = 0; k < ((corr < 0) ? osd_corr_beats : corr); k++) e.beats.push_back(64'd0);
    return e;
  endfunction

  function automatic osd_exp_t decode_result(osd_in_t packet, osd_in_t record);
    osd_exp_t e;
    bit [63:0] values[$];
    e.tag  = packet.tag;
    e.kind = "decoded";
    if (soft_model.exists(record.tag) && soft_model[record.tag].size() == record.beats.size())
      values = soft_model[record.tag];
    else values = record.beats;
    ajk_osd_dpi_job_clear();
    for (int c = 0; c < rows; c++) ajk_osd_dpi_set_syndrome(c, int'(packet.beats[c/64][c%64]));
    for (int q = 0; q < cols; q++) ajk_osd_dpi_set_soft(q, int'($signed(values[q/4][16*(q%4)+:12])));
    ajk_osd_dpi_run();
    e.beats.push_back(ajk_osd_dpi_status(int'(packet.tag)));
    for (int k = 0; k < ajk_osd_dpi_corr_beats(); k++) e.beats.push_back(ajk_osd_dpi_corr_beat(k));
    return e;
  endfunction

  // Decides the oldest record: the pairing rule of the interface. A record
  // that finds the FIFO empty waits for a packet while the block is enabled,
  // and is retired at once while it is disabled, which only a result shows.
  function automatic bit pair_next(bit on_result);
    osd_in_t record;
    int match = -1;
    if (osd_soft_q.size() == 0) return 0;
    if (osd_synd_q.size() == 0) begin
      if (!(on_result && osd_soft_q[0].alone)) return 0;
      record = osd_soft_q.pop_front();
      osd_exp_q.push_back(error_result(record.tag, AJK_OSD_JOB_UNPAIRED_SOFT, "unpaired soft record", record.corr));
      return 1;
    end
    record = osd_soft_q.pop_front();
    foreach (osd_synd_q[n]) begin
      if (match < 0 && osd_synd_q[n].tag == record.tag) match = n;
    end
    if (match < 0) begin
      osd_exp_q.push_back(error_result(record.tag, AJK_OSD_JOB_UNPAIRED_SOFT, "unpaired soft record"));
      return 1;
    end
    for (int n = 0; n < match; n++) begin
      osd_in_t retired = osd_synd_q.pop_front();
      osd_exp_q.push_back(error_result(retired.tag, AJK_OSD_JOB_UNPAIRED_SYND, "unpaired syndrome packet"));
    end
    begin
      osd_in_t packet = osd_synd_q.pop_front();
      if (packet.error == AJK_OSD_PKT_SHORT)
        osd_exp_q.push_back(error_result(packet.tag, AJK_OSD_JOB_SYND_SHORT, "short syndrome"));
      else if (packet.error == AJK_OSD_PKT_LONG)
        osd_exp_q.push_back(error_result(packet.tag, AJK_OSD_JOB_SYND_LONG, "long syndrome"));
      else if (record.error == AJK_OSD_PKT_SHORT)
        osd_exp_q.push_back(error_result(packet.tag, AJK_OSD_JOB_SOFT_SHORT, "short record"));
      else if (record.error == AJK_OSD_PKT_LONG)
        osd_exp_q.push_back(error_result(packet.tag, AJK_OSD_JOB_SOFT_LONG, "long record"));
      else osd_exp_q.push_back(decode_result(packet, record));
    end
    return 1;
  endfunction

  // A flush closes what is partly received as short, pairs what it can and
  // retires the rest, packets first.
  function automatic void flush_model();
    flush_pending = 0;
    if (osd_in_beats.size() != 0) begin
      osd_in_t p;
      p.tag = osd_in_tag;
      p.beats = osd_in_beats;
      p.error = AJK_OSD_PKT_SHORT;
      osd_synd_q.push_back(p);
      osd_synd_count++;
      osd_in_beats.delete();
    end
    if (link_osd_beats.size() != 0) begin
      osd_in_t r;
      r.tag = link_osd_tag;
      r.beats = link_osd_beats;
      r.error = AJK_OSD_PKT_SHORT;
      r.corr = osd_corr_beats;
      osd_soft_q.push_back(r);
      osd_soft_count++;
      link_osd_beats.delete();
    end
    foreach (osd_soft_q[n]) osd_soft_q[n].alone = 1;
    while (pair_next(1)) ;
    while (osd_synd_q.size() != 0) begin
      osd_in_t retired = osd_synd_q.pop_front();
      osd_exp_q.push_back(error_result(retired.tag, AJK_OSD_JOB_UNPAIRED_SYND, "unpaired syndrome packet"));
    end
  endfunction

  function automatic void osd_result(bit [63:0] beats[$], bit [7:0] users[$]);
    osd_exp_t e;
    int failed_before = checks_failed;
    if (osd_exp_q.size() == 0) void'(pair_next(1));
    if (osd_exp_q.size() == 0 && flush_pending) flush_model();
    if (osd_exp_q.size() == 0) begin
      fail($sformatf(
           "post-processor result 0x%02x with no record to decide (%0d records, %0d packets held)",
           beats[0][7:0],
           osd_soft_q.size(),
           osd_synd_q.size()
           ));
      return;
    end
    e = osd_exp_q.pop_front();
    if (beats[0][AJK_OSD_RES_ERR_LSB+:3] != AJK_OSD_JOB_OK)
      $display("post-processor result 0x%02x with error %0d at cycle %0d, expected: %s", beats[0][7:0],
               beats[0][AJK_OSD_RES_ERR_LSB+:3], cycle, e.kind);
    case (beats[0][AJK_OSD_RES_ERR_LSB+:3])
      AJK_OSD_JOB_UNPAIRED_SOFT: unpaired_soft_seen++;
      AJK_OSD_JOB_UNPAIRED_SYND: unpaired_synd_seen++;
      AJK_OSD_JOB_SOFT_SHORT: short_record_seen++;
      AJK_OSD_JOB_OK: begin
        if (beats[0][AJK_OSD_RES_OSD]) decoded_seen++;
        else bypassed_seen++;
        if (beats[0][AJK_OSD_RES_OSD] && !beats[0][AJK_OSD_RES_SOLVED]) unsolved_seen++;
      end
      default: ;
    endcase
    compare_beats($sformatf("post-processor result (%s)", e.kind), e.tag, beats, users, e.beats);
    if (e.tag == watch_tag && e.kind == "decoded" && checks_failed == failed_before) watch_decoded = 1;
  endfunction

  // A disabled post-processor behind a running decoder is not idle while a
  // record comes in or a packet or record waits, and refuses a configuration
  // write then. Such a write is retried, and SLVERR is accepted only while the
  // testbench sees the block hold a packet, a record or an undecided result,
  // or it has taken record beats up to 32 cycles before the write began.
  task automatic osd_write_retried(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    longint unsigned first = cycle;
    do begin
      longint unsigned start = cycle;
      axil_write(osd_axil, addr, data, resp);
      if (resp != 2'd2 || osd_disabled == 0) return;
      if (!(osd_synd_q.size() != 0 || osd_soft_q.size() != 0 || osd_exp_q.size() != 0 ||
            osd_in_beats.size() != 0 || link_osd_beats.size() != 0 || last_osd_soft_cycle + 32 >= start))
        return;
      osd_refused_writes++;
    end while (cycle - first < DRAIN_LIMIT);
  endtask

  // MONITORS
  bit [63:0] dec_res_beats          [$];
  bit [ 7:0] dec_res_users          [$];
  bit [63:0] osd_res_beats          [$];
  bit [ 7:0] osd_res_users          [$];
  bit [63:0] link_dec_beats         [$];
  bit [ 7:0] link_dec_users         [$];
  bit [ 7:0] link_osd_users         [$];
  int        dec_res_ready_pct = 70;
  int        osd_res_ready_pct = 70;
  bit        osd_res_hold = 0;
  int        fifo_full_cycles = 0;

  always @(posedge clk) begin
    // decoder syndrome input
    if (!dec_clk_if.rst_n) begin
      dec_in_beats.delete();
      dec_res_q.delete();
      dec_soft_q.delete();
      dec_res_beats.delete();
      dec_res_users.delete();
      link_dec_beats.delete();
      link_dec_users.delete();
    end else begin
      if (dec_synd.tvalid && dec_synd.tready) begin
        if (dec_in_beats.size() == 0) dec_in_tag = dec_synd.tuser;
        dec_in_beats.push_back(dec_synd.tdata);
        if (dec_synd.tlast) begin
          decoder_packet(dec_in_tag, dec_in_beats);
          dec_in_beats.delete();
        end
      end
      if (dec_res.tvalid && dec_res.tready) begin
        dec_res_beats.push_back(dec_res.tdata);
        dec_res_users.push_back(dec_res.tuser);
        if (dec_res.tlast) begin
          if (dec_res_q.size() == 0) begin
            fail($sformatf("decoder result 0x%02x with no job", dec_res_beats[0][7:0]));
          end else begin
            automatic dec_job_t j = dec_res_q.pop_front();
            compare_beats("decoder result", j.tag, dec_res_beats, dec_res_users, j.res);
          end
          dec_res_beats.delete();
          dec_res_users.delete();
        end
      end
      if (soft_link.tvalid && soft_link.tready) begin
        link_dec_beats.push_back(soft_link.tdata);
        link_dec_users.push_back(soft_link.tuser);
        if (soft_link.tlast) begin
          if (dec_soft_q.size() == 0) begin
            fail("decoder soft record with no job");
          end else begin
            automatic dec_job_t j = dec_soft_q.pop_front();
            compare_beats("decoder soft record", j.tag, link_dec_beats, link_dec_users, j.record);
          end
          link_dec_beats.delete();
          link_dec_users.delete();
        end
      end
    end

    // The commit ends when its response is offered, and the new configuration
    // and ENABLE count from that cycle.
    if (osd_clk_if.rst_n && osd_commit_pending && osd_axil.bvalid && osd_axil.bresp == 2'd0) osd_commit_seen();

    // post-processor inputs and results
    if (!osd_clk_if.rst_n) begin
      osd_in_beats.delete();
      osd_synd_q.delete();
      osd_soft_q.delete();
      osd_exp_q.delete();
      osd_res_beats.delete();
      osd_res_users.delete();
      link_osd_beats.delete();
      osd_disabled = 1;
      osd_corr_beats = 0;
      osd_synd_beats = 0;
      osd_soft_beats = 0;
      osd_synd_count = 0;
      osd_soft_count = 0;
      osd_res_count = 0;
    end else begin
      if (osd_synd.tvalid && osd_synd.tready) begin
        if (osd_in_beats.size() == 0) begin
          osd_in_tag = osd_synd.tuser;
          osd_in_expect = osd_synd_beats;
        end
        osd_in_beats.push_back(osd_synd.tdata);
        if (osd_synd.tlast) begin
          osd_in_t p;
          p.tag = osd_in_tag;
          p.beats = osd_in_beats;
          p.error = (osd_in_beats.size() < osd_in_expect) ? AJK_OSD_PKT_SHORT :
              (osd_in_beats.size() > osd_in_expect) ? AJK_OSD_PKT_LONG : AJK_OSD_PKT_OK;
          osd_synd_q.push_back(p);
          osd_synd_count++;
          osd_in_beats.delete();
        end
      end
      if (soft_link.tvalid && soft_link.tready) begin
        last_osd_soft_cycle = cycle;
        if (link_osd_beats.size() == 0) begin
          link_osd_tag = soft_link.tuser;
          link_osd_expect = osd_soft_beats;
        end
        link_osd_beats.push_back(soft_link.tdata);
        if (soft_link.tlast) begin
          osd_in_t r;
          r.tag = link_osd_tag;
          r.beats = link_osd_beats;
          r.error = (link_osd_beats.size() < link_osd_expect) ? AJK_OSD_PKT_SHORT :
              (link_osd_beats.size() > link_osd_expect) ? AJK_OSD_PKT_LONG : AJK_OSD_PKT_OK;
          r.alone = osd_disabled;
          r.corr  = osd_corr_beats;
          osd_soft_q.push_back(r);
          osd_soft_count++;
          link_osd_beats.delete();
        end
      end
      if (osd_res.tvalid && osd_res.tready) begin
        osd_res_beats.push_back(osd_res.tdata);
        osd_res_users.push_back(osd_res.tuser);
        if (osd_res.tlast) begin
          osd_result(osd_res_beats, osd_res_users);
          osd_res_count++;
          osd_res_beats.delete();
          osd_res_users.delete();
        end
      end
      if (u_osd.host_fifo_count == 3'(AJK_OSD_FIFO_DEPTH)) fifo_full_cycles++;
    end

    dec_res.tready <= rnd_range(0, 99) < dec_res_ready_pct;
    osd_res.tready <= !osd_res_hold && (rnd_range(0, 99) < osd_res_ready_pct);
  end

  // SCENARIO STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    return src_q.size() == 0 && !src_busy && dec_res_q.size() == 0 && dec_soft_q.size() == 0 &&
        osd_exp_q.size() == 0 && osd_soft_q.size() == 0 && osd_synd_q.size() == 0 &&
        dec_res_beats.size() == 0 && osd_res_beats.size() == 0;
  endfunction

  task automatic wait_drained(string step);
    int limit = DRAIN_LIMIT;
    while (!drained() && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (!drained()) begin
      fail($sformatf(
           "%s: not drained after %0d cycles: %0d packets to send, decoder owes %0d results and %0d records, post-processor holds %0d records and %0d packets",
           step,
           DRAIN_LIMIT,
           src_q.size(),
           dec_res_q.size(),
           dec_soft_q.size(),
           osd_soft_q.size(),
           osd_synd_q.size()
           ));
    end
    $display("%s: drained at cycle %0d", step, cycle);
  endtask

  // Waits until the soft link is in the middle of a record
  task automatic wait_mid_record(int limit);
    while (!(link_dec_beats.size() > 4 && link_osd_beats.size() > 4) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
  endtask

  task automatic reset_block(bit osd);
    if (osd) osd_clk_if.rst_n <= 1'b0;
    else dec_clk_if.rst_n <= 1'b0;
    wait_cycles(rnd_range(2, 5));
    if (osd) osd_clk_if.rst_n <= 1'b1;
    else dec_clk_if.rst_n <= 1'b1;
    @(posedge clk);
    if (osd) configure_osd();
    else configure_decoder();
  endtask

  // DRAIN PROCEDURE
  // Reads the decoder's STATUS until DRAINED, with both result streams read.
  // DRAINED must never read 1 while the decoder owes a result or a record.
  task automatic wait_decoder_drained(string step);
    bit [31:0] data;
    longint unsigned start = cycle;
    do begin
      axil_read(dec_axil, AJK_REG_STATUS, data);
      if (data[AJK_STAT_DRAINED] && (dec_res_q.size() != 0 || dec_soft_q.size() != 0))
        fail($sformatf("%s: decoder DRAINED with %0d results and %0d records owed", step, dec_res_q.size(),
                       dec_soft_q.size()));
    end while (!data[AJK_STAT_DRAINED] && cycle - start < DRAIN_LIMIT);
    if (!data[AJK_STAT_DRAINED])
      fail($sformatf("%s: decoder not DRAINED after %0d cycles, STATUS 0x%08x, %0d results and %0d records owed",
                     step, DRAIN_LIMIT, data, dec_res_q.size(), dec_soft_q.size()));
    $display("%s: decoder DRAINED %0d cycles after its ENABLE was cleared", step, cycle - start);
  endtask

  // The decoder's ENABLE first, then both result streams read until DRAINED,
  // then the post-processor's ENABLE and FLUSH, and its results read until
  // every packet has its result. With held set, the decoder is checked to owe
  // results before the post-processor's result stream is released.
  task automatic drain_chain(string step, bit held);
    bit [31:0] data;
    bit [1:0] resp;
    int model_resp;
    longint unsigned start;
    int limit;
    int results_before;

    // decoder disabled
    axil_write(dec_axil, AJK_REG_CTRL, 32'h0, resp);
    if (resp != 2'd0) fail($sformatf("%s: decoder ENABLE cleared with response %0d", step, resp));
    if (held) begin
      axil_read(dec_axil, AJK_REG_STATUS, data);
      if (data[AJK_STAT_DRAINED]) fail($sformatf("%s: decoder DRAINED with the post-processor held", step));
    end
    osd_res_hold = 1'b0;
    wait_decoder_drained(step);

    // FLUSH refused while enabled, alone and with ENABLE
    for (int n = 0; n < 2; n++) begin
      bit [31:0] value;
      value = (n == 0) ? 32'h2 : 32'h3;
      axil_write(osd_axil, AJK_OSD_REG_CTRL, value, resp);
      model_resp = ajk_osd_dpi_reg_write(32'(AJK_OSD_REG_CTRL), value, 32'hF, 1);
      if (resp != 2'd2 || model_resp != 2)
        fail($sformatf("%s: CTRL 0x%0x written while enabled answered %0d, model %0d", step, value, resp, model_resp));
    end
    axil_read(osd_axil, AJK_OSD_REG_CTRL, data);
    if (data[1:0] != 2'b01) fail($sformatf("%s: CTRL 0x%08x after the refused FLUSH writes", step, data));

    // post-processor disabled and flushed
    axil_write(osd_axil, AJK_OSD_REG_CTRL, 32'h0, resp);
    model_resp = ajk_osd_dpi_reg_write(32'(AJK_OSD_REG_CTRL), 32'h0, 32'hF, 1);
    if (resp != 2'd0 || model_resp != 0)
      fail($sformatf("%s: post-processor ENABLE cleared with response %0d, model %0d", step, resp, model_resp));
    osd_disabled = 1;
    foreach (osd_soft_q[n]) osd_soft_q[n].alone = 1;
    results_before = unpaired_synd_seen + unpaired_soft_seen + short_record_seen;
    flush_pending = 1;
    start = cycle;
    axil_write(osd_axil, AJK_OSD_REG_CTRL, 32'h1 << AJK_OSD_CTRL_FLUSH, resp);
    model_resp = ajk_osd_dpi_reg_write(32'(AJK_OSD_REG_CTRL), 32'h1 << AJK_OSD_CTRL_FLUSH, 32'hF, 1);
    if (resp != 2'd0 || model_resp != 0)
      fail($sformatf("%s: FLUSH written with response %0d, model %0d", step, resp, model_resp));
    if (flush_pending) flush_model();

    // a second FLUSH, during the flush or after it, is answered OKAY
    axil_write(osd_axil, AJK_OSD_REG_CTRL, 32'h1 << AJK_OSD_CTRL_FLUSH, resp);
    if (resp != 2'd0) fail($sformatf("%s: second FLUSH written with response %0d", step, resp));
    limit = DRAIN_LIMIT;
    do begin
      axil_read(osd_axil, AJK_OSD_REG_CTRL, data);
      limit -= 4;
    end while (data[AJK_OSD_CTRL_FLUSH] && limit > 0);
    if (data[AJK_OSD_CTRL_FLUSH]) fail($sformatf("%s: FLUSH still 1 after %0d cycles", step, DRAIN_LIMIT));
    $display("%s: flush ended after %0d cycles with %0d results still to come", step, cycle - start,
             osd_exp_q.size());
    limit = DRAIN_LIMIT;
    while ((osd_exp_q.size() != 0 || osd_res_beats.size() != 0) && limit > 0) begin
      @(posedge clk);
      limit--;
    end

    // counters, with what the flush closed
    axil_read(osd_axil, AJK_OSD_REG_SYND_COUNT, data);
    if (data != 32'(osd_synd_count)) fail($sformatf("%s: SYND_COUNT %0d, expected %0d", step, data, osd_synd_count));
    axil_read(osd_axil, AJK_OSD_REG_SOFT_COUNT, data);
    if (data != 32'(osd_soft_count)) fail($sformatf("%s: SOFT_COUNT %0d, expected %0d", step, data, osd_soft_count));
    axil_read(osd_axil, AJK_OSD_REG_RES_COUNT, data);
    if (data != 32'(osd_res_count)) fail($sformatf("%s: RES_COUNT %0d, expected %0d", step, data, osd_res_count));

    // both idle, every packet answered
    axil_read(osd_axil, AJK_OSD_REG_STATUS, data);
    if (!data[AJK_OSD_STAT_IDLE] || data[AJK_OSD_STAT_ENABLED] || data[AJK_OSD_STAT_BUSY])
      fail($sformatf("%s: post-processor STATUS 0x%08x after the flush", step, data));
    axil_read(dec_axil, AJK_REG_STATUS, data);
    if (!data[AJK_STAT_IDLE] || !data[AJK_STAT_DRAINED] || data[AJK_STAT_ENABLED])
      fail($sformatf("%s: decoder STATUS 0x%08x after the drain", step, data));
    if (!drained())
      fail($sformatf(
           "%s: not drained: %0d packets to send (source busy %0d), decoder owes %0d results and %0d records, post-processor owes %0d results and holds %0d records and %0d packets, %0d and %0d result beats partly received",
           step, src_q.size(), src_busy, dec_res_q.size(), dec_soft_q.size(), osd_exp_q.size(), osd_soft_q.size(),
           osd_synd_q.size(), dec_res_beats.size(), osd_res_beats.size()));
    else pass();
    $display("%s: drained at cycle %0d, %0d error results since the flush was written", step, cycle,
             unpaired_synd_seen + unpaired_soft_seen + short_record_seen - results_before);
  endtask

  // Both blocks configured and enabled again, then good jobs, the first of
  // them with a tag that was in flight before the drain.
  task automatic restart_chain(string step, bit [7:0] tag);
    configure_decoder();
    configure_osd();
    watch_tag = tag;
    watch_decoded = 0;
    queue_job(tag, 20_000, 1);
    queue_jobs(3, 20_000, 1);
    wait_drained(step);
    if (!watch_decoded) fail($sformatf("%s: the job of tag 0x%02x, in flight before, was not decoded", step, tag));
  endtask

  task automatic set_osd_search(bit force_mode, int singles, int lambda);
    osd_mode   = 32'(force_mode);
    osd_search = 32'(singles) | (32'(lambda) << AJK_OSD_SEARCH_L_LSB);
    for (int c = 0; c < 8; c++) osd_cost[c] = 8'(rnd_range(1, 60));
  endtask

  // TEST
  initial begin
    int unsigned seed;
    bit [31:0] data;
    bit [1:0] resp;
    bit [7:0] reused_tag;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = 32'h6a09_e667 ^ (seed * 32'h9e37_79b9);
    if (rnd_state == 0) rnd_state = 1;
    $display("TEST chain, seed %0d", seed);

    axil_idle(dec_axil);
    axil_idle(osd_axil);
    dec_res.tready   = 1'b0;
    osd_res.tready   = 1'b0;
    dec_clk_if.rst_n = 1'b1;
    osd_clk_if.rst_n = 1'b1;
    #0.1;
    dec_clk_if.rst_n = 1'b0;
    osd_clk_if.rst_n = 1'b0;
    wait_cycles(4);
    dec_clk_if.rst_n <= 1'b1;
    osd_clk_if.rst_n <= 1'b1;
    wait_cycles(3);

    // wide code, elimination on every job
    load_code(CODE_WIDE);
    set_osd_search(1'b1, 128, 16);
    configure_decoder();
    configure_osd();
    queue_jobs(10, 20_000);
    wait_drained("wide code, FORCE set");

    // post-processor results held until its FIFO has been full
    osd_res_hold = 1'b1;
    queue_jobs(10, 10_000);
    begin
      int limit;
      limit = 30_000;
      while (fifo_full_cycles < 500 && limit > 0) begin
        @(posedge clk);
        limit--;
      end
    end
    if (fifo_full_cycles == 0) fail("the post-processor's syndrome FIFO never held four packets");
    osd_res_hold = 1'b0;
    wait_drained("results held, FIFO full");

    // post-processor reset alone in the middle of a record
    queue_jobs(8, 20_000);
    wait_cycles(600);
    wait_mid_record(20_000);
    $display("post-processor reset at cycle %0d", cycle);
    reset_block(1'b1);
    queue_jobs(6, 20_000);
    wait_drained("post-processor reset");

    // decoder reset alone in the middle of a record
    queue_jobs(8, 20_000);
    wait_cycles(600);
    wait_mid_record(20_000);
    $display(
        "decoder reset at cycle %0d: decoder owes %0d results and %0d records, post-processor holds %0d packets and %0d records, %0d record beats in flight",
        cycle, dec_res_q.size(), dec_soft_q.size(), osd_synd_q.size(), osd_soft_q.size(),
        link_osd_beats.size());
    reset_block(1'b0);
    queue_jobs(6, 20_000);
    wait_drained("decoder reset");

    // decoder reset in a soft record, then the drain
    queue_jobs(8, 20_000, 1);
    begin
      int limit;
      limit = 30_000;
      while (!(src_q.size() == 0 && !src_busy && link_dec_beats.size() > 4 && link_osd_beats.size() > 4 &&
               dec_soft_q.size() >= 2) && limit > 0) begin
        @(posedge clk);
        limit--;
      end
      if (limit == 0) fail("no record in flight with a job behind it for the decoder reset before the drain");
    end
    reused_tag = link_osd_tag;
    $display(
        "decoder reset in the record of tag 0x%02x at cycle %0d: decoder owes %0d records, post-processor holds %0d packets",
        reused_tag, cycle, dec_soft_q.size(), osd_synd_q.size());
    begin
      int short_before;
      int unpaired_before;
      short_before = short_record_seen;
      unpaired_before = unpaired_synd_seen;
      dec_clk_if.rst_n <= 1'b0;
      wait_cycles(rnd_range(2, 5));
      dec_clk_if.rst_n <= 1'b1;
      wait_cycles(2);
      axil_read(dec_axil, AJK_REG_STATUS, data);
      if (!data[AJK_STAT_DRAINED] || !data[AJK_STAT_IDLE] || data[AJK_STAT_ENABLED])
        fail($sformatf("decoder STATUS 0x%08x in the first read after its reset", data));
      drain_chain("decoder reset in a record, drain", 1'b0);
      if (short_record_seen == short_before)
        fail("no SOFT_SHORT result for the record that the decoder reset cut off");
      if (unpaired_synd_seen == unpaired_before)
        fail("no UNPAIRED_SYND result for the packets whose records the decoder reset lost");
    end
    restart_chain("decoder reset in a record, jobs after the drain", reused_tag);

    // post-processor reset alone, then its configuration, enable and the drain
    queue_jobs(10, 20_000);
    begin
      int limit;
      limit = 30_000;
      while (!(src_q.size() >= 2 && link_dec_beats.size() > 4 && link_osd_beats.size() > 4) && limit > 0) begin
        @(posedge clk);
        limit--;
      end
      if (limit == 0) fail("no record in flight with packets to send for the post-processor reset");
    end
    reused_tag = link_osd_tag;
    $display("post-processor reset in the record of tag 0x%02x at cycle %0d", reused_tag, cycle);
    begin
      int unpaired_before;
      int limit;
      unpaired_before = unpaired_soft_seen;
      limit = 60_000;
      osd_clk_if.rst_n <= 1'b0;
      wait_cycles(rnd_range(2, 5));
      osd_clk_if.rst_n <= 1'b1;
      wait_cycles(2);
      configure_osd();
      while (!(src_q.size() == 0 && !src_busy) && limit > 0) begin
        @(posedge clk);
        limit--;
      end
      if (limit == 0) fail("the syndrome source did not finish after the post-processor reset");
      drain_chain("post-processor reset, drain", 1'b0);
      if (unpaired_soft_seen == unpaired_before)
        fail("no UNPAIRED_SOFT result for the records whose packets the post-processor reset lost");
    end
    restart_chain("post-processor reset, jobs after the drain", reused_tag);

    // drain with the post-processor's FIFO full, its results held, and the
    // first beat of a packet taken by the decoder alone
    osd_res_hold = 1'b1;
    queue_jobs(16, 20_000, 1);
    begin
      int limit;
      int stalled;
      int neither;
      int released;
      limit = 40_000;
      stalled = 0;
      neither = 0;
      released = 0;
      while (stalled < 50 && limit > 0) begin
        @(posedge clk);
        limit--;
        if (src.tvalid && src_beat == 0 && bc_taken[DEC] && !bc_taken[OSD] && osd_synd.tvalid && !osd_synd.tready)
          stalled++;
        else stalled = 0;

        // When the post-processor holds a job before its elimination, a bank
        // stays taken, the decoder's input buffer fills too, and neither block
        // takes the next packet. One result is then let out, and the wait goes on.
        if (src.tvalid && src_beat == 0 && !bc_taken[DEC] && !bc_taken[OSD]) neither++;
        else neither = 0;
        if (neither > 1_000) begin
          int results;
          results = osd_res_count;
          osd_res_hold = 1'b0;
          while (osd_res_count == results && limit > 0) begin
            @(posedge clk);
            limit--;
          end
          osd_res_hold = 1'b1;
          neither = 0;
          released++;
        end
      end
      if (limit == 0)
        fail($sformatf(
             "the decoder never held the first beat of a packet that the full post-processor refused: beat %0d offered, taken by decoder %0d and post-processor %0d, FIFO %0d, decoder owes %0d results and %0d records, %0d results let out",
             src_beat, bc_taken[DEC], bc_taken[OSD], u_osd.host_fifo_count, dec_res_q.size(), dec_soft_q.size(),
             released));
      else $display("the decoder holds a first beat that the full post-processor refuses, after %0d results let out",
                    released);
    end
    reused_tag = src.tuser;
    begin
      int dropped;
      int unpaired_before;
      dropped = src_q.size();
      unpaired_before = unpaired_synd_seen + unpaired_soft_seen + short_record_seen;
      src_q.delete();
      jobs_sent -= dropped;
      $display(
          "drain with the FIFO full at cycle %0d: packet 0x%02x begun by the decoder alone, post-processor holds %0d packets, %0d jobs not sent",
          cycle, reused_tag, osd_synd_q.size(), dropped);
      watch_tag = reused_tag;
      watch_decoded = 0;
      drain_chain("FIFO full and results held, drain", 1'b1);
      if (unpaired_synd_seen + unpaired_soft_seen + short_record_seen != unpaired_before)
        fail("error results from the drain with the FIFO full, where every packet has its record");
      if (!watch_decoded) fail($sformatf("the packet 0x%02x begun by the decoder alone was not decoded", reused_tag));
    end
    restart_chain("FIFO full and results held, jobs after the drain", reused_tag);

    // small code, bypass allowed, K and lambda above the non-pivot count
    axil_write(dec_axil, AJK_REG_CTRL, 32'h0, resp);
    axil_write(osd_axil, AJK_OSD_REG_CTRL, 32'h0, resp);
    osd_disabled = 1;
    axil_read(osd_axil, AJK_OSD_REG_STATUS, data);
    if (!data[AJK_OSD_STAT_IDLE]) fail("post-processor not idle after draining");
    load_code(CODE_SMALL);
    set_osd_search(1'b0, 8, 4);
    configure_decoder();
    configure_osd();
    gap_pct = 0;
    queue_jobs(30, 60_000);
    wait_drained("lift-1 code, FORCE clear");

    $display(
        "%0d jobs sent; post-processor results: %0d decoded (%0d unsolved), %0d bypassed, %0d unpaired records, %0d unpaired packets; FIFO full for %0d cycles; %0d cycles",
        jobs_sent, decoded_seen, unsolved_seen, bypassed_seen, unpaired_soft_seen, unpaired_synd_seen,
        fifo_full_cycles, cycle);
    if (unpaired_soft_seen == 0) fail("no unpaired soft record after the post-processor reset");
    if (unpaired_synd_seen == 0) fail("no unpaired syndrome packet after the decoder reset");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed == 0) $display("TEST PASSED chain");
    else $error("TEST FAILED chain");
    $finish;
  end

  // Assertions start after the first clock edge.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("TEST FAILED chain: cycle watchdog at %0d cycles", WATCHDOG);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $finish;
    end
  end
endmodule
