// Assertions on collection, evaluation and the held choice of the candidate sweep.

module ajk_osd_sweep_checker #(
    parameter int MAX_ROWS    = 144,
    parameter int MAX_SINGLES = 128,
    parameter int MAX_LAMBDA  = 16
) (
    input logic                  clk,
    input logic                  rst_n,

    // PORTS
    input logic [7:0]            cfg_singles,
    input logic [4:0]            cfg_lambda,
    input logic                  seq_chain_clear,
    input logic                  elim_out_valid,
    input logic                  elim_out_synd,
    input logic [MAX_ROWS*8-1:0] elim_stage_cost,
    input logic                  sweep_valid,
    input logic [MAX_ROWS-1:0]   sweep_bits,
    input logic                  sweep_n1_valid,
    input logic [8:0]            sweep_n1_col,
    input logic                  sweep_n2_valid,
    input logic [8:0]            sweep_n2_col,
    input logic [7:0]            sweep_index,
    input logic [15:0]           sweep_cost,
    input logic                  out_sweep_take,

    // INTERNALS
    input logic [1:0]            sweep_phase_q,
    input logic [8:0]            sweep_np_count_q,
    input logic [MAX_ROWS-1:0]   sweep_e0_q,
    input logic [7:0]            sweep_n1_cost,
    input logic [7:0]            sweep_n2_cost,
    input logic                  single_read,
    input logic [7:0]            single_addr_full,
    input logic                  pair_issue_q,
    input logic [8:0]            pair_count
);

    localparam logic [1:0] PHASE_COLLECT = 2'd1;
    localparam logic [1:0] PHASE_EVAL = 2'd2;
    // Read and input stages, the deeper tree and the choice, with margin.
    localparam int TREE_LAT = $clog2(MAX_ROWS + 2) + 6;
    localparam int MAX_PAIRS = MAX_LAMBDA * (MAX_LAMBDA - 1) / 2;
    localparam int EVAL_LAT = ((MAX_SINGLES + 1 > MAX_PAIRS) ? MAX_SINGLES + 1 : MAX_PAIRS) +
                              TREE_LAT;

    function automatic int unsigned stage_sum(logic [MAX_ROWS-1:0] bits,
                                              logic [MAX_ROWS*8-1:0] costs);
        int unsigned sum = 0;
        for (int k = 0; k < MAX_ROWS; k++) begin
            if (bits[k]) sum += int'(costs[8*k+:8]);
        end
        return sum;
    endfunction

    // JOB MODEL
    logic synd_seen;  // the syndrome left the chain since the last clear
    int   eval_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            synd_seen   <= 1'b0;
            eval_cycles <= 0;
        end else begin
            if (seq_chain_clear) synd_seen <= 1'b0;
            else if (elim_out_valid && elim_out_synd) synd_seen <= 1'b1;

            if (sweep_phase_q == PHASE_EVAL && !seq_chain_clear) eval_cycles <= eval_cycles + 1;
            else eval_cycles <= 0;
        end
    end

    int unsigned single_limit;
    int unsigned pair_limit;
    int unsigned pairs_configured;

    always_comb begin
        single_limit     = (int'(sweep_np_count_q) < int'(cfg_singles)) ? int'(sweep_np_count_q) :
                                                                          int'(cfg_singles);
        pair_limit       = (int'(sweep_np_count_q) < int'(cfg_lambda)) ? int'(sweep_np_count_q) :
                                                                         int'(cfg_lambda);
        pairs_configured = int'(cfg_lambda) * (int'(cfg_lambda) - 1) / 2;
    end

    // CHAIN STREAM
    a_out_in_collect :
    assert property (@(posedge clk) disable iff (!rst_n)
        elim_out_valid |-> sweep_phase_q == PHASE_COLLECT)
    else $error("sweep: chain output outside the collection of a job");

    a_nothing_after_synd :
    assert property (@(posedge clk) disable iff (!rst_n)
        elim_out_valid && !seq_chain_clear |-> !synd_seen)
    else $error("sweep: chain output after the job's syndrome");

    // STORE ACCESS
    a_single_read_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        single_read |-> int'(single_addr_full) < single_limit && single_limit <= MAX_SINGLES)
    else $error("sweep: tag memory read at %0d past the %0d stored singles",
                single_addr_full, single_limit);

    a_pair_slots_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_issue_q |-> pair_count >= 2 && int'(pair_count) <= MAX_LAMBDA)
    else $error("sweep: pairs issued over %0d stored non-pivots", pair_count);

    // EVALUATION TIME
    a_eval_bound :
    assert property (@(posedge clk) disable iff (!rst_n) eval_cycles <= EVAL_LAT)
    else $error("sweep: evaluation longer than %0d cycles", EVAL_LAT);

    // HELD CHOICE
    a_valid_after_synd :
    assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> synd_seen)
    else $error("sweep: choice valid before the syndrome left the chain");

    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n) out_sweep_take |-> sweep_valid)
    else $error("sweep: choice taken while not valid");

    a_hold_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid && !out_sweep_take && !seq_chain_clear |=>
            sweep_valid && $stable(sweep_bits) && $stable(sweep_n1_valid) &&
            $stable(sweep_n1_col) && $stable(sweep_n2_valid) && $stable(sweep_n2_col) &&
            $stable(sweep_index) && $stable(sweep_cost))
    else $error("sweep: held choice changed before it was taken");

    a_take_once :
    assert property (@(posedge clk) disable iff (!rst_n) out_sweep_take |=> !sweep_valid)
    else $error("sweep: choice still valid after it was taken");

    // CHOICE CONTENTS
    a_index_e0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid && sweep_index == 0 |->
            !sweep_n1_valid && !sweep_n2_valid && sweep_bits == sweep_e0_q)
    else $error("sweep: index 0 is not e0");

    a_index_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid && sweep_index != 0 && sweep_index <= cfg_singles |->
            sweep_n1_valid && !sweep_n2_valid && int'(sweep_index) <= single_limit)
    else $error("sweep: single index %0d past %0d non-pivots", sweep_index, single_limit);

    a_index_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid && sweep_index > cfg_singles |->
            sweep_n1_valid && sweep_n2_valid && pair_limit >= 2 &&
            int'(sweep_index) - int'(cfg_singles) - 1 < pairs_configured &&
            sweep_n1_col != sweep_n2_col)
    else $error("sweep: pair index %0d out of range", sweep_index);

    a_n_cost_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid |-> (sweep_n1_valid || sweep_n1_cost == 0) &&
                        (sweep_n2_valid || sweep_n2_cost == 0))
    else $error("sweep: cost counted for an absent non-pivot");

    a_cost_recomputed :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid |-> int'(sweep_cost) ==
            stage_sum(sweep_bits, elim_stage_cost) + int'(sweep_n1_cost) + int'(sweep_n2_cost))
    else $error("sweep: cost %0d differs from the candidate's stage costs", sweep_cost);

    a_cost_not_above_e0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_valid |-> int'(sweep_cost) <= stage_sum(sweep_e0_q, elim_stage_cost))
    else $error("sweep: choice costs more than e0");

