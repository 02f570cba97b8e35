// Assertions bound into the top level on the beats that return as accumulations.

module ajk_beat_checker #(
    parameter integer CLU_ENGINES = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_rd_valid,
    input logic [35:0] seq_rd_tag,
    input logic        msg_sh_valid,
    input logic        msg_idle,
    input logic        cnu_idle,
    input logic        clu_idle,
    input logic        vnu_idle
);

`include "ajk_defs.vh"

    localparam integer COUNT_W = 8;

    // SUPPORTED ENGINE COUNTS
    if (CLU_ENGINES < 1 || CLU_ENGINES > AJK_MAX_ENGINES) begin : g_engines_out_of_range
        $error("CLU_ENGINES = %0d, supported values are 1 to %0d", CLU_ENGINES, AJK_MAX_ENGINES);
    end

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // BEATS IN FLIGHT
    // Collect beats of a cluster pass return nothing. Every plain and emit beat
    // returns exactly one shifted sum, so the two counts are kept as their
    // difference.
    wire                counted = seq_rd_valid && (seq_rd_tag[AJK_TAG_KIND_LSB+:2] != AJK_KIND_COLLECT);
    wire                drained = msg_idle && cnu_idle && clu_idle && vnu_idle && !seq_rd_valid;
    logic [COUNT_W-1:0] in_flight;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_flight <= '0;
        end else begin
            in_flight <= in_flight + COUNT_W'(counted) - COUNT_W'(msg_sh_valid);
        end
    end

    // CONTROL KNOWN
    a_control_known :
    assert property (!$isunknown(
        {seq_rd_valid, msg_sh_valid, msg_idle, cnu_idle, clu_idle, vnu_idle}
    ));

    a_kind_known :
    assert property (seq_rd_valid |-> !$isunknown(seq_rd_tag[AJK_TAG_KIND_LSB+:2]));

    // NOTHING DUPLICATED
    a_sum_has_beat :
    assert property (msg_sh_valid |-> (in_flight != '0));

    a_count_bounded :
    assert property ((counted && !msg_sh_valid) |-> (in_flight != '1));

    // NOTHING LOST
    a_drained_balanced :
    assert property (drained |-> (in_flight == '0));

    c_drained_after_sum :
    cover property (drained && $past(msg_sh_valid));

endmodule

bind ajk_top ajk_beat_checker #(
    .CLU_ENGINES(CLU_ENGINES)
) u_beat_checker (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .seq_rd_valid(seq_rd_valid),
    .seq_rd_tag  (seq_rd_tag),
    .msg_sh_valid(msg_sh_valid),
    .msg_idle    (msg_idle),
    .cnu_idle    (cnu_idle),
    .clu_idle    (clu_idle),
    .vnu_idle    (vnu_idle)
);
