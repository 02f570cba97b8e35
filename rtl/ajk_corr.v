// Correction term ln(1 + e^-t) in LLR units of one eighth.

module ajk_corr #(
    parameter integer WIDTH = 11
) (
    input  wire [WIDTH-1:0] corr_distance,
    output reg  [      2:0] corr_value
);

    always @(*) begin
        if (corr_distance == 0) begin
            corr_value = 3'd6;
        end else if (corr_distance <= 2) begin
            corr_value = 3'd5;
        end else if (corr_distance <= 4) begin
            corr_value = 3'd4;
        end else if (corr_distance <= 8) begin
            corr_value = 3'd3;
        end else if (corr_distance <= 12) begin
            corr_value = 3'd2;
        end else if (corr_distance <= 21) begin
            corr_value = 3'd1;
        end else begin
            corr_value = 3'd0;
        end
    end

endmodule
