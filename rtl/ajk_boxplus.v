// Exact sum-product combination of two saturated messages.

module ajk_boxplus (
    input  wire signed [9:0] box_a,
    input  wire signed [9:0] box_b,
    output reg  signed [9:0] box_out
);

    localparam signed [12:0] LLR_MAX = 13'sd511;

    // MAGNITUDES
    wire        [9:0]  magnitude_a = box_a[9] ? -box_a : box_a;
    wire        [9:0]  magnitude_b = box_b[9] ? -box_b : box_b;
    wire        [9:0]  magnitude_min = (magnitude_a < magnitude_b) ? magnitude_a : magnitude_b;
    wire               sign_flip = box_a[9] ^ box_b[9];

    wire signed [10:0] sum  = box_a + box_b;
    wire signed [10:0] diff = box_a - box_b;
    wire        [10:0] sum_distance  = sum[10] ? -sum : sum;
    wire        [10:0] diff_distance = diff[10] ? -diff : diff;

    // CORRECTION
    wire [2:0] corr_sum;
    wire [2:0] corr_diff;

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_sum (
        .corr_distance(sum_distance),
        .corr_value   (corr_sum)
    );

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_diff (
        .corr_distance(diff_distance),
        .corr_value   (corr_diff)
    );

    // COMBINE AND SATURATE
    wire signed [12:0] signed_min = sign_flip ? -$signed({3'b000, magnitude_min}) :
                                                $signed({3'b000, magnitude_min});
    wire signed [12:0] combined = signed_min + $signed({10'd0, corr_sum}) - $signed({10'd0, corr_diff});

    always @(*) begin
        if (combined > LLR_MAX) begin
            box_out = 10'sd511;
        end else if (combined < -LLR_MAX) begin
            box_out = -10'sd511;
        end else begin
            box_out = combined[9:0];
        end
    end

endmodule
