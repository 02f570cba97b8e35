// Assertions on the echelon form, fill order, captures and exit of the elimination chain.

module ajk_osd_elim_checker #(
    parameter int MAX_ROWS = 144
) (
    input logic                           clk,
    input logic                           rst_n,

    // PORTS
    input logic [7:0]                     cfg_rows,
    input logic                           seq_chain_clear,
    input logic                           colgen_col_valid,
    input logic                           colgen_col_synd,
    input logic [MAX_ROWS-1:0]            colgen_col_vec,
    input logic                           elim_out_valid,
    input logic                           elim_out_synd,
    input logic [MAX_ROWS-1:0]            elim_out_vec,
    input logic [MAX_ROWS-1:0]            elim_out_tag,
    input logic [MAX_ROWS-1:0]            elim_stage_valid,
    input logic [7:0]                     elim_rank,

    // INTERNALS
    input logic [MAX_ROWS-1:0]            elim_stage_in_valid,
    input logic [MAX_ROWS-1:0]            elim_stage_in_synd,
    input logic [MAX_ROWS-1:0]            elim_capture,
    input logic [MAX_ROWS*MAX_ROWS-1:0]   elim_pivot_vec,
    input logic [MAX_ROWS*8-1:0]          elim_pivot_check,
    input logic [MAX_ROWS*(MAX_ROWS+1)/2-1:0] elim_pivot_tag
);

    // Two registered levels of the exit pick follow stage rows - 1.
    localparam int PICK_LAT = 2;

    function automatic int tag_base(int stage);
        return stage * (stage + 1) / 2;
    endfunction

    function automatic logic [MAX_ROWS-1:0] check_mask(logic [7:0] check);
        check_mask = '0;
        if (int'(check) < MAX_ROWS) check_mask[check] = 1'b1;
    endfunction

    // CHECKS OF EARLIER PIVOTS
    // A stage keeps its check as an index, widened here to a one-hot mask.
    logic [MAX_ROWS-1:0] earlier_checks[MAX_ROWS+1];
    logic [MAX_ROWS-1:0] all_checks;

    always_comb begin
        earlier_checks[0] = '0;
        for (int k = 0; k < MAX_ROWS; k++) begin
            earlier_checks[k+1] = earlier_checks[k] |
                (elim_stage_valid[k] ? check_mask(elim_pivot_check[8*k+:8]) : '0);
        end
        all_checks = earlier_checks[MAX_ROWS];
    end

    // PIVOT INVARIANTS
    for (genvar k = 0; k < MAX_ROWS; k++) begin : g_stage
        logic [MAX_ROWS-1:0] pivot_vec;
        logic [         7:0] pivot_check;
        logic [MAX_ROWS-1:0] pivot_mask;
        logic                pivot_own_tag;

        assign pivot_vec     = elim_pivot_vec[MAX_ROWS*k+:MAX_ROWS];
        assign pivot_check   = elim_pivot_check[8*k+:8];
        assign pivot_mask    = check_mask(pivot_check);
        assign pivot_own_tag = elim_pivot_tag[tag_base(k)+k];

        a_check_in_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_stage_valid[k] |-> int'(pivot_check) < MAX_ROWS)
        else $error("elim: pivot %0d check %0d is past the last row", k, pivot_check);

        a_pivot_at_check :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_stage_valid[k] |-> (pivot_vec & pivot_mask) != '0)
        else $error("elim: pivot %0d is 0 at its own check", k);

        a_check_lowest :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_stage_valid[k] |-> (pivot_vec & (pivot_mask - 1'b1)) == '0)
        else $error("elim: pivot %0d check is not its lowest set bit", k);

        a_echelon :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_stage_valid[k] |-> (pivot_vec & earlier_checks[k]) == '0)
        else $error("elim: pivot %0d is 1 at the check of an earlier pivot", k);

        a_own_tag :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_stage_valid[k] |-> pivot_own_tag)
        else $error("elim: pivot %0d tag lacks its own bit", k);

        a_synd_not_captured :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_capture[k] |-> elim_stage_in_valid[k] && !elim_stage_in_synd[k])
        else $error("elim: stage %0d captured the syndrome or a bubble", k);

        a_capture_empty :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_capture[k] |-> !elim_stage_valid[k])
        else $error("elim: stage %0d captured while full", k);

        a_capture_in_code :
        assert property (@(posedge clk) disable iff (!rst_n)
            elim_capture[k] |-> k < int'(cfg_rows))
        else $error("elim: stage %0d captured past the code's rows", k);
    end

    // FILL ORDER AND RANK
    a_fill_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((elim_stage_valid >> 1) & ~elim_stage_valid) == '0)
    else $error("elim: a stage holds a pivot while an earlier one is empty");

    a_one_capture :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(elim_capture))
    else $error("elim: two stages captured in one cycle");

    a_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(elim_rank) == $countones(elim_stage_valid))
    else $error("elim: rank %0d is not the pivot count", elim_rank);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_chain_clear |=> elim_stage_valid == '0 && !elim_out_valid)
    else $error("elim: clear left a pivot or an exit");

    // EXIT
    a_column_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        elim_out_valid && !elim_out_synd |-> elim_out_vec == '0)
    else $error("elim: a leaving column is not zero");

    a_residual_reduced :
    assert property (@(posedge clk) disable iff (!rst_n)
        elim_out_valid && elim_out_synd |-> (elim_out_vec & all_checks) == '0)
    else $error("elim: the residual is 1 at a pivot check");

    a_tag_in_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        elim_out_valid |-> (elim_out_tag & ~elim_stage_valid) == '0)
    else $error("elim: a leaving tag names an empty stage");

    a_synd_valid :
    assert property (@(posedge clk) disable iff (!rst_n) elim_out_synd |-> elim_out_valid)
    else $error("elim: syndrome flag without a beat");

    // SYNDROME LATENCY
    // The syndrome leaves exactly rows + 2 cycles after it enters, and at
    // most one is in flight.
    int synd_wait;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            synd_wait <= 0;
        end else if (seq_chain_clear) begin
            synd_wait <= 0;
        end else if (colgen_col_valid && colgen_col_synd) begin
            synd_wait <= int'(cfg_rows) + PICK_LAT;
        end else if (synd_wait > 0) begin
            synd_wait <= synd_wait - 1;
        end
    end

    a_synd_single :
    assert property (@(posedge clk) disable iff (!rst_n || seq_chain_clear)
        colgen_col_valid && colgen_col_synd |-> synd_wait == 0)
    else $error("elim: a second syndrome entered before the first left");

    a_synd_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        (elim_out_valid && elim_out_synd) == (synd_wait == 1))
    else $error("elim: syndrome did not leave %0d cycles after entry", int'(cfg_rows) + PICK_LAT);

    // INPUT RULES OF THE CHAIN PROOF
    // The proof assumes these of the column stream and the row count.
    logic job_columns;  // a column has entered since the last syndrome entered
    int   synd_flight;  // syndromes entered and not yet left
    logic [7:0] rows_last;
    logic rows_moved;  // row count changed since the last clear
    logic rows_change;
    logic [MAX_ROWS-1:0] rows_mask;

    assign rows_change = cfg_rows != rows_last;

    always_comb begin
        for (int row = 0; row < MAX_ROWS; row++) rows_mask[row] = row < int'(cfg_rows);
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_columns  <= 1'b0;
            synd_flight  <= 0;
            rows_last    <= '0;
            rows_moved   <= 1'b0;
        end else begin
            if (colgen_col_valid) job_columns <= !colgen_col_synd;
            synd_flight <= synd_flight + int'(colgen_col_valid && colgen_col_synd) -
                int'(elim_out_valid && elim_out_synd);
            rows_last  <= cfg_rows;
            rows_moved <= !seq_chain_clear && (rows_moved || rows_change);
        end
    end

    a_env_rows_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid |-> cfg_rows >= 8'd1 && int'(cfg_rows) <= MAX_ROWS)
    else $error("elim: column entered with row count %0d", cfg_rows);

    a_env_rows_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(cfg_rows) <= MAX_ROWS)
    else $error("elim: row count %0d past the chain", cfg_rows);

    a_env_synd_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid && colgen_col_synd |-> synd_flight == 0)
    else $error("elim: a syndrome entered while another was in the chain");

    // A commit needs the block idle, so the row count changes only between jobs.
    // Beats of the last job may still be in the stages past its exit.
    a_env_rows_between_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows_change |-> !colgen_col_valid && !job_columns && synd_flight == 0)
    else $error("elim: row count changed while a job was in the chain");

    a_env_rows_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid |-> !rows_moved && !(rows_change && !seq_chain_clear))
    else $error("elim: column entered after a row count change without a clear");

    a_env_column_in_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid && !colgen_col_synd |-> (colgen_col_vec & ~rows_mask) == '0)
    else $error("elim: column has a bit past the code's rows");

endmodule

bind ajk_osd_elim ajk_osd_elim_checker #(
    .MAX_ROWS(MAX_ROWS)
) u_ajk_osd_elim_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_rows           (cfg_rows),
    .seq_chain_clear    (seq_chain_clear),
    .colgen_col_valid   (colgen_col_valid),
    .colgen_col_synd    (colgen_col_synd),
    .colgen_col_vec     (colgen_col_vec),
    .elim_out_valid     (elim_out_valid),
    .elim_out_synd      (elim_out_synd),
    .elim_out_vec       (elim_out_vec),
    .elim_out_tag       (elim_out_tag),
    .elim_stage_valid   (elim_stage_valid),
    .elim_rank          (elim_rank),
    .elim_stage_in_valid(elim_stage_in_valid),
    .elim_stage_in_synd (elim_stage_in_synd),
    .elim_capture       (elim_capture),
    .elim_pivot_vec     (elim_pivot_vec),
    .elim_pivot_check   (elim_pivot_check),
    .elim_pivot_tag     (elim_pivot_tag)
);
