// One stage of the elimination chain: holds a pivot and reduces the passing stream by it.

module ajk_osd_elim_stage #(
    parameter integer MAX_ROWS = 144,
    parameter integer STAGE    = 0,
    parameter integer TAG_IN_W = (STAGE > 0) ? STAGE : 1
) (
    input wire clk,
    input wire rst_n,

    input wire elim_clear,

    // STREAM IN
    input wire                stage_in_valid,
    input wire                stage_in_synd,
    input wire [MAX_ROWS-1:0] stage_in_vec,
    input wire [TAG_IN_W-1:0] stage_in_tag,
    input wire [         8:0] stage_in_index,
    input wire [         7:0] stage_in_cost,

    // STREAM OUT
    output wire                stage_out_valid,
    output wire                stage_out_synd,
    output wire [MAX_ROWS-1:0] stage_out_vec,
    output wire [     STAGE:0] stage_out_tag,
    output wire [         8:0] stage_out_index,
    output wire [         7:0] stage_out_cost,

    // PIVOT
    output wire                stage_capture,
    output wire                stage_pivot_valid,
    output wire [MAX_ROWS-1:0] stage_pivot_vec,
    output wire [         7:0] stage_pivot_check,
    output wire [     STAGE:0] stage_pivot_tag,
    output wire [         8:0] stage_pivot_col,
    output wire [         7:0] stage_pivot_cost
);

    `include "ajk_osd_defs.vh"

    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;
    localparam integer CHECK_W = AJK_OSD_ROWS_W;

    reg                 elim_pivot_valid_q;
    reg  [MAX_ROWS-1:0] elim_pivot_vec_q;
    reg  [ CHECK_W-1:0] elim_pivot_check_q;  // index of the pivot's lowest set bit
    reg  [     STAGE:0] elim_pivot_tag_q;
    reg  [  COLS_W-1:0] elim_pivot_col_q;
    reg  [  COST_W-1:0] elim_pivot_cost_q;

    // INCOMING TAG
    // Stage 0 has no earlier pivot, so its stream carries no tag yet.
    wire [     STAGE:0] elim_stage_tag_wide;
    wire [     STAGE:0] elim_stage_own_bit;

    generate
        if (STAGE > 0) begin : g_tag
            assign elim_stage_tag_wide = {1'b0, stage_in_tag};
            assign elim_stage_own_bit  = {1'b1, {STAGE{1'b0}}};
        end else begin : g_no_tag
            wire elim_unused_in_tag = ^stage_in_tag;
            assign elim_stage_tag_wide = 1'b0;
            assign elim_stage_own_bit  = 1'b1;
        end
    endgenerate

    // REDUCTION AND CAPTURE
    // The vector is padded to the index range, so that every index selects a bit.
    wire [(1 << CHECK_W)-1:0] elim_stage_in_span = {
        {((1 << CHECK_W) - MAX_ROWS) {1'b0}}, stage_in_vec
    };
    wire elim_stage_hit = elim_pivot_valid_q && elim_stage_in_span[elim_pivot_check_q];
    wire elim_stage_take = stage_in_valid && !stage_in_synd && !elim_pivot_valid_q && (|stage_in_vec);
    wire [MAX_ROWS-1:0] elim_stage_lowest = stage_in_vec & ((~stage_in_vec) + {{(MAX_ROWS - 1) {1'b0}}, 1'b1});

    // LOWEST SET BIT INDEX
    reg [CHECK_W-1:0] elim_stage_lowest_index;
    integer lowest_bit;

    always @(*) begin
        elim_stage_lowest_index = {CHECK_W{1'b0}};
        for (lowest_bit = 0; lowest_bit < MAX_ROWS; lowest_bit = lowest_bit + 1) begin
            elim_stage_lowest_index = elim_stage_lowest_index |
                ({CHECK_W{elim_stage_lowest[lowest_bit]}} & lowest_bit[CHECK_W-1:0]);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_pivot_valid_q <= 1'b0;
        end else if (elim_clear) begin
            elim_pivot_valid_q <= 1'b0;
        end else if (elim_stage_take) begin
            elim_pivot_valid_q <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (elim_stage_take) begin
            elim_pivot_vec_q   <= stage_in_vec;
            elim_pivot_check_q <= elim_stage_lowest_index;
            elim_pivot_tag_q   <= elim_stage_tag_wide | elim_stage_own_bit;
            elim_pivot_col_q   <= stage_in_index;
            elim_pivot_cost_q  <= stage_in_cost;
        end
    end

    // STREAM REGISTERS
    // The reduced vector is loaded every cycle without an enable, because an
    // enable would add a mux behind the exclusive ors of the critical path.
    reg                elim_out_valid_q;
    reg                elim_out_synd_q;
    reg [MAX_ROWS-1:0] elim_out_vec_q;
    reg [     STAGE:0] elim_out_tag_q;
    reg [  COLS_W-1:0] elim_out_index_q;
    reg [  COST_W-1:0] elim_out_cost_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_out_valid_q <= 1'b0;
            elim_out_synd_q  <= 1'b0;
        end else if (elim_clear) begin
            elim_out_valid_q <= 1'b0;
            elim_out_synd_q  <= 1'b0;
        end else begin
            elim_out_valid_q <= stage_in_valid && !elim_stage_take;
            elim_out_synd_q  <= stage_in_valid && stage_in_synd;
        end
    end

    always @(posedge clk) begin
        elim_out_vec_q <= elim_stage_hit ? (stage_in_vec ^ elim_pivot_vec_q) : stage_in_vec;
        elim_out_tag_q   <= elim_stage_hit ? (elim_stage_tag_wide ^ elim_pivot_tag_q) : elim_stage_tag_wide;
        elim_out_index_q <= stage_in_index;
        elim_out_cost_q <= stage_in_cost;
    end

    assign stage_out_valid   = elim_out_valid_q;
    assign stage_out_synd    = elim_out_synd_q;
    assign stage_out_vec     = elim_out_vec_q;
    assign stage_out_tag     = elim_out_tag_q;
    assign stage_out_index   = elim_out_index_q;
    assign stage_out_cost    = elim_out_cost_q;

    assign stage_capture     = elim_stage_take;
    assign stage_pivot_valid = elim_pivot_valid_q;
    assign stage_pivot_vec   = elim_pivot_vec_q;
    assign stage_pivot_check = elim_pivot_check_q;
    assign stage_pivot_tag   = elim_pivot_tag_q;
    assign stage_pivot_col   = elim_pivot_col_q;
    assign stage_pivot_cost  = elim_pivot_cost_q;

endmodule
