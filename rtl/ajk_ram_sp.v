// Single-port synchronous RAM wrapper with one cycle of read latency.

module ajk_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 1210
) (
    input  wire                     clk,
    input  wire                     ram_enable,
    input  wire                     ram_write,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output wire [        WIDTH-1:0] ram_rdata
);

    localparam integer ADDR_W = $clog2(DEPTH);
    localparam integer TILE_WIDTH = 256;
    localparam integer TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam integer TILE_ADDR_W = (DEPTH <= 64) ? 6 : 8;
    localparam integer TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam integer TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam integer ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

`ifdef AJK_RAM_MACROS
    localparam integer MACRO_MIN = 4096;  // bits, smaller arrays stay in flops
    // The behavioural array is rounded up to the address range, so that size
    // is the one the flops would take.
    localparam integer USE_MACROS = ((1 << ADDR_W) * WIDTH > MACRO_MIN) ? 1 : 0;
`else
    localparam integer USE_MACROS = 0;
`endif

    genvar row;
    genvar col;
    generate
        if (USE_MACROS != 0) begin : g_macro
            // ASAP7 FAKERAM TILES
            wire [         TILE_ADDR_W-1:0] tile_addr;
            wire [               ROW_W-1:0] tile_row;
            wire [TILE_COLS*TILE_WIDTH-1:0] tile_wdata;
            wire [TILE_COLS*TILE_WIDTH-1:0] tile_rdata [0:TILE_ROWS-1];

            assign tile_wdata = {{(TILE_COLS * TILE_WIDTH - WIDTH) {1'b0}}, ram_wdata};

            if (TILE_ROWS > 1) begin : g_rows
                reg [ROW_W-1:0] tile_row_q;

                assign tile_addr = ram_addr[TILE_ADDR_W-1:0];
                assign tile_row  = ram_addr[ADDR_W-1:TILE_ADDR_W];

                always @(posedge clk) begin
                    if (ram_enable) begin
                        tile_row_q <= tile_row;
                    end
                end

                assign ram_rdata = tile_rdata[tile_row_q][WIDTH-1:0];
            end else begin : g_one_row
                assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
                assign tile_row  = {ROW_W{1'b0}};
                assign ram_rdata = tile_rdata[0][WIDTH-1:0];
            end

            for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_tile_row
                wire row_enable = ram_enable && (tile_row == row);

                for (col = 0; col < TILE_COLS; col = col + 1) begin : g_tile_col
                    if (DEPTH <= 64) begin : g_shallow
                        fakeram7_64x256 u_tile (
                            .clk    (clk),
                            .ce_in  (row_enable),
                            .we_in  (ram_write),
                            .addr_in(tile_addr),
                            .wd_in  (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else begin : g_deep
                        fakeram7_256x256 u_tile (
                            .clk    (clk),
                            .ce_in  (row_enable),
                            .we_in  (ram_write),
                            .addr_in(tile_addr),
                            .wd_in  (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end
                end
            end

        end else begin : g_behavioural
            // BEHAVIOURAL ARRAY
            // A depth that is not a power of two is rounded up to the address
            // range, as the macros are, so that an address past the depth
            // behaves alike in simulation and in the netlist.
            localparam integer ROWS = 1 << ADDR_W;

            reg [WIDTH-1:0] mem[0:ROWS-1];
            reg [WIDTH-1:0] rdata_q;

            // Read data is driven unknown in every cycle that does not follow a
            // read, as in the macro models, so that a reader relying on held
            // data fails in simulation.
            always @(posedge clk) begin
                if (ram_enable && !ram_write) begin
                    rdata_q <= mem[ram_addr];
                end else begin
                    rdata_q <= {WIDTH{1'bx}};
                end

                if (ram_enable && ram_write) begin
                    mem[ram_addr] <= ram_wdata;
                end
            end

            assign ram_rdata = rdata_q;
        end
    endgenerate

endmodule
