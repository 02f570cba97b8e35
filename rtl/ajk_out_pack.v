// Result packer: moves the last checked estimate and its posteriors into natural column order.

module ajk_out_pack #(
    parameter integer LANES              = 121,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer FIELD_W            = (SOFT_OUTPUT_ENABLE != 0) ? 17 : 1
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [3:0] cfg_lift_l,
    input wire [3:0] cfg_lift_m,
    input wire       cfg_fold2,
    input wire [6:0] cfg_lane_count,
    input wire [3:0] cfg_block_cols,

    // SOURCES IN FOLD LAYOUT
    input wire [   8*LANES-1:0] out_snap_last,
    input wire [8*LANES*17-1:0] vnu_post,
    input wire [ 8*LANES*4-1:0] seq_osc_count,

    // CONTROL
    input  wire                   out_pack_start,
    input  wire                   out_pack_zero,   // with out_pack_start, an all-zero record
    output reg                    out_pack_busy,
    output wire                   out_pack_last,   // the record is complete after this cycle
    output reg  [288*FIELD_W-1:0] out_pack_record  // per column: correction, then the soft field
);

    `include "ajk_defs.vh"

    localparam integer WORDS = AJK_POST_WORDS;
    localparam integer COLUMNS = AJK_MAX_COLUMNS;
    localparam integer POST_W = AJK_POST_W;
    localparam integer OSC_W = AJK_OSC_W;
    localparam integer SOFT_POST_W = AJK_SOFT_POST_W;
    localparam integer SHIFT_LEVELS = AJK_LANE_CNT_W;
    localparam integer RAW_W = (SOFT_OUTPUT_ENABLE != 0) ? 1 + OSC_W + POST_W : 1;
    localparam integer STEP_W = AJK_PWORD_W;

    // FOLD GEOMETRY
    // A lift folds into two words only for the (l, m) pairs that fold2_lift
    // lists. With LANES = 121 they are 12 x 11 and 12 x 12.
    function integer fold2_lift;
        input integer lanes;
        input integer position;  // position in the list, or -1 for the list length
        input integer field;  // 0 count, 1 l, 2 m
        integer lift_l;
        integer lift_m;
        integer found;
        begin
            fold2_lift = 0;
            found      = 0;
            for (lift_l = 2; lift_l <= AJK_MAX_LIFT; lift_l = lift_l + 2) begin
                for (lift_m = 1; lift_m <= AJK_MAX_LIFT; lift_m = lift_m + 1) begin
                    if ((lift_l * lift_m > lanes) && ((lift_l / 2) * lift_m <= lanes)) begin
                        if (found == position) begin
                            fold2_lift = (field == 1) ? lift_l : lift_m;
                        end
                        found = found + 1;
                    end
                end
            end
            if (field == 0) begin
                fold2_lift = found;
            end
        end
    endfunction

    // lanes in use and block columns of the widest two-word fold
    function integer fold2_limit;
        input integer lanes;
        input integer want_pairs;
        integer position;
        integer lift_l;
        integer lift_m;
        integer pairs;
        begin
            fold2_limit = 0;
            for (position = 0; position < fold2_lift(lanes, -1, 0); position = position + 1) begin
                lift_l = fold2_lift(lanes, position, 1);
                lift_m = fold2_lift(lanes, position, 2);
                pairs  = COLUMNS / (lift_l * lift_m);
                if (pairs > WORDS / 2) begin
                    pairs = WORDS / 2;
                end
                if (want_pairs != 0) begin
                    if (pairs > fold2_limit) fold2_limit = pairs;
                end else begin
                    if ((lift_l / 2) * lift_m > fold2_limit) fold2_limit = (lift_l / 2) * lift_m;
                end
            end
        end
    endfunction

    // a one-word block in posterior word w has at most COLUMNS / (w + 1) lanes
    function integer word_lanes;
        input integer lanes;
        input integer word_index;
        begin
            word_lanes = COLUMNS / (word_index + 1);
            if (word_lanes > lanes) begin
                word_lanes = lanes;
            end
        end
    endfunction

    localparam integer FOLD2_LIFTS = fold2_lift(LANES, -1, 0);
    localparam integer FOLD2_LANES = fold2_limit(LANES, 0);
    localparam integer FOLD2_PAIRS = fold2_limit(LANES, 1);
    localparam integer PATTERNS = 2 * FOLD2_LIFTS;
    localparam integer ODD_LANES = (FOLD2_LANES > 0) ? FOLD2_LANES : 1;

    // STEP CONTROL
    // A record is built from its last block down, one posterior word a
    // cycle: the record moves up by N columns and the next N columns are
    // placed below. With S = 2 a step places half a block column.
    reg [STEP_W-1:0] out_pack_step;
    wire [4:0] out_pack_word_count = {1'b0, cfg_block_cols} << cfg_fold2;
    wire [4:0] out_pack_word_final = out_pack_word_count - 5'd1;
    wire out_pack_step_valid = out_pack_start || out_pack_busy;
    wire out_pack_step_zero = out_pack_start && out_pack_zero;
    wire [STEP_W-1:0] out_pack_step_index = out_pack_busy ? out_pack_step : out_pack_word_final[STEP_W-1:0];
    wire out_pack_step_final = out_pack_step_zero || (out_pack_step_index == {STEP_W{1'b0}});
    wire [STEP_W-1:0] out_pack_even_index = cfg_fold2 ? {out_pack_step_index[STEP_W-1:1], 1'b0} : out_pack_step_index;
    wire [STEP_W-1:0] out_pack_odd_index = {out_pack_step_index[STEP_W-1:1], 1'b1};
    wire out_pack_step_half = out_pack_step_index[0];
    wire unused_word_final = |out_pack_word_final[4:STEP_W];

    assign out_pack_last = out_pack_step_valid && out_pack_step_final;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_pack_busy <= 1'b0;
            out_pack_step <= {STEP_W{1'b0}};
        end else begin
            out_pack_busy <= out_pack_step_valid && !out_pack_step_final;
            if (out_pack_step_valid) begin
                out_pack_step <= out_pack_step_index - 1'b1;
            end
        end
    end

    // RAW LANES
    wire [WORDS*LANES*RAW_W-1:0] out_pack_word_raw;

    genvar word;
    genvar lane;
    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_raw_word
            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_raw_lane
                localparam integer AT = word * LANES + lane;

                if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
                    assign out_pack_word_raw[AT*RAW_W+:RAW_W] = {
                        out_snap_last[AT],
                        seq_osc_count[AT*OSC_W+:OSC_W],
                        vnu_post[AT*POST_W+:POST_W]
                    };
                end else begin : g_hard
                    assign out_pack_word_raw[AT*RAW_W+:RAW_W] = out_snap_last[AT];
                end
            end
        end

        if (SOFT_OUTPUT_ENABLE == 0) begin : g_no_soft
            wire unused_soft = ^{vnu_post, seq_osc_count};
        end
    endgenerate

    // WORD SELECT
    // The even select serves both folds, the odd select only S = 2. Lanes
    // that no legal configuration uses in a word are left out of its select.
    function even_reach;
        input integer word_index;
        input integer lane_index;
        begin
            even_reach = (lane_index < word_lanes(LANES, word_index)) ||
                ((word_index % 2 == 0) && (word_index / 2 < FOLD2_PAIRS) &&
                 (lane_index < FOLD2_LANES));
        end
    endfunction

    function odd_reach;
        input integer word_index;
        input integer lane_index;
        begin
            odd_reach = (word_index % 2 == 1) && (word_index / 2 < FOLD2_PAIRS) &&
                        (lane_index < FOLD2_LANES);
        end
    endfunction

    reg     [    LANES*RAW_W-1:0] out_pack_even_raw;
    reg     [ODD_LANES*RAW_W-1:0] out_pack_odd_raw;
    integer                       out_pack_select_lane;
    integer                       out_pack_select_word;

    always @(*) begin
        out_pack_even_raw = {(LANES * RAW_W) {1'b0}};
        out_pack_odd_raw  = {(ODD_LANES * RAW_W) {1'b0}};
        for (
            out_pack_select_word = 0;
            out_pack_select_word < WORDS;
            out_pack_select_word = out_pack_select_word + 1
        ) begin
            for (
                out_pack_select_lane = 0;
                out_pack_select_lane < LANES;
                out_pack_select_lane = out_pack_select_lane + 1
            ) begin
                if (even_reach(
                        out_pack_select_word, out_pack_select_lane
                    ) && (out_pack_even_index == out_pack_select_word[STEP_W-1:0])) begin
                    out_pack_even_raw[out_pack_select_lane*RAW_W+:RAW_W] =
                        out_pack_word_raw[(out_pack_select_word*LANES+out_pack_select_lane)*RAW_W+:RAW_W];
                end
                if (odd_reach(
                        out_pack_select_word, out_pack_select_lane
                    ) && (out_pack_odd_index == out_pack_select_word[STEP_W-1:0])) begin
                    out_pack_odd_raw[out_pack_select_lane*RAW_W+:RAW_W] =
                        out_pack_word_raw[(out_pack_select_word*LANES+out_pack_select_lane)*RAW_W+:RAW_W];
                end
            end
        end
    end

    // FIELDS
    // Posteriors are clipped after the select, on one word only.
    function [SOFT_POST_W-1:0] saturate;
        input [POST_W-1:0] post;
        begin
            // The clip is symmetric, so the most negative code is never sent.
            if ((post[POST_W-1:SOFT_POST_W-1] == {(POST_W - SOFT_POST_W + 1) {post[POST_W-1]}}) &&
                (post[SOFT_POST_W-1:0] != {1'b1, {(SOFT_POST_W - 1) {1'b0}}})) begin
                saturate = post[SOFT_POST_W-1:0];
            end else if (post[POST_W-1]) begin
                saturate = {1'b1, {(SOFT_POST_W - 2) {1'b0}}, 1'b1};
            end else begin
                saturate = {1'b0, {(SOFT_POST_W - 1) {1'b1}}};
            end
        end
    endfunction

    wire [LANES*FIELD_W-1:0] out_pack_even_field;
    wire [ODD_LANES*FIELD_W-1:0] out_pack_odd_field;
    wire [LANES*FIELD_W-1:0] out_pack_fold1_place;
    wire [LANES*FIELD_W-1:0] out_pack_fold2_place[0:PATTERNS];

    genvar pattern;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_field
            if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
                wire [RAW_W-1:0] even = out_pack_even_raw[lane*RAW_W+:RAW_W];

                assign out_pack_even_field[lane*FIELD_W+:FIELD_W] = {
                    even[RAW_W-1], even[POST_W+:OSC_W], saturate(even[POST_W-1:0])
                };
            end else begin : g_hard
                assign out_pack_even_field[lane] = out_pack_even_raw[lane];
            end

            assign out_pack_fold1_place[lane*FIELD_W+:FIELD_W] = (lane < cfg_lane_count) ?
                out_pack_even_field[lane*FIELD_W+:FIELD_W] : {FIELD_W{1'b0}};
        end

        for (lane = 0; lane < ODD_LANES; lane = lane + 1) begin : g_odd_field
            if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
                wire [RAW_W-1:0] odd = out_pack_odd_raw[lane*RAW_W+:RAW_W];

                assign out_pack_odd_field[lane*FIELD_W+:FIELD_W] = {
                    odd[RAW_W-1], odd[POST_W+:OSC_W], saturate(odd[POST_W-1:0])
                };
            end else begin : g_hard
                assign out_pack_odd_field[lane] = out_pack_odd_raw[lane];
            end
        end

        if (FOLD2_LANES == 0) begin : g_no_fold2
            wire unused_odd = ^{out_pack_odd_field, out_pack_step_half, cfg_lift_l, cfg_lift_m};
        end

        // TWO-WORD FOLD
        // Half h of a block column holds rows h*G to h*G + G - 1 of the
        // lift. Row i sits in word i mod 2, group i div 2.
        assign out_pack_fold2_place[0] = {(LANES * FIELD_W) {1'b0}};

        for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin : g_fold2
            localparam integer LIFT_L = fold2_lift(LANES, pattern / 2, 1);
            localparam integer LIFT_M = fold2_lift(LANES, pattern / 2, 2);
            localparam integer HALF = pattern % 2;
            localparam integer GROUPS = LIFT_L / 2;
            localparam integer USED = GROUPS * LIFT_M;

            wire                     match = cfg_fold2 && (cfg_lift_l == LIFT_L[3:0]) &&
                                             (cfg_lift_m == LIFT_M[3:0]) && (out_pack_step_half == HALF[0]);
            wire [LANES*FIELD_W-1:0] placed;

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                if (lane < USED) begin : g_used
                    localparam integer ROW = HALF * GROUPS + lane / LIFT_M;
                    localparam integer SOURCE = (ROW / 2) * LIFT_M + lane % LIFT_M;

                    if (ROW % 2 == 0) begin : g_even
                        assign placed[lane*FIELD_W+:FIELD_W] = out_pack_even_field[SOURCE*FIELD_W+:FIELD_W];
                    end else begin : g_odd
                        assign placed[lane*FIELD_W+:FIELD_W] = out_pack_odd_field[SOURCE*FIELD_W+:FIELD_W];
                    end
                end else begin : g_unused
                    assign placed[lane*FIELD_W+:FIELD_W] = {FIELD_W{1'b0}};
                end
            end

            assign out_pack_fold2_place[pattern+1] = out_pack_fold2_place[pattern] |
                                            (match ? placed : {(LANES * FIELD_W) {1'b0}});
        end
    endgenerate

    wire [LANES*FIELD_W-1:0] out_pack_step_place = out_pack_step_zero ? {(LANES * FIELD_W) {1'b0}} :
                                          cfg_fold2 ? out_pack_fold2_place[PATTERNS] : out_pack_fold1_place;

    // RECORD SHIFT
    wire [COLUMNS*FIELD_W-1:0] out_pack_record_shift[0:SHIFT_LEVELS];
    wire [COLUMNS*FIELD_W-1:0] out_pack_record_next;

    genvar level;
    generate
        assign out_pack_record_shift[0] = out_pack_busy ? out_pack_record : {(COLUMNS * FIELD_W) {1'b0}};

        for (level = 0; level < SHIFT_LEVELS; level = level + 1) begin : g_shift
            assign out_pack_record_shift[level+1] = cfg_lane_count[level] ?
                (out_pack_record_shift[level] << ((1 << level) * FIELD_W)) : out_pack_record_shift[level];
        end
    endgenerate

    assign out_pack_record_next = out_pack_record_shift[SHIFT_LEVELS] |
                         {{((COLUMNS - LANES) * FIELD_W) {1'b0}}, out_pack_step_place};

    always @(posedge clk) begin
        if (out_pack_step_valid) begin
            out_pack_record <= out_pack_record_next;
        end
    end

endmodule
