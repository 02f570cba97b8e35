// Proof harness of the syndrome input.

module ajk_host_input_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_synd_tvalid,
    input wire [ 63:0] s_axis_synd_tdata,
    input wire [  7:0] s_axis_synd_tuser,
    input wire         s_axis_synd_tlast,
    input wire         cfg_enable,
    input wire [  7:0] cfg_rows,
    input wire         seq_job_take
);

  wire         s_axis_synd_tready;
  wire         host_job_valid;
  wire [  7:0] host_job_tag;
  wire [  1:0] host_job_error;
  wire [143:0] host_job_syndrome;
  wire         host_input_receiving;
  wire         host_input_full;

  ajk_host_input u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_synd_tvalid(s_axis_synd_tvalid),
      .s_axis_synd_tready(s_axis_synd_tready),
      .s_axis_synd_tdata (s_axis_synd_tdata),
      .s_axis_synd_tuser (s_axis_synd_tuser),
      .s_axis_synd_tlast (s_axis_synd_tlast),
      .cfg_enable        (cfg_enable),
      .cfg_rows          (cfg_rows),
      .host_job_valid    (host_job_valid),
      .host_job_tag      (host_job_tag),
      .host_job_error    (host_job_error),
      .host_job_syndrome (host_job_syndrome),
      .seq_job_take      (seq_job_take),
      .host_input_receiving   (host_input_receiving),
      .host_input_full        (host_input_full)
  );

  ajk_host_input_props #(
      .FORMAL(1)
  ) u_props (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_synd_tvalid(s_axis_synd_tvalid),
      .s_axis_synd_tready(s_axis_synd_tready),
      .s_axis_synd_tdata (s_axis_synd_tdata),
      .s_axis_synd_tuser (s_axis_synd_tuser),
      .s_axis_synd_tlast (s_axis_synd_tlast),
      .cfg_enable        (cfg_enable),
      .cfg_rows          (cfg_rows),
      .host_job_valid    (host_job_valid),
      .host_job_tag      (host_job_tag),
      .host_job_error    (host_job_error),
      .host_job_syndrome (host_job_syndrome),
      .seq_job_take      (seq_job_take),
      .host_input_receiving   (host_input_receiving),
      .host_input_full        (host_input_full)
  );

endmodule
