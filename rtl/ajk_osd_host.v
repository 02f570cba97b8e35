// Post-processor host: registers, commit, syndrome FIFO, soft input and result buffer.

module ajk_osd_host #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input wire clk,
    input wire rst_n,

    // REGISTERS
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // SYNDROME INPUT
    input  wire        s_axis_synd_tvalid,
    output wire        s_axis_synd_tready,
    input  wire [63:0] s_axis_synd_tdata,
    input  wire [ 7:0] s_axis_synd_tuser,
    input  wire        s_axis_synd_tlast,

    // SOFT INPUT
    input  wire        s_axis_soft_tvalid,
    output wire        s_axis_soft_tready,
    input  wire [63:0] s_axis_soft_tdata,
    input  wire [ 7:0] s_axis_soft_tuser,
    input  wire        s_axis_soft_tlast,

    // RESULT OUTPUT
    output wire        m_axis_res_tvalid,
    input  wire        m_axis_res_tready,
    output wire [63:0] m_axis_res_tdata,
    output wire [ 7:0] m_axis_res_tuser,
    output wire        m_axis_res_tlast,

    // DERIVED CONFIGURATION
    output wire             cfg_enable,
    output wire [      3:0] cfg_lift_l,
    output wire [      3:0] cfg_lift_m,
    output wire [      7:0] cfg_rows,
    output wire [      8:0] cfg_cols,
    output wire [      1:0] cfg_synd_beats,
    output wire [      6:0] cfg_soft_beats,
    output wire [      2:0] cfg_corr_beats,
    output wire             cfg_force,
    output wire [      7:0] cfg_singles,
    output wire [      4:0] cfg_lambda,
    output wire [  8*8-1:0] cfg_cost,
    output wire [  8*9-1:0] cfg_col_base,
    output wire [ 12*8-1:0] cfg_row_step,
    output wire [  8*4-1:0] cfg_clist_valid,
    output wire [8*4*8-1:0] cfg_clist_base,
    output wire [8*4*4-1:0] cfg_clist_xexp,
    output wire [8*4*4-1:0] cfg_clist_yexp,

    // SYNDROME FIFO
    output wire [         2:0] host_fifo_count,
    output wire [     4*8-1:0] host_fifo_tag,
    output wire [     4*2-1:0] host_fifo_error,
    output wire [MAX_ROWS-1:0] host_fifo_syndrome,
    input  wire                seq_fifo_pop,

    // SOFT BEATS
    output wire        host_soft_beat,
    output wire        host_soft_first,
    output wire [47:0] host_soft_data,
    output wire [ 8:0] host_soft_col,
    output wire        host_soft_done,
    output wire [ 7:0] host_soft_tag,
    output wire [ 1:0] host_soft_error,
    input  wire        order_bank_free,
    input  wire [ 1:0] order_rec_count,
    input  wire [ 1:0] seq_rec_waiting,

    // FLUSH AND INPUT STATE
    output wire host_flush,
    output wire host_synd_receiving,
    output wire host_soft_receiving,

    // CORE AND OUTPUT UNIT
    input  wire                seq_busy,
    input  wire                seq_job_held,
    input  wire                out_res_valid,
    input  wire [        63:0] out_res_status,
    input  wire [MAX_COLS-1:0] out_res_corr,
    output wire                host_res_ready
);

    `include "ajk_osd_defs.vh"

    wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

    // REGISTERS AND COMMIT
    wire host_regs_commit_start;
    wire host_commit_done;
    wire [3:0] host_commit_error;
    wire [3:0] host_regs_lift_l;
    wire [3:0] host_regs_lift_m;
    wire [2:0] host_regs_block_rows;
    wire [3:0] host_regs_block_cols;
    wire [15:0] host_regs_row_weight;
    wire [32*3-1:0] host_regs_slot_bcol;
    wire [32*4-1:0] host_regs_slot_x_exp;
    wire [32*4-1:0] host_regs_slot_y_exp;
    wire host_regs_force;
    wire [7:0] host_regs_singles;
    wire [4:0] host_regs_lambda;
    wire [63:0] host_regs_cost;

    // COUNTED EVENTS AND HOLD
    wire host_regs_ctrl_hold;
    wire host_synd_packet_done;
    wire host_soft_record_done;
    wire host_result_sent;
    wire host_result_bypass;

    // IDLE
    // A flush runs until the block is empty, and the block reads as idle only once it has ended.
    wire host_empty = !host_synd_receiving && (host_fifo_count == {AJK_OSD_FIFO_CNT_W{1'b0}}) &&
        !host_soft_receiving && (order_rec_count == 2'd0) && !seq_busy;
    wire host_idle = host_empty && !host_flush;

    // A job is in the core from its pairing on, while seq_busy rises only once the output
    // unit takes its command.
    wire host_core_busy = seq_busy || seq_job_held;

    ajk_osd_host_regs #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_regs (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .s_axil_awvalid        (s_axil_awvalid),
        .s_axil_awready        (s_axil_awready),
        .s_axil_awaddr         (s_axil_awaddr),
        .s_axil_wvalid         (s_axil_wvalid),
        .s_axil_wready         (s_axil_wready),
        .s_axil_wdata          (s_axil_wdata),
        .s_axil_wstrb          (s_axil_wstrb),
        .s_axil_bvalid         (s_axil_bvalid),
        .s_axil_bready         (s_axil_bready),
        .s_axil_bresp          (s_axil_bresp),
        .s_axil_arvalid        (s_axil_arvalid),
        .s_axil_arready        (s_axil_arready),
        .s_axil_araddr         (s_axil_araddr),
        .s_axil_rvalid         (s_axil_rvalid),
        .s_axil_rready         (s_axil_rready),
        .s_axil_rdata          (s_axil_rdata),
        .s_axil_rresp          (s_axil_rresp),
        .host_idle             (host_idle),
        .host_empty            (host_empty),
        .host_core_busy        (host_core_busy),
        .host_regs_commit_start(host_regs_commit_start),
        .host_commit_done      (host_commit_done),
        .host_commit_error     (host_commit_error),
        .host_synd_packet_done (host_synd_packet_done),
        .host_soft_record_done (host_soft_record_done),
        .host_result_sent      (host_result_sent),
        .host_result_bypass    (host_result_bypass),
        .host_regs_enable      (cfg_enable),
        .host_regs_flush       (host_flush),
        .host_regs_ctrl_hold   (host_regs_ctrl_hold),
        .host_regs_lift_l      (host_regs_lift_l),
        .host_regs_lift_m      (host_regs_lift_m),
        .host_regs_block_rows  (host_regs_block_rows),
        .host_regs_block_cols  (host_regs_block_cols),
        .host_regs_row_weight  (host_regs_row_weight),
        .host_regs_slot_bcol   (host_regs_slot_bcol),
        .host_regs_slot_x_exp  (host_regs_slot_x_exp),
        .host_regs_slot_y_exp  (host_regs_slot_y_exp),
        .host_regs_force       (host_regs_force),
        .host_regs_singles     (host_regs_singles),
        .host_regs_lambda      (host_regs_lambda),
        .host_regs_cost        (host_regs_cost)
    );

    ajk_osd_host_commit #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_commit (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .host_regs_commit_start(host_regs_commit_start),
        .host_commit_done      (host_commit_done),
        .host_commit_error     (host_commit_error),
        .host_regs_lift_l      (host_regs_lift_l),
        .host_regs_lift_m      (host_regs_lift_m),
        .host_regs_block_rows  (host_regs_block_rows),
        .host_regs_block_cols  (host_regs_block_cols),
        .host_regs_row_weight  (host_regs_row_weight),
        .host_regs_slot_bcol   (host_regs_slot_bcol),
        .host_regs_slot_x_exp  (host_regs_slot_x_exp),
        .host_regs_slot_y_exp  (host_regs_slot_y_exp),
        .host_regs_force       (host_regs_force),
        .host_regs_singles     (host_regs_singles),
        .host_regs_lambda      (host_regs_lambda),
        .host_regs_cost        (host_regs_cost),
        .cfg_lift_l            (cfg_lift_l),
        .cfg_lift_m            (cfg_lift_m),
        .cfg_rows              (cfg_rows),
        .cfg_cols              (cfg_cols),
        .cfg_synd_beats        (cfg_synd_beats),
        .cfg_soft_beats        (cfg_soft_beats),
        .cfg_corr_beats        (cfg_corr_beats),
        .cfg_force             (cfg_force),
        .cfg_singles           (cfg_singles),
        .cfg_lambda            (cfg_lambda),
        .cfg_cost              (cfg_cost),
        .cfg_col_base          (cfg_col_base),
        .cfg_row_step          (cfg_row_step),
        .cfg_clist_valid       (cfg_clist_valid),
        .cfg_clist_base        (cfg_clist_base),
        .cfg_clist_xexp        (cfg_clist_xexp),
        .cfg_clist_yexp        (cfg_clist_yexp)
    );

    ajk_osd_host_synd #(
        .MAX_ROWS(MAX_ROWS)
    ) u_synd (
        .clk                  (clk),
        .rst_n                (rst_n),
        .s_axis_synd_tvalid   (s_axis_synd_tvalid),
        .s_axis_synd_tready   (s_axis_synd_tready),
        .s_axis_synd_tdata    (s_axis_synd_tdata),
        .s_axis_synd_tuser    (s_axis_synd_tuser),
        .s_axis_synd_tlast    (s_axis_synd_tlast),
        .cfg_enable           (cfg_enable),
        .cfg_rows             (cfg_rows),
        .cfg_synd_beats       (cfg_synd_beats),
        .host_flush           (host_flush),
        .seq_rec_waiting      (seq_rec_waiting),
        .host_fifo_count      (host_fifo_count),
        .host_fifo_tag        (host_fifo_tag),
        .host_fifo_error      (host_fifo_error),
        .host_fifo_syndrome   (host_fifo_syndrome),
        .seq_fifo_pop         (seq_fifo_pop),
        .host_synd_receiving  (host_synd_receiving),
        .host_synd_packet_done(host_synd_packet_done)
    );

    ajk_osd_host_soft u_soft (
        .clk                  (clk),
        .rst_n                (rst_n),
        .s_axis_soft_tvalid   (s_axis_soft_tvalid),
        .s_axis_soft_tready   (s_axis_soft_tready),
        .s_axis_soft_tdata    (s_axis_soft_tdata),
        .s_axis_soft_tuser    (s_axis_soft_tuser),
        .s_axis_soft_tlast    (s_axis_soft_tlast),
        .cfg_cols             (cfg_cols),
        .cfg_soft_beats       (cfg_soft_beats),
        .order_bank_free      (order_bank_free),
        .host_flush           (host_flush),
        .host_regs_ctrl_hold  (host_regs_ctrl_hold),
        .host_soft_beat       (host_soft_beat),
        .host_soft_first      (host_soft_first),
        .host_soft_data       (host_soft_data),
        .host_soft_col        (host_soft_col),
        .host_soft_done       (host_soft_done),
        .host_soft_tag        (host_soft_tag),
        .host_soft_error      (host_soft_error),
        .host_soft_receiving  (host_soft_receiving),
        .host_soft_record_done(host_soft_record_done)
    );

    ajk_osd_host_result #(
        .MAX_COLS(MAX_COLS)
    ) u_result (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_corr_beats    (cfg_corr_beats),
        .out_res_valid     (out_res_valid),
        .out_res_status    (out_res_status),
        .out_res_corr      (out_res_corr),
        .host_res_ready    (host_res_ready),
        .m_axis_res_tvalid (m_axis_res_tvalid),
        .m_axis_res_tready (m_axis_res_tready),
        .m_axis_res_tdata  (m_axis_res_tdata),
        .m_axis_res_tuser  (m_axis_res_tuser),
        .m_axis_res_tlast  (m_axis_res_tlast),
        .host_result_sent  (host_result_sent),
        .host_result_bypass(host_result_bypass)
    );

endmodule
