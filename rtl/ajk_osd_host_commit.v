// Post-processor commit: rule checks in table order and the derived configuration.

module ajk_osd_host_commit #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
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
    input wire [    15:0] host_regs_row_weight,
    input wire [32*3-1:0] host_regs_slot_bcol,
    input wire [32*4-1:0] host_regs_slot_x_exp,
    input wire [32*4-1:0] host_regs_slot_y_exp,
    input wire            host_regs_force,
    input wire [     7:0] host_regs_singles,
    input wire [     4:0] host_regs_lambda,
    input wire [    63:0] host_regs_cost,

    // DERIVED CONFIGURATION
    output reg [      3:0] cfg_lift_l,
    output reg [      3:0] cfg_lift_m,
    output reg [      7:0] cfg_rows,
    output reg [      8:0] cfg_cols,
    output reg [      1:0] cfg_synd_beats,
    output reg [      6:0] cfg_soft_beats,
    output reg [      2:0] cfg_corr_beats,
    output reg             cfg_force,
    output reg [      7:0] cfg_singles,
    output reg [      4:0] cfg_lambda,
    output reg [  8*8-1:0] cfg_cost,
    output reg [  8*9-1:0] cfg_col_base,
    output reg [ 12*8-1:0] cfg_row_step,
    output reg [  8*4-1:0] cfg_clist_valid,
    output reg [8*4*8-1:0] cfg_clist_base,
    output reg [8*4*4-1:0] cfg_clist_xexp,
    output reg [8*4*4-1:0] cfg_clist_yexp
);

    `include "ajk_osd_defs.vh"

    localparam integer BLOCK_COLS = AJK_OSD_MAX_BLOCK_COLS;
    localparam integer BLOCK_ROWS = AJK_OSD_MAX_BLOCK_ROWS;
    localparam integer LIST = AJK_OSD_MAX_COL_WEIGHT;
    localparam integer LIFT = AJK_OSD_MAX_LIFT;
    localparam integer ENTRIES = BLOCK_COLS * LIST;
    localparam integer RULES = 8;
    localparam integer TOTAL_W = 12;  // products of a 4-bit count and an area up to 225

    localparam [3:0] LIFT_MAX = AJK_OSD_MAX_LIFT[3:0];
    localparam [2:0] ROWS_MAX = AJK_OSD_MAX_BLOCK_ROWS[2:0];
    localparam [3:0] COLS_MAX = AJK_OSD_MAX_BLOCK_COLS[3:0];
    localparam [3:0] WEIGHT_MAX = AJK_OSD_MAX_SLOTS[3:0];
    localparam [1:0] MONO_MAX = AJK_OSD_MAX_BLOCK_MONO[1:0];
    localparam [2:0] COL_WEIGHT_MAX = AJK_OSD_MAX_COL_WEIGHT[2:0];
    localparam [TOTAL_W-1:0] CHECKS_MAX = MAX_ROWS[TOTAL_W-1:0];
    localparam [TOTAL_W-1:0] COLUMNS_MAX = MAX_COLS[TOTAL_W-1:0];
    localparam [7:0] SINGLES_MAX = MAX_SINGLES[7:0];
    localparam [4:0] LAMBDA_MAX = MAX_LAMBDA[4:0];

    // states
    localparam [2:0] CMT_IDLE = 3'd0;
    localparam [2:0] CMT_GEOMETRY = 3'd1;
    localparam [2:0] CMT_SIZE = 3'd2;
    localparam [2:0] CMT_DERIVE = 3'd3;
    localparam [2:0] CMT_SLOT = 3'd4;
    localparam [2:0] CMT_RESULT = 3'd5;

    // The walk runs twice. The first pass checks the rules, and only a configuration that
    // passes them all is walked again to write the derived values, so a failed commit
    // leaves the configuration of the last successful one in place.
    reg [2:0] host_commit_state_q;
    reg host_commit_derive_q;  // second pass
    reg [RULES:1] host_commit_fail_q;
    reg host_commit_done_q;
    reg [7:0] host_commit_area_q;  // l * m
    reg [7:0] host_commit_row_base_q[0:BLOCK_ROWS-1];  // R * l * m
    reg [5:0] host_commit_slot_index_q;

    wire host_commit_start = (host_commit_state_q == CMT_IDLE) && host_regs_commit_start;

    // GEOMETRY
    wire [7:0] host_commit_lift_area = {4'd0, host_regs_lift_l} * {4'd0, host_regs_lift_m};
    wire host_commit_lift_bad = (host_regs_lift_l == 4'd0) || (host_regs_lift_l > LIFT_MAX) ||
        (host_regs_lift_m == 4'd0) || (host_regs_lift_m > LIFT_MAX);
    wire host_commit_shape_bad = (host_regs_block_rows == 3'd0) || (host_regs_block_rows > ROWS_MAX) ||
        (host_regs_block_cols == 4'd0) || (host_regs_block_cols > COLS_MAX);
    wire host_commit_search_bad = (host_regs_singles > SINGLES_MAX) || (host_regs_lambda > LAMBDA_MAX);

    // SIZE
    wire [TOTAL_W-1:0] host_commit_col_total = {8'd0, host_regs_block_cols} * {4'd0, host_commit_area_q};
    wire [TOTAL_W-1:0] host_commit_row_total = {9'd0, host_regs_block_rows} * {4'd0, host_commit_area_q};
    wire host_commit_size_bad = (host_commit_col_total > COLUMNS_MAX) || (host_commit_row_total > CHECKS_MAX);

    // SLOT WALK, FETCH
    wire [4:0] host_commit_slot_fetch = host_commit_slot_index_q[4:0];
    wire [1:0] host_commit_slot_fetch_row = host_commit_slot_fetch[4:3];
    wire host_commit_slot_fetch_valid = (host_commit_state_q == CMT_SLOT) && !host_commit_slot_index_q[5];

    reg host_commit_check_valid_q;
    reg [1:0] host_commit_check_row_q;
    reg [2:0] host_commit_check_k_q;
    reg host_commit_check_row_used_q;
    reg [3:0] host_commit_check_weight_q;
    reg [2:0] host_commit_check_bcol_q;
    reg [3:0] host_commit_check_x_q;
    reg [3:0] host_commit_check_y_q;

    // SLOT WALK, CHECK
    reg [1:0] host_commit_row_column_count_q[0:BLOCK_COLS-1];  // slots of this row per block column
    reg [2:0] host_commit_column_count_q[0:BLOCK_COLS-1];  // slots of every row per block column

    wire host_commit_slot_used = host_commit_check_valid_q && host_commit_check_row_used_q &&
        ({1'b0, host_commit_check_k_q} < host_commit_check_weight_q);
    wire host_commit_slot_weight_bad = host_commit_check_valid_q && host_commit_check_row_used_q &&
        (host_commit_check_k_q == 3'd0) &&
        ((host_commit_check_weight_q == 4'd0) || (host_commit_check_weight_q > WEIGHT_MAX));
    wire host_commit_slot_range_bad = host_commit_slot_used &&
        (({1'b0, host_commit_check_bcol_q} >= host_regs_block_cols) ||
         (host_commit_check_x_q >= host_regs_lift_l) || (host_commit_check_y_q >= host_regs_lift_m));

    // earlier slots of the same row, straight from the registers, which hold still during commit
    reg [AJK_OSD_MAX_SLOTS-1:0] host_commit_duplicate_hit;
    reg [1:0] host_commit_row_column_base[0:BLOCK_COLS-1];
    reg [4:0] host_commit_earlier_slot;
    integer earlier;
    integer column;

    always @(*) begin
        host_commit_earlier_slot = 5'd0;
        for (earlier = 0; earlier < AJK_OSD_MAX_SLOTS; earlier = earlier + 1) begin
            host_commit_earlier_slot = {host_commit_check_row_q, earlier[2:0]};
            host_commit_duplicate_hit[earlier] = (earlier < host_commit_check_k_q) &&
                (host_regs_slot_bcol[host_commit_earlier_slot*3+:3] == host_commit_check_bcol_q) &&
                (host_regs_slot_x_exp[host_commit_earlier_slot*4+:4] == host_commit_check_x_q) &&
                (host_regs_slot_y_exp[host_commit_earlier_slot*4+:4] == host_commit_check_y_q);
        end
        for (column = 0; column < BLOCK_COLS; column = column + 1) begin
            host_commit_row_column_base[column] = (host_commit_check_k_q == 3'd0) ?
                2'd0 : host_commit_row_column_count_q[column];
        end
    end

    wire host_commit_slot_duplicate_bad = host_commit_slot_used && (|host_commit_duplicate_hit);
    wire host_commit_slot_mono_bad = host_commit_slot_used &&
        (host_commit_row_column_base[host_commit_check_bcol_q] == MONO_MAX);
    wire [2:0] host_commit_slot_entry = host_commit_column_count_q[host_commit_check_bcol_q];
    wire host_commit_slot_column_bad = host_commit_slot_used && (host_commit_slot_entry == COL_WEIGHT_MAX);
    wire host_commit_slot_append = host_commit_slot_used && !host_commit_slot_column_bad;

    // REPORTED CODE
    reg [3:0] host_commit_first_error;
    integer rule;

    always @(*) begin
        host_commit_first_error = AJK_OSD_CERR_NONE;
        for (rule = RULES; rule >= 1; rule = rule - 1) begin
            if (host_commit_fail_q[rule]) host_commit_first_error = rule[3:0];
        end
    end

    // SEQUENCE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_state_q      <= CMT_IDLE;
            host_commit_derive_q     <= 1'b0;
            host_commit_slot_index_q <= 6'd0;
            host_commit_done_q       <= 1'b0;
        end else begin
            host_commit_done_q <= 1'b0;
            case (host_commit_state_q)
                CMT_IDLE: begin
                    if (host_regs_commit_start) host_commit_state_q <= CMT_GEOMETRY;
                    host_commit_derive_q <= 1'b0;
                end
                CMT_GEOMETRY: begin
                    host_commit_state_q <= CMT_SIZE;
                end
                CMT_SIZE: begin
                    host_commit_state_q <= CMT_DERIVE;
                end
                CMT_DERIVE: begin
                    host_commit_state_q      <= CMT_SLOT;
                    host_commit_slot_index_q <= 6'd0;
                end
                CMT_SLOT: begin
                    host_commit_slot_index_q <= host_commit_slot_index_q + 1'b1;
                    if (host_commit_slot_index_q[5]) host_commit_state_q <= CMT_RESULT;
                end
                CMT_RESULT: begin
                    if (!host_commit_derive_q && (host_commit_fail_q == {RULES{1'b0}})) begin
                        host_commit_state_q  <= CMT_GEOMETRY;
                        host_commit_derive_q <= 1'b1;
                    end else begin
                        host_commit_state_q <= CMT_IDLE;
                        host_commit_done_q  <= 1'b1;
                    end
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
            host_commit_fail_q           <= {RULES{1'b0}};
            host_commit_area_q           <= 8'd0;
            host_commit_check_valid_q    <= 1'b0;
            host_commit_check_row_q      <= 2'd0;
            host_commit_check_k_q        <= 3'd0;
            host_commit_check_row_used_q <= 1'b0;
            host_commit_check_weight_q   <= 4'd0;
            host_commit_check_bcol_q     <= 3'd0;
            host_commit_check_x_q        <= 4'd0;
            host_commit_check_y_q        <= 4'd0;
            for (index = 0; index < BLOCK_ROWS; index = index + 1) begin
                host_commit_row_base_q[index] <= 8'd0;
            end
            for (index = 0; index < BLOCK_COLS; index = index + 1) begin
                host_commit_row_column_count_q[index] <= 2'd0;
                host_commit_column_count_q[index]     <= 3'd0;
            end
        end else begin
            if (host_commit_start) host_commit_fail_q <= {RULES{1'b0}};

            // lift, shape and search
            if (host_commit_state_q == CMT_GEOMETRY) begin
                for (index = 0; index < BLOCK_COLS; index = index + 1) begin
                    host_commit_column_count_q[index] <= 3'd0;
                end
                host_commit_area_q <= host_commit_lift_area;
                host_commit_fail_q[AJK_OSD_CERR_LIFT] <= host_commit_lift_bad;
                host_commit_fail_q[AJK_OSD_CERR_SHAPE] <= host_commit_shape_bad;
                host_commit_fail_q[AJK_OSD_CERR_SEARCH] <= host_commit_search_bad;
            end

            // size and block row bases
            if (host_commit_state_q == CMT_SIZE) begin
                host_commit_fail_q[AJK_OSD_CERR_SIZE] <= host_commit_size_bad;
                host_commit_row_base_q[0] <= 8'd0;
                host_commit_row_base_q[1] <= host_commit_area_q;
                host_commit_row_base_q[2] <= {host_commit_area_q[6:0], 1'b0};
                host_commit_row_base_q[3] <= {host_commit_area_q[6:0], 1'b0} + host_commit_area_q;
            end

            // slot fetch
            host_commit_check_valid_q <= host_commit_slot_fetch_valid;
            if (host_commit_slot_fetch_valid) begin
                host_commit_check_row_q <= host_commit_slot_fetch_row;
                host_commit_check_k_q <= host_commit_slot_fetch[2:0];
                host_commit_check_row_used_q <= ({1'b0, host_commit_slot_fetch_row} < host_regs_block_rows);
                host_commit_check_weight_q <= host_regs_row_weight[host_commit_slot_fetch_row*4+:4];
                host_commit_check_bcol_q <= host_regs_slot_bcol[host_commit_slot_fetch*3+:3];
                host_commit_check_x_q <= host_regs_slot_x_exp[host_commit_slot_fetch*4+:4];
                host_commit_check_y_q <= host_regs_slot_y_exp[host_commit_slot_fetch*4+:4];
            end

            // slot check, with counts that stop at their limits
            if (host_commit_check_valid_q) begin
                if (host_commit_slot_weight_bad || host_commit_slot_range_bad) begin
                    host_commit_fail_q[AJK_OSD_CERR_SLOT] <= 1'b1;
                end
                if (host_commit_slot_duplicate_bad) host_commit_fail_q[AJK_OSD_CERR_DUPLICATE] <= 1'b1;
                if (host_commit_slot_mono_bad) host_commit_fail_q[AJK_OSD_CERR_BLOCK_MONO] <= 1'b1;
                if (host_commit_slot_column_bad) host_commit_fail_q[AJK_OSD_CERR_COL_WEIGHT] <= 1'b1;
                for (index = 0; index < BLOCK_COLS; index = index + 1) begin
                    host_commit_row_column_count_q[index] <= host_commit_row_column_base[index] + {
                        1'b0,
                        host_commit_slot_used && (host_commit_check_bcol_q == index[2:0]) &&
                            !host_commit_slot_mono_bad
                    };
                    if (host_commit_slot_append && (host_commit_check_bcol_q == index[2:0])) begin
                        host_commit_column_count_q[index] <= host_commit_column_count_q[index] + 1'b1;
                    end
                end
            end
        end
    end

    // ROW STEPS AND COLUMN BASES
    wire [LIFT*8-1:0] host_commit_row_step;
    wire [BLOCK_COLS*9-1:0] host_commit_col_start;

    genvar step;
    generate
        for (step = 0; step < LIFT; step = step + 1) begin : g_row_step
            localparam [7:0] FACTOR = step;
            assign host_commit_row_step[step*8+:8] = {4'd0, host_regs_lift_m} * FACTOR;
        end
        for (step = 0; step < BLOCK_COLS; step = step + 1) begin : g_col_base
            localparam [8:0] FACTOR = step;
            assign host_commit_col_start[step*9+:9] = {1'b0, host_commit_area_q} * FACTOR;
        end
    endgenerate

    // DERIVED CONFIGURATION
    wire host_commit_write = host_commit_derive_q;
    integer entry;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_lift_l      <= 4'd0;
            cfg_lift_m      <= 4'd0;
            cfg_rows        <= 8'd0;
            cfg_cols        <= 9'd0;
            cfg_synd_beats  <= 2'd0;
            cfg_soft_beats  <= 7'd0;
            cfg_corr_beats  <= 3'd0;
            cfg_force       <= 1'b0;
            cfg_singles     <= 8'd0;
            cfg_lambda      <= 5'd0;
            cfg_cost        <= {(8 * 8) {1'b0}};
            cfg_col_base    <= {(8 * 9) {1'b0}};
            cfg_row_step    <= {(LIFT * 8) {1'b0}};
            cfg_clist_valid <= {ENTRIES{1'b0}};
            cfg_clist_base  <= {(ENTRIES * 8) {1'b0}};
            cfg_clist_xexp  <= {(ENTRIES * 4) {1'b0}};
            cfg_clist_yexp  <= {(ENTRIES * 4) {1'b0}};
        end else begin
            // copies
            if (host_commit_write && (host_commit_state_q == CMT_GEOMETRY)) begin
                cfg_lift_l      <= host_regs_lift_l;
                cfg_lift_m      <= host_regs_lift_m;
                cfg_force       <= host_regs_force;
                cfg_singles     <= host_regs_singles;
                cfg_lambda      <= host_regs_lambda;
                cfg_cost        <= host_regs_cost;
                cfg_clist_valid <= {ENTRIES{1'b0}};
                cfg_clist_base  <= {(ENTRIES * 8) {1'b0}};
                cfg_clist_xexp  <= {(ENTRIES * 4) {1'b0}};
                cfg_clist_yexp  <= {(ENTRIES * 4) {1'b0}};
            end

            // sizes
            if (host_commit_write && (host_commit_state_q == CMT_SIZE)) begin
                cfg_rows <= host_commit_row_total[7:0];
                cfg_cols <= host_commit_col_total[8:0];
                for (entry = 0; entry < LIFT; entry = entry + 1) begin
                    cfg_row_step[entry*8+:8] <= host_commit_row_step[entry*8+:8];
                end
                for (entry = 0; entry < BLOCK_COLS; entry = entry + 1) begin
                    cfg_col_base[entry*9+:9] <= host_commit_col_start[entry*9+:9];
                end
            end

            // beat counts, ceil(x / 64) and ceil(x / 4) from the bit fields
            if (host_commit_write && (host_commit_state_q == CMT_DERIVE)) begin
                cfg_synd_beats <= cfg_rows[7:6] + {1'b0, (cfg_rows[5:0] != 6'd0)};
                cfg_soft_beats <= cfg_cols[8:2] + {6'd0, (cfg_cols[1:0] != 2'd0)};
                cfg_corr_beats <= cfg_cols[8:6] + {2'd0, (cfg_cols[5:0] != 6'd0)};
                for (entry = 0; entry < BLOCK_COLS; entry = entry + 1) begin
                    if ({28'd0, host_regs_block_cols} <= entry) cfg_col_base[entry*9+:9] <= cfg_cols;
                end
            end

            // check lists in order of block row, then slot
            for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
                if (host_commit_write && host_commit_slot_append && ({host_commit_check_bcol_q, host_commit_slot_entry[1:0]} == entry[4:0])) begin
                    cfg_clist_valid[entry]     <= 1'b1;
                    cfg_clist_base[entry*8+:8] <= host_commit_row_base_q[host_commit_check_row_q];
                    cfg_clist_xexp[entry*4+:4] <= host_commit_check_x_q;
                    cfg_clist_yexp[entry*4+:4] <= host_commit_check_y_q;
                end
            end
        end
    end

    assign host_commit_done  = host_commit_done_q;
    assign host_commit_error = host_commit_first_error;

endmodule
