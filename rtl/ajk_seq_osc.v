// Per-column counts of hard-decision flips between successive snapshots.

module ajk_seq_osc #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    input wire               seq_osc_clear,       // job start
    input wire               seq_osc_snap_valid,  // vnu_snap holds a new snapshot
    input wire               seq_osc_snap_prior,  // that snapshot is of the priors
    input wire [8*LANES-1:0] vnu_snap,

    output wire [8*LANES*4-1:0] seq_osc_count
);

    `include "ajk_defs.vh"

    localparam integer BITS = AJK_POST_WORDS * LANES;
    localparam integer OSC_W = AJK_OSC_W;

    // PREVIOUS SNAPSHOT
    reg [BITS-1:0] seq_osc_prev;

    always @(posedge clk) begin
        if (seq_osc_snap_valid) begin
            seq_osc_prev <= vnu_snap;
        end
    end

    // COUNTERS
    wire seq_osc_count_en = seq_osc_snap_valid && !seq_osc_snap_prior;

    genvar bit_index;
    generate
        for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_count
            reg  [OSC_W-1:0] osc_count;
            wire             flipped = vnu_snap[bit_index] ^ seq_osc_prev[bit_index];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    osc_count <= {OSC_W{1'b0}};
                end else if (seq_osc_clear) begin
                    osc_count <= {OSC_W{1'b0}};
                end else if (seq_osc_count_en && flipped && !(&osc_count)) begin
                    osc_count <= osc_count + 1'b1;
                end
            end

            assign seq_osc_count[bit_index*OSC_W+:OSC_W] = osc_count;
        end
    endgenerate

endmodule
