// Cluster unit and the variable unit, connected as in the top with the emit beat kept inside.

module ajk_clu_entry_formal #(
    parameter integer LANES       = 121,
    parameter integer CLU_ENGINES = 3
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [                 3:0] cfg_lift_m,
    input wire [                 6:0] cfg_lane_count,
    input wire [         LANES*4-1:0] cfg_lane_j,
    input wire                        cfg_fold2,
    input wire [                31:0] cfg_type_row1,
    input wire [                31:0] cfg_type_row2,
    input wire [                47:0] cfg_type_slot1a,
    input wire [                47:0] cfg_type_slot1b,
    input wire [                47:0] cfg_type_slot2a,
    input wire [                47:0] cfg_type_slot2b,
    input wire [                95:0] cfg_type_w_rem,
    input wire [                95:0] cfg_type_w_pair,
    input wire [                15:0] cfg_type_xchg_word_off,
    input wire [               111:0] cfg_type_xchg_group_rot,
    input wire [                63:0] cfg_type_xchg_lane_rot,
    input wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input wire [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    input wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry,
    input wire [            8*10-1:0] cfg_prior,
    input wire [                 3:0] cfg_block_cols,
    input wire [                 3:0] cfg_damping,
    input wire                        cfg_layered,

    // READ BEATS
    input  wire                              msg_beat_valid,
    input  wire [              LANES*17-1:0] msg_beat_post,
    input  wire [2*CLU_ENGINES*LANES*10-1:0] msg_beat_old,
    input  wire [                      35:0] msg_beat_tag,
    input  wire [                 LANES-1:0] msg_beat_syndrome,
    input  wire                              seq_rd_valid,
    input  wire [                       2:0] seq_rd_post_word,
    output wire [              LANES*17-1:0] vnu_rd_post,

    // PLAIN CHECK UNIT
    input wire                cnu_em_valid,
    input wire [LANES*10-1:0] cnu_em_new,
    input wire [LANES*10-1:0] cnu_em_old,
    input wire [         7:0] cnu_em_entry,
    input wire [         2:0] cnu_em_post_word,
    input wire [         6:0] cnu_em_group_rot,
    input wire [         3:0] cnu_em_lane_rot,
    input wire                cnu_em_pass_last,

    // CLUSTER UNIT DRAIN
    output wire clu_idle,

    // MESSAGE UNIT
    output wire                              vnu_wr_valid,
    output wire [         CLU_ENGINES*8-1:0] vnu_wr_entry,
    output wire [         2*CLU_ENGINES-1:0] vnu_wr_plane_en,
    output wire [2*CLU_ENGINES*LANES*10-1:0] vnu_wr_msg,
    output wire                              vnu_sum_valid,
    output wire [              LANES*13-1:0] vnu_sum_delta,
    output wire [                       6:0] vnu_sum_group_rot,
    output wire [                       3:0] vnu_sum_lane_rot,
    input  wire [              LANES*13-1:0] msg_sh_delta,

    // SEQUENCER
    input  wire                  seq_job_start,
    input  wire                  seq_flood_swap,
    input  wire                  seq_layer_end,
    input  wire                  seq_snapshot,
    output wire                  vnu_acc_last,
    output wire [   8*LANES-1:0] vnu_snap,
    output wire [8*LANES*17-1:0] vnu_post,
    output wire                  vnu_idle
);

  // EMIT BEATS
  // The emit beat stays inside, as in the top, where only the variable unit reads it.
  wire                              clu_em_valid;
  wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_new;
  wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_old;
  wire [         2*CLU_ENGINES-1:0] clu_em_plane_en;
  wire [       2*CLU_ENGINES*6-1:0] clu_em_weight;
  wire [         CLU_ENGINES*8-1:0] clu_em_entry;
  wire [                       2:0] clu_em_post_word;
  wire [                       6:0] clu_em_group_rot;
  wire [                       3:0] clu_em_lane_rot;
  wire                              clu_em_pass_last;

  // CLUSTER REGIONS
  ajk_clu #(
      .LANES      (LANES),
      .CLU_ENGINES(CLU_ENGINES)
  ) u_clu (
      .clk                    (clk),
      .rst_n                  (rst_n),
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

  // POSTERIORS
  ajk_vnu #(
      .LANES         (LANES),
      .CLUSTER_ENABLE(1),
      .CLU_ENGINES   (CLU_ENGINES)
  ) u_vnu (
      .clk              (clk),
      .rst_n            (rst_n),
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

endmodule
