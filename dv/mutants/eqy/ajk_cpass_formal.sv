// Register file, commit, syndrome input and sequencer of the decoder, connected as in the top, for mutant proofs.

module ajk_cpass_formal #(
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

    // READ BEATS
    output wire                     seq_rd_valid,
    output wire [              2:0] seq_rd_post_word,
    output wire [CLU_ENGINES*8-1:0] seq_rd_entry,
    output wire [  CLU_ENGINES-1:0] seq_rd_engine_en,
    output wire [              6:0] seq_rd_group_rot,
    output wire [              3:0] seq_rd_lane_rot,
    output wire                     seq_rd_first_iter,
    output wire [             35:0] seq_rd_tag,
    output wire [        LANES-1:0] seq_rd_syndrome,
    output wire                     seq_bank,

    // VARIABLE UNIT
    output wire               seq_job_start,
    output wire               seq_flood_swap,
    output wire               seq_layer_end,
    output wire               seq_snapshot,
    input  wire               vnu_acc_last,
    input  wire [8*LANES-1:0] vnu_snap,

    // OUTPUT UNIT
    output wire [  4*LANES-1:0] seq_syndrome,
    output wire                 seq_chk_start,
    input  wire                 out_chk_done,
    input  wire [          8:0] out_chk_resid,
    output wire                 seq_done_valid,
    output wire [          7:0] seq_done_tag,
    output wire [          7:0] seq_done_iter,
    output wire                 seq_done_aborted,
    output wire [          1:0] seq_done_error,
    output wire [8*LANES*4-1:0] seq_osc_count,
    input  wire                 out_done_ready,
    input  wire                 out_idle,
    input  wire                 host_output_empty,

    // DRAIN
    input wire msg_idle,
    input wire cnu_idle,
    input wire clu_idle,
    input wire vnu_idle
);

  // HOST STATE
  wire host_input_receiving;
  wire host_input_full;
  wire seq_busy;
  wire seq_job_take;
  wire host_idle = !host_input_receiving && !host_input_full && !seq_busy && out_idle;
  wire host_drained = host_idle && host_output_empty;
  wire host_abort_valid;
  wire [7:0] host_abort_tag;
  wire host_job_valid;
  wire [7:0] host_job_tag;
  wire [1:0] host_job_error;
  wire [143:0] host_job_syndrome;

  // DERIVED CONFIGURATION
  // These stay inside. In the top the second rows of the pass table reach only the sequencer.
  wire cfg_enable;
  wire [3:0] cfg_lift_l;
  wire [3:0] cfg_lift_m;
  wire cfg_fold2;
  wire [6:0] cfg_lane_count;
  wire [LANES*4-1:0] cfg_lane_j;
  wire [2:0] cfg_block_rows;
  wire [3:0] cfg_block_cols;
  wire [8:0] cfg_columns;
  wire [7:0] cfg_rows;
  wire [7:0] cfg_iter_cap;
  wire [3:0] cfg_damping;
  wire cfg_layered;
  wire [15:0] cfg_row_weight;
  wire [3:0] cfg_row_plain;
  wire [2:0] cfg_plain_count;
  wire [32*3-1:0] cfg_slot_bcol;
  wire [31:0] cfg_slot_word_off;
  wire [32*7-1:0] cfg_slot_group_rot;
  wire [32*4-1:0] cfg_slot_lane_rot;
  wire [8*10-1:0] cfg_prior;
  wire [4:0] cfg_type_count;
  wire [16*2-1:0] cfg_type_row1;
  wire [16*2-1:0] cfg_type_row2;
  wire [16*3-1:0] cfg_type_slot1a;
  wire [16*3-1:0] cfg_type_slot1b;
  wire [16*3-1:0] cfg_type_slot2a;
  wire [16*3-1:0] cfg_type_slot2b;
  wire [16*6-1:0] cfg_type_w_rem;
  wire [16*6-1:0] cfg_type_w_pair;
  wire [15:0] cfg_type_xchg_word_off;
  wire [16*7-1:0] cfg_type_xchg_group_rot;
  wire [16*4-1:0] cfg_type_xchg_lane_rot;
  wire [4:0] cfg_cpass_count;
  wire [16*2-1:0] cfg_cpass_row1;
  wire [16*CLU_ENGINES-1:0] cfg_cpass_engine_en;
  wire [16*CLU_ENGINES*4-1:0] cfg_cpass_type;
  wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry;
  wire [16*2-1:0] cfg_cpass_row2;

  // REGISTER FILE AND COMMIT
  ajk_host_config_formal #(
      .LANES             (LANES),
      .CLUSTER_ENABLE    (CLUSTER_ENABLE),
      .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
      .CLU_ENGINES       (CLU_ENGINES)
  ) u_config (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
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
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .host_idle              (host_idle),
      .host_drained           (host_drained),
      .seq_busy               (seq_busy),
      .cfg_enable             (cfg_enable),
      .host_abort_valid       (host_abort_valid),
      .host_abort_tag         (host_abort_tag),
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
      .cfg_cpass_entry        (cfg_cpass_entry)
  );

  // SYNDROME INPUT
  ajk_host_input u_input (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_synd_tvalid  (s_axis_synd_tvalid),
      .s_axis_synd_tready  (s_axis_synd_tready),
      .s_axis_synd_tdata   (s_axis_synd_tdata),
      .s_axis_synd_tuser   (s_axis_synd_tuser),
      .s_axis_synd_tlast   (s_axis_synd_tlast),
      .cfg_enable          (cfg_enable),
      .cfg_rows            (cfg_rows),
      .host_job_valid      (host_job_valid),
      .host_job_tag        (host_job_tag),
      .host_job_error      (host_job_error),
      .host_job_syndrome   (host_job_syndrome),
      .seq_job_take        (seq_job_take),
      .host_input_receiving(host_input_receiving),
      .host_input_full     (host_input_full)
  );

  // SEQUENCER
  ajk_seq #(
      .LANES             (LANES),
      .CLUSTER_ENABLE    (CLUSTER_ENABLE),
      .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
      .CLU_ENGINES       (CLU_ENGINES)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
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

endmodule
