// Port rules of ajk_top seen from outside: reset, handshakes and one response per access.

module ajk_tb_port_checker #(
    parameter integer SOFT_OUTPUT_ENABLE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        synd_tvalid,
    input logic        synd_tready,
    input logic        res_tvalid,
    input logic        res_tready,
    input logic [63:0] res_tdata,
    input logic [ 7:0] res_tuser,
    input logic        res_tlast,
    input logic        soft_tvalid,
    input logic        soft_tready,
    input logic [63:0] soft_tdata,
    input logic [ 7:0] soft_tuser,
    input logic        soft_tlast
);
  // The logic leaves reset on the second rising edge after rst_n rises.
  logic [1:0] release_sync;
  logic       out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_sync <= 2'b00;
    else release_sync <= {release_sync[0], 1'b1};
  end

  assign out_of_reset = release_sync[1];

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !out_of_reset |->
                   !(awready || wready || bvalid || arready || rvalid || synd_tready ||
                     res_tvalid || soft_tvalid))
  else $error("a ready or valid output is high while the logic is in reset");

  // AXI4-LITE
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("bvalid dropped or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("rvalid dropped or read data changed before rready");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!out_of_reset) bvalid |-> bresp == 2'd0 || bresp == 2'd2)
  else $error("bresp %0d is neither OKAY nor SLVERR", bresp);

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!out_of_reset) rvalid |-> rresp == 2'd0 || rresp == 2'd2)
  else $error("rresp %0d is neither OKAY nor SLVERR", rresp);

  a_rdata_on_error :
  assert property (@(posedge clk) disable iff (!out_of_reset) rvalid && rresp == 2'd2 |-> rdata == 32'd0)
  else $error("a read answered SLVERR with data 0x%08x", rdata);

  // One response for every access, and never more than one access in flight a channel.
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(awvalid && awready);
      w_count  <= w_count + int'(wvalid && wready);
      b_count  <= b_count + int'(bvalid && bready);
      ar_count <= ar_count + int'(arvalid && arready);
      r_count  <= r_count + int'(rvalid && rready);
    end
  end

  a_write_response_once :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   bvalid |-> b_count < aw_count && b_count < w_count)
  else $error("write response without a write");

  a_write_one_at_a_time :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   aw_count - b_count <= 1 && w_count - b_count <= 1)
  else $error("a second write accepted before the first was answered");

  a_read_response_once :
  assert property (@(posedge clk) disable iff (!out_of_reset) rvalid |-> r_count < ar_count)
  else $error("read response without a read");

  a_read_one_at_a_time :
  assert property (@(posedge clk) disable iff (!out_of_reset) ar_count - r_count <= 1)
  else $error("a second read accepted before the first was answered");

  // AXI4-STREAM MASTERS
  a_res_held :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   res_tvalid && !res_tready |=>
                   res_tvalid && $stable(
      res_tdata
  ) && $stable(
      res_tuser
  ) && $stable(
      res_tlast
  ))
  else $error("result beat changed or dropped before tready");

  a_soft_held :
  assert property (@(posedge clk) disable iff (!out_of_reset)
                   soft_tvalid && !soft_tready |=>
                   soft_tvalid && $stable(
      soft_tdata
  ) && $stable(
      soft_tuser
  ) && $stable(
      soft_tlast
  ))
  else $error("soft beat changed or dropped before tready");

  a_no_soft_stream :
  assert property (@(posedge clk) SOFT_OUTPUT_ENABLE != 0 || !soft_tvalid)
  else $error("soft stream valid on a build without the soft output");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!out_of_reset) !$isunknown(
      {awready, wready, bvalid, arready, rvalid, synd_tready, res_tvalid, soft_tvalid}
  ))
  else $error("a handshake output is unknown");

  // The scoreboard keeps beats as two-state words, where an unknown bit reads as 0, so beats and
  // read data are checked for unknown bits here.
  a_res_known :
  assert property (@(posedge clk) disable iff (!out_of_reset) res_tvalid |-> !$isunknown(
      {res_tdata, res_tuser, res_tlast}
  ))
  else $error("a result beat is unknown");

  a_soft_known :
  assert property (@(posedge clk) disable iff (!out_of_reset) soft_tvalid |-> !$isunknown(
      {soft_tdata, soft_tuser, soft_tlast}
  ))
  else $error("a soft beat is unknown");

  a_read_known :
  assert property (@(posedge clk) disable iff (!out_of_reset) rvalid |-> !$isunknown(
      {rdata, rresp}
  ))
  else $error("read data is unknown");

  // CONTROL OUTPUTS AFTER RESET
  // Checked from the first edge after rst_n first rises to the end of the test, later resets
  // included, because a netlist started from unknown values must leave reset with them known.
  logic released;

  initial begin
    released = 1'b0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    released = 1'b1;
  end

  a_control_known :
  assert property (@(posedge clk) released |-> !$isunknown(
      {
        awready,
        wready,
        bvalid,
        bresp,
        arready,
        rvalid,
        rresp,
        synd_tready,
        res_tvalid,
        res_tlast,
        soft_tvalid,
        soft_tlast
      }
  ))
  else $error("a control output is unknown after reset");
endmodule
