// Assertions on pairing, FIFO pops, commands and the busy window of the post-processor sequencer.

module ajk_osd_seq_checker #(
    parameter int MAX_ROWS = 144
) (
    input logic                clk,
    input logic                rst_n,

    // PORTS
    input logic                cfg_enable,
    input logic                cfg_force,
    input logic                host_flush,
    input logic                host_synd_receiving,
    input logic                host_soft_receiving,
    input logic [2:0]          host_fifo_count,
    input logic [31:0]         host_fifo_tag,
    input logic                seq_fifo_pop,
    input logic [1:0]          order_rec_count,
    input logic                order_rec_valid,
    input logic [7:0]          order_rec_tag,
    input logic                seq_rec_issue,
    input logic                seq_rec_release,
    input logic                order_issue_valid,
    input logic                order_issue_synd,
    input logic                seq_chain_clear,
    input logic [MAX_ROWS-1:0] seq_syndrome,
    input logic                seq_out_valid,
    input logic [1:0]          seq_out_kind,
    input logic [7:0]          seq_out_tag,
    input logic [2:0]          seq_out_error,
    input logic                out_cmd_ready,
    input logic                out_done,
    input logic                seq_busy,
    input logic                seq_job_held,
    input logic [1:0]          seq_rec_waiting,

    // INTERNALS
    input logic                seq_paired_q,
    input logic                seq_issuing_q,
    input logic                seq_rec_decided
);

