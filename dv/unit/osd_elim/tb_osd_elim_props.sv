// Echelon and zero-exit properties of the elimination chain, seen at its ports.

module tb_osd_elim_props #(
    parameter int MAX_ROWS = 144
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           7:0] cfg_rows,
    input logic                  seq_chain_clear,
    input logic                  colgen_col_valid,
    input logic                  colgen_col_synd,
    input logic [  MAX_ROWS-1:0] colgen_col_vec,
    input logic [           8:0] colgen_col_index,
    input logic                  elim_out_valid,
    input logic                  elim_out_synd,
    input logic [  MAX_ROWS-1:0] elim_out_vec,
    input logic [  MAX_ROWS-1:0] elim_out_tag,
    input logic [           8:0] elim_out_index,
    input logic [  MAX_ROWS-1:0] elim_stage_valid,
    input logic [MAX_ROWS*9-1:0] elim_stage_col,
    input logic [MAX_ROWS*8-1:0] elim_stage_cost,
    input logic [           7:0] elim_rank
);

    localparam int R = MAX_ROWS;

    typedef logic [R-1:0] vec_t;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // INPUT COLUMNS
    // Every column of the job by natural index, and the syndrome, as they entered.
    vec_t column_in[512];
    vec_t syndrome_in;

    always @(posedge clk) begin
        if (colgen_col_valid && colgen_col_synd) syndrome_in <= colgen_col_vec;
        else if (colgen_col_valid) column_in[colgen_col_index] <= colgen_col_vec;
    end

    // rows of the job in the chain
    logic [7:0] job_rows;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) job_rows <= 8'(R);
        else if (seq_chain_clear) job_rows <= cfg_rows;
    end

    function automatic vec_t thermometer(logic [7:0] count);
        vec_t v = '0;
        for (int k = 0; k < R; k++) v[k] = (k < int'(count));
        return v;
    endfunction

    function automatic vec_t row_mask(logic [7:0] rows);
        return thermometer(rows);
    endfunction

    // XOR of the entering columns of the pivots named by a tag
    function automatic vec_t tag_product(vec_t tag, logic [R*9-1:0] pivot_col);
        vec_t sum = '0;
        for (int k = 0; k < R; k++) if (tag[k]) sum ^= column_in[pivot_col[k*9+:9]];
        return sum;
    endfunction

    // The held pivots rebuilt from their entering columns in stage order. The
    // chain's pivots are in echelon form exactly when every one of them is
    // independent of those before it, and then the residual must be zero at
    // each rebuilt pivot's check and equal the syndrome reduced by them.
    function automatic bit echelon_ok(vec_t valid, logic [R*9-1:0] pivot_col, vec_t residual);
        vec_t pivot_vec[R];
        int pivot_check[R];
        int count = 0;
        vec_t s = syndrome_in;
        for (int k = 0; k < R; k++) begin
            if (valid[k]) begin
                vec_t v = column_in[pivot_col[k*9+:9]];
                int   low = -1;
                for (int j = 0; j < count; j++) if (v[pivot_check[j]]) v ^= pivot_vec[j];
                for (int b = R - 1; b >= 0; b--) if (v[b]) low = b;
                if (low < 0) return 1'b0;
                pivot_vec[count]   = v;
                pivot_check[count] = low;
                count++;
            end
        end
        for (int j = 0; j < count; j++) if (s[pivot_check[j]]) s ^= pivot_vec[j];
        return s == residual;
    endfunction

    // ZERO EXIT
    a_zero_exit :
    assert property (elim_out_valid && !elim_out_synd |-> elim_out_vec == '0)
    else $error("elim: column %0d left with a nonzero vector", elim_out_index);

    a_rows_only :
    assert property (elim_out_valid |-> (elim_out_vec & ~row_mask(cfg_rows)) == '0)
    else $error("elim: leaving vector has bits past the configured rows");

    a_tag_held :
    assert property (elim_out_valid |-> (elim_out_tag & ~elim_stage_valid) == '0)
    else $error("elim: leaving tag names a stage that holds no pivot");

    a_tag_reproduces_column :
    assert property (elim_out_valid && !elim_out_synd |-> tag_product(
        elim_out_tag, elim_stage_col
    ) == column_in[elim_out_index])
    else $error("elim: tag of column %0d does not reproduce it", elim_out_index);

    a_tag_reproduces_syndrome :
    assert property (elim_out_valid && elim_out_synd |-> (tag_product(
        elim_out_tag, elim_stage_col
    ) ^ elim_out_vec) == syndrome_in)
    else $error("elim: e0 and the residual do not give the syndrome");

    // ECHELON
    a_stages_fill_in_order :
    assert property (elim_stage_valid == thermometer(elim_rank))
    else $error("elim: stages %h do not fill in order to rank %0d", elim_stage_valid, elim_rank);

    a_rank_within_rows :
    assert property (elim_rank <= job_rows)
    else $error("elim: rank %0d above %0d rows", elim_rank, job_rows);

    a_one_capture_a_cycle :
    assert property (!seq_chain_clear |=> elim_rank == $past(
        elim_rank
    ) || elim_rank == $past(
        elim_rank
    ) + 8'd1)
    else $error("elim: rank went from %0d to %0d", $past(elim_rank), elim_rank);

    a_clear_empties :
    assert property (seq_chain_clear |=> elim_rank == '0 && elim_stage_valid == '0)
    else $error("elim: stages held after a clear");

    a_echelon :
    assert property (elim_out_valid && elim_out_synd |-> echelon_ok(
        elim_stage_valid, elim_stage_col, elim_out_vec
    ))
    else $error("elim: held pivots not in echelon form or residual not reduced by them");

    for (genvar k = 0; k < R; k++) begin : g_stage
        a_pivot_kept :
        assert property (elim_stage_valid[k] && !seq_chain_clear |=> elim_stage_valid[k] && $stable(
            elim_stage_col[k*9+:9]
        ) && $stable(
            elim_stage_cost[k*8+:8]
        ))
        else $error("elim: pivot %0d changed without a clear", k);
    end

    c_full_rank :
    cover property (elim_out_valid && elim_out_synd && elim_rank == job_rows);

    c_outside_image :
    cover property (elim_out_valid && elim_out_synd && elim_out_vec != '0);

endmodule

bind ajk_osd_elim tb_osd_elim_props #(
    .MAX_ROWS(MAX_ROWS)
) u_tb_osd_elim_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_rows        (cfg_rows),
    .seq_chain_clear (seq_chain_clear),
    .colgen_col_valid(colgen_col_valid),
    .colgen_col_synd (colgen_col_synd),
    .colgen_col_vec  (colgen_col_vec),
    .colgen_col_index(colgen_col_index),
    .elim_out_valid  (elim_out_valid),
    .elim_out_synd   (elim_out_synd),
    .elim_out_vec    (elim_out_vec),
    .elim_out_tag    (elim_out_tag),
    .elim_out_index  (elim_out_index),
    .elim_stage_valid(elim_stage_valid),
    .elim_stage_col  (elim_stage_col),
    .elim_stage_cost (elim_stage_cost),
    .elim_rank       (elim_rank)
);
