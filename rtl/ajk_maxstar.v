// Jacobian logarithm max(x, y) + ln(1 + e^-|x - y|), exact in its output width.

module ajk_maxstar #(
    parameter integer WIDTH = 13
) (
    input  wire signed [WIDTH-1:0] max_x,
    input  wire signed [WIDTH-1:0] max_y,
    output wire signed [  WIDTH:0] max_out
);

    wire signed [  WIDTH:0] max_diff = max_x - max_y;
    wire        [  WIDTH:0] max_distance = max_diff[WIDTH] ? -max_diff : max_diff;
    wire signed [WIDTH-1:0] max_larger = max_diff[WIDTH] ? max_y : max_x;
    wire        [      2:0] max_corr;

    ajk_corr #(
        .WIDTH(WIDTH + 1)
    ) u_corr (
        .corr_distance(max_distance),
        .corr_value   (max_corr)
    );

    assign max_out = max_larger + $signed({{(WIDTH - 3) {1'b0}}, max_corr});

endmodule