`include "ajk_osd_defs.vh"

    logic cmd_take;
    logic cmd_decode;
    logic cmd_paired_kind;
    logic pair_pop;
    logic later_match;
    logic flush_retire;
    logic lone_retire;

    assign cmd_take        = seq_out_valid && out_cmd_ready;
    assign cmd_decode      = seq_out_kind == AJK_OSD_CMD_DECODE;
    assign cmd_paired_kind = cmd_decode || seq_out_kind == AJK_OSD_CMD_BYPASS ||
                             (seq_out_error >= AJK_OSD_JOB_SYND_SHORT &&
                              seq_out_error <= AJK_OSD_JOB_SOFT_LONG);
    assign pair_pop        = seq_fifo_pop && !seq_out_valid;

    // packets left by a flush, and a record that meets an empty FIFO while disabled
    assign flush_retire    = host_flush && !host_synd_receiving && !host_soft_receiving && order_rec_count == 0;
    assign lone_retire     = !cfg_enable && !host_synd_receiving && host_fifo_count == 0;

    always_comb begin
        later_match = 1'b0;
        for (int entry = 1; entry < AJK_OSD_FIFO_DEPTH; entry++) begin
            if (int'(host_fifo_count) > entry && host_fifo_tag[8*entry+:8] == order_rec_tag) later_match = 1'b1;
        end
    end

    // FIFO AND BANKS
    a_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_pop |-> host_fifo_count != 0)
    else $error("seq: FIFO popped while empty");

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n) seq_rec_release |-> order_rec_count != 0)
    else $error("seq: record released with no record held");

    a_one_decision :
    assert property (@(posedge clk) disable iff (!rst_n) !(seq_fifo_pop && seq_rec_release))
    else $error("seq: packet and record retired in one cycle");

    a_pair_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_pop |-> order_rec_valid && !seq_busy && !seq_paired_q && host_fifo_tag[7:0] == order_rec_tag)
    else $error("seq: job formed with packet tag %0d and record tag %0d", host_fifo_tag[7:0], order_rec_tag);

    a_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_rec_waiting == order_rec_count - {1'b0, seq_rec_decided} && (!seq_rec_decided || order_rec_count != 0))
    else $error("seq: %0d records waiting with %0d held", seq_rec_waiting, order_rec_count);

    a_decided :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_paired_q || (seq_out_valid && seq_out_error == AJK_OSD_JOB_UNPAIRED_SOFT) |-> seq_rec_decided)
    else $error("seq: a paired or retiring record still counts as waiting");

    a_lone_not_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        lone_retire && !seq_busy && !seq_paired_q && !seq_out_valid && order_rec_count != 0 |->
            seq_rec_waiting == order_rec_count - 2'd1)
    else $error("seq: a record bound for an empty FIFO still counts as waiting");

    a_job_held :
    assert property (@(posedge clk) disable iff (!rst_n) seq_job_held == seq_paired_q)
    else $error("seq: job held flag differs from the pairing");

    // COMMANDS
    a_cmd_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) seq_out_valid |-> !seq_busy)
    else $error("seq: command offered while the core holds a job");

    a_cmd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && !out_cmd_ready |=>
            seq_out_valid && $stable(seq_out_kind) && $stable(seq_out_tag) && $stable(seq_out_error))
    else $error("seq: command withdrawn or changed before it was taken");

    a_cmd_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid |-> (seq_out_kind == AJK_OSD_CMD_ERROR) ?
            (seq_out_error != AJK_OSD_JOB_OK && seq_out_error <= AJK_OSD_JOB_UNPAIRED_SOFT) :
            (seq_out_error == AJK_OSD_JOB_OK && seq_out_kind != 2'd3))
    else $error("seq: command kind %0d with error %0d", seq_out_kind, seq_out_error);

    a_cmd_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && cmd_paired_kind |-> seq_paired_q && order_rec_valid && seq_out_tag == order_rec_tag)
    else $error("seq: job command for tag %0d without its paired record", seq_out_tag);

    a_cmd_bypass_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && seq_out_kind == AJK_OSD_CMD_BYPASS |-> !cfg_force)
    else $error("seq: bypass command with MODE.FORCE set");

    a_cmd_unpaired_synd :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && seq_out_error == AJK_OSD_JOB_UNPAIRED_SYND |->
            !seq_paired_q && seq_out_tag == host_fifo_tag[7:0] && host_fifo_count != 0 &&
            (flush_retire || (order_rec_valid && host_fifo_tag[7:0] != order_rec_tag && later_match)))
    else $error("seq: packet %0d retired with no later packet of record tag %0d", seq_out_tag, order_rec_tag);

    a_cmd_unpaired_soft :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && seq_out_error == AJK_OSD_JOB_UNPAIRED_SOFT |->
            !seq_paired_q && order_rec_valid && seq_out_tag == order_rec_tag)
    else $error("seq: record %0d retired while paired", seq_out_tag);

    a_flush_retire_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_out_valid && seq_out_error == AJK_OSD_JOB_UNPAIRED_SYND && !order_rec_valid |-> host_flush)
    else $error("seq: packet %0d retired with no record and no flush", seq_out_tag);

    a_lone_record_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        $rose(seq_out_valid) && seq_out_error == AJK_OSD_JOB_UNPAIRED_SOFT && host_fifo_count == 0 |->
            $past(lone_retire))
    else $error("seq: record %0d retired against an empty FIFO while enabled or with a packet coming",
                seq_out_tag);

    a_cmd_take_effect :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_take |-> (seq_out_error == AJK_OSD_JOB_UNPAIRED_SYND) ? (seq_fifo_pop && !seq_rec_release) :
                     cmd_decode ? (!seq_fifo_pop && !seq_rec_release) : (seq_rec_release && !seq_fifo_pop))
    else $error("seq: command taken without its pop or release");

    // JOB START AND BUSY WINDOW
    a_start_after_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_rec_issue |-> seq_chain_clear && $past(cmd_take && cmd_decode))
    else $error("seq: issue started without a decode command");

    a_clear_with_issue :
    assert property (@(posedge clk) disable iff (!rst_n) seq_chain_clear |-> seq_rec_issue)
    else $error("seq: chain cleared without an issue");

    a_busy_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(seq_busy) |-> seq_rec_issue)
    else $error("seq: busy without a job entry");

    a_busy_fall :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(seq_busy) |-> $past(out_done))
    else $error("seq: busy dropped without out_done");

    a_busy_until_done :
    assert property (@(posedge clk) disable iff (!rst_n) seq_busy && !out_done |=> seq_busy)
    else $error("seq: busy dropped before out_done");

    a_syndrome_held :
    assert property (@(posedge clk) disable iff (!rst_n) seq_busy && $past(seq_busy) |-> $stable(seq_syndrome))
    else $error("seq: job syndrome changed while the core holds the job");

    a_issue_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_rec_release && seq_busy |-> seq_issuing_q && order_issue_valid && order_issue_synd)
    else $error("seq: decode job's record released before its syndrome beat");

    a_issue_before_done :
    assert property (@(posedge clk) disable iff (!rst_n) seq_busy && out_done |-> !seq_issuing_q)
    else $error("seq: job done before its issue ended");

    // PROGRESS
    // A record that can be paired forms its job in the same cycle, or has its
    // retiring command offered in the next.
    a_pair_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_rec_valid && !seq_busy && !seq_paired_q && (host_fifo_count != 0 || lone_retire) &&
        !seq_out_valid && !seq_fifo_pop |=> seq_out_valid)
    else $error("seq: a record that can be paired was not decided");

    a_flush_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_retire && host_fifo_count != 0 && !seq_busy && !seq_paired_q && !seq_out_valid |=> seq_out_valid)
    else $error("seq: a packet left by a flush was not retired");

    c_unpaired_synd :
    cover property (@(posedge clk) cmd_take && seq_out_error == AJK_OSD_JOB_UNPAIRED_SYND);
    c_unpaired_soft :
    cover property (@(posedge clk) cmd_take && seq_out_error == AJK_OSD_JOB_UNPAIRED_SOFT);
    c_bypass :
    cover property (@(posedge clk) cmd_take && seq_out_kind == AJK_OSD_CMD_BYPASS);
    c_decode_held :
    cover property (@(posedge clk) seq_out_valid && !out_cmd_ready && cmd_decode);
    c_flush_retire :
    cover property (@(posedge clk) cmd_take && seq_out_error == AJK_OSD_JOB_UNPAIRED_SYND && host_flush);
    c_lone_record :
    cover property (@(posedge clk) cmd_take && seq_out_error == AJK_OSD_JOB_UNPAIRED_SOFT && host_fifo_count == 0);

endmodule

bind ajk_osd_seq ajk_osd_seq_checker #(
    .MAX_ROWS(MAX_ROWS)
) u_ajk_osd_seq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_enable       (cfg_enable),
    .cfg_force        (cfg_force),
    .host_flush       (host_flush),
    .host_synd_receiving(host_synd_receiving),
    .host_soft_receiving(host_soft_receiving),
    .host_fifo_count  (host_fifo_count),
    .host_fifo_tag    (host_fifo_tag),
    .seq_fifo_pop     (seq_fifo_pop),
    .order_rec_count  (order_rec_count),
    .order_rec_valid  (order_rec_valid),
    .order_rec_tag    (order_rec_tag),
    .seq_rec_issue    (seq_rec_issue),
    .seq_rec_release  (seq_rec_release),
    .order_issue_valid(order_issue_valid),
    .order_issue_synd (order_issue_synd),
    .seq_chain_clear  (seq_chain_clear),
    .seq_syndrome     (seq_syndrome),
    .seq_out_valid    (seq_out_valid),
    .seq_out_kind     (seq_out_kind),
    .seq_out_tag      (seq_out_tag),
    .seq_out_error    (seq_out_error),
    .out_cmd_ready    (out_cmd_ready),
    .out_done         (out_done),
    .seq_busy         (seq_busy),
    .seq_job_held     (seq_job_held),
    .seq_rec_waiting  (seq_rec_waiting),
    .seq_paired_q     (seq_paired_q),
    .seq_issuing_q    (seq_issuing_q),
    .seq_rec_decided  (seq_rec_decided)
);
