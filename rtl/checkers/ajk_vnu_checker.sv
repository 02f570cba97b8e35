// Assertions bound into the variable unit.

module ajk_vnu_checker #(
    parameter integer LANES = 121
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cfg_layered,
    input logic                seq_rd_valid,
    input logic                cnu_em_valid,
    input logic                clu_em_valid,
    input logic                seq_job_start,
    input logic                seq_flood_swap,
    input logic                seq_layer_end,
    input logic                seq_snapshot,
    input logic                start_apply,
    input logic                swap_apply,
    input logic                layer_end_apply,
    input logic                valid_damp,
    input logic                valid_weight,
    input logic                valid_sum,
    input logic                valid_shift,
    input logic                last_shift,
    input logic [         2:0] word_shift,
    input logic [         7:0] word_used,
    input logic [LANES*17-1:0] acc_base,
    input logic [LANES*12-1:0] msg_sh_delta,
    input logic                vnu_acc_last,
    input logic                vnu_idle
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // POSTERIOR OVERFLOW
    logic [LANES-1:0] overflow;

    always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
            logic signed [17:0] base;
            logic signed [17:0] delta;
            logic signed [17:0] sum;
            base = 18'($signed(acc_base[lane*17+:17]));
            delta = 18'($signed(msg_sh_delta[lane*12+:12]));
            sum = base + delta;
            overflow[lane] = (sum > 18'sd65535) || (sum < -18'sd65536);
        end
    end

    a_no_overflow :
    assert property (valid_shift |-> (overflow == '0));

    // CONTROL KNOWN
    a_control_known :
    assert property (!$isunknown(
        {
            seq_rd_valid,
            cnu_em_valid,
            clu_em_valid,
            seq_job_start,
            seq_flood_swap,
            seq_layer_end,
            seq_snapshot
        }
    ));

    // EMIT SOURCES
    a_one_emit_source :
    assert property (!(cnu_em_valid && clu_em_valid));

    // ACCUMULATION
    a_word_used :
    assert property (valid_shift |-> word_used[word_shift]);

    // The base of a beat is read one cycle before its accumulation, and both
    // must see the same owners and touched bits.
    a_no_pulse_on_accumulation :
    assert property ((valid_sum || valid_shift) |->
                     !(seq_job_start || seq_flood_swap || seq_layer_end ||
                       start_apply || swap_apply || layer_end_apply));

    a_pulses_apart :
    assert property ((start_apply || swap_apply || layer_end_apply) |->
                     !(seq_job_start || seq_flood_swap || seq_layer_end));

    a_one_pulse :
    assert property ($onehot0({seq_job_start, seq_flood_swap, seq_layer_end}));

    a_swap_in_flooding :
    assert property (seq_flood_swap |-> !cfg_layered);

    a_layer_end_in_layered :
    assert property (seq_layer_end |-> cfg_layered);

    // DRAIN FLAG
    a_acc_last_flagged :
    assert property (vnu_acc_last |-> $past(valid_shift && last_shift));

    a_acc_last_follows :
    assert property ((valid_shift && last_shift) |=> vnu_acc_last);

    // IDLE
    a_idle_empty :
    assert property (vnu_idle |-> !(valid_damp || valid_weight || valid_sum || valid_shift));

endmodule

bind ajk_vnu ajk_vnu_checker #(
    .LANES(LANES)
) u_vnu_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_layered    (cfg_layered),
    .seq_rd_valid   (seq_rd_valid),
    .cnu_em_valid   (cnu_em_valid),
    .clu_em_valid   (clu_em_valid),
    .seq_job_start  (seq_job_start),
    .seq_flood_swap (seq_flood_swap),
    .seq_layer_end  (seq_layer_end),
    .seq_snapshot   (seq_snapshot),
    .start_apply    (start_apply),
    .swap_apply     (swap_apply),
    .layer_end_apply(layer_end_apply),
    .valid_damp     (valid_damp),
    .valid_weight   (valid_weight),
    .valid_sum      (valid_sum),
    .valid_shift    (valid_shift),
    .last_shift     (last_shift),
    .word_shift     (word_shift),
    .word_used      (word_used),
    .acc_base       (acc_base),
    .msg_sh_delta   (msg_sh_delta),
    .vnu_acc_last   (vnu_acc_last),
    .vnu_idle       (vnu_idle)
);
