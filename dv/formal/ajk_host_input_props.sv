// Packet-to-job properties of the syndrome input, for proof and simulation.

module ajk_host_input_props #(
    parameter integer FORMAL = 0
) (
    input wire         clk,
    input wire         rst_n,
    input wire         s_axis_synd_tvalid,
    input wire         s_axis_synd_tready,
    input wire [ 63:0] s_axis_synd_tdata,
    input wire [  7:0] s_axis_synd_tuser,
    input wire         s_axis_synd_tlast,
    input wire         cfg_enable,
    input wire [  7:0] cfg_rows,
    input wire         host_job_valid,
    input wire [  7:0] host_job_tag,
    input wire [  1:0] host_job_error,
    input wire [143:0] host_job_syndrome,
    input wire         seq_job_take,
    input wire         host_input_receiving,
    input wire         host_input_full
);

  `include "ajk_defs.vh"
  `include "ajk_formal_env.svh"

  localparam integer COUNT_W = 3;

  // SHADOW PACKET
  wire                 accept = s_axis_synd_tvalid && s_axis_synd_tready;
  wire                 take = host_job_valid && seq_job_take;

  reg                  packet_open_q;
  reg  [  COUNT_W-1:0] packet_beats_q;  // beats accepted so far, saturating
  reg  [AJK_TAG_W-1:0] packet_tag_q;
  reg  [AJK_MAX_ROWS-1:0] packet_syndrome_q;

  wire [  COUNT_W-1:0] beats_needed = {1'b0, cfg_rows[7:6]} + {2'd0, (cfg_rows[5:0] != 6'd0)};
  wire [  COUNT_W-1:0] beats_done = !packet_open_q ? 3'd1 :
                                    (packet_beats_q == 3'd7) ? 3'd7 : packet_beats_q + 1'b1;
  wire [  COUNT_W-1:0] beat_index = packet_open_q ? packet_beats_q : 3'd0;
  wire [AJK_TAG_W-1:0] tag_now = packet_open_q ? packet_tag_q : s_axis_synd_tuser;

  reg  [AJK_MAX_ROWS-1:0] syndrome_now;

  always @(*) begin
    syndrome_now = packet_open_q ? packet_syndrome_q : {AJK_MAX_ROWS{1'b0}};
    case (beat_index)
      3'd0: syndrome_now[63:0] = s_axis_synd_tdata;
      3'd1: syndrome_now[127:64] = s_axis_synd_tdata;
      3'd2: syndrome_now[143:128] = s_axis_synd_tdata[15:0];
      default: ;
    endcase
  end

  wire [1:0] error_now = (beats_done < beats_needed) ? AJK_JOB_SHORT :
                         (beats_done > beats_needed) ? AJK_JOB_LONG : AJK_JOB_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q  <= 1'b0;
      packet_beats_q <= {COUNT_W{1'b0}};
      packet_tag_q   <= {AJK_TAG_W{1'b0}};
    end else if (accept) begin
      packet_open_q  <= !s_axis_synd_tlast;
      packet_beats_q <= beats_done;
      packet_tag_q   <= tag_now;
    end
  end

  always @(posedge clk) begin
    if (accept) packet_syndrome_q <= syndrome_now;
  end

  // SHADOW JOB BUFFER
  reg                    job_held_q;
  reg [   AJK_TAG_W-1:0] job_tag_q;
  reg [             1:0] job_error_q;
  reg [AJK_MAX_ROWS-1:0] job_syndrome_q;
  reg [   AJK_ROWS_W-1:0] job_rows_q;
  reg                    overrun_q;  // a packet completed over a waiting job

  wire packet_end = accept && s_axis_synd_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_held_q <= 1'b0;
      overrun_q  <= 1'b0;
    end else begin
      if (packet_end && job_held_q && !take) overrun_q <= 1'b1;
      if (packet_end) job_held_q <= 1'b1;
      else if (take) job_held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (packet_end) begin
      job_tag_q      <= tag_now;
      job_error_q    <= error_now;
      job_syndrome_q <= syndrome_now;
      job_rows_q     <= cfg_rows;
    end
  end

  reg [AJK_MAX_ROWS-1:0] row_mask;
  integer row;

  always @(*) begin
    for (row = 0; row < AJK_MAX_ROWS; row = row + 1) begin
      row_mask[row] = (row < job_rows_q);
    end
  end

  // ENVIRONMENT
  // Assumed in the proof and checked in simulation. The configuration is derived from registers
  // that reset with this unit and change only in a commit, which needs the input side idle.
  generate
    if (FORMAL != 0) begin : g_init
      reg init_q = 1'b1;

      always @(posedge clk) init_q <= 1'b0;

      always @(*) begin
        if (init_q) assume (!rst_n);
      end
    end
  endgenerate

  `AJK_ENV(env_enable_reset, rst_n || !cfg_enable)
  `AJK_ENV(env_rows_legal, disable iff (!rst_n) !(cfg_enable || packet_open_q) ||
                           (cfg_rows >= 8'd1 && cfg_rows <= AJK_MAX_ROWS[7:0]))
  `AJK_ENV(env_rows_static, disable iff (!rst_n)
                            !(packet_open_q || job_held_q) || cfg_rows == $past(cfg_rows))
  `AJK_ENV(env_take_valid, disable iff (!rst_n) !seq_job_take || host_job_valid)

  // PROPERTIES
  host_input_reset_quiet :
  assert property (@(posedge clk) rst_n || (!s_axis_synd_tready && !host_job_valid));

  host_input_first_beat_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(accept && !packet_open_q) || (cfg_enable && !job_held_q));

  host_input_started_packet_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !packet_open_q || s_axis_synd_tready);

  host_input_receiving_state :
  assert property (@(posedge clk) disable iff (!rst_n) host_input_receiving == packet_open_q);

  host_input_full_state :
  assert property (@(posedge clk) disable iff (!rst_n) host_input_full == job_held_q);

  host_input_one_job_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n) host_job_valid == job_held_q);

  host_input_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun_q);

  host_input_job_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_job_valid || host_job_tag == job_tag_q);

  host_input_job_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_job_valid || host_job_error == job_error_q);

  host_input_job_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(host_job_valid && job_error_q == AJK_JOB_OK) ||
      ((host_job_syndrome & row_mask) == (job_syndrome_q & row_mask)));

  // COVER
  host_input_cover_short :
  cover property (@(posedge clk) disable iff (!rst_n) take && host_job_error == AJK_JOB_SHORT);
  host_input_cover_long :
  cover property (@(posedge clk) disable iff (!rst_n) take && host_job_error == AJK_JOB_LONG);
  host_input_cover_three_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && host_job_error == AJK_JOB_OK && cfg_rows > 8'd128);
  host_input_cover_enable_drop :
  cover property (@(posedge clk) disable iff (!rst_n) packet_open_q && !cfg_enable && accept);

endmodule
