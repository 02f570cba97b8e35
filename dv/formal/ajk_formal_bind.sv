// Binds the proved properties into the design for simulation.

bind ajk_host_input ajk_host_input_props u_formal_props (.*);

bind ajk_host_output ajk_host_output_props #(
    .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE)
) u_formal_props (
    .*,
    .check_pick(7'd0)
);

bind ajk_seq ajk_seq_props u_formal_props (.*);
