// Proof harness of the post-processor's pairing, flush and result order, with the core cut.

module ajk_osd_pair_formal #(
    parameter integer MAX_ROWS = 65,
    parameter integer MAX_COLS = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_rready,
    input wire        s_axis_synd_tvalid,
    input wire [63:0] s_axis_synd_tdata,
    input wire [ 7:0] s_axis_synd_tuser,
    input wire        s_axis_synd_tlast,
    input wire        s_axis_soft_tvalid,
    input wire [63:0] s_axis_soft_tdata,
    input wire [ 7:0] s_axis_soft_tuser,
    input wire        s_axis_soft_tlast,
    input wire        m_axis_res_tready
);

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axis_synd_tready;
  wire        s_axis_soft_tready;
  wire        m_axis_res_tvalid;
  wire [63:0] m_axis_res_tdata;
  wire [ 7:0] m_axis_res_tuser;
  wire        m_axis_res_tlast;

  ajk_osd_top #(
      .MAX_ROWS   (MAX_ROWS),
      .MAX_COLS   (MAX_COLS),
      .MAX_SINGLES(1),
      .MAX_LAMBDA (0)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axis_synd_tvalid(s_axis_synd_tvalid),
      .s_axis_synd_tready(s_axis_synd_tready),
      .s_axis_synd_tdata (s_axis_synd_tdata),
      .s_axis_synd_tuser (s_axis_synd_tuser),
      .s_axis_synd_tlast (s_axis_synd_tlast),
      .s_axis_soft_tvalid(s_axis_soft_tvalid),
      .s_axis_soft_tready(s_axis_soft_tready),
      .s_axis_soft_tdata (s_axis_soft_tdata),
      .s_axis_soft_tuser (s_axis_soft_tuser),
      .s_axis_soft_tlast (s_axis_soft_tlast),
      .m_axis_res_tvalid (m_axis_res_tvalid),
      .m_axis_res_tready (m_axis_res_tready),
      .m_axis_res_tdata  (m_axis_res_tdata),
      .m_axis_res_tuser  (m_axis_res_tuser),
      .m_axis_res_tlast  (m_axis_res_tlast)
  );

endmodule

bind ajk_osd_top ajk_osd_pair_props u_formal_env (.*);

// CUT UNITS
// The commit loads a fixed configuration of MAX_ROWS rows and MAX_COLS columns
// one cycle after it starts, and keeps FORCE from its register. The column
// generators, chain and sweep are replaced by free outputs.

module ajk_osd_host_commit #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             host_regs_commit_start,
    output wire             host_commit_done,
    output wire [      3:0] host_commit_error,
    input  wire [      3:0] host_regs_lift_l,
    input  wire [      3:0] host_regs_lift_m,
    input  wire [      2:0] host_regs_block_rows,
    input  wire [      3:0] host_regs_block_cols,
    input  wire [     15:0] host_regs_row_weight,
    input  wire [ 32*3-1:0] host_regs_slot_bcol,
    input  wire [ 32*4-1:0] host_regs_slot_x_exp,
    input  wire [ 32*4-1:0] host_regs_slot_y_exp,
    input  wire             host_regs_force,
    input  wire [      7:0] host_regs_singles,
    input  wire [      4:0] host_regs_lambda,
    input  wire [     63:0] host_regs_cost,
    output reg  [      3:0] cfg_lift_l,
    output reg  [      3:0] cfg_lift_m,
    output reg  [      7:0] cfg_rows,
    output reg  [      8:0] cfg_cols,
    output reg  [      1:0] cfg_synd_beats,
    output reg  [      6:0] cfg_soft_beats,
    output reg  [      2:0] cfg_corr_beats,
    output reg              cfg_force,
    output reg  [      7:0] cfg_singles,
    output reg  [      4:0] cfg_lambda,
    output reg  [  8*8-1:0] cfg_cost,
    output reg  [  8*9-1:0] cfg_col_base,
    output reg  [ 12*8-1:0] cfg_row_step,
    output reg  [  8*4-1:0] cfg_clist_valid,
    output reg  [8*4*8-1:0] cfg_clist_base,
    output reg  [8*4*4-1:0] cfg_clist_xexp,
    output reg  [8*4*4-1:0] cfg_clist_yexp
);

  reg done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q          <= 1'b0;
      cfg_rows        <= 8'd0;
      cfg_cols        <= 9'd0;
      cfg_synd_beats  <= 2'd0;
      cfg_soft_beats  <= 7'd0;
      cfg_corr_beats  <= 3'd0;
      cfg_force       <= 1'b0;
    end else begin
      done_q <= host_regs_commit_start;
      if (host_regs_commit_start) begin
        cfg_rows       <= MAX_ROWS;
        cfg_cols       <= MAX_COLS;
        cfg_synd_beats <= (MAX_ROWS + 63) / 64;
        cfg_soft_beats <= (MAX_COLS + 3) / 4;
        cfg_corr_beats <= (MAX_COLS + 63) / 64;
        cfg_force      <= host_regs_force;
      end
    end
  end

  always @(*) begin
    cfg_lift_l      = 4'd1;
    cfg_lift_m      = 4'd1;
    cfg_singles     = 8'd0;
    cfg_lambda      = 5'd0;
    cfg_cost        = 64'd0;
    cfg_col_base    = 72'd0;
    cfg_row_step    = 96'd0;
    cfg_clist_valid = 32'd0;
    cfg_clist_base  = 256'd0;
    cfg_clist_xexp  = 128'd0;
    cfg_clist_yexp  = 128'd0;
  end

  assign host_commit_done  = done_q;
  assign host_commit_error = 4'd0;

  wire unused_regs = ^{host_regs_lift_l, host_regs_lift_m, host_regs_block_rows, host_regs_block_cols,
                       host_regs_row_weight, host_regs_slot_bcol, host_regs_slot_x_exp,
                       host_regs_slot_y_exp, host_regs_singles, host_regs_lambda, host_regs_cost};

