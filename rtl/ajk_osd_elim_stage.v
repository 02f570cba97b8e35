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
    output wire [MAX_ROWS-1:0] stage_pivot_check,
    output wire [     STAGE:0] stage_pivot_tag,
    output wire [         8:0] stage_pivot_col,
    output wire [         7:0] stage_pivot_cost
);

    `include "ajk_osd_defs.vh"

    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;

    reg                 pivot_valid_q;
    reg  [MAX_ROWS-1:0] pivot_vec_q;
    reg  [MAX_ROWS-1:0] pivot_check_q;
    reg  [     STAGE:0] pivot_tag_q;
    reg  [  COLS_W-1:0] pivot_col_q;
    reg  [  COST_W-1:0] pivot_cost_q;

    // INCOMING TAG
    // Stage 0 has no earlier pivot, so its stream carries no tag yet.
    wire [     STAGE:0] stage_tag_wide;
    wire [     STAGE:0] stage_own_bit;

    generate
        if (STAGE > 0) begin : g_tag
            assign stage_tag_wide = {1'b0, stage_in_tag};
            assign stage_own_bit  = {1'b1, {STAGE{1'b0}}};
        end else begin : g_no_tag
            wire unused_in_tag = ^stage_in_tag;
            assign stage_tag_wide = 1'b0;
            assign stage_own_bit  = 1'b1;
        end
    endgenerate

    // REDUCTION AND CAPTURE
    wire stage_hit = pivot_valid_q && (|(stage_in_vec & pivot_check_q));
    wire stage_take = stage_in_valid && !stage_in_synd && !pivot_valid_q && (|stage_in_vec);
    wire [MAX_ROWS-1:0] stage_lowest = stage_in_vec & ((~stage_in_vec) + {{(MAX_ROWS - 1) {1'b0}}, 1'b1});

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pivot_valid_q <= 1'b0;
        end else if (elim_clear) begin
            pivot_valid_q <= 1'b0;
        end else if (stage_take) begin
            pivot_valid_q <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (stage_take) begin
            pivot_vec_q   <= stage_in_vec;
            pivot_check_q <= stage_lowest;
            pivot_tag_q   <= stage_tag_wide | stage_own_bit;
            pivot_col_q   <= stage_in_index;
            pivot_cost_q  <= stage_in_cost;
        end
    end

    // STREAM REGISTERS
    // The reduced vector is loaded every cycle without an enable, because an
    // enable would add a mux behind the exclusive ors of the critical path.
    reg                out_valid_q;
    reg                out_synd_q;
    reg [MAX_ROWS-1:0] out_vec_q;
    reg [     STAGE:0] out_tag_q;
    reg [  COLS_W-1:0] out_index_q;
    reg [  COST_W-1:0] out_cost_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_valid_q <= 1'b0;
            out_synd_q  <= 1'b0;
        end else if (elim_clear) begin
            out_valid_q <= 1'b0;
            out_synd_q  <= 1'b0;
        end else begin
            out_valid_q <= stage_in_valid && !stage_take;
            out_synd_q  <= stage_in_valid && stage_in_synd;
        end
    end

    always @(posedge clk) begin
        out_vec_q   <= stage_hit ? (stage_in_vec ^ pivot_vec_q) : stage_in_vec;
        out_tag_q   <= stage_hit ? (stage_tag_wide ^ pivot_tag_q) : stage_tag_wide;
        out_index_q <= stage_in_index;
        out_cost_q  <= stage_in_cost;
    end

    assign stage_out_valid   = out_valid_q;
    assign stage_out_synd    = out_synd_q;
    assign stage_out_vec     = out_vec_q;
    assign stage_out_tag     = out_tag_q;
    assign stage_out_index   = out_index_q;
    assign stage_out_cost    = out_cost_q;

    assign stage_capture     = stage_take;
    assign stage_pivot_valid = pivot_valid_q;
    assign stage_pivot_vec   = pivot_vec_q;
    assign stage_pivot_check = pivot_check_q;
    assign stage_pivot_tag   = pivot_tag_q;
    assign stage_pivot_col   = pivot_col_q;
    assign stage_pivot_cost  = pivot_cost_q;

endmodule
