// Proof harness of the result and soft output buffers.

module ajk_host_output_formal #(
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CHECK_DATA         = 0
) (
    input wire              clk,
    input wire              rst_n,
    input wire [       8:0] cfg_columns,
    input wire              out_res_valid,
    input wire [      63:0] out_res_status,
    input wire [     287:0] out_res_correction,
    input wire              out_soft_valid,
    input wire [288*16-1:0] out_soft_record,
    input wire              m_axis_res_tready,
    input wire              m_axis_soft_tready,
    input wire [       6:0] check_pick
);

  wire        host_res_ready;
  wire        host_soft_ready;
  wire        m_axis_res_tvalid;
  wire [63:0] m_axis_res_tdata;
  wire [ 7:0] m_axis_res_tuser;
  wire        m_axis_res_tlast;
  wire        m_axis_soft_tvalid;
  wire [63:0] m_axis_soft_tdata;
  wire [ 7:0] m_axis_soft_tuser;
  wire        m_axis_soft_tlast;
  wire        host_output_empty;

  ajk_host_output #(
      .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_columns       (cfg_columns),
      .out_res_valid     (out_res_valid),
      .out_res_status    (out_res_status),
      .out_res_correction(out_res_correction),
      .host_res_ready    (host_res_ready),
      .out_soft_valid    (out_soft_valid),
      .out_soft_record   (out_soft_record),
      .host_soft_ready   (host_soft_ready),
      .m_axis_res_tvalid (m_axis_res_tvalid),
      .m_axis_res_tready (m_axis_res_tready),
      .m_axis_res_tdata  (m_axis_res_tdata),
      .m_axis_res_tuser  (m_axis_res_tuser),
      .m_axis_res_tlast  (m_axis_res_tlast),
      .m_axis_soft_tvalid(m_axis_soft_tvalid),
      .m_axis_soft_tready(m_axis_soft_tready),
      .m_axis_soft_tdata (m_axis_soft_tdata),
      .m_axis_soft_tuser (m_axis_soft_tuser),
      .m_axis_soft_tlast (m_axis_soft_tlast),
      .host_output_empty (host_output_empty)
  );

  ajk_host_output_props #(
      .FORMAL            (1),
      .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
      .CHECK_CONTROL     (CHECK_DATA == 0),
      .CHECK_DATA        (CHECK_DATA)
  ) u_props (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_columns       (cfg_columns),
      .out_res_valid     (out_res_valid),
      .out_res_status    (out_res_status),
      .out_res_correction(out_res_correction),
      .host_res_ready    (host_res_ready),
      .out_soft_valid    (out_soft_valid),
      .out_soft_record   (out_soft_record),
      .host_soft_ready   (host_soft_ready),
      .m_axis_res_tvalid (m_axis_res_tvalid),
      .m_axis_res_tready (m_axis_res_tready),
      .m_axis_res_tdata  (m_axis_res_tdata),
      .m_axis_res_tuser  (m_axis_res_tuser),
      .m_axis_res_tlast  (m_axis_res_tlast),
      .m_axis_soft_tvalid(m_axis_soft_tvalid),
      .m_axis_soft_tready(m_axis_soft_tready),
      .m_axis_soft_tdata (m_axis_soft_tdata),
      .m_axis_soft_tuser (m_axis_soft_tuser),
      .m_axis_soft_tlast (m_axis_soft_tlast),
      .host_output_empty (host_output_empty),
      .check_pick        (check_pick)
  );

endmodule
