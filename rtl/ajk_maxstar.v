// Jacobian logarithm max(x, y) + ln(1 + e^-|x - y|), exact in its output width.

module ajk_maxstar #(
    parameter integer WIDTH = 13
) (
    input  wire signed [WIDTH-1:0] max_x,
    input  wire signed [WIDTH-1:0] max_y,
    output wire signed [WIDTH:0]   max_out
);

    wire signed [WIDTH:0] diff = max_x - max_y;
    wire        [WIDTH:0] distance = diff[WIDTH] ? -diff : diff;
    wire signed [WIDTH-1:0] larger = diff[WIDTH] ? max_y : max_x;
    wire [2:0] corr;

    ajk_corr #(
        .WIDTH(WIDTH + 1)
    ) u_corr (
        .corr_distance(distance),
        .corr_value   (corr)
    );

    assign max_out = larger + $signed({{(WIDTH - 3){1'b0}}, corr});

endmodule
