// Check vector of one column of H, computed over six pipeline stages.

module ajk_osd_colgen_vec #(
    parameter integer MAX_ROWS = 144
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [  3:0] cfg_lift_l,
    input wire [  3:0] cfg_lift_m,
    input wire [ 71:0] cfg_col_base,
    input wire [ 95:0] cfg_row_step,
    input wire [ 31:0] cfg_clist_valid,
    input wire [255:0] cfg_clist_base,
    input wire [127:0] cfg_clist_xexp,
    input wire [127:0] cfg_clist_yexp,

    // COLUMN IN
    input wire       vec_in_valid,
    input wire [8:0] vec_in_col,

    // VECTOR OUT
    output wire                vec_out_valid,
    output wire [         8:0] vec_out_col,
    output wire [         2:0] vec_out_block,
    output wire [MAX_ROWS-1:0] vec_out_vec
);

    `include "ajk_osd_defs.vh"

    localparam integer BCOLS = AJK_OSD_MAX_BLOCK_COLS;
    localparam integer LIFT = AJK_OSD_MAX_LIFT;
    localparam integer ENTRIES = AJK_OSD_MAX_COL_WEIGHT;
    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer ROWS_W = AJK_OSD_ROWS_W;
    localparam integer LIFT_W = AJK_OSD_LIFT_W;
    localparam integer BCOL_W = AJK_OSD_BCOL_W;

    // Steps are padded to sixteen so that a four-bit row index never reads
    // past the end of the table.
    wire [16*ROWS_W-1:0] colgen_vec_row_step = {{((16 - LIFT) * ROWS_W) {1'b0}}, cfg_row_step};

    // PIPELINE VALID
    reg [6:1] colgen_vec_valid_q;  // bit n is stage n

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            colgen_vec_valid_q <= 6'd0;
        end else begin
            colgen_vec_valid_q <= {colgen_vec_valid_q[5:1], vec_in_valid};
        end
    end

    // S1 BLOCK COLUMN
    // The bases rise with the block column and sit at cfg_cols past the last
    // one, so the highest base at or below the column names its block column.
    reg     [BCOL_W-1:0] colgen_vec_block_next;
    integer              block_index;

    always @(*) begin
        colgen_vec_block_next = {BCOL_W{1'b0}};
        for (block_index = 1; block_index < BCOLS; block_index = block_index + 1) begin
            if (vec_in_col >= cfg_col_base[COLS_W*block_index+:COLS_W]) begin
                colgen_vec_block_next = block_index[BCOL_W-1:0];
            end
        end
    end

    reg [COLS_W-1:0] colgen_vec_col_s1;
    reg [BCOL_W-1:0] colgen_vec_block_s1;

    always @(posedge clk) begin
        colgen_vec_col_s1   <= vec_in_col;
        colgen_vec_block_s1 <= colgen_vec_block_next;
    end

    // S2 OFFSET IN THE BLOCK AND CHECK LIST
    wire [COLS_W-1:0] colgen_vec_offset_full = colgen_vec_col_s1 - cfg_col_base[COLS_W*colgen_vec_block_s1+:COLS_W];
    wire colgen_unused_offset_top = colgen_vec_offset_full[COLS_W-1];

    reg [COLS_W-1:0] colgen_vec_col_s2;
    reg [BCOL_W-1:0] colgen_vec_block_s2;
    reg [ROWS_W-1:0] colgen_vec_offset_s2;
    reg [ENTRIES-1:0] colgen_vec_used_s2;
    reg [ENTRIES*ROWS_W-1:0] colgen_vec_base_s2;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_xexp_s2;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_yexp_s2;

    always @(posedge clk) begin
        colgen_vec_col_s2    <= colgen_vec_col_s1;
        colgen_vec_block_s2  <= colgen_vec_block_s1;
        colgen_vec_offset_s2 <= colgen_vec_offset_full[ROWS_W-1:0];
        colgen_vec_used_s2   <= cfg_clist_valid[ENTRIES*colgen_vec_block_s1+:ENTRIES];
        colgen_vec_base_s2   <= cfg_clist_base[ENTRIES*ROWS_W*colgen_vec_block_s1+:ENTRIES*ROWS_W];
        colgen_vec_xexp_s2   <= cfg_clist_xexp[ENTRIES*LIFT_W*colgen_vec_block_s1+:ENTRIES*LIFT_W];
        colgen_vec_yexp_s2   <= cfg_clist_yexp[ENTRIES*LIFT_W*colgen_vec_block_s1+:ENTRIES*LIFT_W];
    end

    // S3 LIFT ROW
    // Steps at and past l are i·m for rows the code does not have. They are
    // masked so that the pick does not depend on them.
    reg     [LIFT_W-1:0] colgen_vec_row_next;
    integer              row_index;

    always @(*) begin
        colgen_vec_row_next = {LIFT_W{1'b0}};
        for (row_index = 1; row_index < LIFT; row_index = row_index + 1) begin
            if ((row_index < cfg_lift_l) &&
                (colgen_vec_offset_s2 >= cfg_row_step[ROWS_W*row_index+:ROWS_W])) begin
                colgen_vec_row_next = row_index[LIFT_W-1:0];
            end
        end
    end

    reg [COLS_W-1:0] colgen_vec_col_s3;
    reg [BCOL_W-1:0] colgen_vec_block_s3;
    reg [ROWS_W-1:0] colgen_vec_offset_s3;
    reg [LIFT_W-1:0] colgen_vec_row_s3;
    reg [ENTRIES-1:0] colgen_vec_used_s3;
    reg [ENTRIES*ROWS_W-1:0] colgen_vec_base_s3;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_xexp_s3;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_yexp_s3;

    always @(posedge clk) begin
        colgen_vec_col_s3    <= colgen_vec_col_s2;
        colgen_vec_block_s3  <= colgen_vec_block_s2;
        colgen_vec_offset_s3 <= colgen_vec_offset_s2;
        colgen_vec_row_s3    <= colgen_vec_row_next;
        colgen_vec_used_s3   <= colgen_vec_used_s2;
        colgen_vec_base_s3   <= colgen_vec_base_s2;
        colgen_vec_xexp_s3   <= colgen_vec_xexp_s2;
        colgen_vec_yexp_s3   <= colgen_vec_yexp_s2;
    end

    // S4 LIFT COLUMN AND SHIFTED ROWS
    wire [ROWS_W-1:0] colgen_vec_col_in_row = colgen_vec_offset_s3 - colgen_vec_row_step[ROWS_W*colgen_vec_row_s3+:ROWS_W];
    wire colgen_unused_col_in_row = |colgen_vec_col_in_row[ROWS_W-1:LIFT_W];

    reg [ENTRIES*LIFT_W-1:0] colgen_vec_shift_row_next;
    reg [LIFT_W:0] colgen_row_diff;
    integer entry_a;

    always @(*) begin
        for (entry_a = 0; entry_a < ENTRIES; entry_a = entry_a + 1) begin
            colgen_row_diff = {1'b0, colgen_vec_row_s3} - {1'b0, colgen_vec_xexp_s3[LIFT_W*entry_a+:LIFT_W]};
            if (colgen_row_diff[LIFT_W]) begin
                colgen_row_diff = colgen_row_diff + {1'b0, cfg_lift_l};
            end
            colgen_vec_shift_row_next[LIFT_W*entry_a+:LIFT_W] = colgen_row_diff[LIFT_W-1:0];
        end
    end

    reg [COLS_W-1:0] colgen_vec_col_s4;
    reg [BCOL_W-1:0] colgen_vec_block_s4;
    reg [LIFT_W-1:0] colgen_vec_lift_col_s4;
    reg [ENTRIES-1:0] colgen_vec_used_s4;
    reg [ENTRIES*ROWS_W-1:0] colgen_vec_base_s4;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_shift_row_s4;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_yexp_s4;

    always @(posedge clk) begin
        colgen_vec_col_s4       <= colgen_vec_col_s3;
        colgen_vec_block_s4     <= colgen_vec_block_s3;
        colgen_vec_lift_col_s4  <= colgen_vec_col_in_row[LIFT_W-1:0];
        colgen_vec_used_s4      <= colgen_vec_used_s3;
        colgen_vec_base_s4      <= colgen_vec_base_s3;
        colgen_vec_shift_row_s4 <= colgen_vec_shift_row_next;
        colgen_vec_yexp_s4      <= colgen_vec_yexp_s3;
    end

    // S5 ROW OFFSETS AND SHIFTED COLUMNS
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_shift_col_next;
    reg [ENTRIES*ROWS_W-1:0] colgen_vec_row_base_next;
    reg [LIFT_W:0] colgen_col_diff;
    integer entry_b;

    always @(*) begin
        for (entry_b = 0; entry_b < ENTRIES; entry_b = entry_b + 1) begin
            colgen_col_diff = {1'b0, colgen_vec_lift_col_s4} - {1'b0, colgen_vec_yexp_s4[LIFT_W*entry_b+:LIFT_W]};
            if (colgen_col_diff[LIFT_W]) begin
                colgen_col_diff = colgen_col_diff + {1'b0, cfg_lift_m};
            end
            colgen_vec_shift_col_next[LIFT_W*entry_b+:LIFT_W] = colgen_col_diff[LIFT_W-1:0];
            colgen_vec_row_base_next[ROWS_W*entry_b+:ROWS_W] =
                colgen_vec_base_s4[ROWS_W*entry_b+:ROWS_W] +
                colgen_vec_row_step[ROWS_W*colgen_vec_shift_row_s4[LIFT_W*entry_b+:LIFT_W]+:ROWS_W];
        end
    end

    reg [COLS_W-1:0] colgen_vec_col_s5;
    reg [BCOL_W-1:0] colgen_vec_block_s5;
    reg [ENTRIES-1:0] colgen_vec_used_s5;
    reg [ENTRIES*ROWS_W-1:0] colgen_vec_row_base_s5;
    reg [ENTRIES*LIFT_W-1:0] colgen_vec_shift_col_s5;

    always @(posedge clk) begin
        colgen_vec_col_s5       <= colgen_vec_col_s4;
        colgen_vec_block_s5     <= colgen_vec_block_s4;
        colgen_vec_used_s5      <= colgen_vec_used_s4;
        colgen_vec_row_base_s5  <= colgen_vec_row_base_next;
        colgen_vec_shift_col_s5 <= colgen_vec_shift_col_next;
    end

    // S6 CHECKS AND ONE-HOT DECODE
    reg [MAX_ROWS-1:0] colgen_vec_decode_next;
    reg [ROWS_W-1:0] colgen_check_index;
    integer entry_c;
    integer check_row;

    always @(*) begin
        colgen_vec_decode_next = {MAX_ROWS{1'b0}};
        for (entry_c = 0; entry_c < ENTRIES; entry_c = entry_c + 1) begin
            colgen_check_index = colgen_vec_row_base_s5[ROWS_W*entry_c+:ROWS_W] +
                {{(ROWS_W - LIFT_W) {1'b0}}, colgen_vec_shift_col_s5[LIFT_W*entry_c+:LIFT_W]};
            for (check_row = 0; check_row < MAX_ROWS; check_row = check_row + 1) begin
                if (colgen_vec_valid_q[5] && colgen_vec_used_s5[entry_c] &&
                    (colgen_check_index == check_row[ROWS_W-1:0])) begin
                    colgen_vec_decode_next[check_row] = 1'b1;
                end
            end
        end
    end

    reg [  COLS_W-1:0] colgen_vec_col_s6;
    reg [  BCOL_W-1:0] colgen_vec_block_s6;
    reg [MAX_ROWS-1:0] colgen_vec_vec_s6;

    always @(posedge clk) begin
        colgen_vec_col_s6   <= colgen_vec_col_s5;
        colgen_vec_block_s6 <= colgen_vec_block_s5;
        colgen_vec_vec_s6   <= colgen_vec_decode_next;
    end

    assign vec_out_valid = colgen_vec_valid_q[6];
    assign vec_out_col   = colgen_vec_col_s6;
    assign vec_out_block = colgen_vec_block_s6;
    assign vec_out_vec   = colgen_vec_vec_s6;

endmodule
