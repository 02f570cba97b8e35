// Proof harness of the variable unit at two lanes, one engine and two posterior words.

module ajk_vnu_formal #(
    parameter integer LANES      = 2,
    parameter integer POST_WORDS = 2
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [          79:0] cfg_prior,
    input wire [           3:0] cfg_block_cols,
    input wire                  cfg_fold2,
    input wire [           6:0] cfg_lane_count,
    input wire [           3:0] cfg_damping,
    input wire                  cfg_layered,
    input wire                  seq_rd_valid,
    input wire [           2:0] seq_rd_post_word,
    input wire                  cnu_em_valid,
    input wire [  LANES*10-1:0] cnu_em_new,
    input wire [  LANES*10-1:0] cnu_em_old,
    input wire [           7:0] cnu_em_entry,
    input wire [           2:0] cnu_em_post_word,
    input wire [           6:0] cnu_em_group_rot,
    input wire [           3:0] cnu_em_lane_rot,
    input wire                  cnu_em_pass_last,
    input wire                  clu_em_valid,
    input wire [2*LANES*10-1:0] clu_em_new,
    input wire [2*LANES*10-1:0] clu_em_old,
    input wire [           1:0] clu_em_plane_en,
    input wire [          11:0] clu_em_weight,
    input wire [           7:0] clu_em_entry,
    input wire [           2:0] clu_em_post_word,
    input wire [           6:0] clu_em_group_rot,
    input wire [           3:0] clu_em_lane_rot,
    input wire                  clu_em_pass_last,
    input wire [  LANES*13-1:0] msg_sh_delta,
    input wire                  seq_job_start,
    input wire                  seq_flood_swap,
    input wire                  seq_layer_end,
    input wire                  seq_snapshot
);

  // The message unit's shifter is cut away: the rotated sum is a free input,
  // so the proofs hold for every delta.
  wire [  LANES*17-1:0] vnu_rd_post;
  wire                  vnu_wr_valid;
  wire [           7:0] vnu_wr_entry;
  wire [           1:0] vnu_wr_plane_en;
  wire [2*LANES*10-1:0] vnu_wr_msg;
  wire                  vnu_sum_valid;
  wire [  LANES*13-1:0] vnu_sum_delta;
  wire [           6:0] vnu_sum_group_rot;
  wire [           3:0] vnu_sum_lane_rot;
  wire                  vnu_acc_last;
  wire [   8*LANES-1:0] vnu_snap;
  wire [8*LANES*17-1:0] vnu_post;
  wire                  vnu_idle;

  ajk_vnu #(
      .LANES         (LANES),
      .CLUSTER_ENABLE(1),
      .CLU_ENGINES   (1),
      .POST_WORDS    (POST_WORDS)
  ) u_dut (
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

  // PROPERTIES
  // The bound parameters are resolved in the unit's scope, so the choice of
  // properties comes in as a macro.
`ifndef AJK_VNU_CHECK_DATA
  `define AJK_VNU_CHECK_DATA 0
`endif

  bind ajk_vnu ajk_vnu_props #(
      .FORMAL    (1),
      .LANES     (LANES),
      .POST_WORDS(POST_WORDS),
      .CHECK_DATA(`AJK_VNU_CHECK_DATA)
  ) u_props (.*);

endmodule
