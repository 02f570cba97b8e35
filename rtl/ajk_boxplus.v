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
    wire [9:0] box_magnitude_a = box_a[9] ? -box_a : box_a;
    wire [9:0] box_magnitude_b = box_b[9] ? -box_b : box_b;
    wire box_a_smaller = box_magnitude_a < box_magnitude_b;
    wire [9:0] box_magnitude_min = box_a_smaller ? box_magnitude_a : box_magnitude_b;
    wire [10:0] box_magnitude_sum = {1'b0, box_magnitude_a} + {1'b0, box_magnitude_b};
    wire [10:0] box_magnitude_diff = box_a_smaller ? {1'b0, box_magnitude_b} - {1'b0, box_magnitude_a} :
                                             {1'b0, box_magnitude_a} - {1'b0, box_magnitude_b};
    wire box_sign_flip = box_a[9] ^ box_b[9];

    // CORRECTION
    wire [2:0] box_corr_sum;
    wire [2:0] box_corr_diff;

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_sum (
        .corr_distance(box_magnitude_sum),
        .corr_value   (box_corr_sum)
    );

    ajk_corr #(
        .WIDTH(11)
    ) u_corr_diff (
        .corr_distance(box_magnitude_diff),
        .corr_value   (box_corr_diff)
    );

    // COMBINE
    // The magnitude lies in [min - 6, min], so it never leaves the message range
    // unless an input carries -512, which is clipped here.
    wire signed [11:0] box_magnitude = $signed(
        {2'b00, box_magnitude_min}
    ) + $signed(
        {9'd0, box_corr_sum}
    ) - $signed(
        {9'd0, box_corr_diff}
    );
    wire signed [9:0]  box_magnitude_clipped = (box_magnitude > 12'sd511) ? 10'sd511 : box_magnitude[9:0];

    assign box_out = box_sign_flip ? -box_magnitude_clipped : box_magnitude_clipped;

endmodule
