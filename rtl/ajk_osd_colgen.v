// Column generators of H for the chain, the hard decision and the result check.

module ajk_osd_colgen #(
    parameter integer MAX_ROWS    = 144,
    // Every unit takes the block's four size parameters, and this one needs
    // only the row count.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [  3:0] cfg_lift_l,
    input wire [  3:0] cfg_lift_m,
    input wire [  8:0] cfg_cols,
    input wire [ 63:0] cfg_cost,
    input wire [ 71:0] cfg_col_base,
    input wire [ 95:0] cfg_row_step,
    input wire [ 31:0] cfg_clist_valid,
    input wire [255:0] cfg_clist_base,
    input wire [127:0] cfg_clist_xexp,
    input wire [127:0] cfg_clist_yexp,

    // SOFT BEATS
    input  wire                  host_soft_beat,
    input  wire                  host_soft_first,
    input  wire [          47:0] host_soft_data,
    input  wire [           8:0] host_soft_col,
    input  wire                  order_fill_bank,
    output wire [2*MAX_ROWS-1:0] colgen_hx,
    output wire                  colgen_hx_busy,

    // CHAIN STREAM
    input  wire                order_issue_valid,
    input  wire [         8:0] order_issue_col,
    input  wire                order_issue_synd,
    input  wire [MAX_ROWS-1:0] seq_syndrome,
    output wire                colgen_col_valid,
    output wire                colgen_col_synd,
    output wire [MAX_ROWS-1:0] colgen_col_vec,
    output wire [         8:0] colgen_col_index,
    output wire [         7:0] colgen_col_cost,

    // RESULT CHECK
    input  wire                out_he_clear,
    input  wire                out_he_valid,
    input  wire [         8:0] out_he_col,
    output wire [MAX_ROWS-1:0] colgen_he,
    output wire                colgen_he_busy
);

    `include "ajk_osd_defs.vh"

    localparam integer LANES = AJK_OSD_SOFT_LANES;
    localparam integer SOFT_W = AJK_OSD_SOFT_W;
    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;
    localparam integer BCOL_W = AJK_OSD_BCOL_W;
    localparam integer DEPTH = 6;  // stages of the vector pipeline

    // CHAIN GENERATOR
    // The syndrome beat skips the vector pipeline and takes seq_syndrome at
    // the output stage, which the sequencer holds for the whole job.
    wire                colgen_chain_vec_valid;
    wire [  COLS_W-1:0] colgen_chain_vec_col;
    wire [  BCOL_W-1:0] colgen_chain_vec_block;
    wire [MAX_ROWS-1:0] colgen_chain_vec_vec;
    reg  [     DEPTH:1] colgen_chain_synd_q;

    ajk_osd_colgen_vec #(
        .MAX_ROWS(MAX_ROWS)
    ) u_chain_vec (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_lift_l     (cfg_lift_l),
        .cfg_lift_m     (cfg_lift_m),
        .cfg_col_base   (cfg_col_base),
        .cfg_row_step   (cfg_row_step),
        .cfg_clist_valid(cfg_clist_valid),
        .cfg_clist_base (cfg_clist_base),
        .cfg_clist_xexp (cfg_clist_xexp),
        .cfg_clist_yexp (cfg_clist_yexp),
        .vec_in_valid   (order_issue_valid && !order_issue_synd),
        .vec_in_col     (order_issue_col),
        .vec_out_valid  (colgen_chain_vec_valid),
        .vec_out_col    (colgen_chain_vec_col),
        .vec_out_block  (colgen_chain_vec_block),
        .vec_out_vec    (colgen_chain_vec_vec)
    );

    reg                colgen_col_valid_q;
    reg                colgen_col_synd_q;
    reg [MAX_ROWS-1:0] colgen_col_vec_q;
    reg [  COLS_W-1:0] colgen_col_index_q;
    reg [  COST_W-1:0] colgen_col_cost_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            colgen_chain_synd_q <= {DEPTH{1'b0}};
            colgen_col_valid_q  <= 1'b0;
            colgen_col_synd_q   <= 1'b0;
        end else begin
            colgen_chain_synd_q <= {
                colgen_chain_synd_q[DEPTH-1:1], order_issue_valid && order_issue_synd
            };
            colgen_col_valid_q <= colgen_chain_vec_valid || colgen_chain_synd_q[DEPTH];
            colgen_col_synd_q <= colgen_chain_synd_q[DEPTH];
        end
    end

    always @(posedge clk) begin
        if (colgen_chain_synd_q[DEPTH]) begin
            colgen_col_vec_q   <= seq_syndrome;
            colgen_col_index_q <= {COLS_W{1'b0}};
            colgen_col_cost_q  <= {COST_W{1'b0}};
        end else begin
            colgen_col_vec_q   <= colgen_chain_vec_vec;
            colgen_col_index_q <= colgen_chain_vec_col;
            colgen_col_cost_q  <= cfg_cost[COST_W*colgen_chain_vec_block+:COST_W];
        end
    end

    assign colgen_col_valid = colgen_col_valid_q;
    assign colgen_col_synd  = colgen_col_synd_q;
    assign colgen_col_vec   = colgen_col_vec_q;
    assign colgen_col_index = colgen_col_index_q;
    assign colgen_col_cost  = colgen_col_cost_q;

    // HARD DECISION GENERATOR
    // A lane takes its column only for a negative soft value inside the
    // code. The other lanes give a zero vector, so the four always add.
    wire [LANES-1:0] colgen_hx_lane_valid;
    wire [LANES*MAX_ROWS-1:0] colgen_hx_lane_vec;
    wire [LANES-1:0] colgen_unused_hx_lane_valid;
    wire [LANES*COLS_W-1:0] colgen_unused_hx_lane_col;
    wire [LANES*BCOL_W-1:0] colgen_unused_hx_lane_block;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hx_lane
            wire [COLS_W-1:0] colgen_lane_col = host_soft_col + lane[COLS_W-1:0];
            wire colgen_unused_lane_magnitude = ^host_soft_data[SOFT_W*lane+:SOFT_W-1];

            assign colgen_hx_lane_valid[lane] = host_soft_beat && host_soft_data[SOFT_W*lane+SOFT_W-1] &&
                (colgen_lane_col < cfg_cols);

            ajk_osd_colgen_vec #(
                .MAX_ROWS(MAX_ROWS)
            ) u_hx_vec (
                .clk            (clk),
                .rst_n          (rst_n),
                .cfg_lift_l     (cfg_lift_l),
                .cfg_lift_m     (cfg_lift_m),
                .cfg_col_base   (cfg_col_base),
                .cfg_row_step   (cfg_row_step),
                .cfg_clist_valid(cfg_clist_valid),
                .cfg_clist_base (cfg_clist_base),
                .cfg_clist_xexp (cfg_clist_xexp),
                .cfg_clist_yexp (cfg_clist_yexp),
                .vec_in_valid   (colgen_hx_lane_valid[lane]),
                .vec_in_col     (colgen_lane_col),
                .vec_out_valid  (colgen_unused_hx_lane_valid[lane]),
                .vec_out_col    (colgen_unused_hx_lane_col[COLS_W*lane+:COLS_W]),
                .vec_out_block  (colgen_unused_hx_lane_block[BCOL_W*lane+:BCOL_W]),
                .vec_out_vec    (colgen_hx_lane_vec[MAX_ROWS*lane+:MAX_ROWS])
            );
        end
    endgenerate

    reg [DEPTH:1] colgen_hx_beat_q;
    reg [DEPTH:1] colgen_hx_first_q;
    reg [DEPTH:1] colgen_hx_bank_q;
    reg [MAX_ROWS-1:0] colgen_hx_sum0_q;
    reg [MAX_ROWS-1:0] colgen_hx_sum1_q;

    wire [MAX_ROWS-1:0] colgen_hx_beat_vec = colgen_hx_lane_vec[0+:MAX_ROWS] ^ colgen_hx_lane_vec[MAX_ROWS+:MAX_ROWS] ^
        colgen_hx_lane_vec[2*MAX_ROWS+:MAX_ROWS] ^ colgen_hx_lane_vec[3*MAX_ROWS+:MAX_ROWS];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            colgen_hx_beat_q  <= {DEPTH{1'b0}};
            colgen_hx_first_q <= {DEPTH{1'b0}};
            colgen_hx_bank_q  <= {DEPTH{1'b0}};
            colgen_hx_sum0_q  <= {MAX_ROWS{1'b0}};
            colgen_hx_sum1_q  <= {MAX_ROWS{1'b0}};
        end else begin
            colgen_hx_beat_q  <= {colgen_hx_beat_q[DEPTH-1:1], host_soft_beat};
            colgen_hx_first_q <= {colgen_hx_first_q[DEPTH-1:1], host_soft_beat && host_soft_first};
            colgen_hx_bank_q  <= {colgen_hx_bank_q[DEPTH-1:1], order_fill_bank};
            if (colgen_hx_beat_q[DEPTH] && !colgen_hx_bank_q[DEPTH]) begin
                colgen_hx_sum0_q <= (colgen_hx_first_q[DEPTH] ? {MAX_ROWS{1'b0}} : colgen_hx_sum0_q) ^ colgen_hx_beat_vec;
            end
            if (colgen_hx_beat_q[DEPTH] && colgen_hx_bank_q[DEPTH]) begin
                colgen_hx_sum1_q <= (colgen_hx_first_q[DEPTH] ? {MAX_ROWS{1'b0}} : colgen_hx_sum1_q) ^ colgen_hx_beat_vec;
            end
        end
    end

    // Only beats of a record that has ended count, so that the next record filling the
    // other bank does not hold up a bypass decision. A record that ends later keeps its
    // beats in the pipeline longer, which covers the fill bank coming back to a held bank.
    wire [DEPTH:1] colgen_hx_ended = colgen_hx_beat_q & (colgen_hx_bank_q ^ {DEPTH{order_fill_bank}});

    assign colgen_hx      = {colgen_hx_sum1_q, colgen_hx_sum0_q};
    assign colgen_hx_busy = |colgen_hx_ended;

    // RESULT CHECK GENERATOR
    // A clear travels with the columns, so a column given in the cycle of the
    // clear or later counts and one given earlier does not.
    wire                colgen_he_vec_valid;
    wire [  COLS_W-1:0] colgen_he_vec_col;
    wire [  BCOL_W-1:0] colgen_he_vec_block;
    wire [MAX_ROWS-1:0] colgen_he_vec_vec;
    reg  [     DEPTH:1] colgen_he_clear_q;
    reg  [     DEPTH:1] colgen_he_busy_q;
    reg  [MAX_ROWS-1:0] colgen_he_sum_q;

    ajk_osd_colgen_vec #(
        .MAX_ROWS(MAX_ROWS)
    ) u_he_vec (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_lift_l     (cfg_lift_l),
        .cfg_lift_m     (cfg_lift_m),
        .cfg_col_base   (cfg_col_base),
        .cfg_row_step   (cfg_row_step),
        .cfg_clist_valid(cfg_clist_valid),
        .cfg_clist_base (cfg_clist_base),
        .cfg_clist_xexp (cfg_clist_xexp),
        .cfg_clist_yexp (cfg_clist_yexp),
        .vec_in_valid   (out_he_valid),
        .vec_in_col     (out_he_col),
        .vec_out_valid  (colgen_he_vec_valid),
        .vec_out_col    (colgen_he_vec_col),
        .vec_out_block  (colgen_he_vec_block),
        .vec_out_vec    (colgen_he_vec_vec)
    );

    wire colgen_unused_he_outputs = ^{colgen_he_vec_valid, colgen_he_vec_col, colgen_he_vec_block};
    wire colgen_unused_hx_outputs = ^{colgen_unused_hx_lane_valid, colgen_unused_hx_lane_col, colgen_unused_hx_lane_block};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            colgen_he_clear_q <= {DEPTH{1'b0}};
            colgen_he_busy_q  <= {DEPTH{1'b0}};
            colgen_he_sum_q   <= {MAX_ROWS{1'b0}};
        end else begin
            colgen_he_clear_q <= {colgen_he_clear_q[DEPTH-1:1], out_he_clear};
            colgen_he_busy_q  <= {colgen_he_busy_q[DEPTH-1:1], out_he_clear || out_he_valid};
            if (colgen_he_busy_q[DEPTH]) begin
                colgen_he_sum_q <= (colgen_he_clear_q[DEPTH] ? {MAX_ROWS{1'b0}} : colgen_he_sum_q) ^ colgen_he_vec_vec;
            end
        end
    end

    assign colgen_he      = colgen_he_sum_q;
    assign colgen_he_busy = out_he_clear || out_he_valid || (|colgen_he_busy_q);

endmodule
