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

            wire                    level_valid;
            wire [NODES*NODE_W-1:0] level_sum;
            wire [      SIDE_W-1:0] level_side;

            if (level == 0) begin : g_input
                assign level_valid = tree_in_valid;
                assign level_sum   = tree_in_terms;
                assign level_side  = tree_in_side;
            end else begin : g_add
                localparam integer PREV_NODES = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
                localparam integer PREV_W = NODE_W - 1;

                // odd node counts are padded with a zero operand
                wire    [2*NODES*PREV_W-1:0] prev_sum;
                reg                          valid_q;
                reg     [  NODES*NODE_W-1:0] sum_q;
                reg     [        SIDE_W-1:0] side_q;
                integer                      node;

                if (2 * NODES > PREV_NODES) begin : g_pad
                    assign prev_sum = {{PREV_W{1'b0}}, g_level[level-1].level_sum};
                end else begin : g_even
                    assign prev_sum = g_level[level-1].level_sum;
                end

                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        valid_q <= 1'b0;
                    end else begin
                        valid_q <= g_level[level-1].level_valid;
                    end
                end

                always @(posedge clk) begin
                    if (g_level[level-1].level_valid) begin
                        for (node = 0; node < NODES; node = node + 1) begin
                            sum_q[node*NODE_W+:NODE_W] <= {1'b0, prev_sum[2*node*PREV_W+:PREV_W]} +
                                {1'b0, prev_sum[(2*node+1)*PREV_W+:PREV_W]};
                        end
                        side_q <= g_level[level-1].level_side;
                    end
                end

                assign level_valid = valid_q;
                assign level_sum   = sum_q;
                assign level_side  = side_q;
            end
        end
    endgenerate

    // BUSY
    wire [LEVELS-1:0] tree_level_valid;

    generate
        for (level = 1; level <= LEVELS; level = level + 1) begin : g_valid
            assign tree_level_valid[level-1] = g_level[level].level_valid;
        end
    endgenerate

    // OUTPUT
    // The last level is at most SUM_W wide for the supported sizes, and is
    // widened with zeros.
    wire [SUM_W+LAST_W-1:0] out_widened = {{SUM_W{1'b0}}, g_level[LEVELS].level_sum};

    assign tree_out_valid = g_level[LEVELS].level_valid;
    assign tree_out_sum   = out_widened[SUM_W-1:0];
    assign tree_out_side  = g_level[LEVELS].level_side;
    assign tree_busy      = |tree_level_valid;

    wire unused_widened = |out_widened[SUM_W+LAST_W-1:SUM_W];

endmodule
