// Bus and stream rules of the post-processor's environment, assumed in the proof, and its cover points.

module ajk_osd_pair_props (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axis_synd_tvalid,
    input wire        s_axis_synd_tready,
    input wire [ 7:0] s_axis_synd_tuser,
    input wire        s_axis_synd_tlast,
    input wire        s_axis_soft_tvalid,
    input wire        s_axis_soft_tready,
    input wire [ 7:0] s_axis_soft_tuser,
    input wire        s_axis_soft_tlast,
    input wire        cfg_enable,
    input wire        host_flush,
    input wire        host_synd_receiving,
    input wire        host_soft_receiving,
    input wire        out_res_valid,
    input wire        host_res_ready,
    input wire [63:0] out_res_status
);

  `include "ajk_osd_defs.vh"


  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // HELD REQUESTS
  // A request offered and not taken stays offered, with the same contents,
  // unless reset comes between. Stream data may change while a beat waits,
  // which only widens the environment.
  reg        aw_wait_q;
  reg        w_wait_q;
  reg        ar_wait_q;
  reg        synd_wait_q;
  reg        soft_wait_q;
  reg [11:0] awaddr_q;
  reg [31:0] wdata_q;
  reg [ 3:0] wstrb_q;
  reg [11:0] araddr_q;
  reg [ 8:0] synd_side_q;
  reg [ 8:0] soft_side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q   <= 1'b0;
      w_wait_q    <= 1'b0;
      ar_wait_q   <= 1'b0;
      synd_wait_q <= 1'b0;
      soft_wait_q <= 1'b0;
    end else begin
      aw_wait_q   <= s_axil_awvalid && !s_axil_awready;
      w_wait_q    <= s_axil_wvalid && !s_axil_wready;
      ar_wait_q   <= s_axil_arvalid && !s_axil_arready;
      synd_wait_q <= s_axis_synd_tvalid && !s_axis_synd_tready;
      soft_wait_q <= s_axis_soft_tvalid && !s_axis_soft_tready;
    end
  end

  always @(posedge clk) begin
    awaddr_q    <= s_axil_awaddr;
    wdata_q     <= s_axil_wdata;
    wstrb_q     <= s_axil_wstrb;
    araddr_q    <= s_axil_araddr;
    synd_side_q <= {s_axis_synd_tlast, s_axis_synd_tuser};
    soft_side_q <= {s_axis_soft_tlast, s_axis_soft_tuser};
  end

  always @(*) begin
    if (rst_n) begin
      if (aw_wait_q) assume (s_axil_awvalid && s_axil_awaddr == awaddr_q);
      if (w_wait_q) assume (s_axil_wvalid && s_axil_wdata == wdata_q && s_axil_wstrb == wstrb_q);
      if (ar_wait_q) assume (s_axil_arvalid && s_axil_araddr == araddr_q);
      if (synd_wait_q) assume (s_axis_synd_tvalid && {s_axis_synd_tlast, s_axis_synd_tuser} == synd_side_q);
      if (soft_wait_q) assume (s_axis_soft_tvalid && {s_axis_soft_tlast, s_axis_soft_tuser} == soft_side_q);
    end
  end

  // COVER
  reg flush_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_last_q <= 1'b0;
    else flush_last_q <= host_flush;
  end

  wire                     result_take = out_res_valid && host_res_ready;
  wire [AJK_OSD_ERR_W-1:0] result_error = out_res_status[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W];

  osd_pair_cover_decoded :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_take && result_error == AJK_OSD_JOB_OK && out_res_status[AJK_OSD_RES_OSD]);

  osd_pair_cover_unpaired_synd :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_take && result_error == AJK_OSD_JOB_UNPAIRED_SYND && !host_flush);

  osd_pair_cover_unpaired_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_take && result_error == AJK_OSD_JOB_UNPAIRED_SOFT && cfg_enable);

  osd_pair_cover_disabled_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_take && result_error == AJK_OSD_JOB_UNPAIRED_SOFT && !cfg_enable && !host_flush);

  osd_pair_cover_flush_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) host_flush && !flush_last_q && host_synd_receiving);

  osd_pair_cover_flush_record_open :
  cover property (@(posedge clk) disable iff (!rst_n) host_flush && !flush_last_q && host_soft_receiving);

  osd_pair_cover_flush_retires :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_take && result_error == AJK_OSD_JOB_UNPAIRED_SYND && host_flush);

  osd_pair_cover_flush_ends :
  cover property (@(posedge clk) disable iff (!rst_n) flush_last_q && !host_flush);

endmodule