endmodule

bind ajk_osd_sweep ajk_osd_sweep_checker #(
    .MAX_ROWS   (MAX_ROWS),
    .MAX_SINGLES(MAX_SINGLES),
    .MAX_LAMBDA (MAX_LAMBDA)
) u_ajk_osd_sweep_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_singles     (cfg_singles),
    .cfg_lambda      (cfg_lambda),
    .seq_chain_clear (seq_chain_clear),
    .elim_out_valid  (elim_out_valid),
    .elim_out_synd   (elim_out_synd),
    .elim_stage_cost (elim_stage_cost),
    .sweep_valid     (sweep_valid),
    .sweep_bits      (sweep_bits),
    .sweep_n1_valid  (sweep_n1_valid),
    .sweep_n1_col    (sweep_n1_col),
    .sweep_n2_valid  (sweep_n2_valid),
    .sweep_n2_col    (sweep_n2_col),
    .sweep_index     (sweep_index),
    .sweep_cost      (sweep_cost),
    .out_sweep_take  (out_sweep_take),
    .sweep_phase_q   (sweep_phase_q),
    .sweep_np_count_q(sweep_np_count_q),
    .sweep_e0_q      (sweep_e0_q),
    .sweep_n1_cost   (sweep_n1_cost),
    .sweep_n2_cost   (sweep_n2_cost),
    .single_read     (sweep_single_read),
    .single_addr_full(sweep_single_addr_full),
    .pair_issue_q    (sweep_pair_issue_q),
    .pair_count      (sweep_pair_count)
);
