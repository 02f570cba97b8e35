// Reset synchronizer, asserted asynchronously and released on the second rising clock edge.

module ajk_reset_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

    reg [1:0] rst_sync_stage;

    always @(posedge clk or negedge rst_async_n) begin
        if (!rst_async_n) begin
            rst_sync_stage <= 2'b00;
        end else begin
            rst_sync_stage <= {rst_sync_stage[0], 1'b1};
        end
    end

    assign rst_sync_n = rst_sync_stage[1];

endmodule
