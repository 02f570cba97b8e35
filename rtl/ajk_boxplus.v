// Exact sum-product combination of two saturated messages.

module ajk_boxplus (
    input  wire signed [9:0] box_a,
    input  wire signed [9:0] box_b,
    output wire signed [9:0] box_out
);

    // MAGNITUDES
    // |a + b| and |a - b| are the sum and the difference of the magnitudes in some
    // order, so both come from unsigned adders and the result is the sign times
    // min + f(sum) - f(difference) whatever the signs are.
    wire [9:0]  magnitude_a = box_a[9] ? -box_a : box_a;
    wire [9:0]  magnitude_b = box_b[9] ? -box_b : box_b;
    wire        a_smaller   = magnitude_a < magnitude_b;
    wire [9:0]  magnitude_min = a_smaller ? magnitude_a : magnitude_b;
    wire [10:0] magnitude_sum = {1'b0, magnitude_a} + {1'b0, magnitude_b};
    wire [10:0] magnitude_diff = a_smaller ? {1'b0, magnitude_b} - {1'b0, magnitude_a} :
                                             {1'b0, magnitude_a} - {1'b0, magnitude_b};
    wire        sign_flip   = box_a[9] ^ box_b[9];

    // CORRECTION
    wire [2:0] corr_sum;
    wire [2:0] corr_diff;

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_sum (
        .corr_distance(magnitude_sum),
        .corr_value   (corr_sum)
    );

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_diff (
        .corr_distance(magnitude_diff),
        .corr_value   (corr_diff)
    );

    // COMBINE
    // The magnitude lies in [min - 6, min], so it never leaves the message range
    // unless an input carries -512, which is clipped here.
    wire signed [11:0] magnitude = $signed({2'b00, magnitude_min}) + $signed({9'd0, corr_sum})
                                 - $signed({9'd0, corr_diff});
    wire signed [9:0]  magnitude_clipped = (magnitude > 12'sd511) ? 10'sd511 : magnitude[9:0];

    assign box_out = sign_flip ? -magnitude_clipped : magnitude_clipped;

endmodule
