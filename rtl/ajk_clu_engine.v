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
    input wire engine_collect_in,  // collect beat of a pass that enables this engine
    input wire engine_emit_in,  // emit beat of such a pass
    input wire [3:0] engine_type_in,
    input wire engine_side_in,
    input wire [2:0] engine_slot_in,
    input wire engine_word_in,
    input wire engine_first_in,
    input wire engine_last_in,
    input wire [LANES*17-1:0] engine_post_in,
    input wire [2*LANES*10-1:0] engine_old_in,  // c1 plane, then c2 plane

    // SHARED STAGES
    input wire [LANES-1:0] clu_syndrome_s1,
    input wire [LANES-1:0] clu_syndrome_s2,

    // EMIT PLANES
    output reg                   engine_em_valid,
    output reg  [           1:0] engine_em_plane_en,
    output reg  [2*LANES*10-1:0] engine_em_new,
    output reg  [2*LANES*10-1:0] engine_em_old,
    output reg  [          11:0] engine_em_weight,
    output wire                  engine_idle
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
    // The configuration is static while a job is in the core and a commit takes
    // hundreds of cycles, so the shifters run from a copy one cycle late.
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
    wire [3:0] type_in = engine_type_in;
    wire [SLOT_W-1:0] slot1a_in = cfg_type_slot1a[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] slot1b_in = cfg_type_slot1b[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] slot2a_in = cfg_type_slot2a[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] slot2b_in = cfg_type_slot2b[type_in*SLOT_W+:SLOT_W];
    wire [WEIGHT_W-1:0] w_rem_in = cfg_type_w_rem[type_in*WEIGHT_W+:WEIGHT_W];
    wire [WEIGHT_W-1:0] w_pair_in = cfg_type_w_pair[type_in*WEIGHT_W+:WEIGHT_W];
    wire same_row_in = clu_type_same_row[type_in];
    wire collect_in = engine_collect_in;
    wire emit_in = engine_emit_in;
    wire beat_in = collect_in || emit_in;
    wire side_in = engine_side_in;
    wire [SLOT_W-1:0] slot_in = engine_slot_in;
    wire word_in = engine_word_in;

    // ROLES OF THE BEAT
    // Same-row types give every check both roles. Cross-row types give R1 words
    // the c1 role and R2 words the c2 role.
    wire role1_in = !side_in;
    wire role2_in = same_row_in || side_in;
    wire pair_a_in = (slot_in == slot1a_in);
    wire pair_b_in = (slot_in == slot1b_in);
    wire rem1_in = !pair_a_in && !pair_b_in;
    wire rem2_in = (slot_in != slot2a_in) && (slot_in != slot2b_in);
    wire                pass_end_in  = collect_in && engine_last_in && (word_in == clu_fold2_q) &&
                                       (side_in == !same_row_in);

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
            clu_collect_s1  <= collect_in;
            clu_emit_s1     <= emit_in;
            clu_pass_end_s1 <= pass_end_in;
            if (beat_in) begin
                clu_side_s1            <= side_in;
                clu_slot_s1            <= slot_in;
                clu_word_s1            <= word_in;
                clu_first_s1           <= engine_first_in;
                clu_last_s1            <= engine_last_in;
                clu_role1_s1           <= role1_in;
                clu_role2_s1           <= role2_in;
                clu_pair_a_s1          <= pair_a_in;
                clu_pair_b_s1          <= pair_b_in;
                clu_rem1_s1            <= rem1_in;
                clu_rem2_s1            <= rem2_in;
                clu_w_rem_s1           <= w_rem_in;
                clu_w_pair_s1          <= w_pair_in;
                clu_word_off_s1        <= cfg_type_xchg_word_off[type_in];
                clu_group_rot_s1       <= cfg_type_xchg_group_rot[type_in*GROT_W+:GROT_W];
                clu_group_carry_s1     <= clu_type_group_carry[type_in*GROT_W+:GROT_W];
                clu_lane_rot_s1        <= cfg_type_xchg_lane_rot[type_in*ROT_W+:ROT_W];
                clu_inv_group_rot_s1   <= clu_type_inv_group_rot[type_in*GROT_W+:GROT_W];
                clu_inv_group_carry_s1 <= clu_type_inv_group_carry[type_in*GROT_W+:GROT_W];
                clu_inv_lane_rot_s1    <= clu_type_inv_lane_rot[type_in*ROT_W+:ROT_W];
            end
        end
    end

    always @(posedge clk) begin
        if (beat_in) begin
            clu_old0_s1 <= engine_old_in[0+:MSG_W];
            clu_old1_s1 <= engine_old_in[MSG_W+:MSG_W];
        end
    end

    wire clu_beat_s1 = clu_collect_s1 || clu_emit_s1;
    wire role1_active_s1 = clu_beat_s1 && clu_role1_s1;
    wire role2_active_s1 = clu_beat_s1 && clu_role2_s1;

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

    wire next_in_word = (slot_in != {SLOT_W{1'b0}});
    wire next_word_one = !word_in && clu_fold2_q;
    wire next_side_two = !side_in && !clu_pass_same_row_q;
    wire emit_next = emit_in && (next_in_word || next_word_one || next_side_two);
    wire [PREFIX_AW-1:0] emit_next_addr = next_in_word  ? {side_in, word_in, slot_in - 1'b1} :
                                          next_word_one ? {side_in, 1'b1, clu_last_slot_q[side_in]} :
                                                          {1'b1, 1'b0, clu_last_slot_q[1]};

    wire prefix_write = clu_collect_s1;
    wire prefix_read = !clu_collect_s1 && (clu_pass_end_s2 || emit_next);
    wire prefix_enable = prefix_write || prefix_read;
    wire [PREFIX_AW-1:0] prefix_addr   = clu_collect_s1  ? {clu_side_s1, clu_word_s1, clu_slot_s1} :
                                         clu_pass_end_s2 ? {2'b00, clu_last_slot_q[0]} :
                                                           emit_next_addr;
    wire [MSG_W-1:0] role1_prefix_wdata;
    wire [MSG_W-1:0] role2_prefix_wdata;
    wire role1_prefix_wempty;
    wire role2_prefix_wempty;
    wire [PREFIX_W-1:0] prefix_rdata;

    ajk_ram_sp #(
        .DEPTH(AJK_PREFIX_DEPTH),
        .WIDTH(PREFIX_W)
    ) u_prefix (
        .clk(clk),
        .ram_enable(prefix_enable),
        .ram_write(prefix_write),
        .ram_addr(prefix_addr),
        .ram_wdata({
            role2_prefix_wempty, role1_prefix_wempty, role2_prefix_wdata, role1_prefix_wdata
        }),
        .ram_rdata(prefix_rdata)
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
            clu_prefix_read_q <= prefix_read;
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
            clu_prefix_hold <= prefix_rdata;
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
    wire [  MSG_W-1:0] role1_v_s1;
    // The c2 role has no pair inputs, so its extrinsic inputs are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  MSG_W-1:0] role2_v_s1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2*MSG_W-1:0] role1_fold;
    wire [2*MSG_W-1:0] role2_fold;
    wire [  MSG_W-1:0] role1_msg_s2;
    wire [  MSG_W-1:0] role2_msg_s2;
    wire [2*MSG_W-1:0] pair_parity;
    wire [  MSG_W-1:0] pair_virtual;
    wire [  MSG_W-1:0] pair_msg_a;
    wire [  MSG_W-1:0] pair_msg_b;
    wire [  MSG_W-1:0] xchg_virtual;
    wire [  MSG_W-1:0] xchg_l2_x1;
    wire               xchg_valid_x0;
    wire               xchg_word_x0;
    wire               pair_busy;
    wire               xchg_busy;

    ajk_clu_role #(
        .LANES(LANES)
    ) u_role1 (
        .clk               (clk),
        .rst_n             (rst_n),
        .role_load_in      (beat_in),
        .role_post_in      (engine_post_in),
        .role_old_in       (engine_old_in[0+:MSG_W]),
        .role_active_s1    (role1_active_s1),
        .role_collect_s1   (clu_collect_s1),
        .role_first_s1     (clu_first_s1),
        .role_last_s1      (clu_last_s1),
        .role_rem_s1       (clu_rem1_s1),
        .role_word_s1      (clu_word_s1),
        .role_syndrome_s1  (clu_syndrome_s1),
        .role_v_s1         (role1_v_s1),
        .role_prefix_wdata (role1_prefix_wdata),
        .role_prefix_wempty(role1_prefix_wempty),
        .role_prefix_rdata (clu_prefix_hold[0+:MSG_W]),
        .role_prefix_rempty(clu_prefix_hold[2*MSG_W]),
        .role_fold         (role1_fold),
        .role_syndrome_s2  (clu_syndrome_s2),
        .role_virtual_s2   (pair_virtual),
        .role_msg_s2       (role1_msg_s2)
    );

    ajk_clu_role #(
        .LANES(LANES)
    ) u_role2 (
        .clk               (clk),
        .rst_n             (rst_n),
        .role_load_in      (beat_in),
        .role_post_in      (engine_post_in),
        .role_old_in       (engine_old_in[MSG_W+:MSG_W]),
        .role_active_s1    (role2_active_s1),
        .role_collect_s1   (clu_collect_s1),
        .role_first_s1     (clu_first_s1),
        .role_last_s1      (clu_last_s1),
        .role_rem_s1       (clu_rem2_s1),
        .role_word_s1      (clu_word_s1),
        .role_syndrome_s1  (clu_syndrome_s1),
        .role_v_s1         (role2_v_s1),
        .role_prefix_wdata (role2_prefix_wdata),
        .role_prefix_wempty(role2_prefix_wempty),
        .role_prefix_rdata (clu_prefix_hold[MSG_W+:MSG_W]),
        .role_prefix_rempty(clu_prefix_hold[2*MSG_W+1]),
        .role_fold         (role2_fold),
        .role_syndrome_s2  (clu_syndrome_s2),
        .role_virtual_s2   (xchg_virtual),
        .role_msg_s2       (role2_msg_s2)
    );

    // PAIR AND EXCHANGE
    // With two words a block, the per-word results of the exchange move up a word
    // when the emit pass leaves word 0 of the role that uses them.
    wire word_end_s2 = clu_emit_s2 && clu_last_s2 && !clu_word_s2 && clu_fold2_q;

    ajk_clu_pair #(
        .LANES(LANES)
    ) u_pair (
        .clk           (clk),
        .rst_n         (rst_n),
        .pair_cap_a_s1 (clu_collect_s1 && clu_role1_s1 && clu_pair_a_s1),
        .pair_cap_b_s1 (clu_collect_s1 && clu_role1_s1 && clu_pair_b_s1),
        .pair_launch_s1(clu_collect_s1 && clu_role1_s1 && clu_last_s1),
        .pair_word_s1  (clu_word_s1),
        .pair_v_s1     (role1_v_s1),
        .pair_valid_x0 (xchg_valid_x0),
        .pair_word_x0  (xchg_word_x0),
        .pair_l2_x1    (xchg_l2_x1),
        .pair_fold1    (role1_fold),
        .pair_advance  (word_end_s2 && clu_plane0_s2),
        .pair_parity   (pair_parity),
        .pair_virtual  (pair_virtual),
        .pair_msg_a    (pair_msg_a),
        .pair_msg_b    (pair_msg_b),
        .pair_busy     (pair_busy)
    );

    ajk_clu_exchange #(
        .LANES(LANES)
    ) u_exchange (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .cfg_lift_m             (clu_lift_m_q),
        .cfg_lane_count         (clu_lane_count_q),
        .cfg_lane_j             (clu_lane_j_q),
        .cfg_fold2              (clu_fold2_q),
        .xchg_start_s1          (clu_pass_end_s1),
        .xchg_word_off_s1       (clu_word_off_s1),
        .xchg_group_rot_s1      (clu_group_rot_s1),
        .xchg_group_carry_s1    (clu_group_carry_s1),
        .xchg_lane_rot_s1       (clu_lane_rot_s1),
        .xchg_inv_group_rot_s1  (clu_inv_group_rot_s1),
        .xchg_inv_group_carry_s1(clu_inv_group_carry_s1),
        .xchg_inv_lane_rot_s1   (clu_inv_lane_rot_s1),
        .xchg_fold1             (role1_fold),
        .xchg_fold2             (role2_fold),
        .xchg_parity            (pair_parity),
        .xchg_advance           (word_end_s2 && clu_role2_s2),
        .xchg_valid_x0          (xchg_valid_x0),
        .xchg_word_x0           (xchg_word_x0),
        .xchg_l2_x1             (xchg_l2_x1),
        .xchg_virtual           (xchg_virtual),
        .xchg_busy              (xchg_busy)
    );

    // EMIT PLANES
    // The planes load in every cycle and go out as zero, old message and weight
    // included, whenever this engine has no message on them. An idle engine then
    // never shows stale or unknown data, whatever its message planes held.
    wire plane0_on = clu_emit_s2 && clu_plane0_s2;
    wire plane1_on = clu_emit_s2 && clu_plane1_s2;
    wire [MSG_W-1:0] plane0_msg = clu_pair_a_s2 ? pair_msg_a :
                                  clu_pair_b_s2 ? pair_msg_b :
                                  role1_msg_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            engine_em_valid    <= 1'b0;
            engine_em_plane_en <= 2'b00;
            engine_em_weight   <= {(2 * WEIGHT_W) {1'b0}};
        end else begin
            engine_em_valid <= clu_emit_s2;
            engine_em_plane_en <= {plane1_on, plane0_on};
            engine_em_weight <= {
                plane1_on ? clu_weight1_s2 : {WEIGHT_W{1'b0}},
                plane0_on ? clu_weight0_s2 : {WEIGHT_W{1'b0}}
            };
        end
    end

    always @(posedge clk) begin
        engine_em_new <= {
            plane1_on ? role2_msg_s2 : {MSG_W{1'b0}}, plane0_on ? plane0_msg : {MSG_W{1'b0}}
        };
        engine_em_old <= {
            plane1_on ? clu_old1_s2 : {MSG_W{1'b0}}, plane0_on ? clu_old0_s2 : {MSG_W{1'b0}}
        };
    end

    // DRAIN
    assign engine_idle = !(clu_beat_s1 || clu_emit_s2 || engine_em_valid || pair_busy || xchg_busy);

endmodule
