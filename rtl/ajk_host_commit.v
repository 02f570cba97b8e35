// Configuration commit: rule checks in order and the derived configuration.

module ajk_host_commit #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3
) (
    input  wire                clk,
    input  wire                rst_n,

    // HANDSHAKE
    input  wire                regs_commit_start,
    output wire                commit_done,
    output wire [3:0]          commit_error,

    // RAW CONFIGURATION
    input  wire [3:0]          regs_lift_l,
    input  wire [3:0]          regs_lift_m,
    input  wire [2:0]          regs_block_rows,
    input  wire [3:0]          regs_block_cols,
    input  wire [7:0]          regs_iter_cap,
    input  wire [3:0]          regs_damping,
    input  wire                regs_layered,
    input  wire [4:0]          regs_type_count,
    input  wire [15:0]         regs_row_weight,
    input  wire [8*10-1:0]     regs_prior,
    input  wire [32*3-1:0]     regs_slot_bcol,
    input  wire [32*4-1:0]     regs_slot_x_exp,
    input  wire [32*4-1:0]     regs_slot_y_exp,
    input  wire [16*2-1:0]     regs_type_row1,
    input  wire [16*2-1:0]     regs_type_row2,
    input  wire [16*3-1:0]     regs_type_slot1a,
    input  wire [16*3-1:0]     regs_type_slot1b,
    input  wire [16*3-1:0]     regs_type_slot2a,
    input  wire [16*3-1:0]     regs_type_slot2b,
    input  wire [16*6-1:0]     regs_type_w_rem,
    input  wire [16*6-1:0]     regs_type_w_pair,

    // DERIVED CONFIGURATION
    output reg  [3:0]          cfg_lift_l,
    output reg  [3:0]          cfg_lift_m,
    output reg                 cfg_fold2,
    output reg  [6:0]          cfg_lane_count,
    output reg  [LANES*4-1:0]  cfg_lane_j,
    output reg  [2:0]          cfg_block_rows,
    output reg  [3:0]          cfg_block_cols,
    output reg  [8:0]          cfg_columns,
    output reg  [7:0]          cfg_rows,
    output reg  [7:0]          cfg_iter_cap,
    output reg  [3:0]          cfg_damping,
    output reg                 cfg_layered,
    output reg  [15:0]         cfg_row_weight,
    output reg  [3:0]          cfg_row_plain,
    output reg  [2:0]          cfg_plain_count,
    output reg  [32*3-1:0]     cfg_slot_bcol,
    output reg  [31:0]         cfg_slot_word_off,
    output reg  [32*7-1:0]     cfg_slot_group_rot,
    output reg  [32*4-1:0]     cfg_slot_lane_rot,
    output reg  [8*10-1:0]     cfg_prior,
    output reg  [4:0]          cfg_type_count,
    output reg  [16*2-1:0]     cfg_type_row1,
    output reg  [16*2-1:0]     cfg_type_row2,
    output reg  [16*3-1:0]     cfg_type_slot1a,
    output reg  [16*3-1:0]     cfg_type_slot1b,
    output reg  [16*3-1:0]     cfg_type_slot2a,
    output reg  [16*3-1:0]     cfg_type_slot2b,
    output reg  [16*6-1:0]     cfg_type_w_rem,
    output reg  [16*6-1:0]     cfg_type_w_pair,
    output reg  [15:0]         cfg_type_xchg_word_off,
    output reg  [16*7-1:0]     cfg_type_xchg_group_rot,
    output reg  [16*4-1:0]     cfg_type_xchg_lane_rot,
    output reg  [4:0]          cfg_cpass_count,
    output reg  [16*2-1:0]     cfg_cpass_row1,
    output reg  [16*2-1:0]     cfg_cpass_row2,
    output reg  [16*CLU_ENGINES-1:0]   cfg_cpass_engine_en,
    output reg  [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    output reg  [16*CLU_ENGINES*8-1:0] cfg_cpass_entry
);

`include "ajk_defs.vh"

    localparam integer SLOTS        = AJK_MAX_BLOCK_ROWS * AJK_MAX_SLOTS;
    localparam integer SLOT_FIELD_W = AJK_BCOL_W + 2 * AJK_LIFT_W;
    localparam integer ROW_FIELDS_W = AJK_MAX_SLOTS * SLOT_FIELD_W;
    localparam         HAS_CLUSTER  = (CLUSTER_ENABLE != 0);
    localparam integer LANE_INDEX_W = $clog2(LANES + 1);
    localparam integer LANE_LAST    = LANES - 1;
    localparam integer RULES        = 12;
    localparam [9:0]   PRIOR_MIN    = 10'h200;  // -512, used as -511
    localparam [7:0]   LANE_LIMIT   = LANES[7:0];
    localparam [3:0]   LIFT_MAX     = AJK_MAX_LIFT[3:0];
    localparam [2:0]   ROWS_MAX     = AJK_MAX_BLOCK_ROWS[2:0];
    localparam [3:0]   COLS_MAX     = AJK_MAX_BLOCK_COLS[3:0];
    localparam [3:0]   WEIGHT_MAX   = AJK_MAX_SLOTS[3:0];
    localparam [11:0]  COLUMNS_MAX  = AJK_MAX_COLUMNS[11:0];
    localparam [10:0]  CHECKS_MAX   = AJK_MAX_ROWS[10:0];
    localparam [1:0]   MONO_MAX     = AJK_MAX_BLOCK_MONO[1:0];
    localparam [2:0]   COL_WEIGHT_MAX = AJK_MAX_COL_WEIGHT[2:0];
    localparam [4:0]   TYPES_MAX    = AJK_MAX_TYPES[4:0];
    localparam [9:0]   PRIOR_FLOOR  = 10'h201;
    localparam integer ENGINE_W     = AJK_ENGINE_CNT_W;
    localparam [ENGINE_W-1:0] ENGINES = CLU_ENGINES[ENGINE_W-1:0];
    localparam integer ENGINE_INDEX_W = 2;
    localparam [9:0]   ENGINE0_DEPTH = AJK_EDGE_DEPTH[9:0];

    // states
    localparam [3:0] CMT_IDLE       = 4'd0;
    localparam [3:0] CMT_GEOMETRY   = 4'd1;
    localparam [3:0] CMT_SIZE       = 4'd2;
    localparam [3:0] CMT_LANE       = 4'd3;
    localparam [3:0] CMT_SLOT       = 4'd4;
    localparam [3:0] CMT_TYPE_FETCH = 4'd5;
    localparam [3:0] CMT_TYPE_SLOTS = 4'd6;
    localparam [3:0] CMT_TYPE_CHECK = 4'd7;
    localparam [3:0] CMT_TYPE_SHARE = 4'd8;
    localparam [3:0] CMT_PLAIN      = 4'd9;
    localparam [3:0] CMT_GROUP      = 4'd10;
    localparam [3:0] CMT_RESULT     = 4'd11;

    // (a - b) mod n for a, b below n
    function [3:0] sub_mod;
        input [3:0] a;
        input [3:0] b;
        input [3:0] n;
        reg   [4:0] diff;
        begin
            diff    = {1'b0, a} - {1'b0, b};
            sub_mod = diff[4] ? (diff[3:0] + n) : diff[3:0];
        end
    endfunction

    // edge entries of engine e >= 1, which takes part in at most 16/(e+1) passes
    function integer engine_depth;
        input integer engine_index;
        begin
            engine_depth = (AJK_MAX_CPASSES / (engine_index + 1)) * AJK_PASS_ENTRIES;
        end
    endfunction

    // equal sets of slot pairs on equal rows
    function type_equal;
        input [1:0] a_row1;
        input [1:0] a_row2;
        input [2:0] a_1a;
        input [2:0] a_1b;
        input [2:0] a_2a;
        input [2:0] a_2b;
        input [1:0] b_row1;
        input [1:0] b_row2;
        input [2:0] b_1a;
        input [2:0] b_1b;
        input [2:0] b_2a;
        input [2:0] b_2b;
        begin
            type_equal = (a_row1 == b_row1) && (a_row2 == b_row2) &&
                (((a_1a == b_1a) && (a_2a == b_2a) && (a_1b == b_1b) && (a_2b == b_2b)) ||
                 ((a_1a == b_1b) && (a_2a == b_2b) && (a_1b == b_1a) && (a_2b == b_2a)));
        end
    endfunction

    reg  [3:0]            state_q;
    reg  [RULES:1]        fail_q;
    reg                   done_q;

    wire                  start = (state_q == CMT_IDLE) && regs_commit_start;

    // GEOMETRY
    wire [7:0] lift_area  = regs_lift_l * regs_lift_m;
    wire [7:0] half_area  = {1'b0, regs_lift_l[3:1]} * {4'd0, regs_lift_m};
    wire       fold1_fits = (lift_area <= LANE_LIMIT);
    wire       fold2_fits = !regs_lift_l[0] && (half_area <= LANE_LIMIT);
    wire       lift_bad   = (regs_lift_l == 4'd0) || (regs_lift_l > LIFT_MAX) ||
                            (regs_lift_m == 4'd0) || (regs_lift_m > LIFT_MAX) ||
                            !(fold1_fits || fold2_fits);
    wire       shape_bad  = (regs_block_rows == 3'd0) || (regs_block_rows > ROWS_MAX) ||
                            (regs_block_cols == 4'd0) || (regs_block_cols > COLS_MAX);

    reg  [7:0]  area_q;
    reg         storage_words_bad_q;

    wire [11:0] column_total = regs_block_cols * area_q;
    wire [10:0] row_total    = regs_block_rows * area_q;
    wire        size_bad     = (column_total > COLUMNS_MAX) || (row_total > CHECKS_MAX);
    wire        words_bad    = cfg_fold2 ?
        ((regs_block_cols > 4'd4) || (regs_block_rows > 3'd2)) :
        ((regs_block_cols > 4'd8) || (regs_block_rows > 3'd4));

    // LANE POSITIONS
    reg  [LANE_INDEX_W-1:0] lane_index_q;
    reg  [3:0]              lane_pos_q;

    wire lane_in_use = ({1'b0, lane_index_q} < {{(LANE_INDEX_W + 1 - 7) {1'b0}}, cfg_lane_count});
    wire lane_last   = (lane_index_q == LANE_LAST[LANE_INDEX_W-1:0]);

    // SLOT WALK, FETCH
    reg  [5:0]  slot_index_q;
    reg         slot_check_valid_q;
    reg  [2:0]  slot_check_k_q;
    reg         slot_check_row_used_q;
    reg  [3:0]  slot_check_weight_q;
    reg  [2:0]  slot_check_bcol_q;
    reg  [3:0]  slot_check_x_q;
    reg  [3:0]  slot_check_y_q;

    wire [4:0]  slot_fetch = slot_index_q[4:0];
    wire [1:0]  slot_fetch_row = slot_fetch[4:3];

    // SLOT WALK, CHECK
    reg  [SLOT_FIELD_W-1:0] history_q [0:AJK_MAX_SLOTS-2];  // earlier slots of the row, latest first
    reg  [1:0]              row_column_count_q [0:AJK_MAX_BLOCK_COLS-1];
    reg  [2:0]              column_count_q  [0:AJK_MAX_BLOCK_COLS-1];

    wire [SLOT_FIELD_W-1:0] slot_field = {slot_check_y_q, slot_check_x_q, slot_check_bcol_q};
    wire slot_used = slot_check_valid_q && slot_check_row_used_q &&
        ({1'b0, slot_check_k_q} < slot_check_weight_q);
    wire slot_weight_bad = slot_check_valid_q && slot_check_row_used_q && (slot_check_k_q == 3'd0) &&
        ((slot_check_weight_q == 4'd0) || (slot_check_weight_q > WEIGHT_MAX));
    wire slot_range_bad = slot_used && (({1'b0, slot_check_bcol_q} >= regs_block_cols) ||
        (slot_check_x_q >= regs_lift_l) || (slot_check_y_q >= regs_lift_m));

    reg  [AJK_MAX_SLOTS-2:0]      slot_duplicate_hit;
    reg  [1:0]                    row_column_base [0:AJK_MAX_BLOCK_COLS-1];
    integer earlier;
    integer column;

    always @(*) begin
        for (earlier = 0; earlier < AJK_MAX_SLOTS - 1; earlier = earlier + 1) begin
            slot_duplicate_hit[earlier] = (earlier < slot_check_k_q) && (history_q[earlier] == slot_field);
        end
        for (column = 0; column < AJK_MAX_BLOCK_COLS; column = column + 1) begin
            row_column_base[column] = (slot_check_k_q == 3'd0) ? 2'd0 : row_column_count_q[column];
        end
    end

    wire       slot_duplicate_bad  = slot_used && (|slot_duplicate_hit);
    wire       slot_mono_bad = slot_used && (row_column_base[slot_check_bcol_q] == MONO_MAX);
    wire       slot_column_bad  = slot_used && (column_count_q[slot_check_bcol_q] == COL_WEIGHT_MAX);

    wire       slot_word_off = cfg_fold2 && slot_check_x_q[0];
    wire [3:0] slot_quotient = cfg_fold2 ? {1'b0, slot_check_x_q[3:1]} : slot_check_x_q;
    wire [6:0] slot_group    = {3'd0, slot_quotient} * {3'd0, regs_lift_m};

    // TYPE WALK
    reg  [3:0]              type_index_q;
    reg                     type_used_q;
    reg  [1:0]              type_row1_q;
    reg  [1:0]              type_row2_q;
    reg  [2:0]              type_1a_q;
    reg  [2:0]              type_1b_q;
    reg  [2:0]              type_2a_q;
    reg  [2:0]              type_2b_q;
    reg  [ROW_FIELDS_W-1:0] type_row1_slots_q;
    reg  [ROW_FIELDS_W-1:0] type_row2_slots_q;
    reg  [3:0]              type_weight1_q;
    reg  [3:0]              type_weight2_q;
    reg                     type_rows_used_q;
    reg  [3:0]              delta_x_q;
    reg  [3:0]              delta_y_q;
    reg  [2:0]              share_k1_q;
    reg  [AJK_MAX_BLOCK_ROWS-1:0] named_q;

    // raw slot fields in row-major order
    wire [SLOT_FIELD_W*SLOTS-1:0] slot_fields;
    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_fields
            assign slot_fields[slot*SLOT_FIELD_W+:SLOT_FIELD_W] = {
                regs_slot_y_exp[slot*4+:4], regs_slot_x_exp[slot*4+:4], regs_slot_bcol[slot*3+:3]
            };
        end
    endgenerate

    wire [1:0] fetch_row1 = regs_type_row1[type_index_q*2+:2];
    wire [1:0] fetch_row2 = regs_type_row2[type_index_q*2+:2];

    reg  [SLOT_FIELD_W-1:0] pair_1a_q;
    reg  [SLOT_FIELD_W-1:0] pair_1b_q;
    reg  [SLOT_FIELD_W-1:0] pair_2a_q;
    reg  [SLOT_FIELD_W-1:0] pair_2b_q;

    wire [3:0] delta_x_a = sub_mod(pair_1a_q[6:3], pair_2a_q[6:3], regs_lift_l);
    wire [3:0] delta_y_a = sub_mod(pair_1a_q[10:7], pair_2a_q[10:7], regs_lift_m);
    wire [3:0] delta_x_b = sub_mod(pair_1b_q[6:3], pair_2b_q[6:3], regs_lift_l);
    wire [3:0] delta_y_b = sub_mod(pair_1b_q[10:7], pair_2b_q[10:7], regs_lift_m);

    wire type_slots_good = type_rows_used_q &&
        ({1'b0, type_1a_q} < type_weight1_q) && ({1'b0, type_1b_q} < type_weight1_q) &&
        ({1'b0, type_2a_q} < type_weight2_q) && ({1'b0, type_2b_q} < type_weight2_q) &&
        (type_1a_q != type_1b_q) && (type_2a_q != type_2b_q) &&
        (pair_1a_q[2:0] == pair_2a_q[2:0]) && (pair_1b_q[2:0] == pair_2b_q[2:0]) &&
        (delta_x_a == delta_x_b) && (delta_y_a == delta_y_b) &&
        ((type_row1_q != type_row2_q) || (delta_x_a != 4'd0) || (delta_y_a != 4'd0));
    wire type_slots_bad = type_used_q && !type_slots_good;

    wire       xchg_word_off = cfg_fold2 && delta_x_q[0];
    wire [3:0] xchg_quotient = cfg_fold2 ? {1'b0, delta_x_q[3:1]} : delta_x_q;
    wire       xchg_load     = (state_q == CMT_TYPE_SHARE) && (share_k1_q == 3'd0);
    wire [6:0] xchg_group    = {3'd0, xchg_quotient} * {3'd0, regs_lift_m};

    // repeat against every earlier type
    reg  [AJK_MAX_TYPES-1:0] repeat_hit;
    integer other;

    always @(*) begin
        for (other = 0; other < AJK_MAX_TYPES; other = other + 1) begin
            repeat_hit[other] = (other < type_index_q) && (
                type_equal(type_row1_q, type_row2_q, type_1a_q, type_1b_q, type_2a_q, type_2b_q,
                           regs_type_row1[other*2+:2], regs_type_row2[other*2+:2],
                           regs_type_slot1a[other*3+:3], regs_type_slot1b[other*3+:3],
                           regs_type_slot2a[other*3+:3], regs_type_slot2b[other*3+:3]) ||
                type_equal(type_row1_q, type_row2_q, type_1a_q, type_1b_q, type_2a_q, type_2b_q,
                           regs_type_row2[other*2+:2], regs_type_row1[other*2+:2],
                           regs_type_slot2a[other*3+:3], regs_type_slot2b[other*3+:3],
                           regs_type_slot1a[other*3+:3], regs_type_slot1b[other*3+:3]));
        end
    end

    wire type_repeat_bad = type_used_q && (|repeat_hit);

    // shared columns of the two checks, one slot of R1 against every slot of R2
    // (the slots of R1 shift down one a cycle, so slot k1 is always at the bottom)
    wire [SLOT_FIELD_W-1:0] share_slot1   = type_row1_slots_q[SLOT_FIELD_W-1:0];
    wire                    share_used1 = ({1'b0, share_k1_q} < type_weight1_q);
    reg  [AJK_MAX_SLOTS-1:0] share_hit;
    reg  [SLOT_FIELD_W-1:0]  share_slot2;
    integer k2;

    always @(*) begin
        share_slot2 = {SLOT_FIELD_W{1'b0}};
        for (k2 = 0; k2 < AJK_MAX_SLOTS; k2 = k2 + 1) begin
            share_slot2 = type_row2_slots_q[k2*SLOT_FIELD_W+:SLOT_FIELD_W];
            share_hit[k2] = (k2 < type_weight2_q) && (share_slot1[2:0] == share_slot2[2:0]) &&
                (sub_mod(share_slot1[6:3], share_slot2[6:3], regs_lift_l) == delta_x_q) &&
                (sub_mod(share_slot1[10:7], share_slot2[10:7], regs_lift_m) == delta_y_q) &&
                !(((share_k1_q == type_1a_q) && (k2[2:0] == type_2a_q)) ||
                  ((share_k1_q == type_1b_q) && (k2[2:0] == type_2b_q)));
        end
    end

    wire type_share_bad = type_used_q && share_used1 && (|share_hit);

    // PLAIN ROWS AND RESULT
    reg  [AJK_MAX_BLOCK_ROWS-1:0] rows_used;
    integer row;

    always @(*) begin
        for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin
            rows_used[row] = (row < regs_block_rows);
        end
    end

    wire [AJK_MAX_BLOCK_ROWS-1:0] plain_rows  = rows_used & ~named_q;
    wire [2:0]                    plain_count = {2'd0, plain_rows[0]} + {2'd0, plain_rows[1]} +
                                                {2'd0, plain_rows[2]} + {2'd0, plain_rows[3]};
    wire [4:0]                    type_count  = HAS_CLUSTER ? regs_type_count : 5'd0;

    // CLUSTER PASSES
    // One type a cycle. A flooding type joins the open pass on the same ordered
    // row pair while the pass has a free engine, and otherwise opens a new pass.
    reg  [AJK_TYPE_W-1:0]       group_type_q;
    reg  [AJK_ROW_W-1:0]        group_row1_q;
    reg  [AJK_ROW_W-1:0]        group_row2_q;
    reg  [ENGINE_W-1:0]         group_fill_q;                         // types in the open pass
    reg  [AJK_TYPE_CNT_W-1:0]   group_passes_q [0:AJK_MAX_ENGINES-1];  // passes of every engine

    wire [AJK_ROW_W-1:0]        group_row1  = regs_type_row1[group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire [AJK_ROW_W-1:0]        group_row2  = regs_type_row2[group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire                        group_valid = HAS_CLUSTER && (state_q == CMT_GROUP) &&
                                              ({1'b0, group_type_q} < regs_type_count);
    wire                        group_join  = !regs_layered && (group_fill_q != {ENGINE_W{1'b0}}) &&
                                              (group_fill_q < ENGINES) &&
                                              (group_row1 == group_row1_q) &&
                                              (group_row2 == group_row2_q);
    wire [ENGINE_INDEX_W-1:0]   group_engine = group_join ? group_fill_q[ENGINE_INDEX_W-1:0] :
                                                            {ENGINE_INDEX_W{1'b0}};
    wire [AJK_CPASS_W-1:0]      group_pass   = cfg_cpass_count[AJK_CPASS_W-1:0] -
                                               {{(AJK_CPASS_W - 1) {1'b0}}, group_join};
    wire [AJK_TYPE_CNT_W-1:0]   group_engine_pass = group_passes_q[group_engine];
    wire [AJK_TYPE_CNT_W-1:0]   group_base_unit = (group_engine == {ENGINE_INDEX_W{1'b0}}) ?
        ({2'd0, cfg_plain_count} + {1'b0, group_pass}) : group_engine_pass;
    wire [AJK_ENTRY_W-1:0]      group_base = cfg_fold2 ? {group_base_unit[3:0], 4'd0} :
                                                         {group_base_unit[4:0], 3'd0};

    // STORAGE
    // Types past the sixteenth have no registers, so each counts as a pass of
    // engine 0 here and TYPE_COUNT reports them if nothing else fails first.
    wire [3:0] type_extra = (type_count > TYPES_MAX) ? (type_count[3:0] - TYPES_MAX[3:0]) : 4'd0;
    wire [5:0] engine0_units = {3'd0, cfg_plain_count} + {1'b0, group_passes_q[0]} +
                               {2'd0, type_extra};
    wire [9:0] engine0_entries = cfg_fold2 ? {engine0_units, 4'd0} : {1'b0, engine0_units, 3'd0};

    reg [CLU_ENGINES-1:0] entries_bad;
    reg [9:0]             engine_entries;
    integer engine;

    always @(*) begin
        entries_bad[0] = (engine0_entries > ENGINE0_DEPTH);
        engine_entries = 10'd0;
        for (engine = 1; engine < CLU_ENGINES; engine = engine + 1) begin
            engine_entries = cfg_fold2 ? {1'b0, group_passes_q[engine], 4'd0} :
                                         {2'd0, group_passes_q[engine], 3'd0};
            entries_bad[engine] = ({22'd0, engine_entries} > engine_depth(engine));
        end
    end

    wire passes_bad = |entries_bad;

    reg  [3:0] first_error;
    integer rule;

    always @(*) begin
        first_error = AJK_ERR_NONE;
        for (rule = RULES; rule >= 1; rule = rule - 1) begin
            if (fail_q[rule]) first_error = rule[3:0];
        end
    end

    // SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state_q      <= CMT_IDLE;
            lane_index_q <= {LANE_INDEX_W{1'b0}};
            slot_index_q <= 6'd0;
            type_index_q <= 4'd0;
            share_k1_q   <= 3'd0;
            done_q       <= 1'b0;
        end else begin
            done_q <= 1'b0;
            case (state_q)
                CMT_IDLE: begin
                    if (regs_commit_start) state_q <= CMT_GEOMETRY;
                end
                CMT_GEOMETRY: begin
                    state_q <= CMT_SIZE;
                end
                CMT_SIZE: begin
                    state_q      <= CMT_LANE;
                    lane_index_q <= {LANE_INDEX_W{1'b0}};
                end
                CMT_LANE: begin
                    lane_index_q <= lane_index_q + 1'b1;
                    if (lane_last) begin
                        state_q      <= CMT_SLOT;
                        slot_index_q <= 6'd0;
                    end
                end
                CMT_SLOT: begin
                    slot_index_q <= slot_index_q + 1'b1;
                    if (slot_index_q[5]) begin
                        state_q      <= CMT_TYPE_FETCH;
                        type_index_q <= 4'd0;
                    end
                end
                CMT_TYPE_FETCH: begin
                    state_q <= CMT_TYPE_SLOTS;
                end
                CMT_TYPE_SLOTS: begin
                    state_q <= CMT_TYPE_CHECK;
                end
                CMT_TYPE_CHECK: begin
                    state_q    <= CMT_TYPE_SHARE;
                    share_k1_q <= 3'd0;
                end
                CMT_TYPE_SHARE: begin
                    share_k1_q <= share_k1_q + 1'b1;
                    if (&share_k1_q) begin
                        type_index_q <= type_index_q + 1'b1;
                        state_q <= (&type_index_q) ? CMT_PLAIN : CMT_TYPE_FETCH;
                    end
                end
                CMT_PLAIN: begin
                    state_q <= CMT_GROUP;
                end
                CMT_GROUP: begin
                    if (&group_type_q) state_q <= CMT_RESULT;
                end
                CMT_RESULT: begin
                    state_q <= CMT_IDLE;
                    done_q  <= 1'b1;
                end
                default: begin
                    state_q <= CMT_IDLE;
                end
            endcase
        end
    end

    // RULE FLAGS AND WALK STATE
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fail_q              <= {RULES{1'b0}};
            area_q              <= 8'd0;
            storage_words_bad_q <= 1'b0;
            lane_pos_q          <= 4'd0;
            slot_check_valid_q      <= 1'b0;
            slot_check_k_q          <= 3'd0;
            slot_check_row_used_q   <= 1'b0;
            slot_check_weight_q     <= 4'd0;
            slot_check_bcol_q       <= 3'd0;
            slot_check_x_q          <= 4'd0;
            slot_check_y_q          <= 4'd0;
            type_used_q           <= 1'b0;
            type_row1_q           <= 2'd0;
            type_row2_q           <= 2'd0;
            type_1a_q             <= 3'd0;
            type_1b_q             <= 3'd0;
            type_2a_q             <= 3'd0;
            type_2b_q             <= 3'd0;
            type_row1_slots_q    <= {ROW_FIELDS_W{1'b0}};
            type_row2_slots_q    <= {ROW_FIELDS_W{1'b0}};
            type_weight1_q        <= 4'd0;
            type_weight2_q        <= 4'd0;
            type_rows_used_q      <= 1'b0;
            pair_1a_q             <= {SLOT_FIELD_W{1'b0}};
            pair_1b_q             <= {SLOT_FIELD_W{1'b0}};
            pair_2a_q             <= {SLOT_FIELD_W{1'b0}};
            pair_2b_q             <= {SLOT_FIELD_W{1'b0}};
            delta_x_q           <= 4'd0;
            delta_y_q           <= 4'd0;
            named_q             <= {AJK_MAX_BLOCK_ROWS{1'b0}};
            group_type_q        <= {AJK_TYPE_W{1'b0}};
            group_row1_q        <= {AJK_ROW_W{1'b0}};
            group_row2_q        <= {AJK_ROW_W{1'b0}};
            group_fill_q        <= {ENGINE_W{1'b0}};
            for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_SLOTS - 1; index = index + 1) begin
                history_q[index] <= {SLOT_FIELD_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                row_column_count_q[index] <= 2'd0;
                column_count_q[index]  <= 3'd0;
            end
        end else begin
            if (start) begin
                fail_q       <= {RULES{1'b0}};
                named_q      <= {AJK_MAX_BLOCK_ROWS{1'b0}};
                group_type_q <= {AJK_TYPE_W{1'b0}};
                group_fill_q <= {ENGINE_W{1'b0}};
                for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                    group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
                end
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    column_count_q[index] <= 3'd0;
                end
            end

            // geometry, size and words
            if (state_q == CMT_GEOMETRY) begin
                area_q                    <= lift_area;
                fail_q[AJK_ERR_LIFT]      <= lift_bad;
                fail_q[AJK_ERR_SHAPE]     <= shape_bad;
            end
            if (state_q == CMT_SIZE) begin
                fail_q[AJK_ERR_SIZE] <= size_bad;
                storage_words_bad_q  <= words_bad;
                lane_pos_q           <= 4'd0;
            end

            // lane positions
            if (state_q == CMT_LANE) begin
                lane_pos_q <= (lane_pos_q == regs_lift_m - 1'b1) ? 4'd0 : lane_pos_q + 1'b1;
            end

            // slot fetch
            slot_check_valid_q <= (state_q == CMT_SLOT) && !slot_index_q[5];
            if ((state_q == CMT_SLOT) && !slot_index_q[5]) begin
                slot_check_k_q        <= slot_fetch[2:0];
                slot_check_row_used_q <= ({1'b0, slot_fetch_row} < regs_block_rows);
                slot_check_weight_q   <= regs_row_weight[slot_fetch_row*4+:4];
                slot_check_bcol_q     <= regs_slot_bcol[slot_fetch*3+:3];
                slot_check_x_q        <= regs_slot_x_exp[slot_fetch*4+:4];
                slot_check_y_q        <= regs_slot_y_exp[slot_fetch*4+:4];
            end

            // slot check
            if (slot_check_valid_q) begin
                if (slot_weight_bad || slot_range_bad) fail_q[AJK_ERR_SLOT] <= 1'b1;
                if (slot_duplicate_bad) fail_q[AJK_ERR_DUPLICATE] <= 1'b1;
                if (slot_mono_bad) fail_q[AJK_ERR_BLOCK_MONO] <= 1'b1;
                if (slot_column_bad) fail_q[AJK_ERR_COL_WEIGHT] <= 1'b1;
                history_q[0] <= slot_field;
                for (index = 1; index < AJK_MAX_SLOTS - 1; index = index + 1) begin
                    history_q[index] <= history_q[index-1];
                end
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    row_column_count_q[index] <= row_column_base[index] +
                        {1'b0, slot_used && (slot_check_bcol_q == index[2:0]) && !slot_mono_bad};
                    if (slot_used && (slot_check_bcol_q == index[2:0]) && !slot_column_bad) begin
                        column_count_q[index] <= column_count_q[index] + 1'b1;
                    end
                end
            end

            // type fetch
            if (state_q == CMT_TYPE_FETCH) begin
                type_used_q <= HAS_CLUSTER && ({1'b0, type_index_q} < regs_type_count);
                type_row1_q <= fetch_row1;
                type_row2_q <= fetch_row2;
                type_1a_q   <= regs_type_slot1a[type_index_q*3+:3];
                type_1b_q   <= regs_type_slot1b[type_index_q*3+:3];
                type_2a_q   <= regs_type_slot2a[type_index_q*3+:3];
                type_2b_q   <= regs_type_slot2b[type_index_q*3+:3];
            end
            if (state_q == CMT_TYPE_SLOTS) begin
                type_row1_slots_q <= slot_fields[type_row1_q*ROW_FIELDS_W+:ROW_FIELDS_W];
                type_row2_slots_q <= slot_fields[type_row2_q*ROW_FIELDS_W+:ROW_FIELDS_W];
                type_weight1_q     <= regs_row_weight[type_row1_q*4+:4];
                type_weight2_q     <= regs_row_weight[type_row2_q*4+:4];
                type_rows_used_q   <= ({1'b0, type_row1_q} < regs_block_rows) &&
                                    ({1'b0, type_row2_q} < regs_block_rows);
                pair_1a_q          <= slot_fields[{type_row1_q, type_1a_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                pair_1b_q          <= slot_fields[{type_row1_q, type_1b_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                pair_2a_q          <= slot_fields[{type_row2_q, type_2a_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                pair_2b_q          <= slot_fields[{type_row2_q, type_2b_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
            end

            // type check
            if (state_q == CMT_TYPE_CHECK) begin
                if (type_slots_bad) fail_q[AJK_ERR_TYPE_SLOTS] <= 1'b1;
                if (type_repeat_bad) fail_q[AJK_ERR_TYPE_REPEAT] <= 1'b1;
                delta_x_q <= delta_x_a;
                delta_y_q <= delta_y_a;
                if (type_used_q) begin
                    named_q[type_row1_q] <= 1'b1;
                    named_q[type_row2_q] <= 1'b1;
                end
            end
            if (state_q == CMT_TYPE_SHARE) begin
                if (type_share_bad) fail_q[AJK_ERR_TYPE_SHARE] <= 1'b1;
                type_row1_slots_q <= {{SLOT_FIELD_W{1'b0}}, type_row1_slots_q[ROW_FIELDS_W-1:SLOT_FIELD_W]};
            end

            // cluster passes
            if (state_q == CMT_GROUP) begin
                group_type_q <= group_type_q + 1'b1;
            end
            if (group_valid) begin
                group_row1_q <= group_row1;
                group_row2_q <= group_row2;
                group_fill_q <= {1'b0, group_engine} + 1'b1;
                group_passes_q[group_engine] <= group_engine_pass + 1'b1;
            end

            // storage, type count and the reported code
            if (state_q == CMT_RESULT) begin
                fail_q[AJK_ERR_STORAGE]    <= storage_words_bad_q || passes_bad;
                fail_q[AJK_ERR_TYPE_COUNT] <= (type_count > TYPES_MAX);
            end
        end
    end

    // DERIVED CONFIGURATION
    integer pass;
    integer pass_engine;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_lift_l              <= 4'd0;
            cfg_lift_m              <= 4'd0;
            cfg_fold2               <= 1'b0;
            cfg_lane_count          <= 7'd0;
            cfg_lane_j              <= {(LANES * 4) {1'b0}};
            cfg_block_rows          <= 3'd0;
            cfg_block_cols          <= 4'd0;
            cfg_columns             <= 9'd0;
            cfg_rows                <= 8'd0;
            cfg_iter_cap            <= 8'd0;
            cfg_damping             <= 4'd0;
            cfg_layered             <= 1'b0;
            cfg_row_weight          <= 16'd0;
            cfg_row_plain           <= 4'd0;
            cfg_plain_count         <= 3'd0;
            cfg_slot_bcol           <= {(32 * 3) {1'b0}};
            cfg_slot_word_off       <= 32'd0;
            cfg_slot_group_rot      <= {(32 * 7) {1'b0}};
            cfg_slot_lane_rot       <= {(32 * 4) {1'b0}};
            cfg_prior               <= {(8 * 10) {1'b0}};
            cfg_type_count          <= 5'd0;
            cfg_type_row1           <= {(16 * 2) {1'b0}};
            cfg_type_row2           <= {(16 * 2) {1'b0}};
            cfg_type_slot1a         <= {(16 * 3) {1'b0}};
            cfg_type_slot1b         <= {(16 * 3) {1'b0}};
            cfg_type_slot2a         <= {(16 * 3) {1'b0}};
            cfg_type_slot2b         <= {(16 * 3) {1'b0}};
            cfg_type_w_rem          <= {(16 * 6) {1'b0}};
            cfg_type_w_pair         <= {(16 * 6) {1'b0}};
            cfg_type_xchg_word_off  <= 16'd0;
            cfg_type_xchg_group_rot <= {(16 * 7) {1'b0}};
            cfg_type_xchg_lane_rot  <= {(16 * 4) {1'b0}};
            cfg_cpass_count         <= 5'd0;
            cfg_cpass_row1          <= {(16 * 2) {1'b0}};
            cfg_cpass_row2          <= {(16 * 2) {1'b0}};
            cfg_cpass_engine_en     <= {(16 * CLU_ENGINES) {1'b0}};
            cfg_cpass_type          <= {(16 * CLU_ENGINES * 4) {1'b0}};
            cfg_cpass_entry         <= {(16 * CLU_ENGINES * 8) {1'b0}};
        end else begin
            // copies
            if (start) begin
                cfg_lift_l        <= regs_lift_l;
                cfg_lift_m        <= regs_lift_m;
                cfg_block_rows    <= regs_block_rows;
                cfg_block_cols    <= regs_block_cols;
                cfg_iter_cap      <= regs_iter_cap;
                cfg_damping       <= regs_damping;
                cfg_layered       <= regs_layered;
                cfg_row_weight    <= regs_row_weight;
                cfg_slot_bcol     <= regs_slot_bcol;
                cfg_slot_lane_rot <= regs_slot_y_exp;
                cfg_type_count    <= type_count;
                cfg_type_row1     <= regs_type_row1;
                cfg_type_row2     <= regs_type_row2;
                cfg_type_slot1a   <= regs_type_slot1a;
                cfg_type_slot1b   <= regs_type_slot1b;
                cfg_type_slot2a   <= regs_type_slot2a;
                cfg_type_slot2b   <= regs_type_slot2b;
                cfg_type_w_rem    <= regs_type_w_rem;
                cfg_type_w_pair   <= regs_type_w_pair;
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    cfg_prior[index*10+:10] <= (regs_prior[index*10+:10] == PRIOR_MIN) ?
                        PRIOR_FLOOR : regs_prior[index*10+:10];
                end
            end

            // fold
            if (state_q == CMT_GEOMETRY) begin
                cfg_fold2      <= !fold1_fits;
                cfg_lane_count <= fold1_fits ? lift_area[6:0] : half_area[6:0];
            end
            if (state_q == CMT_SIZE) begin
                cfg_columns <= column_total[8:0];
                cfg_rows    <= row_total[7:0];
            end

            // lane positions, shifted in from the top so that lane 0 ends at the bottom
            if (state_q == CMT_LANE) begin
                cfg_lane_j <= {(lane_in_use ? lane_pos_q : 4'd0), cfg_lane_j[LANES*4-1:4]};
            end

            // slot shifts, shifted in the same way
            if (slot_check_valid_q) begin
                cfg_slot_word_off  <= {slot_word_off, cfg_slot_word_off[31:1]};
                cfg_slot_group_rot <= {slot_group, cfg_slot_group_rot[32*7-1:7]};
            end

            // exchange shifts, from the offset registered in the check step
            if (xchg_load) begin
                cfg_type_xchg_word_off  <= {xchg_word_off, cfg_type_xchg_word_off[15:1]};
                cfg_type_xchg_group_rot <= {xchg_group, cfg_type_xchg_group_rot[16*7-1:7]};
                cfg_type_xchg_lane_rot  <= {delta_y_q, cfg_type_xchg_lane_rot[16*4-1:4]};
            end

            // plain rows
            if (state_q == CMT_PLAIN) begin
                cfg_row_plain   <= plain_rows;
                cfg_plain_count <= plain_count;
            end

            // pass table, cleared when the commit starts and filled one type a cycle
            if (start) begin
                cfg_cpass_count     <= 5'd0;
                cfg_cpass_row1      <= {(16 * 2) {1'b0}};
                cfg_cpass_row2      <= {(16 * 2) {1'b0}};
                cfg_cpass_engine_en <= {(16 * CLU_ENGINES) {1'b0}};
                cfg_cpass_type      <= {(16 * CLU_ENGINES * 4) {1'b0}};
                cfg_cpass_entry     <= {(16 * CLU_ENGINES * 8) {1'b0}};
            end
            if (group_valid && !group_join) begin
                cfg_cpass_count <= cfg_cpass_count + 1'b1;
            end
            for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin
                if (group_valid && !group_join && (group_pass == pass[AJK_CPASS_W-1:0])) begin
                    cfg_cpass_row1[pass*2+:2] <= group_row1;
                    cfg_cpass_row2[pass*2+:2] <= group_row2;
                end
                for (pass_engine = 0; pass_engine < CLU_ENGINES; pass_engine = pass_engine + 1) begin
                    if (group_valid && (group_pass == pass[AJK_CPASS_W-1:0]) &&
                        (group_engine == pass_engine[ENGINE_INDEX_W-1:0])) begin
                        cfg_cpass_engine_en[pass*CLU_ENGINES+pass_engine]      <= 1'b1;
                        cfg_cpass_type[(pass*CLU_ENGINES+pass_engine)*4+:4]  <= group_type_q;
                        cfg_cpass_entry[(pass*CLU_ENGINES+pass_engine)*8+:8] <= group_base;
                    end
                end
            end
        end
    end

    assign commit_done  = done_q;
    assign commit_error = first_error;

endmodule
