// Environment rule: an assumption in the proof harness, an assertion in simulation.
`ifndef AJK_ENV
`define AJK_ENV(name, expr) \
  if (FORMAL != 0) begin : name \
    assume property (@(posedge clk) expr); \
  end else begin : name \
    assert property (@(posedge clk) expr); \
  end
`endif
