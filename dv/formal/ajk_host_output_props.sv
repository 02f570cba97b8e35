// Record-to-packet properties of the result and soft streams, for proof and simulation.

module ajk_host_output_props #(
    parameter integer FORMAL             = 0,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CHECK_CONTROL      = 1,
    parameter integer CHECK_DATA         = 3  // 1 result data, 2 soft data, 3 both
) (
    input wire              clk,
    input wire              rst_n,
    input wire [       8:0] cfg_columns,
    input wire              out_res_valid,
    input wire [      63:0] out_res_status,
    input wire [     287:0] out_res_correction,
    input wire              host_res_ready,
    input wire              out_soft_valid,
    input wire [288*16-1:0] out_soft_record,
    input wire              host_soft_ready,
    input wire              m_axis_res_tvalid,
    input wire              m_axis_res_tready,
    input wire [      63:0] m_axis_res_tdata,
    input wire [       7:0] m_axis_res_tuser,
    input wire              m_axis_res_tlast,
    input wire              m_axis_soft_tvalid,
    input wire              m_axis_soft_tready,
    input wire [      63:0] m_axis_soft_tdata,
    input wire [       7:0] m_axis_soft_tuser,
    input wire              m_axis_soft_tlast,
    input wire              host_output_empty,
    input wire [       6:0] check_pick  // beat whose data is compared, free in the proof
);

  `include "ajk_defs.vh"
  `include "ajk_formal_env.svh"

  localparam integer RES_BEATS_MAX = AJK_CORR_BEATS + 1;
  localparam integer COUNT_W = 7;
  localparam [1:0] FREE_WAIT_MAX = 2'd2;
  localparam integer RES_PAD = AJK_CORR_BEATS * AJK_BEAT_W - AJK_MAX_COLUMNS;

  // BEAT PICK
  // Simulation compares a different beat of every record, the proof any beat.
  reg  [COUNT_W-1:0] pick_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_count_q <= {COUNT_W{1'b0}};
    else pick_count_q <= pick_count_q + 1'b1;
  end

  wire [COUNT_W-1:0] pick = (FORMAL != 0) ? check_pick : pick_count_q;

  // HANDOVER
  wire res_handover = out_res_valid && host_res_ready;
  wire soft_handover = out_soft_valid && host_soft_ready;

  wire [COUNT_W-1:0] res_beats = {4'd0, cfg_columns[8:6]} + {6'd0, (cfg_columns[5:0] != 6'd0)} +
                                 7'd1;
  wire [COUNT_W-1:0] soft_beats = cfg_columns[8:2] + {6'd0, (cfg_columns[1:0] != 2'd0)};

  wire [RES_BEATS_MAX*AJK_BEAT_W-1:0] res_image = {{RES_PAD{1'b0}}, out_res_correction,
                                                    out_res_status};

  wire [COUNT_W-1:0] res_pick = (pick < res_beats) ? pick : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] soft_pick = (pick < soft_beats) ? pick : {COUNT_W{1'b0}};

  // SHADOW RESULT PACKET
  wire res_send = m_axis_res_tvalid && m_axis_res_tready;
  wire soft_send = m_axis_soft_tvalid && m_axis_soft_tready;

  reg                  res_held_q;
  reg  [  COUNT_W-1:0] res_beats_q;
  reg  [  COUNT_W-1:0] res_left_q;  // beats still to send
  reg  [  COUNT_W-1:0] res_sent_q;
  reg  [AJK_TAG_W-1:0] res_tag_q;
  reg  [  COUNT_W-1:0] res_pick_q;
  reg  [ AJK_BEAT_W-1:0] res_word_q;
  reg                  res_lost_q;  // a record handed over onto a packet still in the buffer

  wire res_last_send = res_send && (res_left_q == 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_held_q <= 1'b0;
      res_left_q <= {COUNT_W{1'b0}};
      res_sent_q <= {COUNT_W{1'b0}};
      res_lost_q <= 1'b0;
    end else begin
      if (res_handover && res_held_q && !res_last_send) res_lost_q <= 1'b1;
      if (res_handover) begin
        res_held_q <= 1'b1;
        res_left_q <= res_beats;
        res_sent_q <= {COUNT_W{1'b0}};
      end else if (res_send) begin
        res_held_q <= !res_last_send;
        res_left_q <= res_left_q - 1'b1;
        res_sent_q <= res_sent_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (res_handover) begin
      res_beats_q <= res_beats;
      res_tag_q   <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
      res_pick_q  <= res_pick;
      res_word_q  <= res_image[res_pick*AJK_BEAT_W+:AJK_BEAT_W];
    end
  end

  // SHADOW SOFT PACKET
  reg                    soft_held_q;
  reg  [    COUNT_W-1:0] soft_beats_q;
  reg  [    COUNT_W-1:0] soft_left_q;
  reg  [    COUNT_W-1:0] soft_sent_q;
  reg  [  AJK_TAG_W-1:0] soft_tag_q;
  reg  [    COUNT_W-1:0] soft_pick_q;
  reg  [ AJK_BEAT_W-1:0] soft_word_q;
  reg                    soft_lost_q;

  wire soft_last_send = soft_send && (soft_left_q == 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_held_q <= 1'b0;
      soft_left_q <= {COUNT_W{1'b0}};
      soft_sent_q <= {COUNT_W{1'b0}};
      soft_lost_q <= 1'b0;
    end else begin
      if (soft_handover && soft_held_q && !soft_last_send) soft_lost_q <= 1'b1;
      if (soft_handover) begin
        soft_held_q <= 1'b1;
        soft_left_q <= soft_beats;
        soft_sent_q <= {COUNT_W{1'b0}};
      end else if (soft_send) begin
        soft_held_q <= !soft_last_send;
        soft_left_q <= soft_left_q - 1'b1;
        soft_sent_q <= soft_sent_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (soft_handover) begin
      soft_beats_q <= soft_beats;
      soft_tag_q   <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
      soft_pick_q  <= soft_pick;
      soft_word_q  <= out_soft_record[soft_pick*AJK_BEAT_W+:AJK_BEAT_W];
    end
  end

  // READY DELAY
  // A free buffer may show ready up to two cycles late, which costs the core a stall but loses
  // nothing.
  reg [1:0] res_free_wait_q;
  reg [1:0] soft_free_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_free_wait_q  <= 2'd0;
      soft_free_wait_q <= 2'd0;
    end else begin
      res_free_wait_q  <= (!res_held_q && !host_res_ready && res_free_wait_q != 2'd3) ?
          res_free_wait_q + 1'b1 : 2'd0;
      soft_free_wait_q <= (!soft_held_q && !host_soft_ready && soft_free_wait_q != 2'd3) ?
          soft_free_wait_q + 1'b1 : 2'd0;
    end
  end

  // ENVIRONMENT
  // The output unit hands a result and its soft record over together, only into free buffers,
  // with the fields past the last column at 0. The geometry changes only in a commit, which
  // never meets a handover.
  generate
    if (FORMAL != 0) begin : g_init
      reg init_q = 1'b1;

      always @(posedge clk) init_q <= 1'b0;

      always @(*) begin
        if (init_q) assume (!rst_n);
      end
    end
  endgenerate

  reg [AJK_MAX_COLUMNS-1:0] column_mask;
  reg [AJK_MAX_COLUMNS*AJK_SOFT_COL_W-1:0] soft_mask;
  integer column;

  always @(*) begin
    for (column = 0; column < AJK_MAX_COLUMNS; column = column + 1) begin
      column_mask[column] = (column < cfg_columns);
      soft_mask[column*AJK_SOFT_COL_W+:AJK_SOFT_COL_W] = {AJK_SOFT_COL_W{(column < cfg_columns)}};
    end
  end

  `AJK_ENV(env_columns_legal, disable iff (!rst_n) !out_res_valid ||
                              (cfg_columns >= 9'd1 && cfg_columns <= AJK_MAX_COLUMNS[8:0]))
  `AJK_ENV(env_columns_static, disable iff (!rst_n) !(out_res_valid || $past(out_res_valid)) ||
                               cfg_columns == $past(cfg_columns))
  `AJK_ENV(env_res_into_free, disable iff (!rst_n) !out_res_valid || host_res_ready)

  generate
    if (SOFT_OUTPUT_ENABLE != 0) begin : g_env_soft
      `AJK_ENV(env_soft_with_result, disable iff (!rst_n) out_soft_valid == out_res_valid)
      `AJK_ENV(env_soft_into_free, disable iff (!rst_n) !out_soft_valid || host_soft_ready)
    end else begin : g_env_no_soft
      `AJK_ENV(env_soft_absent, disable iff (!rst_n) !out_soft_valid)
    end

    // The fields past the last column matter to the data properties only, and leaving them out
    // of the other proofs keeps their models small.
    if (CHECK_DATA == 1 || CHECK_DATA == 3) begin : g_env_res_clean
      `AJK_ENV(env_correction_clean, disable iff (!rst_n)
               !out_res_valid || (out_res_correction & ~column_mask) == 0)
    end

    if (CHECK_DATA >= 2 && SOFT_OUTPUT_ENABLE != 0) begin : g_env_soft_clean
      `AJK_ENV(env_soft_clean, disable iff (!rst_n)
               !out_soft_valid || (out_soft_record & ~soft_mask) == 0)
    end
  endgenerate

  // PROPERTIES: RESULT STREAM
  generate
    if (CHECK_CONTROL != 0) begin : g_control
      host_output_reset_quiet :
      assert property (@(posedge clk) rst_n ||
          (!m_axis_res_tvalid && !m_axis_soft_tvalid && !host_res_ready && !host_soft_ready));

      host_output_res_free_ready :
      assert property (@(posedge clk) disable iff (!rst_n) res_free_wait_q < FREE_WAIT_MAX);

      host_output_res_no_loss :
      assert property (@(posedge clk) disable iff (!rst_n) !res_lost_q);

      host_output_res_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid == res_held_q);

      host_output_res_tuser :
      assert property (@(posedge clk) disable iff (!rst_n)
          !m_axis_res_tvalid || m_axis_res_tuser == res_tag_q);

      host_output_res_tlast :
      assert property (@(posedge clk) disable iff (!rst_n)
          !m_axis_res_tvalid || m_axis_res_tlast == (res_left_q == 7'd1));

      host_output_empty_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          host_output_empty == (!res_held_q && (SOFT_OUTPUT_ENABLE == 0 || !soft_held_q)));

      host_output_res_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          !$past(m_axis_res_tvalid && !m_axis_res_tready) ||
          (m_axis_res_tvalid && {m_axis_res_tuser, m_axis_res_tlast} ==
           $past({m_axis_res_tuser, m_axis_res_tlast})));

      // PROPERTIES: SOFT STREAM
      if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
        host_output_soft_free_ready :
        assert property (@(posedge clk) disable iff (!rst_n) soft_free_wait_q < FREE_WAIT_MAX);

        host_output_soft_no_loss :
        assert property (@(posedge clk) disable iff (!rst_n) !soft_lost_q);

        host_output_soft_valid_held :
        assert property (@(posedge clk) disable iff (!rst_n) m_axis_soft_tvalid == soft_held_q);

        host_output_soft_tuser :
        assert property (@(posedge clk) disable iff (!rst_n)
            !m_axis_soft_tvalid || m_axis_soft_tuser == soft_tag_q);

        host_output_soft_tlast :
        assert property (@(posedge clk) disable iff (!rst_n)
            !m_axis_soft_tvalid || m_axis_soft_tlast == (soft_left_q == 7'd1));

        host_output_soft_stable :
        assert property (@(posedge clk) disable iff (!rst_n)
            !$past(m_axis_soft_tvalid && !m_axis_soft_tready) ||
            (m_axis_soft_tvalid && {m_axis_soft_tuser, m_axis_soft_tlast} ==
             $past({m_axis_soft_tuser, m_axis_soft_tlast})));
      end else begin : g_no_soft
        host_output_soft_silent :
        assert property (@(posedge clk) disable iff (!rst_n) !m_axis_soft_tvalid);
      end
    end
  endgenerate

  // PROPERTIES: DATA
  // The picked beat of every packet carries the word handed over at its position, and tdata
  // holds under backpressure.
  generate
    if (CHECK_DATA == 1 || CHECK_DATA == 3) begin : g_res_data
      host_output_res_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_axis_res_tvalid && res_sent_q == res_pick_q) || m_axis_res_tdata == res_word_q);

      host_output_res_data_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          !$past(m_axis_res_tvalid && !m_axis_res_tready) ||
          m_axis_res_tdata == $past(m_axis_res_tdata));
    end

    if (CHECK_DATA >= 2 && SOFT_OUTPUT_ENABLE != 0) begin : g_soft_data
      host_output_soft_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_axis_soft_tvalid && soft_sent_q == soft_pick_q) || m_axis_soft_tdata == soft_word_q);

      host_output_soft_data_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          !$past(m_axis_soft_tvalid && !m_axis_soft_tready) ||
          m_axis_soft_tdata == $past(m_axis_soft_tdata));
    end
  endgenerate

  // COVER
  generate
    if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft_cover
      host_output_cover_soft_long :
      cover property (@(posedge clk) disable iff (!rst_n)
          soft_last_send && soft_beats_q > 7'd2 && res_held_q);
    end
  endgenerate

  host_output_cover_res_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_res_tvalid && !m_axis_res_tready && res_left_q == res_beats_q - 7'd1);
  host_output_cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) res_handover && $past(res_last_send));
  host_output_cover_res_six :
  cover property (@(posedge clk) disable iff (!rst_n) res_last_send && res_beats_q == 7'd6);

endmodule
