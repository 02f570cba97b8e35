// Top level of the Ajka-GBP syndrome decoder.

module ajk_top #(
    parameter integer LANES              = 121,
    parameter integer CLUSTER_ENABLE     = 1,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CLU_ENGINES        = 3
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

    // RESULT OUTPUT
    output wire        m_axis_res_tvalid,
    input  wire        m_axis_res_tready,
    output wire [63:0] m_axis_res_tdata,
    output wire [ 7:0] m_axis_res_tuser,
    output wire        m_axis_res_tlast,

    // SOFT OUTPUT
    output wire        m_axis_soft_tvalid,
    input  wire        m_axis_soft_tready,
    output wire [63:0] m_axis_soft_tdata,
    output wire [ 7:0] m_axis_soft_tuser,
    output wire        m_axis_soft_tlast
);

    `include "ajk_defs.vh"

    localparam integer POST_BITS = AJK_POST_WORDS * LANES * AJK_POST_W;
    localparam integer SNAP_BITS = AJK_POST_WORDS * LANES;
    localparam integer OSC_BITS = AJK_POST_WORDS * LANES * AJK_OSC_W;
    localparam integer SOFT_BITS = AJK_MAX_COLUMNS * AJK_SOFT_COL_W;
    localparam integer ENGINES = (CLUSTER_ENABLE != 0) ? CLU_ENGINES : 1;
    localparam integer PLANES = (CLUSTER_ENABLE != 0) ? 2 * CLU_ENGINES : 1;
    localparam integer MSG_W = LANES * AJK_LLR_W;
    localparam integer CPASSES = AJK_MAX_CPASSES;

    // PARAMETER CHECK
    // A build with an engine count outside 1 to 4 would derive a wrong pass table, so it stops
    // at elaboration on a module that does not exist, whose name is the message.
    localparam ENGINES_REFUSED =
        (CLUSTER_ENABLE != 0) && (CLU_ENGINES < 1 || CLU_ENGINES > AJK_MAX_ENGINES);

    generate
        if (ENGINES_REFUSED != 0) begin : g_engines_refused
            ajk_top_clu_engines_must_be_1_to_4 u_refused ();
        end
    endgenerate

    // RESET
    wire core_rst_n;

    ajk_reset_sync u_reset_sync (
        .clk        (clk),
        .rst_async_n(rst_n),
        .rst_sync_n (core_rst_n)
    );

    // OBSERVED BY THE BOUND CHECKERS ONLY
    /* verilator lint_off UNUSEDSIGNAL */
    wire                             cfg_enable;
    wire [                      8:0] cfg_columns;
    wire [                      2:0] cfg_plain_count;
    wire                             msg_sh_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // CONFIGURATION
    wire [                      3:0] cfg_lift_l;
    wire [                      3:0] cfg_lift_m;
    wire                             cfg_fold2;
    wire [                      6:0] cfg_lane_count;
    wire [              LANES*4-1:0] cfg_lane_j;
    wire [                      2:0] cfg_block_rows;
    wire [                      3:0] cfg_block_cols;
    wire [                      7:0] cfg_rows;
    wire [                      7:0] cfg_iter_cap;
    wire [                      3:0] cfg_damping;
    wire                             cfg_layered;
    wire [                     15:0] cfg_row_weight;
    wire [                      3:0] cfg_row_plain;
    wire [                 32*3-1:0] cfg_slot_bcol;
    wire [                     31:0] cfg_slot_word_off;
    wire [                 32*7-1:0] cfg_slot_group_rot;
    wire [                 32*4-1:0] cfg_slot_lane_rot;
    wire [                 8*10-1:0] cfg_prior;
    wire [                      4:0] cfg_type_count;
    wire [                 16*2-1:0] cfg_type_row1;
    wire [                 16*2-1:0] cfg_type_row2;
    wire [                 16*3-1:0] cfg_type_slot1a;
    wire [                 16*3-1:0] cfg_type_slot1b;
    wire [                 16*3-1:0] cfg_type_slot2a;
    wire [                 16*3-1:0] cfg_type_slot2b;
    wire [                 16*6-1:0] cfg_type_w_rem;
    wire [                 16*6-1:0] cfg_type_w_pair;
    wire [                     15:0] cfg_type_xchg_word_off;
    wire [                 16*7-1:0] cfg_type_xchg_group_rot;
    wire [                 16*4-1:0] cfg_type_xchg_lane_rot;
    wire [                      4:0] cfg_cpass_count;
    wire [            CPASSES*2-1:0] cfg_cpass_row1;
    wire [            CPASSES*2-1:0] cfg_cpass_row2;
    wire [      CPASSES*ENGINES-1:0] cfg_cpass_engine_en;
    wire [    CPASSES*ENGINES*4-1:0] cfg_cpass_type;
    wire [    CPASSES*ENGINES*8-1:0] cfg_cpass_entry;

    // JOB HANDOFF
    wire                             host_job_valid;
    wire [                      7:0] host_job_tag;
    wire [                      1:0] host_job_error;
    wire [         AJK_MAX_ROWS-1:0] host_job_syndrome;
    wire                             seq_job_take;
    wire                             seq_busy;
    wire                             host_abort_valid;
    wire [                      7:0] host_abort_tag;

    // READ BEATS
    wire                             seq_rd_valid;
    wire [                      2:0] seq_rd_post_word;
    wire [            ENGINES*8-1:0] seq_rd_entry;
    wire [              ENGINES-1:0] seq_rd_engine_en;
    wire [                      6:0] seq_rd_group_rot;
    wire [                      3:0] seq_rd_lane_rot;
    wire                             seq_rd_first_iter;
    wire [       AJK_BEAT_TAG_W-1:0] seq_rd_tag;
    wire [                LANES-1:0] seq_rd_syndrome;
    wire                             seq_bank;
    wire [     LANES*AJK_POST_W-1:0] vnu_rd_post;

    wire                             msg_beat_valid;
    wire [     LANES*AJK_POST_W-1:0] msg_beat_post;
    wire [         PLANES*MSG_W-1:0] msg_beat_old;
    wire [       AJK_BEAT_TAG_W-1:0] msg_beat_tag;
    wire [                LANES-1:0] msg_beat_syndrome;

    // EMIT BEATS
    wire                             cnu_em_valid;
    wire [      LANES*AJK_LLR_W-1:0] cnu_em_new;
    wire [      LANES*AJK_LLR_W-1:0] cnu_em_old;
    wire [                      7:0] cnu_em_entry;
    wire [                      2:0] cnu_em_post_word;
    wire [                      6:0] cnu_em_group_rot;
    wire [                      3:0] cnu_em_lane_rot;
    wire                             cnu_em_pass_last;

    wire                             clu_em_valid;
    wire [         PLANES*MSG_W-1:0] clu_em_new;
    wire [         PLANES*MSG_W-1:0] clu_em_old;
    wire [               PLANES-1:0] clu_em_plane_en;
    wire [             PLANES*6-1:0] clu_em_weight;
    wire [            ENGINES*8-1:0] clu_em_entry;
    wire [                      2:0] clu_em_post_word;
    wire [                      6:0] clu_em_group_rot;
    wire [                      3:0] clu_em_lane_rot;
    wire                             clu_em_pass_last;

    // CONTROL
    wire                             seq_job_start;
    wire                             seq_flood_swap;
    wire                             seq_layer_end;
    wire                             seq_snapshot;
    wire                             vnu_acc_last;
    wire [            SNAP_BITS-1:0] vnu_snap;
    wire [            POST_BITS-1:0] vnu_post;

    wire [AJK_CHECK_WORDS*LANES-1:0] seq_syndrome;
    wire                             seq_chk_start;
    wire                             out_chk_done;
    wire [                      8:0] out_chk_resid;
    wire                             seq_done_valid;
    wire [                      7:0] seq_done_tag;
    wire [                      7:0] seq_done_iter;
    wire                             seq_done_aborted;
    wire [                      1:0] seq_done_error;
    wire [             OSC_BITS-1:0] seq_osc_count;
    wire                             out_done_ready;
    wire                             out_idle;

    wire                             out_res_valid;
    wire [                     63:0] out_res_status;
    wire [      AJK_MAX_COLUMNS-1:0] out_res_correction;
    wire                             host_res_ready;
    wire                             out_soft_valid;
    wire [            SOFT_BITS-1:0] out_soft_record;
    wire                             host_soft_ready;

    wire                             msg_idle;
    wire                             cnu_idle;
    wire                             clu_idle;
    wire                             vnu_idle;

    // MESSAGE MEMORY WRITE PATH
    wire                             vnu_wr_valid;
    wire [            ENGINES*8-1:0] vnu_wr_entry;
    wire [               PLANES-1:0] vnu_wr_plane_en;
    wire [         PLANES*MSG_W-1:0] vnu_wr_msg;
    wire                             vnu_sum_valid;
    wire [    LANES*AJK_DELTA_W-1:0] vnu_sum_delta;
    wire [                      6:0] vnu_sum_group_rot;
    wire [                      3:0] vnu_sum_lane_rot;
    wire [    LANES*AJK_DELTA_W-1:0] msg_sh_delta;

    // HOST
    ajk_host #(
        .LANES             (LANES),
        .CLUSTER_ENABLE    (CLUSTER_ENABLE),
        .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
        .CLU_ENGINES       (ENGINES)
    ) u_host (
        .clk                    (clk),
        .rst_n                  (core_rst_n),
        .s_axil_awvalid         (s_axil_awvalid),
        .s_axil_awready         (s_axil_awready),
        .s_axil_awaddr          (s_axil_awaddr),
        .s_axil_awprot          (s_axil_awprot),
        .s_axil_wvalid          (s_axil_wvalid),
        .s_axil_wready          (s_axil_wready),
        .s_axil_wdata           (s_axil_wdata),
        .s_axil_wstrb           (s_axil_wstrb),
        .s_axil_bvalid          (s_axil_bvalid),
        .s_axil_bready          (s_axil_bready),
        .s_axil_bresp           (s_axil_bresp),
        .s_axil_arvalid         (s_axil_arvalid),
        .s_axil_arready         (s_axil_arready),
        .s_axil_araddr          (s_axil_araddr),
        .s_axil_arprot          (s_axil_arprot),
        .s_axil_rvalid          (s_axil_rvalid),
        .s_axil_rready          (s_axil_rready),
        .s_axil_rdata           (s_axil_rdata),
        .s_axil_rresp           (s_axil_rresp),
        .s_axis_synd_tvalid     (s_axis_synd_tvalid),
        .s_axis_synd_tready     (s_axis_synd_tready),
        .s_axis_synd_tdata      (s_axis_synd_tdata),
        .s_axis_synd_tuser      (s_axis_synd_tuser),
        .s_axis_synd_tlast      (s_axis_synd_tlast),
        .m_axis_res_tvalid      (m_axis_res_tvalid),
        .m_axis_res_tready      (m_axis_res_tready),
        .m_axis_res_tdata       (m_axis_res_tdata),
        .m_axis_res_tuser       (m_axis_res_tuser),
        .m_axis_res_tlast       (m_axis_res_tlast),
        .m_axis_soft_tvalid     (m_axis_soft_tvalid),
        .m_axis_soft_tready     (m_axis_soft_tready),
        .m_axis_soft_tdata      (m_axis_soft_tdata),
        .m_axis_soft_tuser      (m_axis_soft_tuser),
        .m_axis_soft_tlast      (m_axis_soft_tlast),
        .cfg_enable             (cfg_enable),
        .cfg_lift_l             (cfg_lift_l),
        .cfg_lift_m             (cfg_lift_m),
        .cfg_fold2              (cfg_fold2),
        .cfg_lane_count         (cfg_lane_count),
        .cfg_lane_j             (cfg_lane_j),
        .cfg_block_rows         (cfg_block_rows),
        .cfg_block_cols         (cfg_block_cols),
        .cfg_columns            (cfg_columns),
        .cfg_rows               (cfg_rows),
        .cfg_iter_cap           (cfg_iter_cap),
        .cfg_damping            (cfg_damping),
        .cfg_layered            (cfg_layered),
        .cfg_row_weight         (cfg_row_weight),
        .cfg_row_plain          (cfg_row_plain),
        .cfg_plain_count        (cfg_plain_count),
        .cfg_slot_bcol          (cfg_slot_bcol),
        .cfg_slot_word_off      (cfg_slot_word_off),
        .cfg_slot_group_rot     (cfg_slot_group_rot),
        .cfg_slot_lane_rot      (cfg_slot_lane_rot),
        .cfg_prior              (cfg_prior),
        .cfg_type_count         (cfg_type_count),
        .cfg_type_row1          (cfg_type_row1),
        .cfg_type_row2          (cfg_type_row2),
        .cfg_type_slot1a        (cfg_type_slot1a),
        .cfg_type_slot1b        (cfg_type_slot1b),
        .cfg_type_slot2a        (cfg_type_slot2a),
        .cfg_type_slot2b        (cfg_type_slot2b),
        .cfg_type_w_rem         (cfg_type_w_rem),
        .cfg_type_w_pair        (cfg_type_w_pair),
        .cfg_type_xchg_word_off (cfg_type_xchg_word_off),
        .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
        .cfg_type_xchg_lane_rot (cfg_type_xchg_lane_rot),
        .cfg_cpass_count        (cfg_cpass_count),
        .cfg_cpass_row1         (cfg_cpass_row1),
        .cfg_cpass_row2         (cfg_cpass_row2),
        .cfg_cpass_engine_en    (cfg_cpass_engine_en),
        .cfg_cpass_type         (cfg_cpass_type),
        .cfg_cpass_entry        (cfg_cpass_entry),
        .host_job_valid         (host_job_valid),
        .host_job_tag           (host_job_tag),
        .host_job_error         (host_job_error),
        .host_job_syndrome      (host_job_syndrome),
        .seq_job_take           (seq_job_take),
        .seq_busy               (seq_busy),
        .out_idle               (out_idle),
        .host_abort_valid       (host_abort_valid),
        .host_abort_tag         (host_abort_tag),
        .out_res_valid          (out_res_valid),
        .out_res_status         (out_res_status),
        .out_res_correction     (out_res_correction),
        .host_res_ready         (host_res_ready),
        .out_soft_valid         (out_soft_valid),
        .out_soft_record        (out_soft_record),
        .host_soft_ready        (host_soft_ready)
    );

    // SEQUENCER
    ajk_seq #(
        .LANES             (LANES),
        .CLUSTER_ENABLE    (CLUSTER_ENABLE),
        .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
        .CLU_ENGINES       (ENGINES)
    ) u_seq (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .cfg_lift_m         (cfg_lift_m),
        .cfg_fold2          (cfg_fold2),
        .cfg_lane_count     (cfg_lane_count),
        .cfg_rows           (cfg_rows),
        .cfg_iter_cap       (cfg_iter_cap),
        .cfg_layered        (cfg_layered),
        .cfg_row_weight     (cfg_row_weight),
        .cfg_row_plain      (cfg_row_plain),
        .cfg_slot_bcol      (cfg_slot_bcol),
        .cfg_slot_word_off  (cfg_slot_word_off),
        .cfg_slot_group_rot (cfg_slot_group_rot),
        .cfg_slot_lane_rot  (cfg_slot_lane_rot),
        .cfg_cpass_count    (cfg_cpass_count),
        .cfg_cpass_row1     (cfg_cpass_row1),
        .cfg_cpass_row2     (cfg_cpass_row2),
        .cfg_cpass_engine_en(cfg_cpass_engine_en),
        .cfg_cpass_entry    (cfg_cpass_entry),
        .host_job_valid     (host_job_valid),
        .host_job_tag       (host_job_tag),
        .host_job_error     (host_job_error),
        .host_job_syndrome  (host_job_syndrome),
        .seq_job_take       (seq_job_take),
        .seq_busy           (seq_busy),
        .host_abort_valid   (host_abort_valid),
        .host_abort_tag     (host_abort_tag),
        .seq_rd_valid       (seq_rd_valid),
        .seq_rd_post_word   (seq_rd_post_word),
        .seq_rd_entry       (seq_rd_entry),
        .seq_rd_engine_en   (seq_rd_engine_en),
        .seq_rd_group_rot   (seq_rd_group_rot),
        .seq_rd_lane_rot    (seq_rd_lane_rot),
        .seq_rd_first_iter  (seq_rd_first_iter),
        .seq_rd_tag         (seq_rd_tag),
        .seq_rd_syndrome    (seq_rd_syndrome),
        .seq_bank           (seq_bank),
        .seq_job_start      (seq_job_start),
        .seq_flood_swap     (seq_flood_swap),
        .seq_layer_end      (seq_layer_end),
        .seq_snapshot       (seq_snapshot),
        .vnu_acc_last       (vnu_acc_last),
        .vnu_snap           (vnu_snap),
        .seq_syndrome       (seq_syndrome),
        .seq_chk_start      (seq_chk_start),
        .out_chk_done       (out_chk_done),
        .out_chk_resid      (out_chk_resid),
        .seq_done_valid     (seq_done_valid),
        .seq_done_tag       (seq_done_tag),
        .seq_done_iter      (seq_done_iter),
        .seq_done_aborted   (seq_done_aborted),
        .seq_done_error     (seq_done_error),
        .seq_osc_count      (seq_osc_count),
        .out_done_ready     (out_done_ready),
        .out_idle           (out_idle),
        .msg_idle           (msg_idle),
        .cnu_idle           (cnu_idle),
        .clu_idle           (clu_idle),
        .vnu_idle           (vnu_idle)
    );

    // MESSAGE MEMORY AND SHIFTERS
    ajk_msg #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE),
        .CLU_ENGINES   (CLU_ENGINES)
    ) u_msg (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .cfg_lift_m       (cfg_lift_m),
        .cfg_lane_count   (cfg_lane_count),
        .cfg_lane_j       (cfg_lane_j),
        .seq_rd_valid     (seq_rd_valid),
        .seq_rd_entry     (seq_rd_entry),
        .seq_rd_engine_en (seq_rd_engine_en),
        .seq_rd_group_rot (seq_rd_group_rot),
        .seq_rd_lane_rot  (seq_rd_lane_rot),
        .seq_rd_first_iter(seq_rd_first_iter),
        .seq_rd_tag       (seq_rd_tag),
        .seq_rd_syndrome  (seq_rd_syndrome),
        .seq_bank         (seq_bank),
        .vnu_rd_post      (vnu_rd_post),
        .msg_beat_valid   (msg_beat_valid),
        .msg_beat_post    (msg_beat_post),
        .msg_beat_old     (msg_beat_old),
        .msg_beat_tag     (msg_beat_tag),
        .msg_beat_syndrome(msg_beat_syndrome),
        .vnu_wr_valid     (vnu_wr_valid),
        .vnu_wr_entry     (vnu_wr_entry),
        .vnu_wr_plane_en  (vnu_wr_plane_en),
        .vnu_wr_msg       (vnu_wr_msg),
        .vnu_sum_valid    (vnu_sum_valid),
        .vnu_sum_delta    (vnu_sum_delta),
        .vnu_sum_group_rot(vnu_sum_group_rot),
        .vnu_sum_lane_rot (vnu_sum_lane_rot),
        .msg_sh_valid     (msg_sh_valid),
        .msg_sh_delta     (msg_sh_delta),
        .msg_idle         (msg_idle)
    );

    // PLAIN CHECKS
    ajk_cnu #(
        .LANES(LANES)
    ) u_cnu (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .msg_beat_valid   (msg_beat_valid),
        .msg_beat_post    (msg_beat_post),
        .msg_beat_old0    (msg_beat_old[MSG_W-1:0]),
        .msg_beat_tag     (msg_beat_tag),
        .msg_beat_syndrome(msg_beat_syndrome),
        .cnu_em_valid     (cnu_em_valid),
        .cnu_em_new       (cnu_em_new),
        .cnu_em_old       (cnu_em_old),
        .cnu_em_entry     (cnu_em_entry),
        .cnu_em_post_word (cnu_em_post_word),
        .cnu_em_group_rot (cnu_em_group_rot),
        .cnu_em_lane_rot  (cnu_em_lane_rot),
        .cnu_em_pass_last (cnu_em_pass_last),
        .cnu_idle         (cnu_idle)
    );

    // CLUSTER REGIONS
    generate
        if (CLUSTER_ENABLE != 0) begin : g_cluster
            ajk_clu #(
                .LANES      (LANES),
                .CLU_ENGINES(CLU_ENGINES)
            ) u_clu (
                .clk                    (clk),
                .rst_n                  (core_rst_n),
                .cfg_lift_m             (cfg_lift_m),
                .cfg_lane_count         (cfg_lane_count),
                .cfg_lane_j             (cfg_lane_j),
                .cfg_fold2              (cfg_fold2),
                .cfg_type_row1          (cfg_type_row1),
                .cfg_type_row2          (cfg_type_row2),
                .cfg_type_slot1a        (cfg_type_slot1a),
                .cfg_type_slot1b        (cfg_type_slot1b),
                .cfg_type_slot2a        (cfg_type_slot2a),
                .cfg_type_slot2b        (cfg_type_slot2b),
                .cfg_type_w_rem         (cfg_type_w_rem),
                .cfg_type_w_pair        (cfg_type_w_pair),
                .cfg_type_xchg_word_off (cfg_type_xchg_word_off),
                .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
                .cfg_type_xchg_lane_rot (cfg_type_xchg_lane_rot),
                .cfg_cpass_engine_en    (cfg_cpass_engine_en),
                .cfg_cpass_type         (cfg_cpass_type),
                .cfg_cpass_entry        (cfg_cpass_entry),
                .msg_beat_valid         (msg_beat_valid),
                .msg_beat_post          (msg_beat_post),
                .msg_beat_old           (msg_beat_old),
                .msg_beat_tag           (msg_beat_tag),
                .msg_beat_syndrome      (msg_beat_syndrome),
                .clu_em_valid           (clu_em_valid),
                .clu_em_new             (clu_em_new),
                .clu_em_old             (clu_em_old),
                .clu_em_plane_en        (clu_em_plane_en),
                .clu_em_weight          (clu_em_weight),
                .clu_em_entry           (clu_em_entry),
                .clu_em_post_word       (clu_em_post_word),
                .clu_em_group_rot       (clu_em_group_rot),
                .clu_em_lane_rot        (clu_em_lane_rot),
                .clu_em_pass_last       (clu_em_pass_last),
                .clu_idle               (clu_idle)
            );
        end else begin : g_no_cluster
            assign clu_em_valid     = 1'b0;
            assign clu_em_new       = {PLANES * MSG_W{1'b0}};
            assign clu_em_old       = {PLANES * MSG_W{1'b0}};
            assign clu_em_plane_en  = {PLANES{1'b0}};
            assign clu_em_weight    = {PLANES * 6{1'b0}};
            assign clu_em_entry     = {ENGINES * 8{1'b0}};
            assign clu_em_post_word = 3'd0;
            assign clu_em_group_rot = 7'd0;
            assign clu_em_lane_rot  = 4'd0;
            assign clu_em_pass_last = 1'b0;
            assign clu_idle         = 1'b1;
        end
    endgenerate

    // POSTERIORS
    ajk_vnu #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE),
        .CLU_ENGINES   (CLU_ENGINES)
    ) u_vnu (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .cfg_prior        (cfg_prior),
        .cfg_block_cols   (cfg_block_cols),
        .cfg_fold2        (cfg_fold2),
        .cfg_lane_count   (cfg_lane_count),
        .cfg_damping      (cfg_damping),
        .cfg_layered      (cfg_layered),
        .seq_rd_valid     (seq_rd_valid),
        .seq_rd_post_word (seq_rd_post_word),
        .vnu_rd_post      (vnu_rd_post),
        .cnu_em_valid     (cnu_em_valid),
        .cnu_em_new       (cnu_em_new),
        .cnu_em_old       (cnu_em_old),
        .cnu_em_entry     (cnu_em_entry),
        .cnu_em_post_word (cnu_em_post_word),
        .cnu_em_group_rot (cnu_em_group_rot),
        .cnu_em_lane_rot  (cnu_em_lane_rot),
        .cnu_em_pass_last (cnu_em_pass_last),
        .clu_em_valid     (clu_em_valid),
        .clu_em_new       (clu_em_new),
        .clu_em_old       (clu_em_old),
        .clu_em_plane_en  (clu_em_plane_en),
        .clu_em_weight    (clu_em_weight),
        .clu_em_entry     (clu_em_entry),
        .clu_em_post_word (clu_em_post_word),
        .clu_em_group_rot (clu_em_group_rot),
        .clu_em_lane_rot  (clu_em_lane_rot),
        .clu_em_pass_last (clu_em_pass_last),
        .vnu_wr_valid     (vnu_wr_valid),
        .vnu_wr_entry     (vnu_wr_entry),
        .vnu_wr_plane_en  (vnu_wr_plane_en),
        .vnu_wr_msg       (vnu_wr_msg),
        .vnu_sum_valid    (vnu_sum_valid),
        .vnu_sum_delta    (vnu_sum_delta),
        .vnu_sum_group_rot(vnu_sum_group_rot),
        .vnu_sum_lane_rot (vnu_sum_lane_rot),
        .msg_sh_delta     (msg_sh_delta),
        .seq_job_start    (seq_job_start),
        .seq_flood_swap   (seq_flood_swap),
        .seq_layer_end    (seq_layer_end),
        .seq_snapshot     (seq_snapshot),
        .vnu_acc_last     (vnu_acc_last),
        .vnu_snap         (vnu_snap),
        .vnu_post         (vnu_post),
        .vnu_idle         (vnu_idle)
    );

    // SYNDROME CHECK AND PACKING
    ajk_out #(
        .LANES             (LANES),
        .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE)
    ) u_out (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .cfg_lift_l        (cfg_lift_l),
        .cfg_lift_m        (cfg_lift_m),
        .cfg_fold2         (cfg_fold2),
        .cfg_lane_count    (cfg_lane_count),
        .cfg_lane_j        (cfg_lane_j),
        .cfg_block_rows    (cfg_block_rows),
        .cfg_block_cols    (cfg_block_cols),
        .cfg_row_weight    (cfg_row_weight),
        .cfg_slot_bcol     (cfg_slot_bcol),
        .cfg_slot_word_off (cfg_slot_word_off),
        .cfg_slot_group_rot(cfg_slot_group_rot),
        .cfg_slot_lane_rot (cfg_slot_lane_rot),
        .vnu_snap          (vnu_snap),
        .vnu_post          (vnu_post),
        .seq_syndrome      (seq_syndrome),
        .seq_chk_start     (seq_chk_start),
        .out_chk_done      (out_chk_done),
        .out_chk_resid     (out_chk_resid),
        .seq_done_valid    (seq_done_valid),
        .seq_done_tag      (seq_done_tag),
        .seq_done_iter     (seq_done_iter),
        .seq_done_aborted  (seq_done_aborted),
        .seq_done_error    (seq_done_error),
        .seq_osc_count     (seq_osc_count),
        .out_done_ready    (out_done_ready),
        .out_res_valid     (out_res_valid),
        .out_res_status    (out_res_status),
        .out_res_correction(out_res_correction),
        .host_res_ready    (host_res_ready),
        .out_soft_valid    (out_soft_valid),
        .out_soft_record   (out_soft_record),
        .host_soft_ready   (host_soft_ready),
        .out_idle          (out_idle)
    );

endmodule
