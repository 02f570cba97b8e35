// Ownership and accumulation properties of the variable unit, for proof.

module ajk_vnu_props #(
    parameter integer FORMAL     = 0,
    parameter integer LANES      = 2,
    parameter integer POST_WORDS = 2,
    parameter integer CHECK_DATA = 0   // 0 ownership, 1 posterior values
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [                   79:0] cfg_prior,
    input wire [                    3:0] cfg_block_cols,
    input wire                           cfg_fold2,
    input wire [                    6:0] cfg_lane_count,
    input wire [                    3:0] cfg_damping,
    input wire                           cfg_layered,
    input wire                           seq_rd_valid,
    input wire [                    2:0] seq_rd_post_word,
    input wire [           LANES*17-1:0] vnu_rd_post,
    input wire                           cnu_em_valid,
    input wire [                    2:0] cnu_em_post_word,
    input wire                           clu_em_valid,
    input wire [                    2:0] clu_em_post_word,
    input wire [           LANES*13-1:0] msg_sh_delta,
    input wire                           seq_job_start,
    input wire                           seq_flood_swap,
    input wire                           seq_layer_end,
    input wire                           vnu_layer_end_apply,
    input wire                           vnu_valid_shift,
    input wire                           vnu_forward_shift,
    input wire [         POST_WORDS-1:0] vnu_owner,
    input wire [         POST_WORDS-1:0] vnu_touched,
    input wire [POST_WORDS*LANES*17-1:0] vnu_array0,
    input wire [POST_WORDS*LANES*17-1:0] vnu_array1,
    input wire [       2*POST_WORDS-1:0] vnu_write_shift,
    input wire                           vnu_read_from_lambda,
    input wire                           vnu_read_from_array1,
    input wire [         8*LANES*17-1:0] vnu_post
);

  `include "ajk_formal_env.svh"

  localparam integer WORDS = POST_WORDS;
  localparam integer POST_W = 17;
  localparam integer DELTA_W = 13;
  localparam integer WORD_W = LANES * POST_W;

  genvar word;
  genvar lane;

  // PRIORS
  wire [WORDS*WORD_W-1:0] lambda;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_lambda
      wire [2:0] column = cfg_fold2 ? (word >> 1) : word;
      wire [9:0] prior = cfg_prior[column*10+:10];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign lambda[(word*LANES+lane)*POST_W+:POST_W] =
            ({1'b0, column} < cfg_block_cols && lane < cfg_lane_count) ?
            {{(POST_W - 10) {prior[9]}}, prior} : {POST_W{1'b0}};
      end
    end
  endgenerate

  // EMIT HISTORY
  // Beats are accumulated four cycles after their emit.
  wire       emit_valid = cnu_em_valid || clu_em_valid;
  wire [2:0] emit_word = clu_em_valid ? clu_em_post_word : cnu_em_post_word;
  wire       any_pulse = seq_job_start || seq_flood_swap || seq_layer_end;
  reg  [3:0] emit_valid_q;
  reg  [2:0] emit_word_q0;
  reg  [2:0] emit_word_q1;
  reg  [2:0] emit_word_q2;
  reg  [2:0] emit_word_q3;
  reg        pulse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 4'd0;
      pulse_q      <= 1'b0;
    end else begin
      emit_valid_q <= {emit_valid_q[2:0], emit_valid};
      pulse_q      <= any_pulse;
    end
  end

  always @(posedge clk) begin
    emit_word_q0 <= emit_word;
    emit_word_q1 <= emit_word_q0;
    emit_word_q2 <= emit_word_q1;
    emit_word_q3 <= emit_word_q2;
  end

  wire       model_acc = emit_valid_q[3];
  wire [2:0] model_acc_word = emit_word_q3;

  // ENVIRONMENT
  // The pulse rules of the sequencer and the variable unit, the configuration
  // of a job, and word indices inside the reduced arrays.
  generate
    if (FORMAL != 0) begin : g_init
      reg init_q = 1'b1;

      always @(posedge clk) init_q <= 1'b0;

      always @(*) begin
        if (init_q) assume (!rst_n);
      end
    end
  endgenerate

  `AJK_ENV(env_reset_quiet, rst_n || (!emit_valid && !any_pulse && !seq_rd_valid))
  `AJK_ENV(env_one_source, !(cnu_em_valid && clu_em_valid))
  `AJK_ENV(
      env_one_pulse,
      !(seq_job_start && seq_flood_swap) && !(seq_job_start && seq_layer_end) && !(seq_flood_swap && seq_layer_end))
  `AJK_ENV(env_pulses_apart, disable iff (!rst_n) !(any_pulse && pulse_q))
  `AJK_ENV(env_pulse_clear, disable iff (!rst_n) !any_pulse || (emit_valid_q[3:1] == 3'd0))
  `AJK_ENV(env_swap_flooding, !seq_flood_swap || !cfg_layered)
  `AJK_ENV(env_layer_end_layered, !seq_layer_end || cfg_layered)
  `AJK_ENV(
      env_config_static,
      disable iff (!rst_n) {cfg_prior, cfg_block_cols, cfg_fold2, cfg_lane_count, cfg_damping, cfg_layered} == $past
      ({cfg_prior, cfg_block_cols, cfg_fold2, cfg_lane_count, cfg_damping, cfg_layered}))
  `AJK_ENV(env_emit_word, !emit_valid || ({29'd0, emit_word} < WORDS))
  `AJK_ENV(env_read_word, !seq_rd_valid || ({29'd0, seq_rd_post_word} < WORDS))

  // OWNERSHIP MODEL
  // The schedule's view of every word: the array that owns it, whether it was
  // accumulated since the last pulse, and whether it still holds its prior.
  reg                        model_live;
  reg     [       WORDS-1:0] model_owner;
  reg     [       WORDS-1:0] model_owner_q;
  reg     [       WORDS-1:0] model_touched;
  reg     [       WORDS-1:0] model_fresh;
  reg     [WORDS*WORD_W-1:0] model_current;
  reg     [WORDS*WORD_W-1:0] model_next;
  reg                        layer_forward_q;  // a forwarded accumulation in this layer

  reg     [       WORDS-1:0] view_owner;
  reg     [       WORDS-1:0] view_fresh;
  reg     [WORDS*WORD_W-1:0] view_current;
  integer                    index;

  always @(*) begin
    view_owner   = model_owner;
    view_fresh   = model_fresh;
    view_current = model_current;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (seq_job_start) begin
        view_owner[index] = 1'b0;
        view_fresh[index] = 1'b1;
        view_current[index*WORD_W+:WORD_W] = lambda[index*WORD_W+:WORD_W];
      end else if (seq_flood_swap) begin
        view_owner[index] = !model_owner[index];
        view_fresh[index] = !model_touched[index];
        view_current[index*WORD_W+:WORD_W] = model_touched[index] ?
            model_next[index*WORD_W+:WORD_W] : lambda[index*WORD_W+:WORD_W];
      end else if (seq_layer_end && model_touched[index]) begin
        view_owner[index] = !model_owner[index];
        view_fresh[index] = 1'b0;
        view_current[index*WORD_W+:WORD_W] = model_next[index*WORD_W+:WORD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_live      <= 1'b0;
      model_owner     <= {WORDS{1'b0}};
      model_owner_q   <= {WORDS{1'b0}};
      model_touched   <= {WORDS{1'b0}};
      model_fresh     <= {WORDS{1'b0}};
      layer_forward_q <= 1'b0;
    end else begin
      model_owner_q <= model_owner;
      model_owner   <= view_owner;
      model_fresh   <= view_fresh;
      if (seq_job_start) model_live <= 1'b1;
      if (any_pulse) begin
        model_touched <= {WORDS{1'b0}};
      end else if (model_acc) begin
        model_touched <= model_touched | ({{(WORDS - 1) {1'b0}}, 1'b1} << model_acc_word);
      end
      if (any_pulse) layer_forward_q <= 1'b0;
      else if (vnu_valid_shift && vnu_forward_shift) layer_forward_q <= 1'b1;
    end
  end

  // The sum of a beat is its word's base plus the delta shifted back by the
  // message unit, lane by lane.
  reg     [WORD_W-1:0] acc_base;
  reg     [WORD_W-1:0] acc_total;
  integer              lane_index;

  always @(*) begin
    acc_base  = {WORD_W{1'b0}};
    acc_total = {WORD_W{1'b0}};
    for (index = 0; index < WORDS; index = index + 1) begin
      if (model_acc_word == index) begin
        acc_base = model_touched[index] ? model_next[index*WORD_W+:WORD_W] :
                   cfg_layered ? model_current[index*WORD_W+:WORD_W] : lambda[index*WORD_W+:WORD_W];
      end
    end
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      acc_total[lane_index*POST_W+:POST_W] = acc_base[lane_index*POST_W+:POST_W] +
          {{(POST_W - DELTA_W) {msg_sh_delta[lane_index*DELTA_W+DELTA_W-1]}},
           msg_sh_delta[lane_index*DELTA_W+:DELTA_W]};
    end
  end

  always @(posedge clk) begin
    model_current <= view_current;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (model_acc && model_acc_word == index) begin
        model_next[index*WORD_W+:WORD_W] <= acc_total;
      end
    end
  end

  // READ CHECK
  reg [WORD_W-1:0] read_expect;
  reg              read_owner;
  reg              read_fresh;
  reg              read_touched;

  always @(*) begin
    read_expect  = {WORD_W{1'b0}};
    read_owner   = 1'b0;
    read_fresh   = 1'b0;
    read_touched = 1'b0;
    for (index = 0; index < WORDS; index = index + 1) begin
      if (seq_rd_post_word == index) begin
        read_expect  = view_current[index*WORD_W+:WORD_W];
        read_owner   = view_owner[index];
        read_fresh   = view_fresh[index];
        read_touched = model_touched[index] && !any_pulse;
      end
    end
  end

  wire read_checked = model_live && seq_rd_valid;
  wire read_source_ok = vnu_read_from_lambda ? read_fresh : (vnu_read_from_array1 == read_owner);

  reg read_checked_q;
  reg [WORD_W-1:0] read_expect_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_checked_q <= 1'b0;
    end else begin
      read_checked_q <= read_checked;
    end
  end

  always @(posedge clk) begin
    read_expect_q <= read_expect;
  end

  // In the cycle after a pulse the unit applies it while the model already
  // holds the state after it, so the arrays are compared in every other cycle.
  wire settled = !pulse_q;

  // The word each array holds for the schedule's next posterior
  reg [WORDS*WORD_W-1:0] design_next;

  always @(*) begin
    for (index = 0; index < WORDS; index = index + 1) begin
      design_next[index*WORD_W+:WORD_W] = vnu_owner[index] ? vnu_array0[index*WORD_W+:WORD_W] :
                                                             vnu_array1[index*WORD_W+:WORD_W];
    end
  end

  reg next_match;

  always @(*) begin
    next_match = (vnu_touched == model_touched);
    for (index = 0; index < WORDS; index = index + 1) begin
      if (model_touched[index] &&
          design_next[index*WORD_W+:WORD_W] != model_next[index*WORD_W+:WORD_W]) begin
        next_match = 1'b0;
      end
    end
  end

  // PROPERTIES
  generate
    if (CHECK_DATA == 0) begin : g_ownership
      vnu_layered_read_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(read_checked && cfg_layered) || read_source_ok);

      vnu_flooding_read_current :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(read_checked && !cfg_layered) || read_source_ok);

      vnu_acc_other_array :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(model_live && vnu_valid_shift) ||
          ((vnu_write_shift & {model_owner, ~model_owner}) == {(2 * WORDS) {1'b0}}));

      vnu_owner_flip :
      assert property (@(posedge clk) disable iff (!rst_n) !model_live || (vnu_owner == model_owner_q));
    end else begin : g_values
      vnu_read_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          !read_checked_q || (vnu_rd_post == read_expect_q));

      vnu_current_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(model_live && settled) || (vnu_post[WORDS*WORD_W-1:0] == model_current));

      // Accumulated words of the running layer or iteration, as the model
      // has them. This strengthens the induction.
      vnu_next_value :
      assert property (@(posedge clk) disable iff (!rst_n) !(model_live && settled) || next_match);
    end
  endgenerate

  // COVER
  vnu_cover_layer_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
      model_live && cfg_layered && seq_layer_end && layer_forward_q);

  vnu_cover_owner_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      model_live && cfg_layered && vnu_layer_end_apply && (vnu_owner != model_owner));

  vnu_cover_read_in_layer :
  cover property (@(posedge clk) disable iff (!rst_n) read_checked && cfg_layered && read_touched);

  vnu_cover_flooding_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_checked && !cfg_layered && !vnu_read_from_lambda && !read_fresh);

endmodule
