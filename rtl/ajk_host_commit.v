// Configuration commit: rule checks in order and the derived configuration.

module ajk_host_commit #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3
) (
    input wire clk,
    input wire rst_n,

    // HANDSHAKE
    input  wire       host_regs_commit_start,
    output wire       host_commit_done,
    output wire [3:0] host_commit_error,

    // RAW CONFIGURATION
    input wire [     3:0] host_regs_lift_l,
    input wire [     3:0] host_regs_lift_m,
    input wire [     2:0] host_regs_block_rows,
    input wire [     3:0] host_regs_block_cols,
    input wire [     7:0] host_regs_iter_cap,
    input wire [     3:0] host_regs_damping,
    input wire            host_regs_layered,
    input wire [     4:0] host_regs_type_count,
    input wire [    15:0] host_regs_row_weight,
    input wire [8*10-1:0] host_regs_prior,
    input wire [32*3-1:0] host_regs_slot_bcol,
    input wire [32*4-1:0] host_regs_slot_x_exp,
    input wire [32*4-1:0] host_regs_slot_y_exp,
    input wire [16*2-1:0] host_regs_type_row1,
    input wire [16*2-1:0] host_regs_type_row2,
    input wire [16*3-1:0] host_regs_type_slot1a,
    input wire [16*3-1:0] host_regs_type_slot1b,
    input wire [16*3-1:0] host_regs_type_slot2a,
    input wire [16*3-1:0] host_regs_type_slot2b,
    input wire [16*6-1:0] host_regs_type_w_rem,
    input wire [16*6-1:0] host_regs_type_w_pair,

    // DERIVED CONFIGURATION
    output reg [                 3:0] cfg_lift_l,
    output reg [                 3:0] cfg_lift_m,
    output reg                        cfg_fold2,
    output reg [                 6:0] cfg_lane_count,
    output reg [         LANES*4-1:0] cfg_lane_j,
    output reg [                 2:0] cfg_block_rows,
    output reg [                 3:0] cfg_block_cols,
    output reg [                 8:0] cfg_columns,
    output reg [                 7:0] cfg_rows,
    output reg [                 7:0] cfg_iter_cap,
    output reg [                 3:0] cfg_damping,
    output reg                        cfg_layered,
    output reg [                15:0] cfg_row_weight,
    output reg [                 3:0] cfg_row_plain,
    output reg [                 2:0] cfg_plain_count,
    output reg [            32*3-1:0] cfg_slot_bcol,
    output reg [                31:0] cfg_slot_word_off,
    output reg [            32*7-1:0] cfg_slot_group_rot,
    output reg [            32*4-1:0] cfg_slot_lane_rot,
    output reg [            8*10-1:0] cfg_prior,
    output reg [                 4:0] cfg_type_count,
    output reg [            16*2-1:0] cfg_type_row1,
    output reg [            16*2-1:0] cfg_type_row2,
    output reg [            16*3-1:0] cfg_type_slot1a,
    output reg [            16*3-1:0] cfg_type_slot1b,
    output reg [            16*3-1:0] cfg_type_slot2a,
    output reg [            16*3-1:0] cfg_type_slot2b,
    output reg [            16*6-1:0] cfg_type_w_rem,
    output reg [            16*6-1:0] cfg_type_w_pair,
    output reg [                15:0] cfg_type_xchg_word_off,
    output reg [            16*7-1:0] cfg_type_xchg_group_rot,
    output reg [            16*4-1:0] cfg_type_xchg_lane_rot,
    output reg [                 4:0] cfg_cpass_count,
    output reg [            16*2-1:0] cfg_cpass_row1,
    output reg [            16*2-1:0] cfg_cpass_row2,
    output reg [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    output reg [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    output reg [16*CLU_ENGINES*8-1:0] cfg_cpass_entry
);

    `include "ajk_defs.vh"

    localparam integer SLOTS = AJK_MAX_BLOCK_ROWS * AJK_MAX_SLOTS;
    localparam integer SLOT_FIELD_W = AJK_BCOL_W + 2 * AJK_LIFT_W;
    localparam integer ROW_FIELDS_W = AJK_MAX_SLOTS * SLOT_FIELD_W;
    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam integer LANE_INDEX_W = $clog2(LANES + 1);
    localparam integer LANE_LAST = LANES - 1;
    localparam integer RULES = 12;
    localparam [9:0] PRIOR_MIN = 10'h200;  // -512, used as -511
    localparam [7:0] LANE_LIMIT = LANES[7:0];
    localparam [3:0] LIFT_MAX = AJK_MAX_LIFT[3:0];
    localparam [2:0] ROWS_MAX = AJK_MAX_BLOCK_ROWS[2:0];
    localparam [3:0] COLS_MAX = AJK_MAX_BLOCK_COLS[3:0];
    localparam [3:0] WEIGHT_MAX = AJK_MAX_SLOTS[3:0];
    localparam [11:0] COLUMNS_MAX = AJK_MAX_COLUMNS[11:0];
    localparam [10:0] CHECKS_MAX = AJK_MAX_ROWS[10:0];
    localparam [1:0] MONO_MAX = AJK_MAX_BLOCK_MONO[1:0];
    localparam [2:0] COL_WEIGHT_MAX = AJK_MAX_COL_WEIGHT[2:0];
    localparam [4:0] TYPES_MAX = AJK_MAX_TYPES[4:0];
    localparam [9:0] PRIOR_FLOOR = 10'h201;
    localparam integer ENGINE_W = AJK_ENGINE_CNT_W;
    localparam [ENGINE_W-1:0] ENGINES = CLU_ENGINES[ENGINE_W-1:0];
    localparam integer ENGINE_INDEX_W = 2;
    localparam [9:0] ENGINE0_DEPTH = AJK_EDGE_DEPTH[9:0];

    // states
    localparam [3:0] CMT_IDLE = 4'd0;
    localparam [3:0] CMT_GEOMETRY = 4'd1;
    localparam [3:0] CMT_SIZE = 4'd2;
    localparam [3:0] CMT_LANE = 4'd3;
    localparam [3:0] CMT_SLOT = 4'd4;
    localparam [3:0] CMT_TYPE_FETCH = 4'd5;
    localparam [3:0] CMT_TYPE_SLOTS = 4'd6;
    localparam [3:0] CMT_TYPE_CHECK = 4'd7;
    localparam [3:0] CMT_TYPE_SHARE = 4'd8;
    localparam [3:0] CMT_PLAIN = 4'd9;
    localparam [3:0] CMT_GROUP = 4'd10;
    localparam [3:0] CMT_RESULT = 4'd11;

    // (a - b) mod n for a, b below n
    function [3:0] sub_mod;
        input [3:0] a;
        input [3:0] b;
        input [3:0] n;
        reg [4:0] host_commit_diff;
        begin
            host_commit_diff    = {1'b0, a} - {1'b0, b};
            sub_mod = host_commit_diff[4] ? (host_commit_diff[3:0] + n) : host_commit_diff[3:0];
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

    reg [3:0] host_commit_state_q;
    reg [RULES:1] host_commit_fail_q;
    reg host_commit_done_q;

    wire host_commit_start = (host_commit_state_q == CMT_IDLE) && host_regs_commit_start;

    // GEOMETRY
    wire [7:0] host_commit_lift_area = host_regs_lift_l * host_regs_lift_m;
    wire [7:0] host_commit_half_area = {1'b0, host_regs_lift_l[3:1]} * {4'd0, host_regs_lift_m};
    wire host_commit_fold1_fits = (host_commit_lift_area <= LANE_LIMIT);
    wire host_commit_fold2_fits = !host_regs_lift_l[0] && (host_commit_half_area <= LANE_LIMIT);
    wire       host_commit_lift_bad   = (host_regs_lift_l == 4'd0) || (host_regs_lift_l > LIFT_MAX) ||
                            (host_regs_lift_m == 4'd0) || (host_regs_lift_m > LIFT_MAX) ||
                            !(host_commit_fold1_fits || host_commit_fold2_fits);
    wire       host_commit_shape_bad  = (host_regs_block_rows == 3'd0) || (host_regs_block_rows > ROWS_MAX) ||
                            (host_regs_block_cols == 4'd0) || (host_regs_block_cols > COLS_MAX);

    reg [7:0] host_commit_area_q;
    reg host_commit_storage_words_bad_q;

    wire [11:0] host_commit_column_total = host_regs_block_cols * host_commit_area_q;
    wire [10:0] host_commit_row_total = host_regs_block_rows * host_commit_area_q;
    wire        host_commit_size_bad     = (host_commit_column_total > COLUMNS_MAX) || (host_commit_row_total > CHECKS_MAX);
    wire        host_commit_words_bad    = cfg_fold2 ?
        ((host_regs_block_cols > 4'd4) || (host_regs_block_rows > 3'd2)) :
        ((host_regs_block_cols > 4'd8) || (host_regs_block_rows > 3'd4));

    // LANE POSITIONS
    reg [LANE_INDEX_W-1:0] host_commit_lane_index_q;
    reg [3:0] host_commit_lane_pos_q;

    wire host_commit_lane_in_use = ({1'b0, host_commit_lane_index_q} < {{(LANE_INDEX_W + 1 - 7) {1'b0}}, cfg_lane_count});
    wire host_commit_lane_last = (host_commit_lane_index_q == LANE_LAST[LANE_INDEX_W-1:0]);

    // SLOT WALK, FETCH
    reg [5:0] host_commit_slot_index_q;
    reg host_commit_slot_check_valid_q;
    reg [2:0] host_commit_slot_check_k_q;
    reg host_commit_slot_check_row_used_q;
    reg [3:0] host_commit_slot_check_weight_q;
    reg [2:0] host_commit_slot_check_bcol_q;
    reg [3:0] host_commit_slot_check_x_q;
    reg [3:0] host_commit_slot_check_y_q;

    wire [4:0] host_commit_slot_fetch = host_commit_slot_index_q[4:0];
    wire [1:0] host_commit_slot_fetch_row = host_commit_slot_fetch[4:3];

    // SLOT WALK, CHECK
    reg  [SLOT_FIELD_W-1:0] host_commit_history_q [0:AJK_MAX_SLOTS-2];  // earlier slots of the row, latest first
    reg [1:0] host_commit_row_column_count_q[0:AJK_MAX_BLOCK_COLS-1];
    reg [2:0] host_commit_column_count_q[0:AJK_MAX_BLOCK_COLS-1];

    wire [SLOT_FIELD_W-1:0] host_commit_slot_field = {
        host_commit_slot_check_y_q, host_commit_slot_check_x_q, host_commit_slot_check_bcol_q
    };
    wire host_commit_slot_used = host_commit_slot_check_valid_q && host_commit_slot_check_row_used_q &&
        ({1'b0, host_commit_slot_check_k_q} < host_commit_slot_check_weight_q);
    wire host_commit_slot_weight_bad = host_commit_slot_check_valid_q && host_commit_slot_check_row_used_q && (host_commit_slot_check_k_q == 3'd0) &&
        ((host_commit_slot_check_weight_q == 4'd0) || (host_commit_slot_check_weight_q > WEIGHT_MAX));
    wire host_commit_slot_range_bad = host_commit_slot_used && (({1'b0, host_commit_slot_check_bcol_q} >= host_regs_block_cols) ||
        (host_commit_slot_check_x_q >= host_regs_lift_l) || (host_commit_slot_check_y_q >= host_regs_lift_m));

    reg [AJK_MAX_SLOTS-2:0] host_commit_slot_duplicate_hit;
    reg [1:0] host_commit_row_column_base[0:AJK_MAX_BLOCK_COLS-1];
    integer earlier;
    integer column;

    always @(*) begin
        for (earlier = 0; earlier < AJK_MAX_SLOTS - 1; earlier = earlier + 1) begin
            host_commit_slot_duplicate_hit[earlier] = (earlier < host_commit_slot_check_k_q) && (host_commit_history_q[earlier] == host_commit_slot_field);
        end
        for (column = 0; column < AJK_MAX_BLOCK_COLS; column = column + 1) begin
            host_commit_row_column_base[column] = (host_commit_slot_check_k_q == 3'd0) ? 2'd0 : host_commit_row_column_count_q[column];
        end
    end

    wire host_commit_slot_duplicate_bad = host_commit_slot_used && (|host_commit_slot_duplicate_hit);
    wire       host_commit_slot_mono_bad = host_commit_slot_used && (host_commit_row_column_base[host_commit_slot_check_bcol_q] == MONO_MAX);
    wire       host_commit_slot_column_bad  = host_commit_slot_used && (host_commit_column_count_q[host_commit_slot_check_bcol_q] == COL_WEIGHT_MAX);

    wire host_commit_slot_word_off = cfg_fold2 && host_commit_slot_check_x_q[0];
    wire [3:0] host_commit_slot_quotient = cfg_fold2 ? {1'b0, host_commit_slot_check_x_q[3:1]} : host_commit_slot_check_x_q;
    wire [6:0] host_commit_slot_group = {3'd0, host_commit_slot_quotient} * {3'd0, host_regs_lift_m};

    // TYPE WALK
    reg [3:0] host_commit_type_index_q;
    reg host_commit_type_used_q;
    reg [1:0] host_commit_type_row1_q;
    reg [1:0] host_commit_type_row2_q;
    reg [2:0] host_commit_type_1a_q;
    reg [2:0] host_commit_type_1b_q;
    reg [2:0] host_commit_type_2a_q;
    reg [2:0] host_commit_type_2b_q;
    reg [ROW_FIELDS_W-1:0] host_commit_type_row1_slots_q;
    reg [ROW_FIELDS_W-1:0] host_commit_type_row2_slots_q;
    reg [3:0] host_commit_type_weight1_q;
    reg [3:0] host_commit_type_weight2_q;
    reg host_commit_type_rows_used_q;
    reg [3:0] host_commit_delta_x_q;
    reg [3:0] host_commit_delta_y_q;
    reg [2:0] host_commit_share_k1_q;
    reg [AJK_MAX_BLOCK_ROWS-1:0] host_commit_named_q;

    // raw slot fields in row-major order
    wire [SLOT_FIELD_W*SLOTS-1:0] host_commit_slot_fields;
    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_fields
            assign host_commit_slot_fields[slot*SLOT_FIELD_W+:SLOT_FIELD_W] = {
                host_regs_slot_y_exp[slot*4+:4],
                host_regs_slot_x_exp[slot*4+:4],
                host_regs_slot_bcol[slot*3+:3]
            };
        end
    endgenerate

    wire [1:0] host_commit_fetch_row1 = host_regs_type_row1[host_commit_type_index_q*2+:2];
    wire [1:0] host_commit_fetch_row2 = host_regs_type_row2[host_commit_type_index_q*2+:2];

    reg [SLOT_FIELD_W-1:0] host_commit_pair_1a_q;
    reg [SLOT_FIELD_W-1:0] host_commit_pair_1b_q;
    reg [SLOT_FIELD_W-1:0] host_commit_pair_2a_q;
    reg [SLOT_FIELD_W-1:0] host_commit_pair_2b_q;

    wire [3:0] host_commit_delta_x_a = sub_mod(
        host_commit_pair_1a_q[6:3], host_commit_pair_2a_q[6:3], host_regs_lift_l
    );
    wire [3:0] host_commit_delta_y_a = sub_mod(
        host_commit_pair_1a_q[10:7], host_commit_pair_2a_q[10:7], host_regs_lift_m
    );
    wire [3:0] host_commit_delta_x_b = sub_mod(
        host_commit_pair_1b_q[6:3], host_commit_pair_2b_q[6:3], host_regs_lift_l
    );
    wire [3:0] host_commit_delta_y_b = sub_mod(
        host_commit_pair_1b_q[10:7], host_commit_pair_2b_q[10:7], host_regs_lift_m
    );

    wire host_commit_type_slots_good = host_commit_type_rows_used_q &&
        ({1'b0, host_commit_type_1a_q} < host_commit_type_weight1_q) && ({1'b0, host_commit_type_1b_q} < host_commit_type_weight1_q) &&
        ({1'b0, host_commit_type_2a_q} < host_commit_type_weight2_q) && ({1'b0, host_commit_type_2b_q} < host_commit_type_weight2_q) &&
        (host_commit_type_1a_q != host_commit_type_1b_q) && (host_commit_type_2a_q != host_commit_type_2b_q) &&
        (host_commit_pair_1a_q[2:0] == host_commit_pair_2a_q[2:0]) && (host_commit_pair_1b_q[2:0] == host_commit_pair_2b_q[2:0]) &&
        (host_commit_delta_x_a == host_commit_delta_x_b) && (host_commit_delta_y_a == host_commit_delta_y_b) &&
        ((host_commit_type_row1_q != host_commit_type_row2_q) || (host_commit_delta_x_a != 4'd0) || (host_commit_delta_y_a != 4'd0));
    wire host_commit_type_slots_bad = host_commit_type_used_q && !host_commit_type_slots_good;

    wire host_commit_xchg_word_off = cfg_fold2 && host_commit_delta_x_q[0];
    wire [3:0] host_commit_xchg_quotient = cfg_fold2 ? {1'b0, host_commit_delta_x_q[3:1]} : host_commit_delta_x_q;
    wire host_commit_xchg_load = (host_commit_state_q == CMT_TYPE_SHARE) && (host_commit_share_k1_q == 3'd0);
    wire [6:0] host_commit_xchg_group = {3'd0, host_commit_xchg_quotient} * {3'd0, host_regs_lift_m};

    // repeat against every earlier type
    reg [AJK_MAX_TYPES-1:0] host_commit_repeat_hit;
    integer other;

    always @(*) begin
        for (other = 0; other < AJK_MAX_TYPES; other = other + 1) begin
            host_commit_repeat_hit[other] = (other < host_commit_type_index_q) && (type_equal(
                host_commit_type_row1_q,
                host_commit_type_row2_q,
                host_commit_type_1a_q,
                host_commit_type_1b_q,
                host_commit_type_2a_q,
                host_commit_type_2b_q,
                host_regs_type_row1[other*2+:2],
                host_regs_type_row2[other*2+:2],
                host_regs_type_slot1a[other*3+:3],
                host_regs_type_slot1b[other*3+:3],
                host_regs_type_slot2a[other*3+:3],
                host_regs_type_slot2b[other*3+:3]
            ) || type_equal(
                host_commit_type_row1_q,
                host_commit_type_row2_q,
                host_commit_type_1a_q,
                host_commit_type_1b_q,
                host_commit_type_2a_q,
                host_commit_type_2b_q,
                host_regs_type_row2[other*2+:2],
                host_regs_type_row1[other*2+:2],
                host_regs_type_slot2a[other*3+:3],
                host_regs_type_slot2b[other*3+:3],
                host_regs_type_slot1a[other*3+:3],
                host_regs_type_slot1b[other*3+:3]
            ));
        end
    end

    wire host_commit_type_repeat_bad = host_commit_type_used_q && (|host_commit_repeat_hit);

    // shared columns of the two checks, one slot of R1 against every slot of R2
    // (the slots of R1 shift down one a cycle, so slot k1 is always at the bottom)
    wire [SLOT_FIELD_W-1:0] host_commit_share_slot1 = host_commit_type_row1_slots_q[SLOT_FIELD_W-1:0];
    wire host_commit_share_used1 = ({1'b0, host_commit_share_k1_q} < host_commit_type_weight1_q);
    reg [AJK_MAX_SLOTS-1:0] host_commit_share_hit;
    reg [SLOT_FIELD_W-1:0] host_commit_share_slot2;
    integer k2;

    always @(*) begin
        host_commit_share_slot2 = {SLOT_FIELD_W{1'b0}};
        for (k2 = 0; k2 < AJK_MAX_SLOTS; k2 = k2 + 1) begin
            host_commit_share_slot2 = host_commit_type_row2_slots_q[k2*SLOT_FIELD_W+:SLOT_FIELD_W];
            host_commit_share_hit[k2] = (k2 < host_commit_type_weight2_q) && (host_commit_share_slot1[2:0] == host_commit_share_slot2[2:0]) &&
                (sub_mod(host_commit_share_slot1[6:3], host_commit_share_slot2[6:3], host_regs_lift_l) ==
                host_commit_delta_x_q) && (sub_mod(host_commit_share_slot1[10:7], host_commit_share_slot2[
                                                   10:7], host_regs_lift_m) == host_commit_delta_y_q) &&
                !(((host_commit_share_k1_q == host_commit_type_1a_q) && (k2[2:0] == host_commit_type_2a_q)) ||
                  ((host_commit_share_k1_q == host_commit_type_1b_q) && (k2[2:0] == host_commit_type_2b_q)));
        end
    end

    wire host_commit_type_share_bad = host_commit_type_used_q && host_commit_share_used1 && (|host_commit_share_hit);

    // PLAIN ROWS AND RESULT
    reg [AJK_MAX_BLOCK_ROWS-1:0] host_commit_rows_used;
    integer row;

    always @(*) begin
        for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin
            host_commit_rows_used[row] = (row < host_regs_block_rows);
        end
    end

    wire [AJK_MAX_BLOCK_ROWS-1:0] host_commit_plain_rows = host_commit_rows_used & ~host_commit_named_q;
    wire [2:0]                    host_commit_plain_count = {2'd0, host_commit_plain_rows[0]} + {2'd0, host_commit_plain_rows[1]} +
                                                {2'd0, host_commit_plain_rows[2]} + {2'd0, host_commit_plain_rows[3]};
    wire [4:0] host_commit_type_count = HAS_CLUSTER ? host_regs_type_count : 5'd0;

    // CLUSTER PASSES
    // One type a cycle. A flooding type joins the open pass on the same ordered
    // row pair while the pass has a free engine, and otherwise opens a new pass.
    reg [AJK_TYPE_W-1:0] host_commit_group_type_q;
    reg [AJK_ROW_W-1:0] host_commit_group_row1_q;
    reg [AJK_ROW_W-1:0] host_commit_group_row2_q;
    reg [ENGINE_W-1:0] host_commit_group_fill_q;  // types in the open pass
    reg [AJK_TYPE_CNT_W-1:0] host_commit_group_passes_q[0:AJK_MAX_ENGINES-1];  // passes of every engine

    wire [AJK_ROW_W-1:0]        host_commit_group_row1  = host_regs_type_row1[host_commit_group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire [AJK_ROW_W-1:0]        host_commit_group_row2  = host_regs_type_row2[host_commit_group_type_q*AJK_ROW_W+:AJK_ROW_W];
    wire                        host_commit_group_valid = HAS_CLUSTER && (host_commit_state_q == CMT_GROUP) &&
                                              ({1'b0, host_commit_group_type_q} < host_regs_type_count);
    wire                        host_commit_group_join  = !host_regs_layered && (host_commit_group_fill_q != {ENGINE_W{1'b0}}) &&
                                              (host_commit_group_fill_q < ENGINES) &&
                                              (host_commit_group_row1 == host_commit_group_row1_q) &&
                                              (host_commit_group_row2 == host_commit_group_row2_q);
    wire [ENGINE_INDEX_W-1:0]   host_commit_group_engine = host_commit_group_join ? host_commit_group_fill_q[ENGINE_INDEX_W-1:0] :
                                                            {ENGINE_INDEX_W{1'b0}};
    wire [AJK_CPASS_W-1:0]      host_commit_group_pass   = cfg_cpass_count[AJK_CPASS_W-1:0] -
                                               {{(AJK_CPASS_W - 1) {1'b0}}, host_commit_group_join};
    wire [AJK_TYPE_CNT_W-1:0]   host_commit_group_engine_pass = host_commit_group_passes_q[host_commit_group_engine];
    wire [AJK_TYPE_CNT_W-1:0]   host_commit_group_base_unit = (host_commit_group_engine == {ENGINE_INDEX_W{1'b0}}) ?
        ({2'd0, cfg_plain_count} + {1'b0, host_commit_group_pass}) : host_commit_group_engine_pass;
    wire [AJK_ENTRY_W-1:0]      host_commit_group_base = cfg_fold2 ? {host_commit_group_base_unit[3:0], 4'd0} :
                                                         {host_commit_group_base_unit[4:0], 3'd0};

    // STORAGE
    // Types past the sixteenth have no registers, so each counts as a pass of
    // engine 0 here and TYPE_COUNT reports them if nothing else fails first.
    wire [3:0] host_commit_type_extra = (host_commit_type_count > TYPES_MAX) ? (host_commit_type_count[3:0] - TYPES_MAX[3:0]) : 4'd0;
    wire [5:0] host_commit_engine0_units = {3'd0, cfg_plain_count} + {1'b0, host_commit_group_passes_q[0]} +
                               {2'd0, host_commit_type_extra};
    wire [9:0] host_commit_engine0_entries = cfg_fold2 ? {host_commit_engine0_units, 4'd0} : {1'b0, host_commit_engine0_units, 3'd0};

    reg [CLU_ENGINES-1:0] host_commit_entries_bad;
    reg [9:0] host_commit_engine_entries;
    integer engine;

    always @(*) begin
        host_commit_entries_bad[0] = (host_commit_engine0_entries > ENGINE0_DEPTH);
        host_commit_engine_entries = 10'd0;
        for (engine = 1; engine < CLU_ENGINES; engine = engine + 1) begin
            host_commit_engine_entries = cfg_fold2 ? {1'b0, host_commit_group_passes_q[engine], 4'd0} :
                                         {2'd0, host_commit_group_passes_q[engine], 3'd0};
            host_commit_entries_bad[engine] = ({22'd0, host_commit_engine_entries} > engine_depth(engine));
        end
    end

    wire host_commit_passes_bad = |host_commit_entries_bad;

    reg [3:0] host_commit_first_error;
    integer rule;

    always @(*) begin
        host_commit_first_error = AJK_ERR_NONE;
        for (rule = RULES; rule >= 1; rule = rule - 1) begin
            if (host_commit_fail_q[rule]) host_commit_first_error = rule[3:0];
        end
    end

    // SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_state_q      <= CMT_IDLE;
            host_commit_lane_index_q <= {LANE_INDEX_W{1'b0}};
            host_commit_slot_index_q <= 6'd0;
            host_commit_type_index_q <= 4'd0;
            host_commit_share_k1_q   <= 3'd0;
            host_commit_done_q       <= 1'b0;
        end else begin
            host_commit_done_q <= 1'b0;
            case (host_commit_state_q)
                CMT_IDLE: begin
                    if (host_regs_commit_start) host_commit_state_q <= CMT_GEOMETRY;
                end
                CMT_GEOMETRY: begin
                    host_commit_state_q <= CMT_SIZE;
                end
                CMT_SIZE: begin
                    host_commit_state_q      <= CMT_LANE;
                    host_commit_lane_index_q <= {LANE_INDEX_W{1'b0}};
                end
                CMT_LANE: begin
                    host_commit_lane_index_q <= host_commit_lane_index_q + 1'b1;
                    if (host_commit_lane_last) begin
                        host_commit_state_q      <= CMT_SLOT;
                        host_commit_slot_index_q <= 6'd0;
                    end
                end
                CMT_SLOT: begin
                    host_commit_slot_index_q <= host_commit_slot_index_q + 1'b1;
                    if (host_commit_slot_index_q[5]) begin
                        host_commit_state_q      <= CMT_TYPE_FETCH;
                        host_commit_type_index_q <= 4'd0;
                    end
                end
                CMT_TYPE_FETCH: begin
                    host_commit_state_q <= CMT_TYPE_SLOTS;
                end
                CMT_TYPE_SLOTS: begin
                    host_commit_state_q <= CMT_TYPE_CHECK;
                end
                CMT_TYPE_CHECK: begin
                    host_commit_state_q    <= CMT_TYPE_SHARE;
                    host_commit_share_k1_q <= 3'd0;
                end
                CMT_TYPE_SHARE: begin
                    host_commit_share_k1_q <= host_commit_share_k1_q + 1'b1;
                    if (&host_commit_share_k1_q) begin
                        host_commit_type_index_q <= host_commit_type_index_q + 1'b1;
                        host_commit_state_q <= (&host_commit_type_index_q) ? CMT_PLAIN : CMT_TYPE_FETCH;
                    end
                end
                CMT_PLAIN: begin
                    host_commit_state_q <= CMT_GROUP;
                end
                CMT_GROUP: begin
                    if (&host_commit_group_type_q) host_commit_state_q <= CMT_RESULT;
                end
                CMT_RESULT: begin
                    host_commit_state_q <= CMT_IDLE;
                    host_commit_done_q  <= 1'b1;
                end
                default: begin
                    host_commit_state_q <= CMT_IDLE;
                end
            endcase
        end
    end

    // RULE FLAGS AND WALK STATE
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_fail_q                <= {RULES{1'b0}};
            host_commit_area_q                <= 8'd0;
            host_commit_storage_words_bad_q   <= 1'b0;
            host_commit_lane_pos_q            <= 4'd0;
            host_commit_slot_check_valid_q    <= 1'b0;
            host_commit_slot_check_k_q        <= 3'd0;
            host_commit_slot_check_row_used_q <= 1'b0;
            host_commit_slot_check_weight_q   <= 4'd0;
            host_commit_slot_check_bcol_q     <= 3'd0;
            host_commit_slot_check_x_q        <= 4'd0;
            host_commit_slot_check_y_q        <= 4'd0;
            host_commit_type_used_q           <= 1'b0;
            host_commit_type_row1_q           <= 2'd0;
            host_commit_type_row2_q           <= 2'd0;
            host_commit_type_1a_q             <= 3'd0;
            host_commit_type_1b_q             <= 3'd0;
            host_commit_type_2a_q             <= 3'd0;
            host_commit_type_2b_q             <= 3'd0;
            host_commit_type_row1_slots_q     <= {ROW_FIELDS_W{1'b0}};
            host_commit_type_row2_slots_q     <= {ROW_FIELDS_W{1'b0}};
            host_commit_type_weight1_q        <= 4'd0;
            host_commit_type_weight2_q        <= 4'd0;
            host_commit_type_rows_used_q      <= 1'b0;
            host_commit_pair_1a_q             <= {SLOT_FIELD_W{1'b0}};
            host_commit_pair_1b_q             <= {SLOT_FIELD_W{1'b0}};
            host_commit_pair_2a_q             <= {SLOT_FIELD_W{1'b0}};
            host_commit_pair_2b_q             <= {SLOT_FIELD_W{1'b0}};
            host_commit_delta_x_q             <= 4'd0;
            host_commit_delta_y_q             <= 4'd0;
            host_commit_named_q               <= {AJK_MAX_BLOCK_ROWS{1'b0}};
            host_commit_group_type_q          <= {AJK_TYPE_W{1'b0}};
            host_commit_group_row1_q          <= {AJK_ROW_W{1'b0}};
            host_commit_group_row2_q          <= {AJK_ROW_W{1'b0}};
            host_commit_group_fill_q          <= {ENGINE_W{1'b0}};
            for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                host_commit_group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_SLOTS - 1; index = index + 1) begin
                host_commit_history_q[index] <= {SLOT_FIELD_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                host_commit_row_column_count_q[index] <= 2'd0;
                host_commit_column_count_q[index] <= 3'd0;
            end
        end else begin
            if (host_commit_start) begin
                host_commit_fail_q       <= {RULES{1'b0}};
                host_commit_named_q      <= {AJK_MAX_BLOCK_ROWS{1'b0}};
                host_commit_group_type_q <= {AJK_TYPE_W{1'b0}};
                host_commit_group_fill_q <= {ENGINE_W{1'b0}};
                for (index = 0; index < AJK_MAX_ENGINES; index = index + 1) begin
                    host_commit_group_passes_q[index] <= {AJK_TYPE_CNT_W{1'b0}};
                end
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    host_commit_column_count_q[index] <= 3'd0;
                end
            end

            // geometry, size and words
            if (host_commit_state_q == CMT_GEOMETRY) begin
                host_commit_area_q                <= host_commit_lift_area;
                host_commit_fail_q[AJK_ERR_LIFT]  <= host_commit_lift_bad;
                host_commit_fail_q[AJK_ERR_SHAPE] <= host_commit_shape_bad;
            end
            if (host_commit_state_q == CMT_SIZE) begin
                host_commit_fail_q[AJK_ERR_SIZE] <= host_commit_size_bad;
                host_commit_storage_words_bad_q  <= host_commit_words_bad;
                host_commit_lane_pos_q           <= 4'd0;
            end

            // lane positions
            if (host_commit_state_q == CMT_LANE) begin
                host_commit_lane_pos_q <= (host_commit_lane_pos_q == host_regs_lift_m - 1'b1) ? 4'd0 : host_commit_lane_pos_q + 1'b1;
            end

            // slot fetch
            host_commit_slot_check_valid_q <= (host_commit_state_q == CMT_SLOT) && !host_commit_slot_index_q[5];
            if ((host_commit_state_q == CMT_SLOT) && !host_commit_slot_index_q[5]) begin
                host_commit_slot_check_k_q <= host_commit_slot_fetch[2:0];
                host_commit_slot_check_row_used_q <= ({1'b0, host_commit_slot_fetch_row} < host_regs_block_rows);
                host_commit_slot_check_weight_q <= host_regs_row_weight[host_commit_slot_fetch_row*4+:4];
                host_commit_slot_check_bcol_q <= host_regs_slot_bcol[host_commit_slot_fetch*3+:3];
                host_commit_slot_check_x_q <= host_regs_slot_x_exp[host_commit_slot_fetch*4+:4];
                host_commit_slot_check_y_q <= host_regs_slot_y_exp[host_commit_slot_fetch*4+:4];
            end

            // slot check
            if (host_commit_slot_check_valid_q) begin
                if (host_commit_slot_weight_bad || host_commit_slot_range_bad)
                    host_commit_fail_q[AJK_ERR_SLOT] <= 1'b1;
                if (host_commit_slot_duplicate_bad) host_commit_fail_q[AJK_ERR_DUPLICATE] <= 1'b1;
                if (host_commit_slot_mono_bad) host_commit_fail_q[AJK_ERR_BLOCK_MONO] <= 1'b1;
                if (host_commit_slot_column_bad) host_commit_fail_q[AJK_ERR_COL_WEIGHT] <= 1'b1;
                host_commit_history_q[0] <= host_commit_slot_field;
                for (index = 1; index < AJK_MAX_SLOTS - 1; index = index + 1) begin
                    host_commit_history_q[index] <= host_commit_history_q[index-1];
                end
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    host_commit_row_column_count_q[index] <= host_commit_row_column_base[index] +
                        {1'b0, host_commit_slot_used && (host_commit_slot_check_bcol_q == index[2:0]) && !host_commit_slot_mono_bad};
                    if (host_commit_slot_used && (host_commit_slot_check_bcol_q == index[2:0]) && !host_commit_slot_column_bad) begin
                        host_commit_column_count_q[index] <= host_commit_column_count_q[index] + 1'b1;
                    end
                end
            end

            // type fetch
            if (host_commit_state_q == CMT_TYPE_FETCH) begin
                host_commit_type_used_q <= HAS_CLUSTER && ({1'b0, host_commit_type_index_q} < host_regs_type_count);
                host_commit_type_row1_q <= host_commit_fetch_row1;
                host_commit_type_row2_q <= host_commit_fetch_row2;
                host_commit_type_1a_q <= host_regs_type_slot1a[host_commit_type_index_q*3+:3];
                host_commit_type_1b_q <= host_regs_type_slot1b[host_commit_type_index_q*3+:3];
                host_commit_type_2a_q <= host_regs_type_slot2a[host_commit_type_index_q*3+:3];
                host_commit_type_2b_q <= host_regs_type_slot2b[host_commit_type_index_q*3+:3];
            end
            if (host_commit_state_q == CMT_TYPE_SLOTS) begin
                host_commit_type_row1_slots_q <= host_commit_slot_fields[host_commit_type_row1_q*ROW_FIELDS_W+:ROW_FIELDS_W];
                host_commit_type_row2_slots_q <= host_commit_slot_fields[host_commit_type_row2_q*ROW_FIELDS_W+:ROW_FIELDS_W];
                host_commit_type_weight1_q <= host_regs_row_weight[host_commit_type_row1_q*4+:4];
                host_commit_type_weight2_q <= host_regs_row_weight[host_commit_type_row2_q*4+:4];
                host_commit_type_rows_used_q   <= ({1'b0, host_commit_type_row1_q} < host_regs_block_rows) &&
                                    ({1'b0, host_commit_type_row2_q} < host_regs_block_rows);
                host_commit_pair_1a_q          <= host_commit_slot_fields[{host_commit_type_row1_q, host_commit_type_1a_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                host_commit_pair_1b_q          <= host_commit_slot_fields[{host_commit_type_row1_q, host_commit_type_1b_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                host_commit_pair_2a_q          <= host_commit_slot_fields[{host_commit_type_row2_q, host_commit_type_2a_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
                host_commit_pair_2b_q          <= host_commit_slot_fields[{host_commit_type_row2_q, host_commit_type_2b_q}*SLOT_FIELD_W+:SLOT_FIELD_W];
            end

            // type check
            if (host_commit_state_q == CMT_TYPE_CHECK) begin
                if (host_commit_type_slots_bad) host_commit_fail_q[AJK_ERR_TYPE_SLOTS] <= 1'b1;
                if (host_commit_type_repeat_bad) host_commit_fail_q[AJK_ERR_TYPE_REPEAT] <= 1'b1;
                host_commit_delta_x_q <= host_commit_delta_x_a;
                host_commit_delta_y_q <= host_commit_delta_y_a;
                if (host_commit_type_used_q) begin
                    host_commit_named_q[host_commit_type_row1_q] <= 1'b1;
                    host_commit_named_q[host_commit_type_row2_q] <= 1'b1;
                end
            end
            if (host_commit_state_q == CMT_TYPE_SHARE) begin
                if (host_commit_type_share_bad) host_commit_fail_q[AJK_ERR_TYPE_SHARE] <= 1'b1;
                host_commit_type_row1_slots_q <= {
                    {SLOT_FIELD_W{1'b0}}, host_commit_type_row1_slots_q[ROW_FIELDS_W-1:SLOT_FIELD_W]
                };
            end

            // cluster passes
            if (host_commit_state_q == CMT_GROUP) begin
                host_commit_group_type_q <= host_commit_group_type_q + 1'b1;
            end
            if (host_commit_group_valid) begin
                host_commit_group_row1_q <= host_commit_group_row1;
                host_commit_group_row2_q <= host_commit_group_row2;
                host_commit_group_fill_q <= {1'b0, host_commit_group_engine} + 1'b1;
                host_commit_group_passes_q[host_commit_group_engine] <= host_commit_group_engine_pass + 1'b1;
            end

            // storage, type count and the reported code
            if (host_commit_state_q == CMT_RESULT) begin
                host_commit_fail_q[AJK_ERR_STORAGE]    <= host_commit_storage_words_bad_q || host_commit_passes_bad;
                host_commit_fail_q[AJK_ERR_TYPE_COUNT] <= (host_commit_type_count > TYPES_MAX);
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
            if (host_commit_start) begin
                cfg_lift_l        <= host_regs_lift_l;
                cfg_lift_m        <= host_regs_lift_m;
                cfg_block_rows    <= host_regs_block_rows;
                cfg_block_cols    <= host_regs_block_cols;
                cfg_iter_cap      <= host_regs_iter_cap;
                cfg_damping       <= host_regs_damping;
                cfg_layered       <= host_regs_layered;
                cfg_row_weight    <= host_regs_row_weight;
                cfg_slot_bcol     <= host_regs_slot_bcol;
                cfg_slot_lane_rot <= host_regs_slot_y_exp;
                cfg_type_count    <= host_commit_type_count;
                cfg_type_row1     <= host_regs_type_row1;
                cfg_type_row2     <= host_regs_type_row2;
                cfg_type_slot1a   <= host_regs_type_slot1a;
                cfg_type_slot1b   <= host_regs_type_slot1b;
                cfg_type_slot2a   <= host_regs_type_slot2a;
                cfg_type_slot2b   <= host_regs_type_slot2b;
                cfg_type_w_rem    <= host_regs_type_w_rem;
                cfg_type_w_pair   <= host_regs_type_w_pair;
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    cfg_prior[index*10+:10] <= (host_regs_prior[index*10+:10] == PRIOR_MIN) ?
                        PRIOR_FLOOR : host_regs_prior[index*10+:10];
                end
            end

            // fold
            if (host_commit_state_q == CMT_GEOMETRY) begin
                cfg_fold2 <= !host_commit_fold1_fits;
                cfg_lane_count <= host_commit_fold1_fits ? host_commit_lift_area[6:0] : host_commit_half_area[6:0];
            end
            if (host_commit_state_q == CMT_SIZE) begin
                cfg_columns <= host_commit_column_total[8:0];
                cfg_rows    <= host_commit_row_total[7:0];
            end

            // lane positions, shifted in from the top so that lane 0 ends at the bottom
            if (host_commit_state_q == CMT_LANE) begin
                cfg_lane_j <= {
                    (host_commit_lane_in_use ? host_commit_lane_pos_q : 4'd0), cfg_lane_j[LANES*4-1:4]
                };
            end

            // slot shifts, shifted in the same way
            if (host_commit_slot_check_valid_q) begin
                cfg_slot_word_off  <= {host_commit_slot_word_off, cfg_slot_word_off[31:1]};
                cfg_slot_group_rot <= {host_commit_slot_group, cfg_slot_group_rot[32*7-1:7]};
            end

            // exchange shifts, from the offset registered in the check step
            if (host_commit_xchg_load) begin
                cfg_type_xchg_word_off  <= {host_commit_xchg_word_off, cfg_type_xchg_word_off[15:1]};
                cfg_type_xchg_group_rot <= {host_commit_xchg_group, cfg_type_xchg_group_rot[16*7-1:7]};
                cfg_type_xchg_lane_rot  <= {host_commit_delta_y_q, cfg_type_xchg_lane_rot[16*4-1:4]};
            end

            // plain rows
            if (host_commit_state_q == CMT_PLAIN) begin
                cfg_row_plain   <= host_commit_plain_rows;
                cfg_plain_count <= host_commit_plain_count;
            end

            // pass table, cleared when the commit starts and filled one type a cycle
            if (host_commit_start) begin
                cfg_cpass_count     <= 5'd0;
                cfg_cpass_row1      <= {(16 * 2) {1'b0}};
                cfg_cpass_row2      <= {(16 * 2) {1'b0}};
                cfg_cpass_engine_en <= {(16 * CLU_ENGINES) {1'b0}};
                cfg_cpass_type      <= {(16 * CLU_ENGINES * 4) {1'b0}};
                cfg_cpass_entry     <= {(16 * CLU_ENGINES * 8) {1'b0}};
            end
            if (host_commit_group_valid && !host_commit_group_join) begin
                cfg_cpass_count <= cfg_cpass_count + 1'b1;
            end
            for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin
                if (host_commit_group_valid && !host_commit_group_join && (host_commit_group_pass == pass[AJK_CPASS_W-1:0])) begin
                    cfg_cpass_row1[pass*2+:2] <= host_commit_group_row1;
                    cfg_cpass_row2[pass*2+:2] <= host_commit_group_row2;
                end
                for (pass_engine = 0; pass_engine < CLU_ENGINES; pass_engine = pass_engine + 1) begin
                    if (host_commit_group_valid && (host_commit_group_pass == pass[AJK_CPASS_W-1:0]) &&
                        (host_commit_group_engine == pass_engine[ENGINE_INDEX_W-1:0])) begin
                        cfg_cpass_engine_en[pass*CLU_ENGINES+pass_engine]    <= 1'b1;
                        cfg_cpass_type[(pass*CLU_ENGINES+pass_engine)*4+:4]  <= host_commit_group_type_q;
                        cfg_cpass_entry[(pass*CLU_ENGINES+pass_engine)*8+:8] <= host_commit_group_base;
                    end
                end
            end
        end
    end

    assign host_commit_done  = host_commit_done_q;
    assign host_commit_error = host_commit_first_error;

endmodule
