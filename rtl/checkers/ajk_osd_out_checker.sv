// Assertions on commands, the H.e check and result handover of the post-processor's output unit.

module ajk_osd_out_checker #(
    parameter int MAX_ROWS = 144,
    parameter int MAX_COLS = 288
) (
    input logic                clk,
    input logic                rst_n,

    // PORTS
    input logic                seq_out_valid,
    input logic [1:0]          seq_out_kind,
    input logic [7:0]          seq_out_tag,
    input logic                out_cmd_ready,
    input logic                out_done,
    input logic                sweep_valid,
    input logic                out_sweep_take,
    input logic                out_he_clear,
    input logic                out_he_valid,
    input logic [8:0]          out_he_col,
    input logic                out_res_valid,
    input logic [63:0]         out_res_status,
    input logic [MAX_COLS-1:0] out_res_corr,
    input logic                host_res_ready
);

`include "ajk_osd_defs.vh"

    // COMMAND MODEL
    logic       cmd_take;
    logic       cmd_open;      // a command was taken and its out_done has not come
    logic       result_owed;   // out_done came and the result has not moved
    logic       he_open;       // H.e cleared for the command in hand
    logic [1:0] cmd_kind;
    logic [7:0] cmd_tag;
    logic       res_take;

    assign cmd_take = seq_out_valid && out_cmd_ready;
    assign res_take = out_res_valid && host_res_ready;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cmd_open    <= 1'b0;
            result_owed <= 1'b0;
            he_open     <= 1'b0;
            cmd_kind    <= AJK_OSD_CMD_DECODE;
            cmd_tag     <= 8'd0;
        end else begin
            if (cmd_take) begin
                cmd_open <= 1'b1;
                cmd_kind <= seq_out_kind;
                cmd_tag  <= seq_out_tag;
            end else if (out_done) begin
                cmd_open <= 1'b0;
            end

            // the result can move in the cycle of its out_done
            if (res_take) result_owed <= 1'b0;
            else if (out_done) result_owed <= 1'b1;

            if (out_he_clear) he_open <= 1'b1;
            else if (out_done) he_open <= 1'b0;
        end
    end

    // COMMANDS
    a_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid |-> seq_out_kind inside {AJK_OSD_CMD_DECODE, AJK_OSD_CMD_BYPASS,
                                               AJK_OSD_CMD_ERROR})
    else $error("out: command of unknown kind %0d", seq_out_kind);

    a_cmd_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_take |-> !cmd_open && !result_owed)
    else $error("out: command taken before the last result moved");

    a_ready_when_moved :
    assert property (@(posedge clk) disable iff (!rst_n) out_cmd_ready |-> !out_res_valid)
    else $error("out: ready for a command while a result is offered");

    a_done_for_cmd :
    assert property (@(posedge clk) disable iff (!rst_n) out_done |-> cmd_open)
    else $error("out: out_done without a command in hand");

    a_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) out_done |=> !out_done)
    else $error("out: out_done longer than one cycle");

    a_done_offers :
    assert property (@(posedge clk) disable iff (!rst_n) out_done |-> out_res_valid)
    else $error("out: out_done without the result offered");

    // SWEEP AND H.E
    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) out_sweep_take |-> sweep_valid)
    else $error("out: sweep choice taken while not valid");

    a_take_for_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_sweep_take |-> cmd_open && cmd_kind == AJK_OSD_CMD_DECODE && !he_open)
    else $error("out: sweep choice taken outside a decode command");

    a_he_framed :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_he_valid |-> he_open && cmd_open && !out_he_clear)
    else $error("out: H.e column outside a decode command");

    a_he_col_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_he_valid |-> int'(out_he_col) < MAX_COLS)
    else $error("out: H.e column %0d past the column limit", out_he_col);

    // RESULT HANDOVER
    a_res_owed :
    assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |-> result_owed || out_done)
    else $error("out: result offered with no out_done");

    a_res_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && !host_res_ready |=>
            out_res_valid && $stable(out_res_status) && $stable(out_res_corr))
    else $error("out: offered result changed before it was taken");

    // STATUS BEAT
    logic [7:0] status_tag;
    logic       status_solved;
    logic       status_osd;
    logic [2:0] status_error;
    logic [7:0] status_rank;
    logic [8:0] status_resid;
    logic [7:0] status_index;
    logic [15:0] status_cost;

    assign status_tag    = out_res_status[AJK_OSD_RES_TAG_LSB+:8];
    assign status_solved = out_res_status[AJK_OSD_RES_SOLVED];
    assign status_osd    = out_res_status[AJK_OSD_RES_OSD];
    assign status_error  = out_res_status[AJK_OSD_RES_ERR_LSB+:3];
    assign status_rank   = out_res_status[AJK_OSD_RES_RANK_LSB+:8];
    assign status_resid  = out_res_status[AJK_OSD_RES_RESID_LSB+:9];
    assign status_index  = out_res_status[AJK_OSD_RES_INDEX_LSB+:8];
    assign status_cost   = out_res_status[AJK_OSD_RES_COST_LSB+:16];

    a_status_tag :
    assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |-> status_tag == cmd_tag)
    else $error("out: result tag %0d, command tag %0d", status_tag, cmd_tag);

    a_status_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> out_res_status[15:13] == 0 && out_res_status[39:33] == 0)
    else $error("out: unused status bits set");

    a_solved_resid :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && status_osd |-> status_solved == (status_resid == 0) &&
                                        status_error == AJK_OSD_JOB_OK &&
                                        int'(status_resid) <= MAX_ROWS)
    else $error("out: decode result solved %0b with residual %0d", status_solved, status_resid);

    a_decode_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && status_osd |-> $countones(out_res_corr) <= int'(status_rank) + 2)
    else $error("out: correction of weight %0d over rank %0d + 2", $countones(out_res_corr),
                status_rank);

    a_bypass_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && cmd_kind == AJK_OSD_CMD_BYPASS |->
            status_solved && !status_osd && status_error == AJK_OSD_JOB_OK &&
            status_rank == 0 && status_resid == 0 && status_index == 0 && status_cost == 0)
    else $error("out: bypass result with fields set");

    a_error_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && cmd_kind == AJK_OSD_CMD_ERROR |->
            status_error != AJK_OSD_JOB_OK && !status_solved && !status_osd &&
            status_rank == 0 && status_resid == 0 && status_index == 0 && status_cost == 0 &&
            out_res_corr == '0)
    else $error("out: error result with fields other than tag and error set");

    a_decode_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> status_osd == (cmd_kind == AJK_OSD_CMD_DECODE))
    else $error("out: OSD flag disagrees with the command kind");

endmodule

bind ajk_osd_out ajk_osd_out_checker #(
    .MAX_ROWS(MAX_ROWS),
    .MAX_COLS(MAX_COLS)
) u_ajk_osd_out_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_out_valid (seq_out_valid),
    .seq_out_kind  (seq_out_kind),
    .seq_out_tag   (seq_out_tag),
    .out_cmd_ready (out_cmd_ready),
    .out_done      (out_done),
    .sweep_valid   (sweep_valid),
    .out_sweep_take(out_sweep_take),
    .out_he_clear  (out_he_clear),
    .out_he_valid  (out_he_valid),
    .out_he_col    (out_he_col),
    .out_res_valid (out_res_valid),
    .out_res_status(out_res_status),
    .out_res_corr  (out_res_corr),
    .host_res_ready(host_res_ready)
);
