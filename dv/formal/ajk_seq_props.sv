// Job, drain, check and progress properties of the sequencer, for proof and simulation.

module ajk_seq_props #(
    parameter integer FORMAL         = 0,
    parameter integer ACC_BOUND      = 16,  // drain-flagged beat to vnu_acc_last
    parameter integer CHECK_BOUND    = 8,   // seq_chk_start to out_chk_done
    parameter integer READY_BOUND    = 8,   // longest run of out_done_ready or out_idle at 0
    parameter integer STALL_BOUND    = 32,  // cycles in a job with nothing issued or awaited
    parameter integer JOB_WATCHDOG   = 1000000,  // seq_job_take to seq_done_valid, simulation
    parameter integer CHECK_SAFETY   = 1,
    parameter integer CHECK_PROGRESS = 3,  // 1 idle wait, 2 beats an iteration, 3 both
    parameter integer COVER_HOLD     = 1   // cover a drain that ends while a check is open
) (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] cfg_iter_cap,
    input wire       cfg_layered,
    input wire       cfg_fold2,
    input wire [15:0] cfg_row_weight,
    input wire [3:0] cfg_row_plain,
    input wire [4:0] cfg_cpass_count,
    input wire [31:0] cfg_cpass_row1,
    input wire [31:0] cfg_cpass_row2,
    input wire       host_job_valid,
    input wire [7:0] host_job_tag,
    input wire [1:0] host_job_error,
    input wire       seq_job_take,
    input wire       seq_busy,
    input wire       host_abort_valid,
    input wire [7:0] host_abort_tag,
    input wire       seq_rd_valid,
    input wire [35:0] seq_rd_tag,
    input wire       seq_job_start,
    input wire       vnu_acc_last,
    input wire       seq_chk_start,
    input wire       out_chk_done,
    input wire [8:0] out_chk_resid,
    input wire       seq_done_valid,
    input wire [7:0] seq_done_tag,
    input wire [7:0] seq_done_iter,
    input wire       seq_done_aborted,
    input wire [1:0] seq_done_error,
    input wire       out_done_ready,
    input wire       out_idle,
    input wire       msg_idle,
    input wire       cnu_idle,
    input wire       clu_idle,
    input wire       vnu_idle
);

  `include "ajk_defs.vh"
  `include "ajk_formal_env.svh"

  localparam integer AGE_W = (FORMAL != 0) ? 8 : $clog2(JOB_WATCHDOG + 1) + 1;
  localparam integer COUNT_W = 9;

  // SHADOW JOB
  wire take = seq_job_take;
  wire done = seq_done_valid;
  wire drain_beat = seq_rd_valid && seq_rd_tag[AJK_TAG_PASS_LAST];
  wire all_idle = msg_idle && cnu_idle && clu_idle && vnu_idle;

  reg                   core_held_q;
  reg [  AJK_TAG_W-1:0] core_tag_q;
  reg [            1:0] core_error_q;
  reg [      AGE_W-1:0] core_age_q;
  reg [    COUNT_W-1:0] checks_started_q;
  reg [    COUNT_W-1:0] checks_done_q;
  reg                   converged_q;  // a check of this job found residual 0
  reg                   last_resid_zero_q;
  reg                   abort_seen_q;  // a matching abort met the job, same cycle as a check included
  reg                   abort_pending_q;  // a matching abort was taken before any check now ending
  reg                   abort_hit_q;  // a check completed after the abort was pending
  reg                   abort_hit_resid_q;  // that check had a nonzero residual

  wire final_checked;
  wire abort_match_held = host_abort_valid && core_held_q && (host_abort_tag == core_tag_q);
  wire abort_match_take = host_abort_valid && take && (host_abort_tag == host_job_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_held_q       <= 1'b0;
      core_tag_q        <= {AJK_TAG_W{1'b0}};
      core_error_q      <= 2'd0;
      core_age_q        <= {AGE_W{1'b0}};
      checks_started_q  <= {COUNT_W{1'b0}};
      checks_done_q     <= {COUNT_W{1'b0}};
      converged_q       <= 1'b0;
      last_resid_zero_q <= 1'b0;
      abort_seen_q      <= 1'b0;
      abort_pending_q   <= 1'b0;
      abort_hit_q       <= 1'b0;
      abort_hit_resid_q <= 1'b0;
    end else if (take) begin
      core_held_q       <= 1'b1;
      core_tag_q        <= host_job_tag;
      core_error_q      <= host_job_error;
      core_age_q        <= {AGE_W{1'b0}};
      checks_started_q  <= {COUNT_W{1'b0}};
      checks_done_q     <= {COUNT_W{1'b0}};
      converged_q       <= 1'b0;
      last_resid_zero_q <= 1'b0;
      abort_seen_q      <= abort_match_take;
      abort_pending_q   <= 1'b0;
      abort_hit_q       <= 1'b0;
      abort_hit_resid_q <= 1'b0;
    end else if (done) begin
      core_held_q     <= 1'b0;
      abort_seen_q    <= 1'b0;
      abort_pending_q <= 1'b0;
      abort_hit_q     <= 1'b0;
    end else if (core_held_q) begin
      if (core_age_q != {AGE_W{1'b1}}) core_age_q <= core_age_q + 1'b1;
      if (seq_chk_start) checks_started_q <= checks_started_q + 1'b1;
      if (out_chk_done) begin
        checks_done_q     <= checks_done_q + 1'b1;
        last_resid_zero_q <= (out_chk_resid == 9'd0);
        if (out_chk_resid == 9'd0) converged_q <= 1'b1;
        if (abort_pending_q && !abort_hit_q) begin
          abort_hit_q       <= 1'b1;
          abort_hit_resid_q <= (out_chk_resid != 9'd0);
        end
      end
      if (abort_match_held) abort_seen_q <= 1'b1;
      // Once the final check has completed the job takes no abort.
      if (abort_match_held && !final_checked) abort_pending_q <= 1'b1;
    end
  end

  assign final_checked = converged_q || (checks_done_q == {1'b0, cfg_iter_cap} + 1'b1);

  // SHADOW DRAIN AND CHECK
  reg             drain_open_q;
  reg [AGE_W-1:0] drain_age_q;
  reg             check_open_q;
  reg [AGE_W-1:0] check_age_q;
  reg [AGE_W-1:0] not_ready_age_q;
  reg [AGE_W-1:0] out_busy_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open_q    <= 1'b0;
      drain_age_q     <= {AGE_W{1'b0}};
      check_open_q    <= 1'b0;
      check_age_q     <= {AGE_W{1'b0}};
      not_ready_age_q <= {AGE_W{1'b0}};
      out_busy_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (drain_beat) drain_open_q <= 1'b1;
      else if (vnu_acc_last) drain_open_q <= 1'b0;
      drain_age_q <= (drain_open_q && !vnu_acc_last && drain_age_q != {AGE_W{1'b1}}) ?
          drain_age_q + 1'b1 : {AGE_W{1'b0}};

      if (seq_chk_start) check_open_q <= 1'b1;
      else if (out_chk_done) check_open_q <= 1'b0;
      check_age_q <= (check_open_q && !out_chk_done && check_age_q != {AGE_W{1'b1}}) ?
          check_age_q + 1'b1 : {AGE_W{1'b0}};

      not_ready_age_q <= (!out_done_ready && not_ready_age_q != {AGE_W{1'b1}}) ?
          not_ready_age_q + 1'b1 : {AGE_W{1'b0}};
      out_busy_age_q <= (!out_idle && out_busy_age_q != {AGE_W{1'b1}}) ?
          out_busy_age_q + 1'b1 : {AGE_W{1'b0}};
    end
  end

  // ENVIRONMENT
  // The host holds an offered job until it is taken, the configuration changes only while the
  // core is empty, and the pipeline answers only beats and checks that were issued.
  generate
    if (FORMAL != 0) begin : g_init
      reg init_q = 1'b1;

      always @(posedge clk) init_q <= 1'b0;

      always @(*) begin
        if (init_q) assume (!rst_n);
      end
    end
  endgenerate

  `AJK_ENV(env_job_reset, rst_n || (!host_job_valid && !host_abort_valid))
  `AJK_ENV(env_job_held, disable iff (!rst_n)
           !$past(host_job_valid && !seq_job_take) ||
           (host_job_valid && host_job_tag == $past(host_job_tag) &&
            host_job_error == $past(host_job_error)))
  `AJK_ENV(env_config_static, disable iff (!rst_n)
           !core_held_q || {cfg_iter_cap, cfg_layered} == $past({cfg_iter_cap, cfg_layered}))
  `AJK_ENV(env_acc_after_drain, disable iff (!rst_n) !vnu_acc_last || drain_open_q)
  `AJK_ENV(env_check_after_start, disable iff (!rst_n) !out_chk_done || check_open_q)
  `AJK_ENV(env_busy_in_drain, disable iff (!rst_n) !(drain_open_q && !vnu_acc_last) || !all_idle)

  // Response bounds, assumed for the progress proof only. Output backpressure in simulation
  // can hold out_done_ready low for longer than any bound.
  generate
    if (FORMAL != 0) begin : g_bounds
      env_acc_bound :
      assume property (@(posedge clk) drain_age_q < ACC_BOUND[AGE_W-1:0]);
      env_check_bound :
      assume property (@(posedge clk) check_age_q < CHECK_BOUND[AGE_W-1:0]);
      env_ready_bound :
      assume property (@(posedge clk) not_ready_age_q < READY_BOUND[AGE_W-1:0]);
      env_out_idle_bound :
      assume property (@(posedge clk) out_busy_age_q < READY_BOUND[AGE_W-1:0]);
    end
  endgenerate

  generate
    if (CHECK_SAFETY != 0) begin : g_safety
    // PROPERTIES: JOBS
    seq_reset_quiet :
    assert property (@(posedge clk)
        rst_n || (!seq_job_take && !seq_busy && !seq_rd_valid && !seq_done_valid));

    seq_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n) !take || host_job_valid);

    seq_take_out_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !take || out_idle);

    seq_take_core_free :
    assert property (@(posedge clk) disable iff (!rst_n) !take || !core_held_q || done);

    seq_busy_state :
    assert property (@(posedge clk) disable iff (!rst_n) seq_busy == core_held_q);

    seq_done_held :
    assert property (@(posedge clk) disable iff (!rst_n) !done || core_held_q);

    seq_done_tag_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !done || (seq_done_tag == core_tag_q && seq_done_error == core_error_q));

    seq_done_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !done || out_done_ready);

    seq_done_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        !done || (all_idle && !seq_rd_valid && !(drain_open_q && !vnu_acc_last) &&
                  !(check_open_q && !out_chk_done)));

    // PROPERTIES: DRAIN
    seq_read_in_decoded_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_rd_valid || (core_held_q && core_error_q == AJK_JOB_OK));

    seq_read_not_draining :
    assert property (@(posedge clk) disable iff (!rst_n) !seq_rd_valid || !drain_open_q);

    // PROPERTIES: CHECKS
    seq_check_one_at_a_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_chk_start || !check_open_q || out_chk_done);

    seq_check_in_decoded_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_chk_start || (core_held_q && core_error_q == AJK_JOB_OK && !done));

    seq_check_within_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_chk_start || (checks_started_q <= {1'b0, cfg_iter_cap} && !converged_q));

    seq_check_stops_after_abort :
    assert property (@(posedge clk) disable iff (!rst_n) !seq_chk_start || !abort_hit_q);

    // PROPERTIES: JOB END
    seq_done_error_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(done && core_error_q != AJK_JOB_OK) ||
        (seq_done_iter == 8'd0 && !seq_done_aborted && checks_done_q == 0));

    seq_done_checked :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(done && core_error_q == AJK_JOB_OK) ||
        (checks_done_q != 0 && {1'b0, seq_done_iter} == checks_done_q - 1'b1));

    seq_done_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(done && core_error_q == AJK_JOB_OK) ||
        (last_resid_zero_q ? !seq_done_aborted :
         seq_done_aborted ? abort_hit_q :
         checks_done_q == {1'b0, cfg_iter_cap} + 1'b1));

    seq_done_aborted_requested :
    assert property (@(posedge clk) disable iff (!rst_n) !(done && seq_done_aborted) || abort_seen_q);

    seq_abort_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(done && abort_hit_q) || (seq_done_aborted == abort_hit_resid_q));
    end
  endgenerate

  // PROPERTIES: PROGRESS
  // A job ends in bounded time because no iteration issues more beats than its passes hold,
  // no more than ITER_CAP + 1 checks run, and the sequencer never waits without a beat, a drain,
  // a check or a busy pipeline to wait for. With the response bounds of the environment this
  // gives at most B + C·CHECK_BOUND + B·ACC_BOUND + (2B + C + 1)·STALL_BOUND cycles, where
  // B = (ITER_CAP + 2)·beats_per_iteration and C = ITER_CAP + 1.
  reg [11:0] pass_beats;
  integer row;
  integer pass;

  always @(*) begin
    pass_beats = 12'd0;
    for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin
      if (cfg_row_plain[row]) pass_beats = pass_beats + {8'd0, cfg_row_weight[row*4+:4]};
    end
    for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin
      if (pass < cfg_cpass_count) begin
        pass_beats = pass_beats + {7'd0, cfg_row_weight[cfg_cpass_row1[pass*2+:2]*4+:4], 1'b0};
        if (cfg_cpass_row2[pass*2+:2] != cfg_cpass_row1[pass*2+:2]) begin
          pass_beats = pass_beats + {7'd0, cfg_row_weight[cfg_cpass_row2[pass*2+:2]*4+:4], 1'b0};
        end
      end
    end
  end

  wire [12:0] beats_per_iteration = cfg_fold2 ? {pass_beats, 1'b0} : {1'b0, pass_beats};

  // A short counter in the proof, which saturates far above the pass sizes it is run with.
  localparam integer BEAT_COUNT_W = (FORMAL != 0) ? 5 : 13;

  reg  [BEAT_COUNT_W-1:0] beats_since_check_q;
  reg  [ 7:0] stall_age_q;

  // Simulation also lets output backpressure excuse a wait. The proof bounds it instead.
  wire output_wait = (FORMAL == 0) && (!out_done_ready || !out_idle);
  wire stalled = core_held_q && !seq_rd_valid && !drain_open_q && !check_open_q && all_idle &&
                 !done && !output_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_since_check_q <= {BEAT_COUNT_W{1'b0}};
      stall_age_q         <= 8'd0;
    end else begin
      if (take || seq_chk_start) beats_since_check_q <= {BEAT_COUNT_W{1'b0}};
      else if (seq_rd_valid && beats_since_check_q != {BEAT_COUNT_W{1'b1}})
        beats_since_check_q <= beats_since_check_q + 1'b1;
      stall_age_q <= (stalled && stall_age_q != 8'hff) ? stall_age_q + 1'b1 : 8'd0;
    end
  end

  generate
    if (CHECK_PROGRESS == 1 || CHECK_PROGRESS == 3) begin : g_progress_wait
      seq_no_idle_wait :
      assert property (@(posedge clk) disable iff (!rst_n) stall_age_q < STALL_BOUND[7:0]);
    end

    if (CHECK_PROGRESS >= 2) begin : g_progress_beats
      seq_beats_per_iteration :
      assert property (@(posedge clk) disable iff (!rst_n)
          !seq_rd_valid ||
          {{(13 - BEAT_COUNT_W) {1'b0}}, beats_since_check_q} < beats_per_iteration);
    end

    // A plain time limit in simulation, where output backpressure has no bound.
    if (FORMAL == 0) begin : g_watchdog
      seq_job_watchdog :
      assert property (@(posedge clk) disable iff (!rst_n)
          !core_held_q || core_age_q < JOB_WATCHDOG[AGE_W-1:0]);
    end
  endgenerate

  // COVER
  seq_cover_converged :
  cover property (@(posedge clk) disable iff (!rst_n) done && seq_done_iter == 8'd1 && !seq_done_aborted);
  seq_cover_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && cfg_iter_cap == 8'd2 && seq_done_iter == 8'd2 && !last_resid_zero_q);
  seq_cover_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) done && seq_done_aborted);
  seq_cover_layered :
  cover property (@(posedge clk) disable iff (!rst_n) done && cfg_layered && seq_done_iter != 8'd0);
  generate
    if (COVER_HOLD != 0) begin : g_cover_hold
      seq_cover_drain_during_check :
      cover property (@(posedge clk) disable iff (!rst_n)
          vnu_acc_last && check_open_q && !out_chk_done && !cfg_layered);
    end
  endgenerate
  seq_cover_error_job :
  cover property (@(posedge clk) disable iff (!rst_n) done && seq_done_error != AJK_JOB_OK);

endmodule
