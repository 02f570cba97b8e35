// Post-processor commit unit and one check-vector generator of the column generator, connected as in the top.

module ajk_osd_clist_formal #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input wire clk,
    input wire rst_n,

    // HANDSHAKE
    input  wire       host_regs_commit_start,
    output wire       host_commit_done,
    output wire [3:0] host_commit_error,

    // RAW CONFIGURATION
    input wire [     3:0] host_regs_lift_l,
    input wire [     3:0] host_regs_lift_m,
    input wire [     2:0] host_regs_block_rows,
    input wire [     3:0] host_regs_block_cols,
    input wire [    15:0] host_regs_row_weight,
    input wire [32*3-1:0] host_regs_slot_bcol,
    input wire [32*4-1:0] host_regs_slot_x_exp,
    input wire [32*4-1:0] host_regs_slot_y_exp,
    input wire            host_regs_force,
    input wire [     7:0] host_regs_singles,
    input wire [     4:0] host_regs_lambda,
    input wire [    63:0] host_regs_cost,

    // DERIVED CONFIGURATION, BESIDE THE CHECK LISTS
    output wire [    3:0] cfg_lift_l,
    output wire [    3:0] cfg_lift_m,
    output wire [    7:0] cfg_rows,
    output wire [    8:0] cfg_cols,
    output wire [    1:0] cfg_synd_beats,
    output wire [    6:0] cfg_soft_beats,
    output wire [    2:0] cfg_corr_beats,
    output wire           cfg_force,
    output wire [    7:0] cfg_singles,
    output wire [    4:0] cfg_lambda,
    output wire [8*8-1:0] cfg_cost,
    output wire [8*9-1:0] cfg_col_base,
    output wire [ 12*8-1:0] cfg_row_step,

    // CHECK VECTOR
    input  wire                vec_in_valid,
    input  wire [         8:0] vec_in_col,
    output wire                vec_out_valid,
    output wire [         8:0] vec_out_col,
    output wire [         2:0] vec_out_block,
    output wire [MAX_ROWS-1:0] vec_out_vec
);

    // The proof starts in reset. This register has an initial value and is left unmatched, so
    // that every partition that reads the reset holds it low in its first cycle.
    reg formal_reset_done = 1'b0;

    always @(posedge clk) formal_reset_done <= 1'b1;

    wire core_rst_n = rst_n && formal_reset_done;

    wire [  8*4-1:0] cfg_clist_valid;
    wire [8*4*8-1:0] cfg_clist_base;
    wire [8*4*4-1:0] cfg_clist_xexp;
    wire [8*4*4-1:0] cfg_clist_yexp;

    ajk_osd_host_commit #(
        .MAX_ROWS   (MAX_ROWS),
        .MAX_COLS   (MAX_COLS),
        .MAX_SINGLES(MAX_SINGLES),
        .MAX_LAMBDA (MAX_LAMBDA)
    ) u_commit (
        .clk                   (clk),
        .rst_n                 (core_rst_n),
        .host_regs_commit_start(host_regs_commit_start),
        .host_commit_done      (host_commit_done),
        .host_commit_error     (host_commit_error),
        .host_regs_lift_l      (host_regs_lift_l),
        .host_regs_lift_m      (host_regs_lift_m),
        .host_regs_block_rows  (host_regs_block_rows),
        .host_regs_block_cols  (host_regs_block_cols),
        .host_regs_row_weight  (host_regs_row_weight),
        .host_regs_slot_bcol   (host_regs_slot_bcol),
        .host_regs_slot_x_exp  (host_regs_slot_x_exp),
        .host_regs_slot_y_exp  (host_regs_slot_y_exp),
        .host_regs_force       (host_regs_force),
        .host_regs_singles     (host_regs_singles),
        .host_regs_lambda      (host_regs_lambda),
        .host_regs_cost        (host_regs_cost),
        .cfg_lift_l            (cfg_lift_l),
        .cfg_lift_m            (cfg_lift_m),
        .cfg_rows              (cfg_rows),
        .cfg_cols              (cfg_cols),
        .cfg_synd_beats        (cfg_synd_beats),
        .cfg_soft_beats        (cfg_soft_beats),
        .cfg_corr_beats        (cfg_corr_beats),
        .cfg_force             (cfg_force),
        .cfg_singles           (cfg_singles),
        .cfg_lambda            (cfg_lambda),
        .cfg_cost              (cfg_cost),
        .cfg_col_base          (cfg_col_base),
        .cfg_row_step          (cfg_row_step),
        .cfg_clist_valid       (cfg_clist_valid),
        .cfg_clist_base        (cfg_clist_base),
        .cfg_clist_xexp        (cfg_clist_xexp),
        .cfg_clist_yexp        (cfg_clist_yexp)
    );

    ajk_osd_colgen_vec #(
        .MAX_ROWS(MAX_ROWS)
    ) u_vec (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .cfg_lift_l     (cfg_lift_l),
        .cfg_lift_m     (cfg_lift_m),
        .cfg_col_base   (cfg_col_base),
        .cfg_row_step   (cfg_row_step),
        .cfg_clist_valid(cfg_clist_valid),
        .cfg_clist_base (cfg_clist_base),
        .cfg_clist_xexp (cfg_clist_xexp),
        .cfg_clist_yexp (cfg_clist_yexp),
        .vec_in_valid   (vec_in_valid),
        .vec_in_col     (vec_in_col),
        .vec_out_valid  (vec_out_valid),
        .vec_out_col    (vec_out_col),
        .vec_out_block  (vec_out_block),
        .vec_out_vec    (vec_out_vec)
    );

endmodule
