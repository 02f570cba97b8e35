// Syndrome engine: recomputes H times the sign snapshot and counts the residual weight.

module ajk_out_check #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [        3:0] cfg_lift_m,
    input wire               cfg_fold2,
    input wire [        6:0] cfg_lane_count,
    input wire [LANES*4-1:0] cfg_lane_j,
    input wire [        2:0] cfg_block_rows,
    input wire [    4*4-1:0] cfg_row_weight,
    input wire [   32*3-1:0] cfg_slot_bcol,
    input wire [       31:0] cfg_slot_word_off,
    input wire [   32*7-1:0] cfg_slot_group_rot,
    input wire [   32*4-1:0] cfg_slot_lane_rot,

    // ESTIMATE AND SYNDROME
    input wire [8*LANES-1:0] vnu_snap,
    input wire [4*LANES-1:0] seq_syndrome,
    input wire               seq_chk_start,

    // RESULT
    output reg                out_chk_done,
    output reg  [        8:0] out_chk_resid,
    output wire               out_chk_busy,
    output reg  [8*LANES-1:0] out_snap_last,
    output reg  [        8:0] out_resid_last
);

    `include "ajk_defs.vh"

    localparam integer SLOTS = AJK_MAX_SLOTS;
    localparam integer WORD_W = AJK_PWORD_W;
    localparam integer BCOL_W = AJK_BCOL_W;
    localparam integer GROT_W = AJK_GROT_W;
    localparam integer LROT_W = AJK_ROT_W;
    localparam integer LIFT_W = AJK_LIFT_W;
    localparam integer RESID_W = AJK_RESID_W;
    localparam integer BEAT_W = AJK_CWORD_W;

    // BEAT ISSUE
    // Beat k checks check word k. The first beat is in the shift stage in the
    // cycle of seq_chk_start, the others follow back to back.
    reg out_issue_sh;  // a beat after the first is in the shift stage
    reg [BEAT_W-1:0] out_beat_sh;  // back at 0 after every check
    wire [2:0] out_beat_count = cfg_fold2 ? {cfg_block_rows[1:0], 1'b0} : cfg_block_rows;
    wire [2:0] out_beat_final = out_beat_count - 3'd1;
    wire out_beat_valid_sh = seq_chk_start || out_issue_sh;
    wire out_beat_last_sh = ({1'b0, out_beat_sh} == out_beat_final);
    wire [BEAT_W-1:0]    out_beat_next = (out_beat_valid_sh && !out_beat_last_sh) ?
                                         out_beat_sh + 1'b1 : {BEAT_W{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_issue_sh <= 1'b0;
            out_beat_sh  <= {BEAT_W{1'b0}};
        end else begin
            out_issue_sh <= out_beat_valid_sh && !out_beat_last_sh;
            out_beat_sh  <= out_beat_next;
        end
    end

    // SHIFT CONTROLS
    // Computed for the next beat and registered, so they are ready in the
    // cycle of seq_chk_start. Between checks they hold the first beat's.
    wire    [   AJK_ROW_W-1:0] out_row_next = cfg_fold2 ? {1'b0, out_beat_next[1]} : out_beat_next;
    wire                       out_half_next = cfg_fold2 && out_beat_next[0];
    wire    [      LIFT_W-1:0] out_weight_next = cfg_row_weight[out_row_next*LIFT_W+:LIFT_W];

    reg     [       SLOTS-1:0] out_enable_next;
    reg     [SLOTS*WORD_W-1:0] out_word_next;
    reg     [SLOTS*GROT_W-1:0] out_group_next;
    reg     [SLOTS*LROT_W-1:0] out_lane_next;
    reg     [      BCOL_W-1:0] out_slot_bcol_next;
    reg                        out_slot_wrap_next;
    reg     [        GROT_W:0] out_group_sum_next;
    integer                    ctl_slot;
    integer                    out_ctl_index;

    always @(*) begin
        for (ctl_slot = 0; ctl_slot < SLOTS; ctl_slot = ctl_slot + 1) begin
            out_ctl_index = out_row_next * SLOTS + ctl_slot;
            out_slot_bcol_next = cfg_slot_bcol[out_ctl_index*BCOL_W+:BCOL_W];
            out_slot_wrap_next = out_half_next && cfg_slot_word_off[out_ctl_index];

            // column word past the fold: one group further
            out_group_sum_next = {1'b0, cfg_slot_group_rot[out_ctl_index*GROT_W+:GROT_W]};
            if (out_slot_wrap_next) begin
                out_group_sum_next = out_group_sum_next + {4'd0, cfg_lift_m};
            end
            if (out_group_sum_next >= {1'b0, cfg_lane_count}) begin
                out_group_sum_next = out_group_sum_next - {1'b0, cfg_lane_count};
            end

            out_enable_next[ctl_slot] = (ctl_slot < out_weight_next);
            out_word_next[ctl_slot*WORD_W+:WORD_W] = cfg_fold2 ?
                {out_slot_bcol_next[BCOL_W-2:0],
                 out_half_next ^ cfg_slot_word_off[out_ctl_index]} : out_slot_bcol_next;
            out_group_next[ctl_slot*GROT_W+:GROT_W] = out_group_sum_next[GROT_W-1:0];
            out_lane_next[ctl_slot*LROT_W+:LROT_W] =
                cfg_slot_lane_rot[out_ctl_index*LROT_W+:LROT_W];
        end
    end

    reg [       SLOTS-1:0] out_enable_sh;
    reg [SLOTS*WORD_W-1:0] out_word_sh;
    reg [SLOTS*GROT_W-1:0] out_group_sh;
    reg [SLOTS*LROT_W-1:0] out_lane_sh;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_enable_sh <= {SLOTS{1'b0}};
            out_word_sh   <= {(SLOTS * WORD_W) {1'b0}};
            out_group_sh  <= {(SLOTS * GROT_W) {1'b0}};
            out_lane_sh   <= {(SLOTS * LROT_W) {1'b0}};
        end else begin
            out_enable_sh <= out_enable_next;
            out_word_sh   <= out_word_next;
            out_group_sh  <= out_group_next;
            out_lane_sh   <= out_lane_next;
        end
    end

    // SNAPSHOT UNDER CHECK
    // The first beat reads vnu_snap straight, the later ones the captured copy.
    // The choice rests on a register, to keep seq_chk_start off the wide select.
    reg  [8*LANES-1:0] out_snap_chk;
    wire [8*LANES-1:0] out_snap_sh = out_issue_sh ? out_snap_chk : vnu_snap;

    always @(posedge clk) begin
        if (seq_chk_start) begin
            out_snap_chk <= vnu_snap;
        end
    end

    // SHIFT STAGE
    wire [      LANES-1:0] out_lane_used;
    wire [SLOTS*LANES-1:0] out_shifted_sh;
    wire [      LANES-1:0] out_syndrome_sh = seq_syndrome[out_beat_sh*LANES+:LANES];

    genvar lane;
    genvar shifter;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_used
            assign out_lane_used[lane] = (lane < cfg_lane_count);
        end

        for (shifter = 0; shifter < SLOTS; shifter = shifter + 1) begin : g_shifter
            wire [WORD_W-1:0] out_shift_word_sh = out_word_sh[shifter*WORD_W+:WORD_W];
            wire [ LANES-1:0] out_shift_sh;

            ajk_shift #(
                .LANES  (LANES),
                .WIDTH  (1),
                .INVERSE(0)
            ) u_shift (
                .shift_in      (out_snap_sh[out_shift_word_sh*LANES+:LANES]),
                .shift_group   (out_group_sh[shifter*GROT_W+:GROT_W]),
                .shift_lane    (out_lane_sh[shifter*LROT_W+:LROT_W]),
                .cfg_lift_m    (cfg_lift_m),
                .cfg_lane_count(cfg_lane_count),
                .cfg_lane_j    (cfg_lane_j),
                .shift_out     (out_shift_sh)
            );

            assign out_shifted_sh[shifter*LANES+:LANES] = out_enable_sh[shifter] ? out_shift_sh :
                                                                                {LANES{1'b0}};
        end
    endgenerate

    // The shifted words are registered apart and summed in the next stage,
    // which keeps the XOR tree out of the shifters' cycle.
    reg                   out_valid_ac;
    reg                   out_first_ac;
    reg                   out_last_ac;
    reg [SLOTS*LANES-1:0] out_shifted_ac;
    reg [      LANES-1:0] out_syndrome_ac;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_valid_ac <= 1'b0;
            out_first_ac <= 1'b0;
            out_last_ac  <= 1'b0;
        end else begin
            out_valid_ac <= out_beat_valid_sh;
            out_first_ac <= seq_chk_start;
            out_last_ac  <= out_beat_valid_sh && out_beat_last_sh;
        end
    end

    always @(posedge clk) begin
        if (out_beat_valid_sh) begin
            out_shifted_ac  <= out_shifted_sh;
            out_syndrome_ac <= out_syndrome_sh & out_lane_used;
        end
    end

    // PARITY, COUNT AND ACCUMULATE STAGE
    // One carry-save tree takes the word's parity bits and the running sum.
    reg     [  LANES-1:0] out_parity_ac;
    reg     [RESID_W-1:0] out_resid_acc;
    reg     [RESID_W-1:0] out_resid_sum_ac;
    integer               parity_slot;
    integer               count_lane;

    always @(*) begin
        out_parity_ac = out_syndrome_ac;
        for (parity_slot = 0; parity_slot < SLOTS; parity_slot = parity_slot + 1) begin
            out_parity_ac = out_parity_ac ^ out_shifted_ac[parity_slot*LANES+:LANES];
        end

        out_resid_sum_ac = out_first_ac ? {RESID_W{1'b0}} : out_resid_acc;
        for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
            out_resid_sum_ac = out_resid_sum_ac +
                               {{(RESID_W - 1) {1'b0}}, out_parity_ac[count_lane]};
        end
    end

    always @(posedge clk) begin
        if (out_valid_ac) begin
            out_resid_acc <= out_resid_sum_ac;
        end
    end

    // CHECK RESULT AND LAST CHECKED ESTIMATE
    wire out_check_end_ac = out_valid_ac && out_last_ac;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_chk_done  <= 1'b0;
            out_chk_resid <= {RESID_W{1'b0}};
        end else begin
            out_chk_done <= out_check_end_ac;
            if (out_check_end_ac) begin
                out_chk_resid <= out_resid_sum_ac;
            end
        end
    end

    always @(posedge clk) begin
        if (out_check_end_ac) begin
            out_snap_last  <= out_snap_chk;
            out_resid_last <= out_resid_sum_ac;
        end
    end

    assign out_chk_busy = out_issue_sh || out_valid_ac;

endmodule
