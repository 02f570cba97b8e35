// Assertions bound into the message unit.

module ajk_msg_checker #(
    parameter integer LANES = 121
) (
    input logic                clk,
    input logic                rst_n,
    input logic                seq_rd_valid,
    input logic                seq_rd_first_iter,
    input logic [         7:0] seq_rd_entry,
    input logic                seq_bank,
    input logic                vnu_wr_valid,
    input logic [         7:0] vnu_wr_entry,
    input logic [         1:0] vnu_wr_plane_en,
    input logic                vnu_sum_valid,
    input logic [         3:0] ram_read,
    input logic [         3:0] ram_write,
    input logic                msg_beat_valid,
    input logic [LANES*10-1:0] msg_beat_old0,
    input logic [LANES*10-1:0] msg_beat_old1,
    input logic                msg_sh_valid,
    input logic                msg_idle
);

`include "ajk_defs.vh"

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // CONTROL KNOWN
    a_control_known :
    assert property (!$isunknown({seq_rd_valid, seq_bank, vnu_wr_valid, vnu_sum_valid}));

    a_read_known :
    assert property (seq_rd_valid |-> !$isunknown(seq_rd_entry));

    a_write_known :
    assert property (vnu_wr_valid |-> !$isunknown({vnu_wr_entry, vnu_wr_plane_en}));

    // ONE ACCESS PER RAM
    a_ram_read_or_write :
    assert property ((ram_read & ram_write) == 4'b0000);

    // A write must land in the bank that the beat was not read from, so the
    // bank may not change under a write.
    a_bank_stable_on_write :
    assert property (vnu_wr_valid |-> $stable(seq_bank));

    // LATENCIES
    a_beat_follows_read :
    assert property (seq_rd_valid |-> ##AJK_MSG_RD_LAT msg_beat_valid);

    a_beat_has_read :
    assert property (msg_beat_valid |-> $past(seq_rd_valid, AJK_MSG_RD_LAT));

    a_first_iter_zero :
    assert property ((seq_rd_valid && seq_rd_first_iter) |->
                     ##AJK_MSG_RD_LAT ((msg_beat_old0 == '0) && (msg_beat_old1 == '0)));

    a_shift_follows_sum :
    assert property (vnu_sum_valid |=> msg_sh_valid);

    a_shift_has_sum :
    assert property (msg_sh_valid |-> $past(vnu_sum_valid));

    // IDLE
    a_idle_empty :
    assert property (msg_idle |-> !(msg_beat_valid || msg_sh_valid));

endmodule

bind ajk_msg ajk_msg_checker #(
    .LANES(LANES)
) u_msg_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_rd_valid     (seq_rd_valid),
    .seq_rd_first_iter(seq_rd_first_iter),
    .seq_rd_entry     (seq_rd_entry),
    .seq_bank         (seq_bank),
    .vnu_wr_valid     (vnu_wr_valid),
    .vnu_wr_entry     (vnu_wr_entry),
    .vnu_wr_plane_en  (vnu_wr_plane_en),
    .vnu_sum_valid    (vnu_sum_valid),
    .ram_read         (ram_read),
    .ram_write        (ram_write),
    .msg_beat_valid   (msg_beat_valid),
    .msg_beat_old0    (msg_beat_old0),
    .msg_beat_old1    (msg_beat_old1),
    .msg_sh_valid     (msg_sh_valid),
    .msg_idle         (msg_idle)
);
