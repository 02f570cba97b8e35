// Commit rule checks over the geometry, the slots and the cluster types.

module ajk_host_commit_rules #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,

    // SEQUENCE
    input wire       host_commit_start,
    input wire       host_commit_step_geometry,
    input wire       host_commit_step_size,
    input wire       host_commit_step_slot,
    input wire       host_commit_step_type_fetch,
    input wire       host_commit_step_type_slots,
    input wire       host_commit_step_type_check,
    input wire       host_commit_step_type_share,
    input wire [5:0] host_commit_slot_index_q,
    input wire [3:0] host_commit_type_index_q,
    input wire [2:0] host_commit_share_k1_q,
    input wire       cfg_fold2,

    // RAW CONFIGURATION
    input wire [     3:0] host_regs_lift_l,
    input wire [     3:0] host_regs_lift_m,
    input wire [     2:0] host_regs_block_rows,
    input wire [     3:0] host_regs_block_cols,
    input wire [     4:0] host_regs_type_count,
    input wire [    15:0] host_regs_row_weight,
    input wire [32*3-1:0] host_regs_slot_bcol,
    input wire [32*4-1:0] host_regs_slot_x_exp,
    input wire [32*4-1:0] host_regs_slot_y_exp,
    input wire [16*2-1:0] host_regs_type_row1,
    input wire [16*2-1:0] host_regs_type_row2,
    input wire [16*3-1:0] host_regs_type_slot1a,
    input wire [16*3-1:0] host_regs_type_slot1b,
    input wire [16*3-1:0] host_regs_type_slot2a,
    input wire [16*3-1:0] host_regs_type_slot2b,

    // GEOMETRY AND SIZE
    output wire [ 7:0] host_commit_lift_area,
    output wire [ 7:0] host_commit_half_area,
    output wire        host_commit_fold1_fits,
    output wire        host_commit_lift_bad,
    output wire        host_commit_shape_bad,
    output wire [11:0] host_commit_column_total,
    output wire [10:0] host_commit_row_total,
    output wire        host_commit_size_bad,
    output reg         host_commit_storage_words_bad_q,

    // SLOT CHECKS
    output reg        host_commit_slot_check_valid_q,
    output reg  [3:0] host_commit_slot_check_x_q,
    output wire       host_commit_slot_weight_bad,
    output wire       host_commit_slot_range_bad,
    output wire       host_commit_slot_duplicate_bad,
    output wire       host_commit_slot_mono_bad,
    output wire       host_commit_slot_column_bad,

    // TYPE CHECKS
    output wire       host_commit_type_slots_bad,
    output wire       host_commit_type_repeat_bad,
    output wire       host_commit_type_share_bad,
    output reg  [3:0] host_commit_delta_x_q,
    output reg  [3:0] host_commit_delta_y_q,

    // PLAIN ROWS
    output wire [3:0] host_commit_plain_rows,
    output wire [2:0] host_commit_plain_count
);

    `include "ajk_defs.vh"

    localparam integer SLOTS = AJK_MAX_BLOCK_ROWS * AJK_MAX_SLOTS;
    localparam integer SLOT_FIELD_W = AJK_BCOL_W + 2 * AJK_LIFT_W;
    localparam integer ROW_FIELDS_W = AJK_MAX_SLOTS * SLOT_FIELD_W;
    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam [7:0] LANE_LIMIT = LANES[7:0];
    localparam [3:0] LIFT_MAX = AJK_MAX_LIFT[3:0];
    localparam [2:0] ROWS_MAX = AJK_MAX_BLOCK_ROWS[2:0];
    localparam [3:0] COLS_MAX = AJK_MAX_BLOCK_COLS[3:0];
    localparam [3:0] WEIGHT_MAX = AJK_MAX_SLOTS[3:0];
    localparam [11:0] COLUMNS_MAX = AJK_MAX_COLUMNS[11:0];
    localparam [10:0] CHECKS_MAX = AJK_MAX_ROWS[10:0];
    localparam [1:0] MONO_MAX = AJK_MAX_BLOCK_MONO[1:0];
    localparam [2:0] COL_WEIGHT_MAX = AJK_MAX_COL_WEIGHT[2:0];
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

    // GEOMETRY
    assign host_commit_lift_area = host_regs_lift_l * host_regs_lift_m;
    assign host_commit_half_area = {1'b0, host_regs_lift_l[3:1]} * {4'd0, host_regs_lift_m};
    assign host_commit_fold1_fits = (host_commit_lift_area <= LANE_LIMIT);
    wire host_commit_fold2_fits = !host_regs_lift_l[0] && (host_commit_half_area <= LANE_LIMIT);
    assign host_commit_lift_bad = (host_regs_lift_l == 4'd0) || (host_regs_lift_l > LIFT_MAX) ||
                            (host_regs_lift_m == 4'd0) || (host_regs_lift_m > LIFT_MAX) ||
                            !(host_commit_fold1_fits || host_commit_fold2_fits);
    assign host_commit_shape_bad = (host_regs_block_rows == 3'd0) || (host_regs_block_rows > ROWS_MAX) ||
                            (host_regs_block_cols == 4'd0) || (host_regs_block_cols > COLS_MAX);

    reg [7:0] host_commit_area_q;

    assign host_commit_column_total = host_regs_block_cols * host_commit_area_q;
    assign host_commit_row_total = host_regs_block_rows * host_commit_area_q;
    assign host_commit_size_bad = (host_commit_column_total > COLUMNS_MAX) || (host_commit_row_total > CHECKS_MAX);
    wire        host_commit_words_bad    = cfg_fold2 ?
        ((host_regs_block_cols > 4'd4) || (host_regs_block_rows > 3'd2)) :
        ((host_regs_block_cols > 4'd8) || (host_regs_block_rows > 3'd4));

    // SLOT WALK, FETCH
    reg [2:0] host_commit_slot_check_k_q;
    reg host_commit_slot_check_row_used_q;
    reg [3:0] host_commit_slot_check_weight_q;
    reg [2:0] host_commit_slot_check_bcol_q;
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
    assign host_commit_slot_weight_bad = host_commit_slot_check_valid_q && host_commit_slot_check_row_used_q && (host_commit_slot_check_k_q == 3'd0) &&
        ((host_commit_slot_check_weight_q == 4'd0) || (host_commit_slot_check_weight_q > WEIGHT_MAX));
    assign host_commit_slot_range_bad = host_commit_slot_used && (({1'b0, host_commit_slot_check_bcol_q} >= host_regs_block_cols) ||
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

    assign host_commit_slot_duplicate_bad = host_commit_slot_used && (|host_commit_slot_duplicate_hit);
    assign host_commit_slot_mono_bad = host_commit_slot_used && (host_commit_row_column_base[host_commit_slot_check_bcol_q] == MONO_MAX);
    assign host_commit_slot_column_bad = host_commit_slot_used && (host_commit_column_count_q[host_commit_slot_check_bcol_q] == COL_WEIGHT_MAX);


    // TYPE WALK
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
    assign host_commit_type_slots_bad = host_commit_type_used_q && !host_commit_type_slots_good;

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

    assign host_commit_type_repeat_bad = host_commit_type_used_q && (|host_commit_repeat_hit);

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

    assign host_commit_type_share_bad = host_commit_type_used_q && host_commit_share_used1 && (|host_commit_share_hit);

    // PLAIN ROWS
    reg [AJK_MAX_BLOCK_ROWS-1:0] host_commit_rows_used;
    integer row;

    always @(*) begin
        for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin
            host_commit_rows_used[row] = (row < host_regs_block_rows);
        end
    end

    assign host_commit_plain_rows = host_commit_rows_used & ~host_commit_named_q;
    assign host_commit_plain_count = {2'd0, host_commit_plain_rows[0]} + {2'd0, host_commit_plain_rows[1]} +
                                                {2'd0, host_commit_plain_rows[2]} + {2'd0, host_commit_plain_rows[3]};

    // WALK STATE
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_area_q                <= 8'd0;
            host_commit_storage_words_bad_q   <= 1'b0;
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
            for (index = 0; index < AJK_MAX_SLOTS - 1; index = index + 1) begin
                host_commit_history_q[index] <= {SLOT_FIELD_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                host_commit_row_column_count_q[index] <= 2'd0;
                host_commit_column_count_q[index] <= 3'd0;
            end
        end else begin
            if (host_commit_start) begin
                host_commit_named_q <= {AJK_MAX_BLOCK_ROWS{1'b0}};
                for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                    host_commit_column_count_q[index] <= 3'd0;
                end
            end

            // geometry and words
            if (host_commit_step_geometry) begin
                host_commit_area_q <= host_commit_lift_area;
            end
            if (host_commit_step_size) begin
                host_commit_storage_words_bad_q <= host_commit_words_bad;
            end

            // slot fetch
            host_commit_slot_check_valid_q <= host_commit_step_slot && !host_commit_slot_index_q[5];
            if (host_commit_step_slot && !host_commit_slot_index_q[5]) begin
                host_commit_slot_check_k_q <= host_commit_slot_fetch[2:0];
                host_commit_slot_check_row_used_q <= ({1'b0, host_commit_slot_fetch_row} < host_regs_block_rows);
                host_commit_slot_check_weight_q <= host_regs_row_weight[host_commit_slot_fetch_row*4+:4];
                host_commit_slot_check_bcol_q <= host_regs_slot_bcol[host_commit_slot_fetch*3+:3];
                host_commit_slot_check_x_q <= host_regs_slot_x_exp[host_commit_slot_fetch*4+:4];
                host_commit_slot_check_y_q <= host_regs_slot_y_exp[host_commit_slot_fetch*4+:4];
            end

            // slot check
            if (host_commit_slot_check_valid_q) begin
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
            if (host_commit_step_type_fetch) begin
                host_commit_type_used_q <= HAS_CLUSTER && ({1'b0, host_commit_type_index_q} < host_regs_type_count);
                host_commit_type_row1_q <= host_commit_fetch_row1;
                host_commit_type_row2_q <= host_commit_fetch_row2;
                host_commit_type_1a_q <= host_regs_type_slot1a[host_commit_type_index_q*3+:3];
                host_commit_type_1b_q <= host_regs_type_slot1b[host_commit_type_index_q*3+:3];
                host_commit_type_2a_q <= host_regs_type_slot2a[host_commit_type_index_q*3+:3];
                host_commit_type_2b_q <= host_regs_type_slot2b[host_commit_type_index_q*3+:3];
            end
            if (host_commit_step_type_slots) begin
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
            if (host_commit_step_type_check) begin
                host_commit_delta_x_q <= host_commit_delta_x_a;
                host_commit_delta_y_q <= host_commit_delta_y_a;
                if (host_commit_type_used_q) begin
                    host_commit_named_q[host_commit_type_row1_q] <= 1'b1;
                    host_commit_named_q[host_commit_type_row2_q] <= 1'b1;
                end
            end
            if (host_commit_step_type_share) begin
                host_commit_type_row1_slots_q <= {
                    {SLOT_FIELD_W{1'b0}}, host_commit_type_row1_slots_q[ROW_FIELDS_W-1:SLOT_FIELD_W]
                };
            end
        end
    end

endmodule