endmodule

module ajk_osd_colgen #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           3:0] cfg_lift_l,
    input  wire [           3:0] cfg_lift_m,
    input  wire [           8:0] cfg_cols,
    input  wire [          63:0] cfg_cost,
    input  wire [          71:0] cfg_col_base,
    input  wire [          95:0] cfg_row_step,
    input  wire [          31:0] cfg_clist_valid,
    input  wire [         255:0] cfg_clist_base,
    input  wire [         127:0] cfg_clist_xexp,
    input  wire [         127:0] cfg_clist_yexp,
    input  wire                  host_soft_beat,
    input  wire                  host_soft_first,
    input  wire [          47:0] host_soft_data,
    input  wire [           8:0] host_soft_col,
    input  wire                  order_fill_bank,
    output wire [2*MAX_ROWS-1:0] colgen_hx,
    output wire                  colgen_hx_busy,
    input  wire                  order_issue_valid,
    input  wire [           8:0] order_issue_col,
    input  wire                  order_issue_synd,
    input  wire [  MAX_ROWS-1:0] seq_syndrome,
    output wire                  colgen_col_valid,
    output wire                  colgen_col_synd,
    output wire [  MAX_ROWS-1:0] colgen_col_vec,
    output wire [           8:0] colgen_col_index,
    output wire [           7:0] colgen_col_cost,
    input  wire                  out_he_clear,
    input  wire                  out_he_valid,
    input  wire [           8:0] out_he_col,
    output wire [  MAX_ROWS-1:0] colgen_he,
    output wire                  colgen_he_busy
);

  wire                  free_hx_busy;
  wire                  free_he_busy;
  wire [2*MAX_ROWS-1:0] free_hx;
  wire [  MAX_ROWS-1:0] free_he;

  assign colgen_hx_busy = free_hx_busy;
  assign colgen_he_busy = free_he_busy;
  assign colgen_hx        = free_hx;
  assign colgen_he        = free_he;
  assign colgen_col_valid = 1'b0;
  assign colgen_col_synd  = 1'b0;
  assign colgen_col_vec   = {MAX_ROWS{1'b0}};
  assign colgen_col_index = 9'd0;
  assign colgen_col_cost  = 8'd0;

endmodule

module ajk_osd_elim #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           7:0] cfg_rows,
    input  wire                  seq_chain_clear,
    input  wire                  colgen_col_valid,
    input  wire                  colgen_col_synd,
    input  wire [  MAX_ROWS-1:0] colgen_col_vec,
    input  wire [           8:0] colgen_col_index,
    input  wire [           7:0] colgen_col_cost,
    output wire                  elim_out_valid,
    output wire                  elim_out_synd,
    output wire [  MAX_ROWS-1:0] elim_out_vec,
    output wire [  MAX_ROWS-1:0] elim_out_tag,
    output wire [           8:0] elim_out_index,
    output wire [           7:0] elim_out_cost,
    output wire [  MAX_ROWS-1:0] elim_stage_valid,
    output wire [MAX_ROWS*9-1:0] elim_stage_col,
    output wire [MAX_ROWS*8-1:0] elim_stage_cost,
    output reg  [           7:0] elim_rank
);

  wire [MAX_ROWS*9-1:0] free_stage_col;
  wire [           7:0] free_rank;

  assign elim_out_valid   = 1'b0;
  assign elim_out_synd    = 1'b0;
  assign elim_out_vec     = {MAX_ROWS{1'b0}};
  assign elim_out_tag     = {MAX_ROWS{1'b0}};
  assign elim_out_index   = 9'd0;
  assign elim_out_cost    = 8'd0;
  assign elim_stage_valid = {MAX_ROWS{1'b0}};
  assign elim_stage_col   = free_stage_col;
  assign elim_stage_cost  = {(MAX_ROWS * 8) {1'b0}};

  always @(*) elim_rank = free_rank;

endmodule

module ajk_osd_sweep #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           7:0] cfg_singles,
    input  wire [           4:0] cfg_lambda,
    input  wire                  seq_chain_clear,
    input  wire                  elim_out_valid,
    input  wire                  elim_out_synd,
    input  wire [  MAX_ROWS-1:0] elim_out_tag,
    input  wire [           8:0] elim_out_index,
    input  wire [           7:0] elim_out_cost,
    input  wire [MAX_ROWS*8-1:0] elim_stage_cost,
    output wire                  sweep_valid,
    output wire [  MAX_ROWS-1:0] sweep_bits,
    output wire                  sweep_n1_valid,
    output wire [           8:0] sweep_n1_col,
    output wire                  sweep_n2_valid,
    output wire [           8:0] sweep_n2_col,
    output wire [           7:0] sweep_index,
    output wire [          15:0] sweep_cost,
    input  wire                  out_sweep_take
);

  wire                free_valid;
  wire [MAX_ROWS-1:0] free_bits;
  wire                free_n1_valid;
  wire [         8:0] free_n1_col;
  wire                free_n2_valid;
  wire [         8:0] free_n2_col;
  wire [         7:0] free_index;
  wire [        15:0] free_cost;

  assign sweep_valid    = free_valid;
  assign sweep_bits     = free_bits;
  assign sweep_n1_valid = free_n1_valid;
  assign sweep_n1_col   = free_n1_col;
  assign sweep_n2_valid = free_n2_valid;
  assign sweep_n2_col   = free_n2_col;
  assign sweep_index    = free_index;
  assign sweep_cost     = free_cost;

endmodule
