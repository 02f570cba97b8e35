// One cluster engine: both roles of one type, prefix memory, exchange, pair logic and emit planes.

module ajk_clu_engine #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [        3:0] cfg_lift_m,
    input wire [        6:0] cfg_lane_count,
    input wire [LANES*4-1:0] cfg_lane_j,
    input wire               cfg_fold2,
    input wire [       47:0] cfg_type_slot1a,
    input wire [       47:0] cfg_type_slot1b,
    input wire [       47:0] cfg_type_slot2a,
    input wire [       47:0] cfg_type_slot2b,
    input wire [       95:0] cfg_type_w_rem,
    input wire [       95:0] cfg_type_w_pair,
    input wire [       15:0] cfg_type_xchg_word_off,
    input wire [      111:0] cfg_type_xchg_group_rot,
    input wire [       63:0] cfg_type_xchg_lane_rot,

    // DERIVED CONFIGURATION, REGISTERED BY THE UNIT
    input wire [ 15:0] clu_type_same_row,
    input wire [111:0] clu_type_group_carry,
    input wire [111:0] clu_type_inv_group_rot,
    input wire [111:0] clu_type_inv_group_carry,
    input wire [ 63:0] clu_type_inv_lane_rot,

    // ARRIVAL STAGE
    input wire clu_engine_collect_in,  // collect beat of a pass that enables this engine
    input wire clu_engine_emit_in,  // emit beat of such a pass
    input wire [3:0] clu_engine_type_in,
    input wire clu_engine_side_in,
    input wire [2:0] clu_engine_slot_in,
    input wire clu_engine_word_in,
    input wire clu_engine_first_in,
    input wire clu_engine_last_in,
    input wire [LANES*17-1:0] clu_engine_post_in,
    input wire [2*LANES*10-1:0] clu_engine_old_in,  // c1 plane, then c2 plane

    // SHARED STAGES
    input wire [LANES-1:0] clu_syndrome_s1,
    input wire [LANES-1:0] clu_syndrome_s2,

    // EMIT PLANES
    output reg                   clu_engine_em_valid,
    output reg  [           1:0] clu_engine_em_plane_en,
    output reg  [2*LANES*10-1:0] clu_engine_em_new,
    output reg  [2*LANES*10-1:0] clu_engine_em_old,
    output reg  [          11:0] clu_engine_em_weight,
    output wire                  clu_engine_idle
);

    `include "ajk_defs.vh"

    localparam integer LLR_W = AJK_LLR_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer SLOT_W = AJK_SLOT_W;
    localparam integer WEIGHT_W = AJK_WEIGHT_W;
    localparam integer GROT_W = AJK_GROT_W;
    localparam integer ROT_W = AJK_ROT_W;
    localparam integer LIFT_W = AJK_LIFT_W;
    localparam integer LANE_CNT_W = AJK_LANE_CNT_W;
    localparam integer PREFIX_AW = 5;  // side, word, slot
    localparam integer PREFIX_W = 2 * MSG_W + 2;  // both roles with their empty flags

    // CONFIGURATION STAGE
    // The configuration is static while a job is in the core and no beat arrives
    // in the cycle after it changes, so the shifters run from a copy one cycle late.
    reg [    LIFT_W-1:0] clu_lift_m_q;
    reg [LANE_CNT_W-1:0] clu_lane_count_q;
    reg [   LANES*4-1:0] clu_lane_j_q;
    reg                  clu_fold2_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_lift_m_q     <= {LIFT_W{1'b0}};
            clu_lane_count_q <= {LANE_CNT_W{1'b0}};
            clu_lane_j_q     <= {(LANES * 4) {1'b0}};
            clu_fold2_q      <= 1'b0;
        end else begin
            clu_lift_m_q     <= cfg_lift_m;
            clu_lane_count_q <= cfg_lane_count;
            clu_lane_j_q     <= cfg_lane_j;
            clu_fold2_q      <= cfg_fold2;
        end
    end

    // TYPE FIELDS
    wire [3:0] clu_type_in = clu_engine_type_in;
    wire [SLOT_W-1:0] clu_slot1a_in = cfg_type_slot1a[clu_type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] clu_slot1b_in = cfg_type_slot1b[clu_type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] clu_slot2a_in = cfg_type_slot2a[clu_type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] clu_slot2b_in = cfg_type_slot2b[clu_type_in*SLOT_W+:SLOT_W];
    wire [WEIGHT_W-1:0] clu_w_rem_in = cfg_type_w_rem[clu_type_in*WEIGHT_W+:WEIGHT_W];
    wire [WEIGHT_W-1:0] clu_w_pair_in = cfg_type_w_pair[clu_type_in*WEIGHT_W+:WEIGHT_W];
    wire clu_same_row_in = clu_type_same_row[clu_type_in];
    wire clu_collect_in = clu_engine_collect_in;
    wire clu_emit_in = clu_engine_emit_in;
    wire clu_beat_in = clu_collect_in || clu_emit_in;
    wire clu_side_in = clu_engine_side_in;
    wire [SLOT_W-1:0] clu_slot_in = clu_engine_slot_in;
    wire clu_word_in = clu_engine_word_in;

    // ROLES OF THE BEAT
    // Same-row types give every check both roles. Cross-row types give R1 words
    // the c1 role and R2 words the c2 role.
    wire clu_role1_in = !clu_side_in;
    wire clu_role2_in = clu_same_row_in || clu_side_in;
    wire clu_pair_a_in = (clu_slot_in == clu_slot1a_in);
    wire clu_pair_b_in = (clu_slot_in == clu_slot1b_in);
    wire clu_rem1_in = !clu_pair_a_in && !clu_pair_b_in;
    wire clu_rem2_in = (clu_slot_in != clu_slot2a_in) && (clu_slot_in != clu_slot2b_in);
    wire                clu_pass_end_in  = clu_collect_in && clu_engine_last_in && (clu_word_in == clu_fold2_q) &&
                                       (clu_side_in == !clu_same_row_in);

    // FOLD STAGE
    reg clu_collect_s1;
    reg clu_emit_s1;
    reg clu_side_s1;
    reg [SLOT_W-1:0] clu_slot_s1;
    reg clu_word_s1;
    reg clu_first_s1;
    reg clu_last_s1;
    reg clu_pass_end_s1;
    reg clu_role1_s1;
    reg clu_role2_s1;
    reg clu_pair_a_s1;
    reg clu_pair_b_s1;
    reg clu_rem1_s1;
    reg clu_rem2_s1;
    reg [WEIGHT_W-1:0] clu_w_rem_s1;
    reg [WEIGHT_W-1:0] clu_w_pair_s1;
    reg clu_word_off_s1;
    reg [GROT_W-1:0] clu_group_rot_s1;
    reg [GROT_W-1:0] clu_group_carry_s1;
    reg [ROT_W-1:0] clu_lane_rot_s1;
    reg [GROT_W-1:0] clu_inv_group_rot_s1;
    reg [GROT_W-1:0] clu_inv_group_carry_s1;
    reg [ROT_W-1:0] clu_inv_lane_rot_s1;
    reg [MSG_W-1:0] clu_old0_s1;
    reg [MSG_W-1:0] clu_old1_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_collect_s1         <= 1'b0;
            clu_emit_s1            <= 1'b0;
            clu_side_s1            <= 1'b0;
            clu_slot_s1            <= {SLOT_W{1'b0}};
            clu_word_s1            <= 1'b0;
            clu_first_s1           <= 1'b0;
            clu_last_s1            <= 1'b0;
            clu_pass_end_s1        <= 1'b0;
            clu_role1_s1           <= 1'b0;
            clu_role2_s1           <= 1'b0;
            clu_pair_a_s1          <= 1'b0;
            clu_pair_b_s1          <= 1'b0;
            clu_rem1_s1            <= 1'b0;
            clu_rem2_s1            <= 1'b0;
            clu_w_rem_s1           <= {WEIGHT_W{1'b0}};
            clu_w_pair_s1          <= {WEIGHT_W{1'b0}};
            clu_word_off_s1        <= 1'b0;
            clu_group_rot_s1       <= {GROT_W{1'b0}};
            clu_group_carry_s1     <= {GROT_W{1'b0}};
            clu_lane_rot_s1        <= {ROT_W{1'b0}};
            clu_inv_group_rot_s1   <= {GROT_W{1'b0}};
            clu_inv_group_carry_s1 <= {GROT_W{1'b0}};
            clu_inv_lane_rot_s1    <= {ROT_W{1'b0}};
        end else begin
            clu_collect_s1  <= clu_collect_in;
            clu_emit_s1     <= clu_emit_in;
            clu_pass_end_s1 <= clu_pass_end_in;
            if (clu_beat_in) begin
                clu_side_s1            <= clu_side_in;
                clu_slot_s1            <= clu_slot_in;
                clu_word_s1            <= clu_word_in;
                clu_first_s1           <= clu_engine_first_in;
                clu_last_s1            <= clu_engine_last_in;
                clu_role1_s1           <= clu_role1_in;
                clu_role2_s1           <= clu_role2_in;
                clu_pair_a_s1          <= clu_pair_a_in;
                clu_pair_b_s1          <= clu_pair_b_in;
                clu_rem1_s1            <= clu_rem1_in;
                clu_rem2_s1            <= clu_rem2_in;
                clu_w_rem_s1           <= clu_w_rem_in;
                clu_w_pair_s1          <= clu_w_pair_in;
                clu_word_off_s1        <= cfg_type_xchg_word_off[clu_type_in];
                clu_group_rot_s1       <= cfg_type_xchg_group_rot[clu_type_in*GROT_W+:GROT_W];
                clu_group_carry_s1     <= clu_type_group_carry[clu_type_in*GROT_W+:GROT_W];
                clu_lane_rot_s1        <= cfg_type_xchg_lane_rot[clu_type_in*ROT_W+:ROT_W];
                clu_inv_group_rot_s1   <= clu_type_inv_group_rot[clu_type_in*GROT_W+:GROT_W];
                clu_inv_group_carry_s1 <= clu_type_inv_group_carry[clu_type_in*GROT_W+:GROT_W];
                clu_inv_lane_rot_s1    <= clu_type_inv_lane_rot[clu_type_in*ROT_W+:ROT_W];
            end
        end
    end

    always @(posedge clk) begin
        if (clu_beat_in) begin
            clu_old0_s1 <= clu_engine_old_in[0+:MSG_W];
            clu_old1_s1 <= clu_engine_old_in[MSG_W+:MSG_W];
        end
    end

    wire clu_beat_s1 = clu_collect_s1 || clu_emit_s1;
    wire clu_role1_active_s1 = clu_beat_s1 && clu_role1_s1;
    wire clu_role2_active_s1 = clu_beat_s1 && clu_role2_s1;

    // PREFIX MEMORY
    // Collect beats write in their fold stage. Reads run one beat ahead: the
    // cycle after the last write reads the entry of the first emit beat, and
    // every emit beat on arrival reads the entry of the beat after it. The data
    // waits in a register, so the backward fold starts from a flop and not from
    // the memory. The emit gap keeps reads and writes apart.
    reg [SLOT_W-1:0] clu_last_slot_q[0:1];  // last slot of each side in the collect pass
    reg clu_pass_same_row_q;  // kept from the collect pass, off the memory address path
    reg clu_pass_end_s2;
    reg clu_prefix_read_q;
    reg [PREFIX_W-1:0] clu_prefix_hold;

    wire clu_next_in_word = (clu_slot_in != {SLOT_W{1'b0}});
    wire clu_next_word_one = !clu_word_in && clu_fold2_q;
    wire clu_next_side_two = !clu_side_in && !clu_pass_same_row_q;
    wire clu_emit_next = clu_emit_in && (clu_next_in_word || clu_next_word_one || clu_next_side_two);
    wire [PREFIX_AW-1:0] clu_emit_next_addr = clu_next_in_word  ? {clu_side_in, clu_word_in, clu_slot_in - 1'b1} :
                                          clu_next_word_one ? {clu_side_in, 1'b1, clu_last_slot_q[clu_side_in]} :
                                                          {1'b1, 1'b0, clu_last_slot_q[1]};

    wire clu_prefix_write = clu_collect_s1;
    wire clu_prefix_read = !clu_collect_s1 && (clu_pass_end_s2 || clu_emit_next);
    wire clu_prefix_enable = clu_prefix_write || clu_prefix_read;
    wire [PREFIX_AW-1:0] clu_prefix_addr   = clu_collect_s1  ? {clu_side_s1, clu_word_s1, clu_slot_s1} :
                                         clu_pass_end_s2 ? {2'b00, clu_last_slot_q[0]} :
                                                           clu_emit_next_addr;
    wire [MSG_W-1:0] clu_role1_prefix_wdata;
    wire [MSG_W-1:0] clu_role2_prefix_wdata;
    wire clu_role1_prefix_wempty;
    wire clu_role2_prefix_wempty;
    wire [PREFIX_W-1:0] clu_prefix_rdata;

    ajk_ram_sp #(
        .DEPTH(AJK_PREFIX_DEPTH),
        .WIDTH(PREFIX_W)
    ) u_prefix (
        .clk(clk),
        .ram_enable(clu_prefix_enable),
        .ram_write(clu_prefix_write),
        .ram_addr(clu_prefix_addr),
        .ram_wdata({
            clu_role2_prefix_wempty,
            clu_role1_prefix_wempty,
            clu_role2_prefix_wdata,
            clu_role1_prefix_wdata
        }),
        .ram_rdata(clu_prefix_rdata)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_last_slot_q[0] <= {SLOT_W{1'b0}};
            clu_last_slot_q[1] <= {SLOT_W{1'b0}};
            clu_pass_same_row_q <= 1'b0;
            clu_pass_end_s2    <= 1'b0;
            clu_prefix_read_q  <= 1'b0;
        end else begin
            clu_pass_end_s2   <= clu_pass_end_s1;
            clu_prefix_read_q <= clu_prefix_read;
            if (clu_collect_s1 && clu_last_s1) begin
                clu_last_slot_q[clu_side_s1] <= clu_slot_s1;
            end
            // An R1 word has the c2 role exactly when the type is same-row.
            if (clu_collect_s1 && !clu_side_s1) begin
                clu_pass_same_row_q <= clu_role2_s1;
            end
        end
    end

    always @(posedge clk) begin
        if (clu_prefix_read_q) begin
            clu_prefix_hold <= clu_prefix_rdata;
        end
    end

    // MESSAGE STAGE
    reg                clu_emit_s2;
    reg                clu_word_s2;
    reg                clu_last_s2;
    reg                clu_role2_s2;
    reg                clu_plane0_s2;
    reg                clu_plane1_s2;
    reg                clu_pair_a_s2;
    reg                clu_pair_b_s2;
    reg [WEIGHT_W-1:0] clu_weight0_s2;
    reg [WEIGHT_W-1:0] clu_weight1_s2;
    reg [   MSG_W-1:0] clu_old0_s2;
    reg [   MSG_W-1:0] clu_old1_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_emit_s2    <= 1'b0;
            clu_word_s2    <= 1'b0;
            clu_last_s2    <= 1'b0;
            clu_role2_s2   <= 1'b0;
            clu_plane0_s2  <= 1'b0;
            clu_plane1_s2  <= 1'b0;
            clu_pair_a_s2  <= 1'b0;
            clu_pair_b_s2  <= 1'b0;
            clu_weight0_s2 <= {WEIGHT_W{1'b0}};
            clu_weight1_s2 <= {WEIGHT_W{1'b0}};
        end else begin
            clu_emit_s2 <= clu_emit_s1;
            if (clu_emit_s1) begin
                clu_word_s2    <= clu_word_s1;
                clu_last_s2    <= clu_last_s1;
                clu_role2_s2   <= clu_role2_s1;
                clu_plane0_s2  <= clu_role1_s1;
                clu_plane1_s2  <= clu_role2_s1 && clu_rem2_s1;
                clu_pair_a_s2  <= clu_pair_a_s1;
                clu_pair_b_s2  <= clu_pair_b_s1;
                clu_weight0_s2 <= clu_rem1_s1 ? clu_w_rem_s1 : clu_w_pair_s1;
                clu_weight1_s2 <= clu_w_rem_s1;
            end
        end
    end

    always @(posedge clk) begin
        if (clu_emit_s1) begin
            clu_old0_s2 <= clu_old0_s1;
            clu_old1_s2 <= clu_old1_s1;
        end
    end

    // ROLES
    wire [  MSG_W-1:0] clu_role1_v_s1;
    // The c2 role has no pair inputs, so its extrinsic inputs are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  MSG_W-1:0] clu_role2_v_s1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2*MSG_W-1:0] clu_role1_fold;
    wire [2*MSG_W-1:0] clu_role2_fold;
    wire [  MSG_W-1:0] clu_role1_msg_s2;
    wire [  MSG_W-1:0] clu_role2_msg_s2;
    wire [2*MSG_W-1:0] clu_pair_parity;
    wire [  MSG_W-1:0] clu_pair_virtual;
    wire [  MSG_W-1:0] clu_pair_msg_a;
    wire [  MSG_W-1:0] clu_pair_msg_b;
    wire [  MSG_W-1:0] clu_xchg_virtual;
    wire [  MSG_W-1:0] clu_xchg_l2_x1;
    wire               clu_xchg_valid_x0;
    wire               clu_xchg_word_x0;
    wire               clu_pair_busy;
    wire               clu_xchg_busy;

    ajk_clu_role #(
        .LANES(LANES)
    ) u_role1 (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .clu_role_load_in      (clu_beat_in),
        .clu_role_post_in      (clu_engine_post_in),
        .clu_role_old_in       (clu_engine_old_in[0+:MSG_W]),
        .clu_role_active_s1    (clu_role1_active_s1),
        .clu_role_collect_s1   (clu_collect_s1),
        .clu_role_first_s1     (clu_first_s1),
        .clu_role_last_s1      (clu_last_s1),
        .clu_role_rem_s1       (clu_rem1_s1),
        .clu_role_word_s1      (clu_word_s1),
        .clu_role_syndrome_s1  (clu_syndrome_s1),
        .clu_role_v_s1         (clu_role1_v_s1),
        .clu_role_prefix_wdata (clu_role1_prefix_wdata),
        .clu_role_prefix_wempty(clu_role1_prefix_wempty),
        .clu_role_prefix_rdata (clu_prefix_hold[0+:MSG_W]),
        .clu_role_prefix_rempty(clu_prefix_hold[2*MSG_W]),
        .clu_role_fold         (clu_role1_fold),
        .clu_role_syndrome_s2  (clu_syndrome_s2),
        .clu_role_virtual_s2   (clu_pair_virtual),
        .clu_role_msg_s2       (clu_role1_msg_s2)
    );

    ajk_clu_role #(
        .LANES(LANES)
    ) u_role2 (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .clu_role_load_in      (clu_beat_in),
        .clu_role_post_in      (clu_engine_post_in),
        .clu_role_old_in       (clu_engine_old_in[MSG_W+:MSG_W]),
        .clu_role_active_s1    (clu_role2_active_s1),
        .clu_role_collect_s1   (clu_collect_s1),
        .clu_role_first_s1     (clu_first_s1),
        .clu_role_last_s1      (clu_last_s1),
        .clu_role_rem_s1       (clu_rem2_s1),
        .clu_role_word_s1      (clu_word_s1),
        .clu_role_syndrome_s1  (clu_syndrome_s1),
        .clu_role_v_s1         (clu_role2_v_s1),
        .clu_role_prefix_wdata (clu_role2_prefix_wdata),
        .clu_role_prefix_wempty(clu_role2_prefix_wempty),
        .clu_role_prefix_rdata (clu_prefix_hold[MSG_W+:MSG_W]),
        .clu_role_prefix_rempty(clu_prefix_hold[2*MSG_W+1]),
        .clu_role_fold         (clu_role2_fold),
        .clu_role_syndrome_s2  (clu_syndrome_s2),
        .clu_role_virtual_s2   (clu_xchg_virtual),
        .clu_role_msg_s2       (clu_role2_msg_s2)
    );

    // PAIR AND EXCHANGE
    // With two words a block, the per-word results of the exchange move up a word
    // when the emit pass leaves word 0 of the role that uses them.
    wire clu_word_end_s2 = clu_emit_s2 && clu_last_s2 && !clu_word_s2 && clu_fold2_q;

    ajk_clu_pair #(
        .LANES(LANES)
    ) u_pair (
        .clk               (clk),
        .rst_n             (rst_n),
        .clu_pair_cap_a_s1 (clu_collect_s1 && clu_role1_s1 && clu_pair_a_s1),
        .clu_pair_cap_b_s1 (clu_collect_s1 && clu_role1_s1 && clu_pair_b_s1),
        .clu_pair_launch_s1(clu_collect_s1 && clu_role1_s1 && clu_last_s1),
        .clu_pair_word_s1  (clu_word_s1),
        .clu_pair_v_s1     (clu_role1_v_s1),
        .clu_pair_valid_x0 (clu_xchg_valid_x0),
        .clu_pair_word_x0  (clu_xchg_word_x0),
        .clu_pair_l2_x1    (clu_xchg_l2_x1),
        .clu_pair_fold1    (clu_role1_fold),
        .clu_pair_advance  (clu_word_end_s2 && clu_plane0_s2),
        .clu_pair_parity   (clu_pair_parity),
        .clu_pair_virtual  (clu_pair_virtual),
        .clu_pair_msg_a    (clu_pair_msg_a),
        .clu_pair_msg_b    (clu_pair_msg_b),
        .clu_pair_busy     (clu_pair_busy)
    );

    ajk_clu_exchange #(
        .LANES(LANES)
    ) u_exchange (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .cfg_lift_m                 (clu_lift_m_q),
        .cfg_lane_count             (clu_lane_count_q),
        .cfg_lane_j                 (clu_lane_j_q),
        .cfg_fold2                  (clu_fold2_q),
        .clu_xchg_start_s1          (clu_pass_end_s1),
        .clu_xchg_word_off_s1       (clu_word_off_s1),
        .clu_xchg_group_rot_s1      (clu_group_rot_s1),
        .clu_xchg_group_carry_s1    (clu_group_carry_s1),
        .clu_xchg_lane_rot_s1       (clu_lane_rot_s1),
        .clu_xchg_inv_group_rot_s1  (clu_inv_group_rot_s1),
        .clu_xchg_inv_group_carry_s1(clu_inv_group_carry_s1),
        .clu_xchg_inv_lane_rot_s1   (clu_inv_lane_rot_s1),
        .clu_xchg_fold1             (clu_role1_fold),
        .clu_xchg_fold2             (clu_role2_fold),
        .clu_xchg_parity            (clu_pair_parity),
        .clu_xchg_advance           (clu_word_end_s2 && clu_role2_s2),
        .clu_xchg_valid_x0          (clu_xchg_valid_x0),
        .clu_xchg_word_x0           (clu_xchg_word_x0),
        .clu_xchg_l2_x1             (clu_xchg_l2_x1),
        .clu_xchg_virtual           (clu_xchg_virtual),
        .clu_xchg_busy              (clu_xchg_busy)
    );

    // EMIT PLANES
    // The planes load in every cycle and go out as zero, old message and weight
    // included, whenever this engine has no message on them. An idle engine then
    // never shows stale or unknown data, whatever its message planes held.
    wire clu_plane0_on = clu_emit_s2 && clu_plane0_s2;
    wire clu_plane1_on = clu_emit_s2 && clu_plane1_s2;
    wire [MSG_W-1:0] clu_plane0_msg = clu_pair_a_s2 ? clu_pair_msg_a :
                                  clu_pair_b_s2 ? clu_pair_msg_b :
                                  clu_role1_msg_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_engine_em_valid    <= 1'b0;
            clu_engine_em_plane_en <= 2'b00;
            clu_engine_em_weight   <= {(2 * WEIGHT_W) {1'b0}};
        end else begin
            clu_engine_em_valid <= clu_emit_s2;
            clu_engine_em_plane_en <= {clu_plane1_on, clu_plane0_on};
            clu_engine_em_weight <= {
                clu_plane1_on ? clu_weight1_s2 : {WEIGHT_W{1'b0}},
                clu_plane0_on ? clu_weight0_s2 : {WEIGHT_W{1'b0}}
            };
        end
    end

    always @(posedge clk) begin
        clu_engine_em_new <= {
            clu_plane1_on ? clu_role2_msg_s2 : {MSG_W{1'b0}},
            clu_plane0_on ? clu_plane0_msg : {MSG_W{1'b0}}
        };
        clu_engine_em_old <= {
            clu_plane1_on ? clu_old1_s2 : {MSG_W{1'b0}}, clu_plane0_on ? clu_old0_s2 : {MSG_W{1'b0}}
        };
    end

    // DRAIN
    assign clu_engine_idle = !(clu_beat_s1 || clu_emit_s2 || clu_engine_em_valid || clu_pair_busy || clu_xchg_busy);

endmodule
