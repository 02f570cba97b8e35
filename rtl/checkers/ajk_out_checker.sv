// Assertions on check framing, job end, result handover and packing of the output unit.

module ajk_out_checker #(
    parameter int LANES              = 121,
    parameter int SOFT_OUTPUT_ENABLE = 1
) (
    input logic                   clk,
    input logic                   rst_n,

    // PORTS
    input logic                   seq_chk_start,
    input logic                   out_chk_done,
    input logic [8:0]             out_chk_resid,
    input logic                   seq_done_valid,
    input logic                   seq_done_aborted,
    input logic [1:0]             seq_done_error,
    input logic                   out_done_ready,
    input logic [8*LANES*17-1:0]  vnu_post,
    input logic [8*LANES*4-1:0]   seq_osc_count,
    input logic                   out_res_valid,
    input logic [63:0]            out_res_status,
    input logic [287:0]           out_res_correction,
    input logic                   host_res_ready,
    input logic                   out_soft_valid,
    input logic [288*16-1:0]      out_soft_record,
    input logic                   host_soft_ready,
    input logic                   out_idle,

    // INTERNALS
    input logic                   out_chk_busy,
    input logic                   out_pack_busy,
    input logic [8:0]             out_resid_last
);

`include "ajk_defs.vh"

    // A check of up to four check words must end within six cycles of its start.
    localparam int CHECK_LAT = 6;
    // Eight packing steps and the handover.
    localparam int PACK_LAT  = AJK_POST_WORDS + 1;

    // CHECK AND JOB MODEL
    logic check_open;     // a check started and has not finished
    logic check_seen;     // a check finished since the last job end
    logic result_owed;    // a job end was taken and its result not yet handed over
    logic done_take;

    assign done_take = seq_done_valid && out_done_ready;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            check_open  <= 1'b0;
            check_seen  <= 1'b0;
            result_owed <= 1'b0;
        end else begin
            if (seq_chk_start) check_open <= 1'b1;
            else if (out_chk_done) check_open <= 1'b0;

            if (done_take) check_seen <= 1'b0;
            else if (out_chk_done) check_seen <= 1'b1;

            if (done_take) result_owed <= 1'b1;
            else if (out_res_valid) result_owed <= 1'b0;
        end
    end

    // CHECK FRAMING
    a_start_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_chk_start |-> (!check_open || out_chk_done) && !out_chk_busy)
    else $error("out: check started while another is in flight");

    a_done_framed :
    assert property (@(posedge clk) disable iff (!rst_n) out_chk_done |-> check_open)
    else $error("out: check done without a check in flight");

    a_check_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_chk_start |-> ##[1:CHECK_LAT] out_chk_done)
    else $error("out: check not done within %0d cycles", CHECK_LAT);

    a_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) out_chk_done |=> !out_chk_done)
    else $error("out: check done longer than one cycle");

    a_resid_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_chk_done |-> int'(out_chk_resid) <= AJK_MAX_ROWS)
    else $error("out: residual weight %0d above the row limit", out_chk_resid);

    // JOB END
    a_end_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n) seq_done_valid |-> out_done_ready)
    else $error("out: job end offered while not ready");

    a_end_after_check :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_error == AJK_JOB_OK |->
            out_chk_done || (check_seen && !check_open))
    else $error("out: decoded job ended without a completed check");

    a_abort_not_converged :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_error == AJK_JOB_OK && seq_done_aborted |-> out_resid_last != 0)
    else $error("out: aborted job ended on a converged estimate");

    a_one_result :
    assert property (@(posedge clk) disable iff (!rst_n) done_take |-> !result_owed)
    else $error("out: job end taken while a result is owed");

    a_result_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) done_take |-> ##[1:PACK_LAT] out_res_valid)
    else $error("out: result not handed over within %0d cycles", PACK_LAT);

    // HANDOVER
    a_res_owed :
    assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |-> result_owed)
    else $error("out: result handed over with no job end");

    a_res_ready :
    assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |-> host_res_ready)
    else $error("out: result handed over while the result buffer is full");

    a_soft_ready :
    assert property (@(posedge clk) disable iff (!rst_n) out_soft_valid |-> host_soft_ready)
    else $error("out: soft record handed over while the soft buffer is full");

    a_soft_with_res :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_soft_valid == (out_res_valid && SOFT_OUTPUT_ENABLE != 0))
    else $error("out: result and soft record not handed over together");

    a_res_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |=> !out_res_valid)
    else $error("out: result valid longer than one cycle");

    // STATUS BEAT
    logic       status_converged;
    logic       status_aborted;
    logic [1:0] status_error;
    logic [7:0] status_iter;
    logic [8:0] status_resid;

    assign status_converged = out_res_status[AJK_RES_CONVERGED];
    assign status_aborted   = out_res_status[AJK_RES_ABORTED];
    assign status_error     = out_res_status[AJK_RES_ERR_LSB+:2];
    assign status_iter      = out_res_status[AJK_RES_ITER_LSB+:8];
    assign status_resid     = out_res_status[AJK_RES_RESID_LSB+:9];

    a_converged_resid :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && status_converged |-> status_resid == 0 && !status_aborted &&
                                              status_error == AJK_JOB_OK)
    else $error("out: converged with residual %0d, aborted %0b, error %0d",
                status_resid, status_aborted, status_error);

    a_resid_converged :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && status_error == AJK_JOB_OK && status_resid == 0 |-> status_converged)
    else $error("out: decoded job with residual 0 not converged");

    a_error_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && status_error != AJK_JOB_OK |->
            !status_converged && status_iter == 0 && status_resid == 0 &&
            out_res_correction == '0 &&
            (SOFT_OUTPUT_ENABLE == 0 || out_soft_record == '0))
    else $error("out: packet error job with a nonzero result");

    a_status_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> out_res_status[15:12] == 0 && out_res_status[63:33] == 0)
    else $error("out: unused status bits set");

    // PACKING SOURCES
    // Posteriors, oscillation counts and the last checked estimate are read
    // over several cycles, so the core must leave them alone until out_idle.
    a_post_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_pack_busy && SOFT_OUTPUT_ENABLE != 0 |-> $stable(vnu_post) && $stable(seq_osc_count))
    else $error("out: posteriors or oscillation counts changed while packing");

    a_estimate_stable :
    assert property (@(posedge clk) disable iff (!rst_n) out_pack_busy |-> !out_chk_done)
    else $error("out: a check finished while packing");

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_idle == !(out_chk_busy || out_pack_busy || out_res_valid))
    else $error("out: idle %0b disagrees with the work in flight", out_idle);

endmodule

bind ajk_out ajk_out_checker #(
    .LANES             (LANES),
    .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE)
) u_ajk_out_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_chk_start     (seq_chk_start),
    .out_chk_done      (out_chk_done),
    .out_chk_resid     (out_chk_resid),
    .seq_done_valid    (seq_done_valid),
    .seq_done_aborted  (seq_done_aborted),
    .seq_done_error    (seq_done_error),
    .out_done_ready    (out_done_ready),
    .vnu_post          (vnu_post),
    .seq_osc_count     (seq_osc_count),
    .out_res_valid     (out_res_valid),
    .out_res_status    (out_res_status),
    .out_res_correction(out_res_correction),
    .host_res_ready    (host_res_ready),
    .out_soft_valid    (out_soft_valid),
    .out_soft_record   (out_soft_record),
    .host_soft_ready   (host_soft_ready),
    .out_idle          (out_idle),
    .out_chk_busy      (out_chk_busy),
    .out_pack_busy     (out_pack_busy),
    .out_resid_last    (out_resid_last)
);
