// Commit rule checks stepped from a state value as the commit unit steps them, for mutant proofs.

module ajk_commit_rules_formal #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,

    // SEQUENCE
    input wire       host_regs_commit_start,
    input wire [3:0] host_commit_state_q,
    input wire [5:0] host_commit_slot_index_q,
    input wire [3:0] host_commit_type_index_q,
    input wire [2:0] host_commit_share_k1_q,
    input wire       cfg_fold2,

    // RAW CONFIGURATION
    input wire [     3:0] host_regs_lift_l,
    input wire [     3:0] host_regs_lift_m,
    input wire [     2:0] host_regs_block_rows,
    input wire [     3:0] host_regs_block_cols,
    input wire [     4:0] host_regs_type_count,
    input wire [    15:0] host_regs_row_weight,
    input wire [32*3-1:0] host_regs_slot_bcol,
    input wire [32*4-1:0] host_regs_slot_x_exp,
    input wire [32*4-1:0] host_regs_slot_y_exp,
    input wire [16*2-1:0] host_regs_type_row1,
    input wire [16*2-1:0] host_regs_type_row2,
    input wire [16*3-1:0] host_regs_type_slot1a,
    input wire [16*3-1:0] host_regs_type_slot1b,
    input wire [16*3-1:0] host_regs_type_slot2a,
    input wire [16*3-1:0] host_regs_type_slot2b,

    // GEOMETRY AND SIZE
    output wire [ 7:0] host_commit_lift_area,
    output wire [ 7:0] host_commit_half_area,
    output wire        host_commit_fold1_fits,
    output wire        host_commit_lift_bad,
    output wire        host_commit_shape_bad,
    output wire [11:0] host_commit_column_total,
    output wire [10:0] host_commit_row_total,
    output wire        host_commit_size_bad,
    output wire        host_commit_storage_words_bad_q,

    // SLOT CHECKS
    output wire       host_commit_slot_check_valid_q,
    output wire [3:0] host_commit_slot_check_x_q,
    output wire       host_commit_slot_weight_bad,
    output wire       host_commit_slot_range_bad,
    output wire       host_commit_slot_duplicate_bad,
    output wire       host_commit_slot_mono_bad,
    output wire       host_commit_slot_column_bad,

    // TYPE CHECKS
    output wire       host_commit_type_slots_bad,
    output wire       host_commit_type_repeat_bad,
    output wire       host_commit_type_share_bad,
    output wire [3:0] host_commit_delta_x_q,
    output wire [3:0] host_commit_delta_y_q,

    // PLAIN ROWS
    output wire [3:0] host_commit_plain_rows,
    output wire [2:0] host_commit_plain_count
);

    // STEPS
    // The commit unit decodes every step from its one state register, so at most one step is
    // active in a cycle. The state value is free here, in any order.
    localparam [3:0] CMT_IDLE = 4'd0;
    localparam [3:0] CMT_GEOMETRY = 4'd1;
    localparam [3:0] CMT_SIZE = 4'd2;
    localparam [3:0] CMT_SLOT = 4'd4;
    localparam [3:0] CMT_TYPE_FETCH = 4'd5;
    localparam [3:0] CMT_TYPE_SLOTS = 4'd6;
    localparam [3:0] CMT_TYPE_CHECK = 4'd7;
    localparam [3:0] CMT_TYPE_SHARE = 4'd8;

    wire host_commit_start = (host_commit_state_q == CMT_IDLE) && host_regs_commit_start;
    wire host_commit_step_geometry = (host_commit_state_q == CMT_GEOMETRY);
    wire host_commit_step_size = (host_commit_state_q == CMT_SIZE);
    wire host_commit_step_slot = (host_commit_state_q == CMT_SLOT);
    wire host_commit_step_type_fetch = (host_commit_state_q == CMT_TYPE_FETCH);
    wire host_commit_step_type_slots = (host_commit_state_q == CMT_TYPE_SLOTS);
    wire host_commit_step_type_check = (host_commit_state_q == CMT_TYPE_CHECK);
    wire host_commit_step_type_share = (host_commit_state_q == CMT_TYPE_SHARE);

    // RULE CHECKS
    ajk_host_commit_rules #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE)
    ) u_rules (
        .clk                            (clk),
        .rst_n                          (rst_n),
        .host_commit_start              (host_commit_start),
        .host_commit_step_geometry      (host_commit_step_geometry),
        .host_commit_step_size          (host_commit_step_size),
        .host_commit_step_slot          (host_commit_step_slot),
        .host_commit_step_type_fetch    (host_commit_step_type_fetch),
        .host_commit_step_type_slots    (host_commit_step_type_slots),
        .host_commit_step_type_check    (host_commit_step_type_check),
        .host_commit_step_type_share    (host_commit_step_type_share),
        .host_commit_slot_index_q       (host_commit_slot_index_q),
        .host_commit_type_index_q       (host_commit_type_index_q),
        .host_commit_share_k1_q         (host_commit_share_k1_q),
        .cfg_fold2                      (cfg_fold2),
        .host_regs_lift_l               (host_regs_lift_l),
        .host_regs_lift_m               (host_regs_lift_m),
        .host_regs_block_rows           (host_regs_block_rows),
        .host_regs_block_cols           (host_regs_block_cols),
        .host_regs_type_count           (host_regs_type_count),
        .host_regs_row_weight           (host_regs_row_weight),
        .host_regs_slot_bcol            (host_regs_slot_bcol),
        .host_regs_slot_x_exp           (host_regs_slot_x_exp),
        .host_regs_slot_y_exp           (host_regs_slot_y_exp),
        .host_regs_type_row1            (host_regs_type_row1),
        .host_regs_type_row2            (host_regs_type_row2),
        .host_regs_type_slot1a          (host_regs_type_slot1a),
        .host_regs_type_slot1b          (host_regs_type_slot1b),
        .host_regs_type_slot2a          (host_regs_type_slot2a),
        .host_regs_type_slot2b          (host_regs_type_slot2b),
        .host_commit_lift_area          (host_commit_lift_area),
        .host_commit_half_area          (host_commit_half_area),
        .host_commit_fold1_fits         (host_commit_fold1_fits),
        .host_commit_lift_bad           (host_commit_lift_bad),
        .host_commit_shape_bad          (host_commit_shape_bad),
        .host_commit_column_total       (host_commit_column_total),
        .host_commit_row_total          (host_commit_row_total),
        .host_commit_size_bad           (host_commit_size_bad),
        .host_commit_storage_words_bad_q(host_commit_storage_words_bad_q),
        .host_commit_slot_check_valid_q (host_commit_slot_check_valid_q),
        .host_commit_slot_check_x_q     (host_commit_slot_check_x_q),
        .host_commit_slot_weight_bad    (host_commit_slot_weight_bad),
        .host_commit_slot_range_bad     (host_commit_slot_range_bad),
        .host_commit_slot_duplicate_bad (host_commit_slot_duplicate_bad),
        .host_commit_slot_mono_bad      (host_commit_slot_mono_bad),
        .host_commit_slot_column_bad    (host_commit_slot_column_bad),
        .host_commit_type_slots_bad     (host_commit_type_slots_bad),
        .host_commit_type_repeat_bad    (host_commit_type_repeat_bad),
        .host_commit_type_share_bad     (host_commit_type_share_bad),
        .host_commit_delta_x_q          (host_commit_delta_x_q),
        .host_commit_delta_y_q          (host_commit_delta_y_q),
        .host_commit_plain_rows         (host_commit_plain_rows),
        .host_commit_plain_count        (host_commit_plain_count)
    );

endmodule
