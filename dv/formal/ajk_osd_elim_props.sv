// Echelon form and zero exit of the elimination chain, for proof.

module ajk_osd_elim_props #(
    parameter integer MAX_ROWS = 4,
    parameter integer FORMAL   = 0
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [                      7:0] cfg_rows,
    input wire                             seq_chain_clear,
    input wire                             colgen_col_valid,
    input wire                             colgen_col_synd,
    input wire [             MAX_ROWS-1:0] colgen_col_vec,
    input wire                             elim_out_valid,
    input wire                             elim_out_synd,
    input wire [             MAX_ROWS-1:0] elim_out_vec,
    input wire [             MAX_ROWS-1:0] elim_stage_valid,
    input wire [    MAX_ROWS*MAX_ROWS-1:0] elim_pivot_vec,
    input wire [           MAX_ROWS*8-1:0] elim_pivot_check
);

  `include "ajk_formal_env.svh"

  // CHECKS OF EARLIER PIVOTS
  reg [MAX_ROWS-1:0] check_mask[0:MAX_ROWS-1];
  reg [MAX_ROWS-1:0] earlier_checks[0:MAX_ROWS];
  integer stage;

  always @(*) begin
    earlier_checks[0] = {MAX_ROWS{1'b0}};
    for (stage = 0; stage < MAX_ROWS; stage = stage + 1) begin
      check_mask[stage] = {MAX_ROWS{1'b0}};
      if (elim_pivot_check[8*stage+:8] < MAX_ROWS) check_mask[stage][elim_pivot_check[8*stage+:8]] = 1'b1;
      earlier_checks[stage+1] = earlier_checks[stage] |
          (elim_stage_valid[stage] ? check_mask[stage] : {MAX_ROWS{1'b0}});
    end
  end

  // CONFIGURATION HISTORY
  reg                job_columns_q;  // a column has entered since the last syndrome entered
  reg  [        1:0] synd_flight_q;  // syndromes entered and not yet left, saturating
  reg  [        7:0] rows_q;
  reg                rows_moved_q;  // row count changed since the last clear

  wire               rows_change = cfg_rows != rows_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_columns_q <= 1'b0;
      synd_flight_q <= 2'd0;
      rows_q       <= 8'd0;
      rows_moved_q <= 1'b0;
    end else begin
      if (colgen_col_valid) job_columns_q <= !colgen_col_synd;
      if ((colgen_col_valid && colgen_col_synd) && !(elim_out_valid && elim_out_synd)) begin
        if (synd_flight_q != 2'd3) synd_flight_q <= synd_flight_q + 1'b1;
      end else if (!(colgen_col_valid && colgen_col_synd) && (elim_out_valid && elim_out_synd)) begin
        if (synd_flight_q != 2'd0) synd_flight_q <= synd_flight_q - 1'b1;
      end
      rows_q       <= cfg_rows;
      rows_moved_q <= !seq_chain_clear && (rows_moved_q || rows_change);
    end
  end

  reg [MAX_ROWS-1:0] rows_mask;
  integer row;

  always @(*) begin
    for (row = 0; row < MAX_ROWS; row = row + 1) rows_mask[row] = (row < cfg_rows);
  end

  // ENVIRONMENT
  // The row count is committed while the block is idle, and every job clears
  // the chain before its first column.
  generate
    if (FORMAL != 0) begin : g_init
      reg init_q = 1'b1;

      always @(posedge clk) init_q <= 1'b0;

      always @(*) begin
        if (init_q) assume (!rst_n);
      end
    end
  endgenerate

  `AJK_ENV(env_rows_legal, disable iff (!rst_n)
           !colgen_col_valid || (cfg_rows >= 8'd1 && cfg_rows <= MAX_ROWS))
  `AJK_ENV(env_rows_in_range, disable iff (!rst_n)
           cfg_rows <= MAX_ROWS)
  `AJK_ENV(env_synd_single, disable iff (!rst_n)
           !(colgen_col_valid && colgen_col_synd) || synd_flight_q == 2'd0)
  `AJK_ENV(env_rows_between_jobs, disable iff (!rst_n)
           !rows_change || (!colgen_col_valid && !job_columns_q && synd_flight_q == 2'd0))
  `AJK_ENV(env_rows_cleared, disable iff (!rst_n)
           !colgen_col_valid || !(rows_moved_q || (rows_change && !seq_chain_clear)))
  `AJK_ENV(env_column_in_code, disable iff (!rst_n)
           !(colgen_col_valid && !colgen_col_synd) || (colgen_col_vec & ~rows_mask) == {MAX_ROWS{1'b0}})

  // PROPERTIES
  genvar k;
  generate
    for (k = 0; k < MAX_ROWS; k = k + 1) begin : g_pivot
      osd_elim_pivot_at_check :
      assert property (@(posedge clk) disable iff (!rst_n)
          !elim_stage_valid[k] || (elim_pivot_vec[MAX_ROWS*k+:MAX_ROWS] & check_mask[k]) != {MAX_ROWS{1'b0}});

      osd_elim_echelon :
      assert property (@(posedge clk) disable iff (!rst_n)
          !elim_stage_valid[k] || (elim_pivot_vec[MAX_ROWS*k+:MAX_ROWS] & earlier_checks[k]) == {MAX_ROWS{1'b0}});
    end
  endgenerate

  osd_elim_column_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(elim_out_valid && !elim_out_synd) || elim_out_vec == {MAX_ROWS{1'b0}});

  // COVER
  osd_elim_cover_full :
  cover property (@(posedge clk) disable iff (!rst_n) elim_stage_valid == {MAX_ROWS{1'b1}} && cfg_rows == MAX_ROWS);

  osd_elim_cover_column_leaves :
  cover property (@(posedge clk) disable iff (!rst_n)
      elim_out_valid && !elim_out_synd && elim_stage_valid[1] && cfg_rows == 8'd2);

  osd_elim_cover_residual :
  cover property (@(posedge clk) disable iff (!rst_n)
      elim_out_valid && elim_out_synd && elim_out_vec != {MAX_ROWS{1'b0}} && elim_stage_valid[0]);

  osd_elim_cover_reduced_pivot :
  cover property (@(posedge clk) disable iff (!rst_n)
      elim_stage_valid[2] && elim_pivot_check[8*2+:8] == 8'd3 &&
      elim_pivot_vec[MAX_ROWS*0+:MAX_ROWS] == {MAX_ROWS{1'b1}});

endmodule
