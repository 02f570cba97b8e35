// Pipelined adder tree of the candidate sweep, one pairwise add level a cycle.

module ajk_osd_sweep_tree #(
    parameter integer TERMS  = 146,
    parameter integer TERM_W = 8,
    parameter integer SUM_W  = 16,
    parameter integer SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                    tree_in_valid,
    input wire [TERMS*TERM_W-1:0] tree_in_terms,
    input wire [      SIDE_W-1:0] tree_in_side,   // carried along with the sum

    output wire              tree_out_valid,
    output wire [ SUM_W-1:0] tree_out_sum,
    output wire [SIDE_W-1:0] tree_out_side,
    output wire              tree_busy        // a sum is in flight or at the output
);

    localparam integer LEVELS = (TERMS > 1) ? $clog2(TERMS) : 1;
    localparam integer LAST_W = TERM_W + LEVELS;

    genvar level;
    generate
        for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
            localparam integer NODES = (TERMS + (1 << level) - 1) >> level;
            localparam integer NODE_W = TERM_W + level;

            wire                    sweep_level_valid;
            wire [NODES*NODE_W-1:0] sweep_level_sum;
            wire [      SIDE_W-1:0] sweep_level_side;

            if (level == 0) begin : g_input
                assign sweep_level_valid = tree_in_valid;
                assign sweep_level_sum   = tree_in_terms;
                assign sweep_level_side  = tree_in_side;
            end else begin : g_add
                localparam integer PREV_NODES = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
                localparam integer PREV_W = NODE_W - 1;

                // odd node counts are padded with a zero operand
                wire    [2*NODES*PREV_W-1:0] sweep_prev_sum;
                reg                          sweep_valid_q;
                reg     [  NODES*NODE_W-1:0] sweep_sum_q;
                reg     [        SIDE_W-1:0] sweep_side_q;
                integer                      node;

                if (2 * NODES > PREV_NODES) begin : g_pad
                    assign sweep_prev_sum = {{PREV_W{1'b0}}, g_level[level-1].sweep_level_sum};
                end else begin : g_even
                    assign sweep_prev_sum = g_level[level-1].sweep_level_sum;
                end

                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        sweep_valid_q <= 1'b0;
                    end else begin
                        sweep_valid_q <= g_level[level-1].sweep_level_valid;
                    end
                end

                always @(posedge clk) begin
                    if (g_level[level-1].sweep_level_valid) begin
                        for (node = 0; node < NODES; node = node + 1) begin
                            sweep_sum_q[node*NODE_W+:NODE_W] <= {1'b0, sweep_prev_sum[2*node*PREV_W+:PREV_W]} +
                                {1'b0, sweep_prev_sum[(2*node+1)*PREV_W+:PREV_W]};
                        end
                        sweep_side_q <= g_level[level-1].sweep_level_side;
                    end
                end

                assign sweep_level_valid = sweep_valid_q;
                assign sweep_level_sum   = sweep_sum_q;
                assign sweep_level_side  = sweep_side_q;
            end
        end
    endgenerate

    // BUSY
    wire [LEVELS-1:0] sweep_tree_level_valid;

    generate
        for (level = 1; level <= LEVELS; level = level + 1) begin : g_valid
            assign sweep_tree_level_valid[level-1] = g_level[level].sweep_level_valid;
        end
    endgenerate

    // OUTPUT
    // The last level is at most SUM_W wide for the supported sizes, and is
    // widened with zeros.
    wire [SUM_W+LAST_W-1:0] sweep_out_widened = {{SUM_W{1'b0}}, g_level[LEVELS].sweep_level_sum};

    assign tree_out_valid = g_level[LEVELS].sweep_level_valid;
    assign tree_out_sum   = sweep_out_widened[SUM_W-1:0];
    assign tree_out_side  = g_level[LEVELS].sweep_level_side;
    assign tree_busy      = |sweep_tree_level_valid;

    wire sweep_unused_widened = |sweep_out_widened[SUM_W+LAST_W-1:SUM_W];

endmodule
