// Top level of the ordered-statistics post-processor.

module ajk_osd_top #(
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
    output wire        m_axis_res_tlast
);

    `include "ajk_osd_defs.vh"

    localparam integer R = MAX_ROWS;
    localparam integer C = MAX_COLS;
    localparam integer COL_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;
    localparam integer TAG_W = AJK_OSD_TAG_W;
    localparam integer FIFO_DEPTH = AJK_OSD_FIFO_DEPTH;
    localparam integer LANES = AJK_OSD_SOFT_LANES;
    localparam integer BLOCK_COLS = AJK_OSD_MAX_BLOCK_COLS;
    localparam integer CLIST = AJK_OSD_MAX_BLOCK_COLS * AJK_OSD_MAX_COL_WEIGHT;

    // PARAMETER RANGE
    // A build outside the supported sizes instantiates a module that does not
    // exist, so that elaboration stops with the range in the message.
    generate
        if ((MAX_ROWS < 1) || (MAX_ROWS > AJK_OSD_MAX_ROWS) || (MAX_COLS < 1) ||
            (MAX_COLS > AJK_OSD_MAX_COLS) || (MAX_SINGLES < 0) ||
            (MAX_SINGLES > AJK_OSD_MAX_SINGLES) || (MAX_LAMBDA < 0) ||
            (MAX_LAMBDA > AJK_OSD_MAX_LAMBDA)) begin : g_parameter_check
            ajk_osd_top_needs_rows_1_to_144_cols_1_to_288_singles_0_to_128_lambda_0_to_16
                u_parameter_out_of_range ();
        end
    endgenerate

    // RESET
    wire core_rst_n;

    ajk_reset_sync u_reset_sync (
        .clk        (clk),
        .rst_async_n(rst_n),
        .rst_sync_n (core_rst_n)
    );

    // READ INSIDE THE HOST OR BY THE BOUND CHECKERS ONLY
    /* verilator lint_off UNUSEDSIGNAL */
    wire cfg_enable;
    wire [AJK_OSD_SBEAT_W-1:0] cfg_synd_beats;
    wire [AJK_OSD_FBEAT_W-1:0] cfg_soft_beats;
    wire [AJK_OSD_CBEAT_W-1:0] cfg_corr_beats;
    wire [R-1:0] elim_out_vec;
    wire [R-1:0] elim_stage_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // CONFIGURATION
    wire [AJK_OSD_LIFT_W-1:0] cfg_lift_l;
    wire [AJK_OSD_LIFT_W-1:0] cfg_lift_m;
    wire [AJK_OSD_ROWS_W-1:0] cfg_rows;
    wire [COL_W-1:0] cfg_cols;
    wire cfg_force;
    wire [AJK_OSD_SINGLES_W-1:0] cfg_singles;
    wire [AJK_OSD_LAMBDA_W-1:0] cfg_lambda;
    wire [BLOCK_COLS*COST_W-1:0] cfg_cost;
    wire [BLOCK_COLS*COL_W-1:0] cfg_col_base;
    wire [AJK_OSD_MAX_LIFT*AJK_OSD_ROWS_W-1:0] cfg_row_step;
    wire [CLIST-1:0] cfg_clist_valid;
    wire [CLIST*AJK_OSD_ROWS_W-1:0] cfg_clist_base;
    wire [CLIST*AJK_OSD_LIFT_W-1:0] cfg_clist_xexp;
    wire [CLIST*AJK_OSD_LIFT_W-1:0] cfg_clist_yexp;

    // SYNDROME FIFO
    wire [AJK_OSD_FIFO_CNT_W-1:0] host_fifo_count;
    wire [FIFO_DEPTH*TAG_W-1:0] host_fifo_tag;
    wire [FIFO_DEPTH*2-1:0] host_fifo_error;
    wire [R-1:0] host_fifo_syndrome;
    wire seq_fifo_pop;

    // SOFT BEATS
    wire host_soft_beat;
    wire host_soft_first;
    wire [LANES*AJK_OSD_SOFT_W-1:0] host_soft_data;
    wire [COL_W-1:0] host_soft_col;
    wire host_soft_done;
    wire [TAG_W-1:0] host_soft_tag;
    wire [1:0] host_soft_error;

    // ORDER BANKS
    wire order_bank_free;
    wire order_fill_bank;
    wire [1:0] order_rec_count;
    wire order_rec_valid;
    wire order_rec_bank;
    wire [TAG_W-1:0] order_rec_tag;
    wire [1:0] order_rec_error;
    wire [C-1:0] order_rec_hard;
    wire seq_rec_issue;
    wire seq_rec_release;
    wire order_issue_valid;
    wire [COL_W-1:0] order_issue_col;
    wire order_issue_synd;

    // COLUMN GENERATOR
    wire [2*R-1:0] colgen_hx;
    wire colgen_hx_busy;
    wire colgen_col_valid;
    wire colgen_col_synd;
    wire [R-1:0] colgen_col_vec;
    wire [COL_W-1:0] colgen_col_index;
    wire [COST_W-1:0] colgen_col_cost;
    wire out_he_clear;
    wire out_he_valid;
    wire [COL_W-1:0] out_he_col;
    wire [R-1:0] colgen_he;
    wire colgen_he_busy;

    // ELIMINATION CHAIN
    wire seq_chain_clear;
    wire elim_out_valid;
    wire elim_out_synd;
    wire [R-1:0] elim_out_tag;
    wire [COL_W-1:0] elim_out_index;
    wire [COST_W-1:0] elim_out_cost;
    wire [R*COL_W-1:0] elim_stage_col;
    wire [R*COST_W-1:0] elim_stage_cost;
    wire [AJK_OSD_RANK_W-1:0] elim_rank;

    // SWEEP CHOICE
    wire sweep_valid;
    wire [R-1:0] sweep_bits;
    wire sweep_n1_valid;
    wire [COL_W-1:0] sweep_n1_col;
    wire sweep_n2_valid;
    wire [COL_W-1:0] sweep_n2_col;
    wire [AJK_OSD_INDEX_W-1:0] sweep_index;
    wire [AJK_OSD_SUM_W-1:0] sweep_cost;
    wire out_sweep_take;

    // COMMANDS AND RESULTS
    wire [R-1:0] seq_syndrome;
    wire seq_out_valid;
    wire [1:0] seq_out_kind;
    wire [TAG_W-1:0] seq_out_tag;
    wire [AJK_OSD_ERR_W-1:0] seq_out_error;
    wire out_cmd_ready;
    wire out_done;
    wire out_res_valid;
    wire [AJK_OSD_BEAT_W-1:0] out_res_status;
    wire [C-1:0] out_res_corr;
    wire host_res_ready;
    wire seq_busy;
    wire seq_job_held;
    wire [1:0] seq_rec_waiting;
    wire host_flush;
    wire host_synd_receiving;
    wire host_soft_receiving;

    // REGISTERS, STREAMS AND RESULT BUFFER
    ajk_osd_host #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_host (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .s_axil_awvalid     (s_axil_awvalid),
        .s_axil_awready     (s_axil_awready),
        .s_axil_awaddr      (s_axil_awaddr),
        .s_axil_awprot      (s_axil_awprot),
        .s_axil_wvalid      (s_axil_wvalid),
        .s_axil_wready      (s_axil_wready),
        .s_axil_wdata       (s_axil_wdata),
        .s_axil_wstrb       (s_axil_wstrb),
        .s_axil_bvalid      (s_axil_bvalid),
        .s_axil_bready      (s_axil_bready),
        .s_axil_bresp       (s_axil_bresp),
        .s_axil_arvalid     (s_axil_arvalid),
        .s_axil_arready     (s_axil_arready),
        .s_axil_araddr      (s_axil_araddr),
        .s_axil_arprot      (s_axil_arprot),
        .s_axil_rvalid      (s_axil_rvalid),
        .s_axil_rready      (s_axil_rready),
        .s_axil_rdata       (s_axil_rdata),
        .s_axil_rresp       (s_axil_rresp),
        .s_axis_synd_tvalid (s_axis_synd_tvalid),
        .s_axis_synd_tready (s_axis_synd_tready),
        .s_axis_synd_tdata  (s_axis_synd_tdata),
        .s_axis_synd_tuser  (s_axis_synd_tuser),
        .s_axis_synd_tlast  (s_axis_synd_tlast),
        .s_axis_soft_tvalid (s_axis_soft_tvalid),
        .s_axis_soft_tready (s_axis_soft_tready),
        .s_axis_soft_tdata  (s_axis_soft_tdata),
        .s_axis_soft_tuser  (s_axis_soft_tuser),
        .s_axis_soft_tlast  (s_axis_soft_tlast),
        .m_axis_res_tvalid  (m_axis_res_tvalid),
        .m_axis_res_tready  (m_axis_res_tready),
        .m_axis_res_tdata   (m_axis_res_tdata),
        .m_axis_res_tuser   (m_axis_res_tuser),
        .m_axis_res_tlast   (m_axis_res_tlast),
        .cfg_enable         (cfg_enable),
        .cfg_lift_l         (cfg_lift_l),
        .cfg_lift_m         (cfg_lift_m),
        .cfg_rows           (cfg_rows),
        .cfg_cols           (cfg_cols),
        .cfg_synd_beats     (cfg_synd_beats),
        .cfg_soft_beats     (cfg_soft_beats),
        .cfg_corr_beats     (cfg_corr_beats),
        .cfg_force          (cfg_force),
        .cfg_singles        (cfg_singles),
        .cfg_lambda         (cfg_lambda),
        .cfg_cost           (cfg_cost),
        .cfg_col_base       (cfg_col_base),
        .cfg_row_step       (cfg_row_step),
        .cfg_clist_valid    (cfg_clist_valid),
        .cfg_clist_base     (cfg_clist_base),
        .cfg_clist_xexp     (cfg_clist_xexp),
        .cfg_clist_yexp     (cfg_clist_yexp),
        .host_fifo_count    (host_fifo_count),
        .host_fifo_tag      (host_fifo_tag),
        .host_fifo_error    (host_fifo_error),
        .host_fifo_syndrome (host_fifo_syndrome),
        .seq_fifo_pop       (seq_fifo_pop),
        .host_soft_beat     (host_soft_beat),
        .host_soft_first    (host_soft_first),
        .host_soft_data     (host_soft_data),
        .host_soft_col      (host_soft_col),
        .host_soft_done     (host_soft_done),
        .host_soft_tag      (host_soft_tag),
        .host_soft_error    (host_soft_error),
        .order_bank_free    (order_bank_free),
        .order_rec_count    (order_rec_count),
        .seq_rec_waiting    (seq_rec_waiting),
        .host_flush         (host_flush),
        .host_synd_receiving(host_synd_receiving),
        .host_soft_receiving(host_soft_receiving),
        .seq_busy           (seq_busy),
        .seq_job_held       (seq_job_held),
        .out_res_valid      (out_res_valid),
        .out_res_status     (out_res_status),
        .out_res_corr       (out_res_corr),
        .host_res_ready     (host_res_ready)
    );

    // JOB CONTROL
    ajk_osd_seq #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_seq (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .cfg_enable         (cfg_enable),
        .cfg_force          (cfg_force),
        .host_flush         (host_flush),
        .host_synd_receiving(host_synd_receiving),
        .host_soft_receiving(host_soft_receiving),
        .host_fifo_count    (host_fifo_count),
        .host_fifo_tag      (host_fifo_tag),
        .host_fifo_error    (host_fifo_error),
        .host_fifo_syndrome (host_fifo_syndrome),
        .seq_fifo_pop       (seq_fifo_pop),
        .order_rec_count    (order_rec_count),
        .order_rec_valid    (order_rec_valid),
        .order_rec_bank     (order_rec_bank),
        .order_rec_tag      (order_rec_tag),
        .order_rec_error    (order_rec_error),
        .seq_rec_issue      (seq_rec_issue),
        .seq_rec_release    (seq_rec_release),
        .order_issue_valid  (order_issue_valid),
        .order_issue_synd   (order_issue_synd),
        .colgen_hx          (colgen_hx),
        .colgen_hx_busy     (colgen_hx_busy),
        .seq_chain_clear    (seq_chain_clear),
        .seq_syndrome       (seq_syndrome),
        .seq_out_valid      (seq_out_valid),
        .seq_out_kind       (seq_out_kind),
        .seq_out_tag        (seq_out_tag),
        .seq_out_error      (seq_out_error),
        .out_cmd_ready      (out_cmd_ready),
        .out_done           (out_done),
        .seq_busy           (seq_busy),
        .seq_job_held       (seq_job_held),
        .seq_rec_waiting    (seq_rec_waiting)
    );

    // ORDER BANKS
    ajk_osd_order #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_order (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .cfg_cols         (cfg_cols),
        .host_soft_beat   (host_soft_beat),
        .host_soft_first  (host_soft_first),
        .host_soft_data   (host_soft_data),
        .host_soft_col    (host_soft_col),
        .host_soft_done   (host_soft_done),
        .host_soft_tag    (host_soft_tag),
        .host_soft_error  (host_soft_error),
        .order_bank_free  (order_bank_free),
        .order_fill_bank  (order_fill_bank),
        .order_rec_count  (order_rec_count),
        .order_rec_valid  (order_rec_valid),
        .order_rec_bank   (order_rec_bank),
        .order_rec_tag    (order_rec_tag),
        .order_rec_error  (order_rec_error),
        .order_rec_hard   (order_rec_hard),
        .seq_rec_issue    (seq_rec_issue),
        .seq_rec_release  (seq_rec_release),
        .order_issue_valid(order_issue_valid),
        .order_issue_col  (order_issue_col),
        .order_issue_synd (order_issue_synd)
    );

    // COLUMN GENERATORS
    ajk_osd_colgen #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_colgen (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .cfg_lift_l       (cfg_lift_l),
        .cfg_lift_m       (cfg_lift_m),
        .cfg_cols         (cfg_cols),
        .cfg_cost         (cfg_cost),
        .cfg_col_base     (cfg_col_base),
        .cfg_row_step     (cfg_row_step),
        .cfg_clist_valid  (cfg_clist_valid),
        .cfg_clist_base   (cfg_clist_base),
        .cfg_clist_xexp   (cfg_clist_xexp),
        .cfg_clist_yexp   (cfg_clist_yexp),
        .host_soft_beat   (host_soft_beat),
        .host_soft_first  (host_soft_first),
        .host_soft_data   (host_soft_data),
        .host_soft_col    (host_soft_col),
        .order_fill_bank  (order_fill_bank),
        .colgen_hx        (colgen_hx),
        .colgen_hx_busy   (colgen_hx_busy),
        .order_issue_valid(order_issue_valid),
        .order_issue_col  (order_issue_col),
        .order_issue_synd (order_issue_synd),
        .seq_syndrome     (seq_syndrome),
        .colgen_col_valid (colgen_col_valid),
        .colgen_col_synd  (colgen_col_synd),
        .colgen_col_vec   (colgen_col_vec),
        .colgen_col_index (colgen_col_index),
        .colgen_col_cost  (colgen_col_cost),
        .out_he_clear     (out_he_clear),
        .out_he_valid     (out_he_valid),
        .out_he_col       (out_he_col),
        .colgen_he        (colgen_he),
        .colgen_he_busy   (colgen_he_busy)
    );

    // ELIMINATION CHAIN
    ajk_osd_elim #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_elim (
        .clk             (clk),
        .rst_n           (core_rst_n),
        .cfg_rows        (cfg_rows),
        .seq_chain_clear (seq_chain_clear),
        .colgen_col_valid(colgen_col_valid),
        .colgen_col_synd (colgen_col_synd),
        .colgen_col_vec  (colgen_col_vec),
        .colgen_col_index(colgen_col_index),
        .colgen_col_cost (colgen_col_cost),
        .elim_out_valid  (elim_out_valid),
        .elim_out_synd   (elim_out_synd),
        .elim_out_vec    (elim_out_vec),
        .elim_out_tag    (elim_out_tag),
        .elim_out_index  (elim_out_index),
        .elim_out_cost   (elim_out_cost),
        .elim_stage_valid(elim_stage_valid),
        .elim_stage_col  (elim_stage_col),
        .elim_stage_cost (elim_stage_cost),
        .elim_rank       (elim_rank)
    );

    // CANDIDATE SWEEP
    ajk_osd_sweep #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_sweep (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .cfg_singles    (cfg_singles),
        .cfg_lambda     (cfg_lambda),
        .seq_chain_clear(seq_chain_clear),
        .elim_out_valid (elim_out_valid),
        .elim_out_synd  (elim_out_synd),
        .elim_out_tag   (elim_out_tag),
        .elim_out_index (elim_out_index),
        .elim_out_cost  (elim_out_cost),
        .elim_stage_cost(elim_stage_cost),
        .sweep_valid    (sweep_valid),
        .sweep_bits     (sweep_bits),
        .sweep_n1_valid (sweep_n1_valid),
        .sweep_n1_col   (sweep_n1_col),
        .sweep_n2_valid (sweep_n2_valid),
        .sweep_n2_col   (sweep_n2_col),
        .sweep_index    (sweep_index),
        .sweep_cost     (sweep_cost),
        .out_sweep_take (out_sweep_take)
    );

    // RESULT MAPPING, CHECK AND PACKING
    ajk_osd_out #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_out (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .cfg_rows      (cfg_rows),
        .seq_syndrome  (seq_syndrome),
        .seq_out_valid (seq_out_valid),
        .seq_out_kind  (seq_out_kind),
        .seq_out_tag   (seq_out_tag),
        .seq_out_error (seq_out_error),
        .out_cmd_ready (out_cmd_ready),
        .out_done      (out_done),
        .order_rec_hard(order_rec_hard),
        .sweep_valid   (sweep_valid),
        .sweep_bits    (sweep_bits),
        .sweep_n1_valid(sweep_n1_valid),
        .sweep_n1_col  (sweep_n1_col),
        .sweep_n2_valid(sweep_n2_valid),
        .sweep_n2_col  (sweep_n2_col),
        .sweep_index   (sweep_index),
        .sweep_cost    (sweep_cost),
        .out_sweep_take(out_sweep_take),
        .elim_stage_col(elim_stage_col),
        .elim_rank     (elim_rank),
        .out_he_clear  (out_he_clear),
        .out_he_valid  (out_he_valid),
        .out_he_col    (out_he_col),
        .colgen_he     (colgen_he),
        .colgen_he_busy(colgen_he_busy),
        .out_res_valid (out_res_valid),
        .out_res_status(out_res_status),
        .out_res_corr  (out_res_corr),
        .host_res_ready(host_res_ready)
    );

endmodule
