// Configuration commit: the step sequence, the rule flags and the derived configuration.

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
    output reg  [                 3:0] cfg_lift_l,
    output reg  [                 3:0] cfg_lift_m,
    output reg                         cfg_fold2,
    output reg  [                 6:0] cfg_lane_count,
    output wire [         LANES*4-1:0] cfg_lane_j,
    output reg  [                 2:0] cfg_block_rows,
    output reg  [                 3:0] cfg_block_cols,
    output reg  [                 8:0] cfg_columns,
    output reg  [                 7:0] cfg_rows,
    output reg  [                 7:0] cfg_iter_cap,
    output reg  [                 3:0] cfg_damping,
    output reg                         cfg_layered,
    output reg  [                15:0] cfg_row_weight,
    output reg  [                 3:0] cfg_row_plain,
    output reg  [                 2:0] cfg_plain_count,
    output reg  [            32*3-1:0] cfg_slot_bcol,
    output wire [                31:0] cfg_slot_word_off,
    output wire [            32*7-1:0] cfg_slot_group_rot,
    output reg  [            32*4-1:0] cfg_slot_lane_rot,
    output reg  [            8*10-1:0] cfg_prior,
    output reg  [                 4:0] cfg_type_count,
    output reg  [            16*2-1:0] cfg_type_row1,
    output reg  [            16*2-1:0] cfg_type_row2,
    output reg  [            16*3-1:0] cfg_type_slot1a,
    output reg  [            16*3-1:0] cfg_type_slot1b,
    output reg  [            16*3-1:0] cfg_type_slot2a,
    output reg  [            16*3-1:0] cfg_type_slot2b,
    output reg  [            16*6-1:0] cfg_type_w_rem,
    output reg  [            16*6-1:0] cfg_type_w_pair,
    output wire [                15:0] cfg_type_xchg_word_off,
    output wire [            16*7-1:0] cfg_type_xchg_group_rot,
    output wire [            16*4-1:0] cfg_type_xchg_lane_rot,
    output wire [                 4:0] cfg_cpass_count,
    output wire [            16*2-1:0] cfg_cpass_row1,
    output wire [            16*2-1:0] cfg_cpass_row2,
    output wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    output wire [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    output wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry
);


    `include "ajk_defs.vh"

    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam integer LANE_INDEX_W = $clog2(LANES + 1);
    localparam integer LANE_LAST = LANES - 1;
    localparam integer RULES = 12;
    localparam [9:0] PRIOR_MIN = 10'h200;  // -512, used as -511
    localparam [4:0] TYPES_MAX = AJK_MAX_TYPES[4:0];
    localparam [9:0] PRIOR_FLOOR = 10'h201;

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

    reg [3:0] host_commit_state_q;
    reg [RULES:1] host_commit_fail_q;
    reg host_commit_done_q;
    reg [LANE_INDEX_W-1:0] host_commit_lane_index_q;
    reg [5:0] host_commit_slot_index_q;
    reg [3:0] host_commit_type_index_q;
    reg [2:0] host_commit_share_k1_q;

    wire host_commit_start = (host_commit_state_q == CMT_IDLE) && host_regs_commit_start;
    wire host_commit_lane_last = (host_commit_lane_index_q == LANE_LAST[LANE_INDEX_W-1:0]);
    wire [4:0] host_commit_type_count = HAS_CLUSTER ? host_regs_type_count : 5'd0;

    // STEPS
    wire host_commit_step_geometry = (host_commit_state_q == CMT_GEOMETRY);
    wire host_commit_step_size = (host_commit_state_q == CMT_SIZE);
    wire host_commit_step_lane = (host_commit_state_q == CMT_LANE);
    wire host_commit_step_slot = (host_commit_state_q == CMT_SLOT);
    wire host_commit_step_type_fetch = (host_commit_state_q == CMT_TYPE_FETCH);
    wire host_commit_step_type_slots = (host_commit_state_q == CMT_TYPE_SLOTS);
    wire host_commit_step_type_check = (host_commit_state_q == CMT_TYPE_CHECK);
    wire host_commit_step_type_share = (host_commit_state_q == CMT_TYPE_SHARE);
    wire host_commit_step_plain = (host_commit_state_q == CMT_PLAIN);
    wire host_commit_step_group = (host_commit_state_q == CMT_GROUP);
    wire host_commit_step_result = (host_commit_state_q == CMT_RESULT);

    // RULE CHECKS
    wire [7:0] host_commit_lift_area;
    wire [7:0] host_commit_half_area;
    wire host_commit_fold1_fits;
    wire host_commit_lift_bad;
    wire host_commit_shape_bad;
    wire [11:0] host_commit_column_total;
    wire [10:0] host_commit_row_total;
    wire host_commit_size_bad;
    wire host_commit_storage_words_bad_q;
    wire host_commit_slot_check_valid_q;
    wire [3:0] host_commit_slot_check_x_q;
    wire host_commit_slot_weight_bad;
    wire host_commit_slot_range_bad;
    wire host_commit_slot_duplicate_bad;
    wire host_commit_slot_mono_bad;
    wire host_commit_slot_column_bad;
    wire host_commit_type_slots_bad;
    wire host_commit_type_repeat_bad;
    wire host_commit_type_share_bad;
    wire [3:0] host_commit_delta_x_q;
    wire [3:0] host_commit_delta_y_q;
    wire [3:0] host_commit_plain_rows;
    wire [2:0] host_commit_plain_count;

    ajk_host_commit_rules #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE)
    ) u_rules (
        .clk                            (clk),
        .rst_n                          (rst_n),
        .host_commit_start              (host_commit_start),
        .host_commit_step_geometry      (host_commit_step_geometry),
        .host_commit_step_size          (host_commit_step_size),
        .host_commit_step_slot          (host_commit_step_slot),
        .host_commit_step_type_fetch    (host_commit_step_type_fetch),
        .host_commit_step_type_slots    (host_commit_step_type_slots),
        .host_commit_step_type_check    (host_commit_step_type_check),
        .host_commit_step_type_share    (host_commit_step_type_share),
        .host_commit_slot_index_q       (host_commit_slot_index_q),
        .host_commit_type_index_q       (host_commit_type_index_q),
        .host_commit_share_k1_q         (host_commit_share_k1_q),
        .cfg_fold2                      (cfg_fold2),
        .host_regs_lift_l               (host_regs_lift_l),
        .host_regs_lift_m               (host_regs_lift_m),
        .host_regs_block_rows           (host_regs_block_rows),
        .host_regs_block_cols           (host_regs_block_cols),
        .host_regs_type_count           (host_regs_type_count),
        .host_regs_row_weight           (host_regs_row_weight),
        .host_regs_slot_bcol            (host_regs_slot_bcol),
        .host_regs_slot_x_exp           (host_regs_slot_x_exp),
        .host_regs_slot_y_exp           (host_regs_slot_y_exp),
        .host_regs_type_row1            (host_regs_type_row1),
        .host_regs_type_row2            (host_regs_type_row2),
        .host_regs_type_slot1a          (host_regs_type_slot1a),
        .host_regs_type_slot1b          (host_regs_type_slot1b),
        .host_regs_type_slot2a          (host_regs_type_slot2a),
        .host_regs_type_slot2b          (host_regs_type_slot2b),
        .host_commit_lift_area          (host_commit_lift_area),
        .host_commit_half_area          (host_commit_half_area),
        .host_commit_fold1_fits         (host_commit_fold1_fits),
        .host_commit_lift_bad           (host_commit_lift_bad),
        .host_commit_shape_bad          (host_commit_shape_bad),
        .host_commit_column_total       (host_commit_column_total),
        .host_commit_row_total          (host_commit_row_total),
        .host_commit_size_bad           (host_commit_size_bad),
        .host_commit_storage_words_bad_q(host_commit_storage_words_bad_q),
        .host_commit_slot_check_valid_q (host_commit_slot_check_valid_q),
        .host_commit_slot_check_x_q     (host_commit_slot_check_x_q),
        .host_commit_slot_weight_bad    (host_commit_slot_weight_bad),
        .host_commit_slot_range_bad     (host_commit_slot_range_bad),
        .host_commit_slot_duplicate_bad (host_commit_slot_duplicate_bad),
        .host_commit_slot_mono_bad      (host_commit_slot_mono_bad),
        .host_commit_slot_column_bad    (host_commit_slot_column_bad),
        .host_commit_type_slots_bad     (host_commit_type_slots_bad),
        .host_commit_type_repeat_bad    (host_commit_type_repeat_bad),
        .host_commit_type_share_bad     (host_commit_type_share_bad),
        .host_commit_delta_x_q          (host_commit_delta_x_q),
        .host_commit_delta_y_q          (host_commit_delta_y_q),
        .host_commit_plain_rows         (host_commit_plain_rows),
        .host_commit_plain_count        (host_commit_plain_count)
    );

    // The rules use the full widths, and the derived configuration only the bits that fit.
    wire unused_commit_widths = ^{
        host_commit_lift_area[7],
        host_commit_half_area[7],
        host_commit_column_total[11:9],
        host_commit_row_total[10:8]
    };

    // PASS TABLE
    wire host_commit_group_last;
    wire host_commit_passes_bad;

    ajk_host_commit_passes #(
        .CLUSTER_ENABLE(CLUSTER_ENABLE),
        .CLU_ENGINES   (CLU_ENGINES)
    ) u_passes (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .host_commit_start     (host_commit_start),
        .host_commit_step_group(host_commit_step_group),
        .host_commit_group_last(host_commit_group_last),
        .host_regs_layered     (host_regs_layered),
        .host_regs_type_count  (host_regs_type_count),
        .host_regs_type_row1   (host_regs_type_row1),
        .host_regs_type_row2   (host_regs_type_row2),
        .host_commit_type_count(host_commit_type_count),
        .cfg_fold2             (cfg_fold2),
        .cfg_plain_count       (cfg_plain_count),
        .host_commit_passes_bad(host_commit_passes_bad),
        .cfg_cpass_count       (cfg_cpass_count),
        .cfg_cpass_row1        (cfg_cpass_row1),
        .cfg_cpass_row2        (cfg_cpass_row2),
        .cfg_cpass_engine_en   (cfg_cpass_engine_en),
        .cfg_cpass_type        (cfg_cpass_type),
        .cfg_cpass_entry       (cfg_cpass_entry)
    );

    // DERIVED SHIFTS
    ajk_host_commit_shifts #(
        .LANES(LANES)
    ) u_shifts (
        .clk                           (clk),
        .rst_n                         (rst_n),
        .host_commit_step_size         (host_commit_step_size),
        .host_commit_step_lane         (host_commit_step_lane),
        .host_commit_step_type_share   (host_commit_step_type_share),
        .host_commit_lane_index_q      (host_commit_lane_index_q),
        .host_commit_share_k1_q        (host_commit_share_k1_q),
        .host_commit_slot_check_valid_q(host_commit_slot_check_valid_q),
        .host_commit_slot_check_x_q    (host_commit_slot_check_x_q),
        .host_commit_delta_x_q         (host_commit_delta_x_q),
        .host_commit_delta_y_q         (host_commit_delta_y_q),
        .host_regs_lift_m              (host_regs_lift_m),
        .cfg_fold2                     (cfg_fold2),
        .cfg_lane_count                (cfg_lane_count),
        .cfg_lane_j                    (cfg_lane_j),
        .cfg_slot_word_off             (cfg_slot_word_off),
        .cfg_slot_group_rot            (cfg_slot_group_rot),
        .cfg_type_xchg_word_off        (cfg_type_xchg_word_off),
        .cfg_type_xchg_group_rot       (cfg_type_xchg_group_rot),
        .cfg_type_xchg_lane_rot        (cfg_type_xchg_lane_rot)
    );

    // REPORTED CODE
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
                    if (host_commit_group_last) host_commit_state_q <= CMT_RESULT;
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

    // RULE FLAGS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_fail_q <= {RULES{1'b0}};
        end else begin
            if (host_commit_start) begin
                host_commit_fail_q <= {RULES{1'b0}};
            end

            // geometry, size and words
            if (host_commit_step_geometry) begin
                host_commit_fail_q[AJK_ERR_LIFT]  <= host_commit_lift_bad;
                host_commit_fail_q[AJK_ERR_SHAPE] <= host_commit_shape_bad;
            end
            if (host_commit_step_size) begin
                host_commit_fail_q[AJK_ERR_SIZE] <= host_commit_size_bad;
            end

            // slot check
            if (host_commit_slot_check_valid_q) begin
                if (host_commit_slot_weight_bad || host_commit_slot_range_bad)
                    host_commit_fail_q[AJK_ERR_SLOT] <= 1'b1;
                if (host_commit_slot_duplicate_bad) host_commit_fail_q[AJK_ERR_DUPLICATE] <= 1'b1;
                if (host_commit_slot_mono_bad) host_commit_fail_q[AJK_ERR_BLOCK_MONO] <= 1'b1;
                if (host_commit_slot_column_bad) host_commit_fail_q[AJK_ERR_COL_WEIGHT] <= 1'b1;
            end

            // type check
            if (host_commit_step_type_check) begin
                if (host_commit_type_slots_bad) host_commit_fail_q[AJK_ERR_TYPE_SLOTS] <= 1'b1;
                if (host_commit_type_repeat_bad) host_commit_fail_q[AJK_ERR_TYPE_REPEAT] <= 1'b1;
            end
            if (host_commit_step_type_share) begin
                if (host_commit_type_share_bad) host_commit_fail_q[AJK_ERR_TYPE_SHARE] <= 1'b1;
            end

            // storage, type count and the reported code
            if (host_commit_step_result) begin
                host_commit_fail_q[AJK_ERR_STORAGE]    <= host_commit_storage_words_bad_q || host_commit_passes_bad;
                host_commit_fail_q[AJK_ERR_TYPE_COUNT] <= (host_commit_type_count > TYPES_MAX);
            end
        end
    end

    // DERIVED CONFIGURATION
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_lift_l        <= 4'd0;
            cfg_lift_m        <= 4'd0;
            cfg_fold2         <= 1'b0;
            cfg_lane_count    <= 7'd0;
            cfg_block_rows    <= 3'd0;
            cfg_block_cols    <= 4'd0;
            cfg_columns       <= 9'd0;
            cfg_rows          <= 8'd0;
            cfg_iter_cap      <= 8'd0;
            cfg_damping       <= 4'd0;
            cfg_layered       <= 1'b0;
            cfg_row_weight    <= 16'd0;
            cfg_row_plain     <= 4'd0;
            cfg_plain_count   <= 3'd0;
            cfg_slot_bcol     <= {(32 * 3) {1'b0}};
            cfg_slot_lane_rot <= {(32 * 4) {1'b0}};
            cfg_prior         <= {(8 * 10) {1'b0}};
            cfg_type_count    <= 5'd0;
            cfg_type_row1     <= {(16 * 2) {1'b0}};
            cfg_type_row2     <= {(16 * 2) {1'b0}};
            cfg_type_slot1a   <= {(16 * 3) {1'b0}};
            cfg_type_slot1b   <= {(16 * 3) {1'b0}};
            cfg_type_slot2a   <= {(16 * 3) {1'b0}};
            cfg_type_slot2b   <= {(16 * 3) {1'b0}};
            cfg_type_w_rem    <= {(16 * 6) {1'b0}};
            cfg_type_w_pair   <= {(16 * 6) {1'b0}};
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
            if (host_commit_step_geometry) begin
                cfg_fold2 <= !host_commit_fold1_fits;
                cfg_lane_count <= host_commit_fold1_fits ? host_commit_lift_area[6:0] : host_commit_half_area[6:0];
            end
            if (host_commit_step_size) begin
                cfg_columns <= host_commit_column_total[8:0];
                cfg_rows    <= host_commit_row_total[7:0];
            end

            // plain rows
            if (host_commit_step_plain) begin
                cfg_row_plain   <= host_commit_plain_rows;
                cfg_plain_count <= host_commit_plain_count;
            end
        end
    end

    assign host_commit_done  = host_commit_done_q;
    assign host_commit_error = host_commit_first_error;

endmodule
