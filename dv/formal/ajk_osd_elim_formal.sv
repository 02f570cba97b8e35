// Proof harness of the elimination chain.

module ajk_osd_elim_formal #(
    parameter integer MAX_ROWS = 6
) (
    input wire                clk,
    input wire                rst_n,
    input wire [         7:0] cfg_rows,
    input wire                seq_chain_clear,
    input wire                colgen_col_valid,
    input wire                colgen_col_synd,
    input wire [MAX_ROWS-1:0] colgen_col_vec,
    input wire [         8:0] colgen_col_index,
    input wire [         7:0] colgen_col_cost
);

  wire                  elim_out_valid;
  wire                  elim_out_synd;
  wire [  MAX_ROWS-1:0] elim_out_vec;
  wire [  MAX_ROWS-1:0] elim_out_tag;
  wire [           8:0] elim_out_index;
  wire [           7:0] elim_out_cost;
  wire [  MAX_ROWS-1:0] elim_stage_valid;
  wire [MAX_ROWS*9-1:0] elim_stage_col;
  wire [MAX_ROWS*8-1:0] elim_stage_cost;
  wire [           7:0] elim_rank;

  ajk_osd_elim #(
      .MAX_ROWS(MAX_ROWS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_rows        (cfg_rows),
      .seq_chain_clear (seq_chain_clear),
      .colgen_col_valid(colgen_col_valid),
      .colgen_col_synd (colgen_col_synd),
      .colgen_col_vec  (colgen_col_vec),
      .colgen_col_index(colgen_col_index),
      .colgen_col_cost (colgen_col_cost),
      .elim_out_valid  (elim_out_valid),
      .elim_out_synd   (elim_out_synd),
      .elim_out_vec    (elim_out_vec),
      .elim_out_tag    (elim_out_tag),
      .elim_out_index  (elim_out_index),
      .elim_out_cost   (elim_out_cost),
      .elim_stage_valid(elim_stage_valid),
      .elim_stage_col  (elim_stage_col),
      .elim_stage_cost (elim_stage_cost),
      .elim_rank       (elim_rank)
  );

endmodule

// The pivots are internal to the chain, so the properties are bound inside it.
bind ajk_osd_elim ajk_osd_elim_props #(
    .MAX_ROWS(MAX_ROWS),
    .FORMAL  (1)
) u_formal_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_rows        (cfg_rows),
    .seq_chain_clear (seq_chain_clear),
    .colgen_col_valid(colgen_col_valid),
    .colgen_col_synd (colgen_col_synd),
    .colgen_col_vec  (colgen_col_vec),
    .elim_out_valid  (elim_out_valid),
    .elim_out_synd   (elim_out_synd),
    .elim_out_vec    (elim_out_vec),
    .elim_stage_valid(elim_stage_valid),
    .elim_pivot_vec  (elim_pivot_vec),
    .elim_pivot_check(elim_pivot_check)
);
