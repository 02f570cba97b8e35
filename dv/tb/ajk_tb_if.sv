// Bus interfaces between the testbench and the ports of the top.

interface ajk_axil_if (
    input logic clk,
    input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

interface ajk_axis_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tuser;
  logic        tlast;
endinterface

interface ajk_clk_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
