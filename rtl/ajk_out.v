// Output unit: syndrome check of each estimate and packing of the job result.

module ajk_out #(
    parameter integer LANES              = 121,
    parameter integer SOFT_OUTPUT_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [        3:0] cfg_lift_l,
    input wire [        3:0] cfg_lift_m,
    input wire               cfg_fold2,
    input wire [        6:0] cfg_lane_count,
    input wire [LANES*4-1:0] cfg_lane_j,
    input wire [        2:0] cfg_block_rows,
    input wire [        3:0] cfg_block_cols,
    input wire [    4*4-1:0] cfg_row_weight,
    input wire [   32*3-1:0] cfg_slot_bcol,
    input wire [       31:0] cfg_slot_word_off,
    input wire [   32*7-1:0] cfg_slot_group_rot,
    input wire [   32*4-1:0] cfg_slot_lane_rot,

    // VARIABLE UNIT
    input wire [   8*LANES-1:0] vnu_snap,
    input wire [8*LANES*17-1:0] vnu_post,

    // SEQUENCER
    input  wire [  4*LANES-1:0] seq_syndrome,
    input  wire                 seq_chk_start,
    output wire                 out_chk_done,
    output wire [          8:0] out_chk_resid,
    input  wire                 seq_done_valid,
    input  wire [          7:0] seq_done_tag,
    input  wire [          7:0] seq_done_iter,
    input  wire                 seq_done_aborted,
    input  wire [          1:0] seq_done_error,
    input  wire [8*LANES*4-1:0] seq_osc_count,
    output wire                 out_done_ready,

    // HOST OUTPUT BUFFERS
    output reg               out_res_valid,
    output reg  [      63:0] out_res_status,
    output wire [     287:0] out_res_correction,
    input  wire              host_res_ready,
    output wire              out_soft_valid,
    output wire [288*16-1:0] out_soft_record,
    input  wire              host_soft_ready,

    output wire out_idle
);

    `include "ajk_defs.vh"

    localparam integer COLUMNS = AJK_MAX_COLUMNS;
    localparam integer SOFT_COL_W = AJK_SOFT_COL_W;
    localparam integer FIELD_W = (SOFT_OUTPUT_ENABLE != 0) ? 1 + SOFT_COL_W : 1;
    localparam integer RESID_W = AJK_RESID_W;

    // SYNDROME CHECK
    wire               out_chk_busy;
    wire [8*LANES-1:0] out_snap_last;
    wire [RESID_W-1:0] out_resid_last;

    ajk_out_check #(
        .LANES(LANES)
    ) u_check (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_lift_m        (cfg_lift_m),
        .cfg_fold2         (cfg_fold2),
        .cfg_lane_count    (cfg_lane_count),
        .cfg_lane_j        (cfg_lane_j),
        .cfg_block_rows    (cfg_block_rows),
        .cfg_row_weight    (cfg_row_weight),
        .cfg_slot_bcol     (cfg_slot_bcol),
        .cfg_slot_word_off (cfg_slot_word_off),
        .cfg_slot_group_rot(cfg_slot_group_rot),
        .cfg_slot_lane_rot (cfg_slot_lane_rot),
        .vnu_snap          (vnu_snap),
        .seq_syndrome      (seq_syndrome),
        .seq_chk_start     (seq_chk_start),
        .out_chk_done      (out_chk_done),
        .out_chk_resid     (out_chk_resid),
        .out_chk_busy      (out_chk_busy),
        .out_snap_last     (out_snap_last),
        .out_resid_last    (out_resid_last)
    );

    // JOB END
    wire out_soft_ready = (SOFT_OUTPUT_ENABLE == 0) || host_soft_ready;
    wire out_done_take = seq_done_valid && out_done_ready;
    wire out_done_decoded = (seq_done_error == AJK_JOB_OK);
    wire out_pack_busy;
    wire out_pack_last;

    assign out_done_ready = !out_pack_busy && !out_res_valid && host_res_ready && out_soft_ready;

    // STATUS BEAT
    reg [63:0] out_status_beat;

    always @(*) begin
        out_status_beat = 64'd0;
        out_status_beat[AJK_RES_TAG_LSB+:8] = seq_done_tag;
        out_status_beat[AJK_RES_CONVERGED] = out_done_decoded && !seq_done_aborted &&
                                         (out_resid_last == {RESID_W{1'b0}});
        out_status_beat[AJK_RES_ABORTED] = seq_done_aborted;
        out_status_beat[AJK_RES_ERR_LSB+:2] = seq_done_error;
        if (out_done_decoded) begin
            out_status_beat[AJK_RES_ITER_LSB+:8] = seq_done_iter;
            out_status_beat[AJK_RES_RESID_LSB+:RESID_W] = out_resid_last;
        end
    end

    always @(posedge clk) begin
        if (out_done_take) begin
            out_res_status <= out_status_beat;
        end
    end

    // RECORD
    wire [COLUMNS*FIELD_W-1:0] out_pack_record;

    ajk_out_pack #(
        .LANES             (LANES),
        .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
        .FIELD_W           (FIELD_W)
    ) u_pack (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_lift_l     (cfg_lift_l),
        .cfg_lift_m     (cfg_lift_m),
        .cfg_fold2      (cfg_fold2),
        .cfg_lane_count (cfg_lane_count),
        .cfg_block_cols (cfg_block_cols),
        .out_snap_last  (out_snap_last),
        .vnu_post       (vnu_post),
        .seq_osc_count  (seq_osc_count),
        .out_pack_start (out_done_take),
        .out_pack_zero  (!out_done_decoded),
        .out_pack_busy  (out_pack_busy),
        .out_pack_last  (out_pack_last),
        .out_pack_record(out_pack_record)
    );

    // HANDOVER
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_res_valid <= 1'b0;
        end else begin
            out_res_valid <= out_pack_last;
        end
    end

    genvar column;
    generate
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
            assign out_res_correction[column] = out_pack_record[column*FIELD_W+FIELD_W-1];

            if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
                assign out_soft_record[column*SOFT_COL_W+:SOFT_COL_W] =
                    out_pack_record[column*FIELD_W+:SOFT_COL_W];
            end else begin : g_no_soft
                assign out_soft_record[column*SOFT_COL_W+:SOFT_COL_W] = {SOFT_COL_W{1'b0}};
            end
        end

        if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft_valid
            assign out_soft_valid = out_res_valid;
        end else begin : g_no_soft_valid
            assign out_soft_valid = 1'b0;
        end
    endgenerate

    assign out_idle = !out_chk_busy && !out_pack_busy && !out_res_valid;

endmodule
