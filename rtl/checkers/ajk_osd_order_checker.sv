// Assertions on bank ownership, the soft beats and the rank-order issue of the post-processor order banks.

module ajk_osd_order_checker #(
    parameter int MAX_COLS = 288
) (
    input logic                   clk,
    input logic                   rst_n,

    // PORTS
    input logic [8:0]             cfg_cols,
    input logic                   host_soft_beat,
    input logic                   host_soft_first,
    input logic [8:0]             host_soft_col,
    input logic                   host_soft_done,
    input logic                   order_bank_free,
    input logic                   order_fill_bank,
    input logic [1:0]             order_rec_count,
    input logic                   order_rec_valid,
    input logic                   order_rec_bank,
    input logic [MAX_COLS-1:0]    order_rec_hard,
    input logic                   seq_rec_issue,
    input logic                   seq_rec_release,
    input logic                   order_issue_valid,
    input logic [8:0]             order_issue_col,
    input logic                   order_issue_synd,

    // INTERNALS
    input logic                   order_filling_q,
    input logic [1:0]             order_held_q,
    input logic                   order_issue_active_q,
    input logic                   order_issue_bank_q,
    input logic                   order_issue_valid_s2,
    input logic [12*MAX_COLS-1:0] order_soft0_q,
    input logic [12*MAX_COLS-1:0] order_soft1_q,
    input logic [9*MAX_COLS-1:0]  order_rank0_q,
    input logic [9*MAX_COLS-1:0]  order_rank1_q
);

