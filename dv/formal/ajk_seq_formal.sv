// Proof harness of the sequencer at four lanes, with a pipeline model that answers its beats.

module ajk_seq_formal #(
    parameter integer LANES          = 4,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3,
    parameter integer CONFIG         = 0,  // 0 two plain rows, 1 cluster pass and a plain row, 2 fold into two words
    parameter integer ACC_BOUND      = 16,
    parameter integer CHECK_BOUND    = 8,
    parameter integer READY_BOUND    = 8,
    parameter integer STALL_BOUND    = 24,
    parameter integer CHECK_PROGRESS = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire [        7:0] cfg_iter_cap,
    input wire               cfg_layered,
    input wire               host_job_valid,
    input wire [        7:0] host_job_tag,
    input wire [        1:0] host_job_error,
    input wire [      143:0] host_job_syndrome,
    input wire               host_abort_valid,
    input wire [        7:0] host_abort_tag,
    input wire               vnu_acc_last,
    input wire [8*LANES-1:0] vnu_snap,
    input wire               out_chk_done,
    input wire [        8:0] out_chk_resid,
    input wire               out_done_ready,
    input wire               out_idle
);

  `include "ajk_defs.vh"

  localparam integer PIPE_TAIL = 3;  // cycles a non-flagged beat keeps the pipeline busy

  // CONFIGURATION
  localparam [3:0] LIFT_M = 4'd2;
  localparam [0:0] FOLD2 = (CONFIG == 2);
  localparam [6:0] LANE_COUNT = 7'd4;
  localparam [7:0] ROWS = 8'd8;
  localparam [15:0] ROW_WEIGHT = (CONFIG == 0) ? {4'd0, 4'd0, 4'd3, 4'd2} :
                                 (CONFIG == 1) ? {4'd0, 4'd0, 4'd2, 4'd4} :
                                                 {4'd0, 4'd0, 4'd0, 4'd3};
  localparam [3:0] ROW_PLAIN = (CONFIG == 0) ? 4'b0011 : (CONFIG == 1) ? 4'b0010 : 4'b0001;
  // The cluster pass holds two types of row 0 (one when E is 1) and follows plain row 1.
  localparam integer E = CLU_ENGINES;
  localparam [E-1:0] ENGINE0_ONLY = 1;
  localparam [4:0] CPASS_COUNT = (CONFIG == 1) ? 5'd1 : 5'd0;
  localparam [16*E-1:0] CPASS_ENGINE_EN = (CONFIG == 1) ? {{(16 * E - 2) {1'b0}}, (E > 1), 1'b1} :
                                                          {16 * E{1'b0}};
  localparam [16*E*8-1:0] CPASS_ENTRY = (CONFIG == 1) ? {{(16 * E * 8 - 8) {1'b0}}, 8'd8} :
                                                        {16 * E * 8{1'b0}};

  // PIPELINE MODEL
  wire                 seq_rd_valid;
  wire [         35:0] seq_rd_tag;
  reg                  drain_open_q;
  reg  [          1:0] read_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open_q <= 1'b0;
      read_age_q   <= 2'd3;
    end else begin
      if (seq_rd_valid && seq_rd_tag[AJK_TAG_PASS_LAST]) drain_open_q <= 1'b1;
      else if (vnu_acc_last) drain_open_q <= 1'b0;
      read_age_q <= seq_rd_valid ? 2'd0 : (read_age_q == 2'd3) ? 2'd3 : read_age_q + 1'b1;
    end
  end

  wire pipe_idle = !(drain_open_q && !vnu_acc_last) && (read_age_q >= PIPE_TAIL) && !seq_rd_valid;

  // DEVICE UNDER PROOF
  wire                  seq_job_take;
  wire                  seq_busy;
  wire [           2:0] seq_rd_post_word;
  wire [         E*8-1:0] seq_rd_entry;
  wire [           E-1:0] seq_rd_engine_en;
  wire [           6:0] seq_rd_group_rot;
  wire [           3:0] seq_rd_lane_rot;
  wire                  seq_rd_first_iter;
  wire [     LANES-1:0] seq_rd_syndrome;
  wire                  seq_bank;
  wire                  seq_job_start;
  wire                  seq_flood_swap;
  wire                  seq_layer_end;
  wire                  seq_snapshot;
  wire [   4*LANES-1:0] seq_syndrome;
  wire                  seq_chk_start;
  wire                  seq_done_valid;
  wire [           7:0] seq_done_tag;
  wire [           7:0] seq_done_iter;
  wire                  seq_done_aborted;
  wire [           1:0] seq_done_error;
  wire [8*LANES*4-1:0]  seq_osc_count;

  ajk_seq #(
      .LANES             (LANES),
      .CLUSTER_ENABLE    (CLUSTER_ENABLE),
      .SOFT_OUTPUT_ENABLE(1),
      .CLU_ENGINES       (CLU_ENGINES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_lift_m        (LIFT_M),
      .cfg_fold2         (FOLD2),
      .cfg_lane_count    (LANE_COUNT),
      .cfg_rows          (ROWS),
      .cfg_iter_cap      (cfg_iter_cap),
      .cfg_layered       (cfg_layered),
      .cfg_row_weight    (ROW_WEIGHT),
      .cfg_row_plain     (ROW_PLAIN),
      .cfg_slot_bcol     ({32 * 3{1'b0}}),
      .cfg_slot_word_off (32'd0),
      .cfg_slot_group_rot({32 * 7{1'b0}}),
      .cfg_slot_lane_rot ({32 * 4{1'b0}}),
      .cfg_cpass_count   (CPASS_COUNT),
      .cfg_cpass_row1    (32'd0),
      .cfg_cpass_row2    (32'd0),
      .cfg_cpass_engine_en(CPASS_ENGINE_EN),
      .cfg_cpass_entry   (CPASS_ENTRY),
      .host_job_valid    (host_job_valid),
      .host_job_tag      (host_job_tag),
      .host_job_error    (host_job_error),
      .host_job_syndrome (host_job_syndrome),
      .seq_job_take      (seq_job_take),
      .seq_busy          (seq_busy),
      .host_abort_valid  (host_abort_valid),
      .host_abort_tag    (host_abort_tag),
      .seq_rd_valid      (seq_rd_valid),
      .seq_rd_post_word  (seq_rd_post_word),
      .seq_rd_entry      (seq_rd_entry),
      .seq_rd_engine_en  (seq_rd_engine_en),
      .seq_rd_group_rot  (seq_rd_group_rot),
      .seq_rd_lane_rot   (seq_rd_lane_rot),
      .seq_rd_first_iter (seq_rd_first_iter),
      .seq_rd_tag        (seq_rd_tag),
      .seq_rd_syndrome   (seq_rd_syndrome),
      .seq_bank          (seq_bank),
      .seq_job_start     (seq_job_start),
      .seq_flood_swap    (seq_flood_swap),
      .seq_layer_end     (seq_layer_end),
      .seq_snapshot      (seq_snapshot),
      .vnu_acc_last      (vnu_acc_last),
      .vnu_snap          (vnu_snap),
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
      .out_idle          (out_idle),
      .msg_idle          (pipe_idle),
      .cnu_idle          (pipe_idle),
      .clu_idle          (pipe_idle),
      .vnu_idle          (pipe_idle)
  );

  // PROPERTIES
  // The cluster pass outlasts the longest check the environment allows, so in that
  // configuration no drain can end while a check is still open and that cover is left out.
  ajk_seq_props #(
      .FORMAL        (1),
      .ACC_BOUND     (ACC_BOUND),
      .CHECK_BOUND   (CHECK_BOUND),
      .READY_BOUND   (READY_BOUND),
      .STALL_BOUND   (STALL_BOUND),
      .CHECK_SAFETY  (CHECK_PROGRESS == 0),
      .CHECK_PROGRESS(CHECK_PROGRESS),
      .COVER_HOLD    (CONFIG != 1)
  ) u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_iter_cap    (cfg_iter_cap),
      .cfg_layered     (cfg_layered),
      .cfg_fold2       (FOLD2),
      .cfg_row_weight  (ROW_WEIGHT),
      .cfg_row_plain   (ROW_PLAIN),
      .cfg_cpass_count (CPASS_COUNT),
      .cfg_cpass_row1  (32'd0),
      .cfg_cpass_row2  (32'd0),
      .host_job_valid  (host_job_valid),
      .host_job_tag    (host_job_tag),
      .host_job_error  (host_job_error),
      .seq_job_take    (seq_job_take),
      .seq_busy        (seq_busy),
      .host_abort_valid(host_abort_valid),
      .host_abort_tag  (host_abort_tag),
      .seq_rd_valid    (seq_rd_valid),
      .seq_rd_tag      (seq_rd_tag),
      .seq_job_start   (seq_job_start),
      .vnu_acc_last    (vnu_acc_last),
      .seq_chk_start   (seq_chk_start),
      .out_chk_done    (out_chk_done),
      .out_chk_resid   (out_chk_resid),
      .seq_done_valid  (seq_done_valid),
      .seq_done_tag    (seq_done_tag),
      .seq_done_iter   (seq_done_iter),
      .seq_done_aborted(seq_done_aborted),
      .seq_done_error  (seq_done_error),
      .out_done_ready  (out_done_ready),
      .out_idle        (out_idle),
      .msg_idle        (pipe_idle),
      .cnu_idle        (pipe_idle),
      .clu_idle        (pipe_idle),
      .vnu_idle        (pipe_idle)
  );

  // ENGINES AND ENTRIES
  // Plain beats read engine 0 alone. Cluster beats read the engines of pass 0 at
  // their entry bases, and an engine outside the pass reads nothing.
  wire       rd_plain = (seq_rd_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_PLAIN);
  wire [7:0] rd_low = {4'd0, FOLD2 & seq_rd_tag[AJK_TAG_WORD], seq_rd_tag[AJK_TAG_SLOT_LSB+:3]};
  wire [E*8-1:0] rd_entry_expect;

  genvar engine;
  generate
    for (engine = 0; engine < E; engine = engine + 1) begin : g_entry_expect
      assign rd_entry_expect[engine*8+:8] = CPASS_ENGINE_EN[engine] ?
          (CPASS_ENTRY[engine*8+:8] | rd_low) : 8'd0;
    end
  endgenerate

  always @(*) begin
    if (rst_n && seq_rd_valid && rd_plain) begin
      seq_plain_engine0 : assert (seq_rd_engine_en == ENGINE0_ONLY);
      seq_plain_cpass_zero : assert (seq_rd_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W] == 4'd0);
    end
    if (rst_n && seq_rd_valid && !rd_plain) begin
      seq_cpass_engines : assert (seq_rd_engine_en == CPASS_ENGINE_EN[E-1:0]);
      seq_cpass_index : assert (seq_rd_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W] == 4'd0);
      seq_cpass_entries : assert (seq_rd_entry == rd_entry_expect);
      seq_cpass_tag_entry : assert (seq_rd_tag[AJK_TAG_ENTRY_LSB+:8] == rd_entry_expect[7:0]);
    end
  end

  // SMALL SIZE
  // Four checks a job at most, to keep the iteration and check counters short.
  always @(*) begin
    assume (cfg_iter_cap <= 8'd3);
  end

endmodule
