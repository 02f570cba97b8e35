// Register file and commit of the host, as the host connects them, for mutant proofs.

module ajk_host_config_formal #(
    parameter integer LANES              = 121,
    parameter integer CLUSTER_ENABLE     = 1,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CLU_ENGINES        = 3
) (
    input wire clk,
    input wire rst_n,

    // REGISTERS
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // BLOCK STATE
    input wire host_idle,
    input wire host_drained,
    input wire seq_busy,

    // CONTROL
    output wire       cfg_enable,
    output wire       host_abort_valid,
    output wire [7:0] host_abort_tag,

    // DERIVED CONFIGURATION
    output wire [                 3:0] cfg_lift_l,
    output wire [                 3:0] cfg_lift_m,
    output wire                        cfg_fold2,
    output wire [                 6:0] cfg_lane_count,
    output wire [         LANES*4-1:0] cfg_lane_j,
    output wire [                 2:0] cfg_block_rows,
    output wire [                 3:0] cfg_block_cols,
    output wire [                 8:0] cfg_columns,
    output wire [                 7:0] cfg_rows,
    output wire [                 7:0] cfg_iter_cap,
    output wire [                 3:0] cfg_damping,
    output wire                        cfg_layered,
    output wire [                15:0] cfg_row_weight,
    output wire [                 3:0] cfg_row_plain,
    output wire [                 2:0] cfg_plain_count,
    output wire [            32*3-1:0] cfg_slot_bcol,
    output wire [                31:0] cfg_slot_word_off,
    output wire [            32*7-1:0] cfg_slot_group_rot,
    output wire [            32*4-1:0] cfg_slot_lane_rot,
    output wire [            8*10-1:0] cfg_prior,
    output wire [                 4:0] cfg_type_count,
    output wire [            16*2-1:0] cfg_type_row1,
    output wire [            16*2-1:0] cfg_type_row2,
    output wire [            16*3-1:0] cfg_type_slot1a,
    output wire [            16*3-1:0] cfg_type_slot1b,
    output wire [            16*3-1:0] cfg_type_slot2a,
    output wire [            16*3-1:0] cfg_type_slot2b,
    output wire [            16*6-1:0] cfg_type_w_rem,
    output wire [            16*6-1:0] cfg_type_w_pair,
    output wire [                15:0] cfg_type_xchg_word_off,
    output wire [            16*7-1:0] cfg_type_xchg_group_rot,
    output wire [            16*4-1:0] cfg_type_xchg_lane_rot,
    output wire [                 4:0] cfg_cpass_count,
    output wire [            16*2-1:0] cfg_cpass_row1,
    output wire [            16*2-1:0] cfg_cpass_row2,
    output wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    output wire [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    output wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry
);

    // RAW CONFIGURATION
    wire [     3:0] host_regs_lift_l;
    wire [     3:0] host_regs_lift_m;
    wire [     2:0] host_regs_block_rows;
    wire [     3:0] host_regs_block_cols;
    wire [     7:0] host_regs_iter_cap;
    wire [     3:0] host_regs_damping;
    wire            host_regs_layered;
    wire [     4:0] host_regs_type_count;
    wire [    15:0] host_regs_row_weight;
    wire [8*10-1:0] host_regs_prior;
    wire [32*3-1:0] host_regs_slot_bcol;
    wire [32*4-1:0] host_regs_slot_x_exp;
    wire [32*4-1:0] host_regs_slot_y_exp;
    wire [16*2-1:0] host_regs_type_row1;
    wire [16*2-1:0] host_regs_type_row2;
    wire [16*3-1:0] host_regs_type_slot1a;
    wire [16*3-1:0] host_regs_type_slot1b;
    wire [16*3-1:0] host_regs_type_slot2a;
    wire [16*3-1:0] host_regs_type_slot2b;
    wire [16*6-1:0] host_regs_type_w_rem;
    wire [16*6-1:0] host_regs_type_w_pair;

    // COMMIT HANDSHAKE
    wire            host_regs_commit_start;
    wire            host_commit_done;
    wire [     3:0] host_commit_error;

    // REGISTER FILE
    ajk_host_regs #(
        .LANES             (LANES),
        .CLUSTER_ENABLE    (CLUSTER_ENABLE),
        .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
        .CLU_ENGINES       (CLU_ENGINES)
    ) u_regs (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .s_axil_awvalid        (s_axil_awvalid),
        .s_axil_awready        (s_axil_awready),
        .s_axil_awaddr         (s_axil_awaddr),
        .s_axil_wvalid         (s_axil_wvalid),
        .s_axil_wready         (s_axil_wready),
        .s_axil_wdata          (s_axil_wdata),
        .s_axil_wstrb          (s_axil_wstrb),
        .s_axil_bvalid         (s_axil_bvalid),
        .s_axil_bready         (s_axil_bready),
        .s_axil_bresp          (s_axil_bresp),
        .s_axil_arvalid        (s_axil_arvalid),
        .s_axil_arready        (s_axil_arready),
        .s_axil_araddr         (s_axil_araddr),
        .s_axil_rvalid         (s_axil_rvalid),
        .s_axil_rready         (s_axil_rready),
        .s_axil_rdata          (s_axil_rdata),
        .s_axil_rresp          (s_axil_rresp),
        .host_idle             (host_idle),
        .host_drained          (host_drained),
        .seq_busy              (seq_busy),
        .host_regs_commit_start(host_regs_commit_start),
        .host_commit_done      (host_commit_done),
        .host_commit_error     (host_commit_error),
        .host_regs_enable      (cfg_enable),
        .host_abort_valid      (host_abort_valid),
        .host_abort_tag        (host_abort_tag),
        .host_regs_lift_l      (host_regs_lift_l),
        .host_regs_lift_m      (host_regs_lift_m),
        .host_regs_block_rows  (host_regs_block_rows),
        .host_regs_block_cols  (host_regs_block_cols),
        .host_regs_iter_cap    (host_regs_iter_cap),
        .host_regs_damping     (host_regs_damping),
        .host_regs_layered     (host_regs_layered),
        .host_regs_type_count  (host_regs_type_count),
        .host_regs_row_weight  (host_regs_row_weight),
        .host_regs_prior       (host_regs_prior),
        .host_regs_slot_bcol   (host_regs_slot_bcol),
        .host_regs_slot_x_exp  (host_regs_slot_x_exp),
        .host_regs_slot_y_exp  (host_regs_slot_y_exp),
        .host_regs_type_row1   (host_regs_type_row1),
        .host_regs_type_row2   (host_regs_type_row2),
        .host_regs_type_slot1a (host_regs_type_slot1a),
        .host_regs_type_slot1b (host_regs_type_slot1b),
        .host_regs_type_slot2a (host_regs_type_slot2a),
        .host_regs_type_slot2b (host_regs_type_slot2b),
        .host_regs_type_w_rem  (host_regs_type_w_rem),
        .host_regs_type_w_pair (host_regs_type_w_pair)
    );

    // COMMIT
    ajk_host_commit #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE),
        .CLU_ENGINES   (CLU_ENGINES)
    ) u_commit (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .host_regs_commit_start (host_regs_commit_start),
        .host_commit_done       (host_commit_done),
        .host_commit_error      (host_commit_error),
        .host_regs_lift_l       (host_regs_lift_l),
        .host_regs_lift_m       (host_regs_lift_m),
        .host_regs_block_rows   (host_regs_block_rows),
        .host_regs_block_cols   (host_regs_block_cols),
        .host_regs_iter_cap     (host_regs_iter_cap),
        .host_regs_damping      (host_regs_damping),
        .host_regs_layered      (host_regs_layered),
        .host_regs_type_count   (host_regs_type_count),
        .host_regs_row_weight   (host_regs_row_weight),
        .host_regs_prior        (host_regs_prior),
        .host_regs_slot_bcol    (host_regs_slot_bcol),
        .host_regs_slot_x_exp   (host_regs_slot_x_exp),
        .host_regs_slot_y_exp   (host_regs_slot_y_exp),
        .host_regs_type_row1    (host_regs_type_row1),
        .host_regs_type_row2    (host_regs_type_row2),
        .host_regs_type_slot1a  (host_regs_type_slot1a),
        .host_regs_type_slot1b  (host_regs_type_slot1b),
        .host_regs_type_slot2a  (host_regs_type_slot2a),
        .host_regs_type_slot2b  (host_regs_type_slot2b),
        .host_regs_type_w_rem   (host_regs_type_w_rem),
        .host_regs_type_w_pair  (host_regs_type_w_pair),
        .cfg_lift_l             (cfg_lift_l),
        .cfg_lift_m             (cfg_lift_m),
        .cfg_fold2              (cfg_fold2),
        .cfg_lane_count         (cfg_lane_count),
        .cfg_lane_j             (cfg_lane_j),
        .cfg_block_rows         (cfg_block_rows),
        .cfg_block_cols         (cfg_block_cols),
        .cfg_columns            (cfg_columns),
        .cfg_rows               (cfg_rows),
        .cfg_iter_cap           (cfg_iter_cap),
        .cfg_damping            (cfg_damping),
        .cfg_layered            (cfg_layered),
        .cfg_row_weight         (cfg_row_weight),
        .cfg_row_plain          (cfg_row_plain),
        .cfg_plain_count        (cfg_plain_count),
        .cfg_slot_bcol          (cfg_slot_bcol),
        .cfg_slot_word_off      (cfg_slot_word_off),
        .cfg_slot_group_rot     (cfg_slot_group_rot),
        .cfg_slot_lane_rot      (cfg_slot_lane_rot),
        .cfg_prior              (cfg_prior),
        .cfg_type_count         (cfg_type_count),
        .cfg_type_row1          (cfg_type_row1),
        .cfg_type_row2          (cfg_type_row2),
        .cfg_type_slot1a        (cfg_type_slot1a),
        .cfg_type_slot1b        (cfg_type_slot1b),
        .cfg_type_slot2a        (cfg_type_slot2a),
        .cfg_type_slot2b        (cfg_type_slot2b),
        .cfg_type_w_rem         (cfg_type_w_rem),
        .cfg_type_w_pair        (cfg_type_w_pair),
        .cfg_type_xchg_word_off (cfg_type_xchg_word_off),
        .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
        .cfg_type_xchg_lane_rot (cfg_type_xchg_lane_rot),
        .cfg_cpass_count        (cfg_cpass_count),
        .cfg_cpass_row1         (cfg_cpass_row1),
        .cfg_cpass_row2         (cfg_cpass_row2),
        .cfg_cpass_engine_en    (cfg_cpass_engine_en),
        .cfg_cpass_type         (cfg_cpass_type),
        .cfg_cpass_entry        (cfg_cpass_entry)
    );

endmodule