`include "ajk_osd_defs.vh"

    logic [MAX_COLS-1:0] live;
    logic                issuing;

    always_comb begin
        for (int col = 0; col < MAX_COLS; col++) live[col] = col < cfg_cols;
    end

    assign issuing = order_issue_active_q || order_issue_valid_s2 || order_issue_valid;

    // SOFT BEATS AND BANKS
    a_first_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) host_soft_beat && host_soft_first |-> order_bank_free)
    else $error("order: record started while its bank is taken");

    a_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n) host_soft_beat |-> !order_held_q[order_fill_bank])
    else $error("order: beat written into held bank %0d", order_fill_bank);

    a_beat_in_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_beat |-> host_soft_first ? host_soft_col == 0 : order_filling_q)
    else $error("order: beat at column %0d outside a record", host_soft_col);

    // Ranks rely on every stored column having a lower index than the beat's.
    logic [8:0] next_col_q;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) next_col_q <= '0;
        else if (host_soft_beat) next_col_q <= host_soft_col + 9'd4;
    end

    a_beat_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_beat && !host_soft_first |-> host_soft_col == next_col_q)
    else $error("order: beat at column %0d, expected %0d", host_soft_col, next_col_q);

    a_done_in_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_done |-> order_filling_q || (host_soft_beat && host_soft_first))
    else $error("order: record done with no record being filled");

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_rec_count == 2'(order_held_q[0]) + 2'(order_held_q[1]) &&
        (!order_rec_valid || order_held_q[order_rec_bank]))
    else $error("order: %0d records counted, held banks %b", order_rec_count, order_held_q);

    a_hard_live :
    assert property (@(posedge clk) disable iff (!rst_n) order_rec_valid |-> (order_rec_hard & ~live) == '0)
    else $error("order: hard decisions set at or past cfg_cols");

    a_fill_not_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_beat && issuing |-> order_fill_bank != order_issue_bank_q)
    else $error("order: bank %0d filled while it is issued", order_fill_bank);

    // ISSUE HANDSHAKE
    a_issue_when_valid :
    assert property (@(posedge clk) disable iff (!rst_n) seq_rec_issue |-> order_rec_valid && !issuing)
    else $error("order: issue started without a ranked record or during an issue");

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n) seq_rec_release |-> order_rec_count != 0)
    else $error("order: release with no record held");

    a_release_after_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_rec_release |-> !order_issue_active_q && !order_issue_valid_s2 &&
                            (!order_issue_valid || order_issue_synd))
    else $error("order: record released in the middle of its issue");

    a_issue_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_issue_valid && !order_issue_synd |=> order_issue_valid)
    else $error("order: gap in the issue beats");

    a_issue_start :
    assert property (@(posedge clk) disable iff (!rst_n) seq_rec_issue |-> ##3 order_issue_valid)
    else $error("order: issue did not start three cycles after the request");

    // ISSUE CONTENTS
    logic [MAX_COLS-1:0] seen_q;
    int                  beats_q;
    logic                prev_valid_q;
    logic [8:0]          prev_col_q;
    logic signed [11:0]  prev_soft_q;
    logic signed [11:0]  issue_soft;
    logic [8:0]          issue_rank;

    always_comb begin
        issue_soft = order_issue_bank_q ? order_soft1_q[12*order_issue_col+:12] :
                                          order_soft0_q[12*order_issue_col+:12];
        issue_rank = order_issue_bank_q ? order_rank1_q[9*order_issue_col+:9] :
                                          order_rank0_q[9*order_issue_col+:9];
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seen_q       <= '0;
            beats_q      <= 0;
            prev_valid_q <= 1'b0;
            prev_col_q   <= '0;
            prev_soft_q  <= '0;
        end else if (order_issue_valid) begin
            if (order_issue_synd) begin
                seen_q       <= '0;
                beats_q      <= 0;
                prev_valid_q <= 1'b0;
            end else begin
                seen_q[order_issue_col] <= 1'b1;
                beats_q      <= beats_q + 1;
                prev_valid_q <= 1'b1;
                prev_col_q   <= order_issue_col;
                prev_soft_q  <= issue_soft;
            end
        end
    end

    a_issue_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_issue_valid && !order_issue_synd |-> order_issue_col < cfg_cols && !seen_q[order_issue_col])
    else $error("order: column %0d issued twice or past cfg_cols", order_issue_col);

    a_issue_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_issue_valid && !order_issue_synd |-> int'(issue_rank) == beats_q)
    else $error("order: column %0d of rank %0d issued at position %0d", order_issue_col, issue_rank, beats_q);

    a_issue_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_issue_valid && !order_issue_synd && prev_valid_q |->
            prev_soft_q < issue_soft || (prev_soft_q == issue_soft && prev_col_q < order_issue_col))
    else $error("order: column %0d (L %0d) issued after column %0d (L %0d)",
                order_issue_col, issue_soft, prev_col_q, prev_soft_q);

    a_issue_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_issue_valid && order_issue_synd |-> beats_q == int'(cfg_cols) && seen_q == live)
    else $error("order: syndrome beat after %0d columns, cfg_cols %0d", beats_q, cfg_cols);

    a_issue_synd_end :
    assert property (@(posedge clk) disable iff (!rst_n) order_issue_valid && order_issue_synd |=> !order_issue_valid)
    else $error("order: issue beat after the syndrome beat");

    a_ranks_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        issuing && $past(issuing) |->
            (order_issue_bank_q ? $stable(order_rank1_q) : $stable(order_rank0_q)))
    else $error("order: ranks of the issued bank changed during the issue");

    c_back_to_back :
    cover property (@(posedge clk) host_soft_done ##1 host_soft_beat && host_soft_first);
    c_fill_while_issue :
    cover property (@(posedge clk) host_soft_beat && issuing);
    c_both_held :
    cover property (@(posedge clk) order_rec_count == 2'd2);

endmodule

bind ajk_osd_order ajk_osd_order_checker #(
    .MAX_COLS(MAX_COLS)
) u_ajk_osd_order_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_cols            (cfg_cols),
    .host_soft_beat      (host_soft_beat),
    .host_soft_first     (host_soft_first),
    .host_soft_col       (host_soft_col),
    .host_soft_done      (host_soft_done),
    .order_bank_free     (order_bank_free),
    .order_fill_bank     (order_fill_bank),
    .order_rec_count     (order_rec_count),
    .order_rec_valid     (order_rec_valid),
    .order_rec_bank      (order_rec_bank),
    .order_rec_hard      (order_rec_hard),
    .seq_rec_issue       (seq_rec_issue),
    .seq_rec_release     (seq_rec_release),
    .order_issue_valid   (order_issue_valid),
    .order_issue_col     (order_issue_col),
    .order_issue_synd    (order_issue_synd),
    .order_filling_q     (order_filling_q),
    .order_held_q        (order_held_q),
    .order_issue_active_q(order_issue_active_q),
    .order_issue_bank_q  (order_issue_bank_q),
    .order_issue_valid_s2(order_issue_valid_s2),
    .order_soft0_q       (order_soft_q[0]),
    .order_soft1_q       (order_soft_q[1]),
    .order_rank0_q       (order_rank_q[0]),
    .order_rank1_q       (order_rank_q[1])
);
