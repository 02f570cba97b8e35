// Cluster-region check unit: collect, exchange, pair logic and emit of one cluster type at a time.

module ajk_clu #(
    parameter integer LANES = 121
) (
    input  wire                clk,
    input  wire                rst_n,

    // CONFIGURATION
    input  wire [3:0]          cfg_lift_m,
    input  wire [6:0]          cfg_lane_count,
    input  wire [LANES*4-1:0]  cfg_lane_j,
    input  wire                cfg_fold2,
    input  wire [31:0]         cfg_type_row1,
    input  wire [31:0]         cfg_type_row2,
    input  wire [47:0]         cfg_type_slot1a,
    input  wire [47:0]         cfg_type_slot1b,
    input  wire [47:0]         cfg_type_slot2a,
    input  wire [47:0]         cfg_type_slot2b,
    input  wire [95:0]         cfg_type_w_rem,
    input  wire [95:0]         cfg_type_w_pair,
    input  wire [15:0]         cfg_type_xchg_word_off,
    input  wire [111:0]        cfg_type_xchg_group_rot,
    input  wire [63:0]         cfg_type_xchg_lane_rot,

    // READ BEATS
    input  wire                msg_beat_valid,
    input  wire [LANES*17-1:0] msg_beat_post,
    input  wire [LANES*10-1:0] msg_beat_old0,
    input  wire [LANES*10-1:0] msg_beat_old1,
    input  wire [35:0]         msg_beat_tag,
    input  wire [LANES-1:0]    msg_beat_syndrome,

    // EMIT BEATS
    output reg                 clu_em_valid,
    output reg  [LANES*10-1:0] clu_em_new0,
    output reg  [LANES*10-1:0] clu_em_new1,
    output reg  [LANES*10-1:0] clu_em_old0,
    output reg  [LANES*10-1:0] clu_em_old1,
    output reg  [1:0]          clu_em_plane_en,
    output reg  [5:0]          clu_em_weight0,
    output reg  [5:0]          clu_em_weight1,
    output reg  [7:0]          clu_em_entry,
    output reg  [2:0]          clu_em_post_word,
    output reg  [6:0]          clu_em_group_rot,
    output reg  [3:0]          clu_em_lane_rot,
    output reg                 clu_em_pass_last,

    output wire                clu_idle
);

`include "ajk_defs.vh"

    localparam integer LLR_W      = AJK_LLR_W;
    localparam integer MSG_W      = LANES * LLR_W;
    localparam integer SLOT_W     = AJK_SLOT_W;
    localparam integer TYPE_W     = AJK_TYPE_W;
    localparam integer ROW_W      = AJK_ROW_W;
    localparam integer WEIGHT_W   = AJK_WEIGHT_W;
    localparam integer GROT_W     = AJK_GROT_W;
    localparam integer ROT_W      = AJK_ROT_W;
    localparam integer WB_W       = AJK_ENTRY_W + AJK_PWORD_W + AJK_GROT_W + AJK_ROT_W;
    localparam integer PREFIX_AW  = 5;                         // side, word, slot
    localparam integer PREFIX_W   = 2 * MSG_W + 2;             // both roles with their empty flags

    // BEAT DECODE
    wire [1:0]          kind_in      = msg_beat_tag[AJK_TAG_KIND_LSB+:2];
    wire                collect_in   = msg_beat_valid && (kind_in == AJK_KIND_COLLECT);
    wire                emit_in      = msg_beat_valid && (kind_in == AJK_KIND_EMIT);
    wire                side_in      = msg_beat_tag[AJK_TAG_SIDE];
    wire [SLOT_W-1:0]   slot_in      = msg_beat_tag[AJK_TAG_SLOT_LSB+:SLOT_W];
    wire                word_in      = msg_beat_tag[AJK_TAG_WORD];
    wire [TYPE_W-1:0]   type_in      = msg_beat_tag[AJK_TAG_TYPE_LSB+:TYPE_W];
    wire                first_in     = msg_beat_tag[AJK_TAG_FIRST];
    wire                last_in      = msg_beat_tag[AJK_TAG_LAST];
    wire                pass_last_in = msg_beat_tag[AJK_TAG_PASS_LAST];
    wire [WB_W-1:0]     wb_in        = {msg_beat_tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W],
                                        msg_beat_tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W],
                                        msg_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W],
                                        msg_beat_tag[AJK_TAG_LROT_LSB+:AJK_ROT_W]};

    // TYPE FIELDS
    wire [ROW_W-1:0]    row1_in      = cfg_type_row1[type_in*ROW_W+:ROW_W];
    wire [ROW_W-1:0]    row2_in      = cfg_type_row2[type_in*ROW_W+:ROW_W];
    wire [SLOT_W-1:0]   slot1a_in    = cfg_type_slot1a[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0]   slot1b_in    = cfg_type_slot1b[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0]   slot2a_in    = cfg_type_slot2a[type_in*SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0]   slot2b_in    = cfg_type_slot2b[type_in*SLOT_W+:SLOT_W];
    wire [WEIGHT_W-1:0] w_rem_in     = cfg_type_w_rem[type_in*WEIGHT_W+:WEIGHT_W];
    wire [WEIGHT_W-1:0] w_pair_in    = cfg_type_w_pair[type_in*WEIGHT_W+:WEIGHT_W];
    wire                same_row_in  = (row1_in == row2_in);

    // ROLES OF THE BEAT
    // Same-row types give every check both roles. Cross-row types give R1 words
    // the c1 role and R2 words the c2 role.
    wire                role1_in     = !side_in;
    wire                role2_in     = same_row_in || side_in;
    wire                pair_a_in    = (slot_in == slot1a_in);
    wire                pair_b_in    = (slot_in == slot1b_in);
    wire                rem1_in      = !pair_a_in && !pair_b_in;
    wire                rem2_in      = (slot_in != slot2a_in) && (slot_in != slot2b_in);
    wire                pass_end_in  = collect_in && last_in && (word_in == cfg_fold2) &&
                                       (side_in == !same_row_in);

    // FOLD STAGE
    reg                 clu_collect_s1;
    reg                 clu_emit_s1;
    reg                 clu_side_s1;
    reg  [SLOT_W-1:0]   clu_slot_s1;
    reg                 clu_word_s1;
    reg                 clu_first_s1;
    reg                 clu_last_s1;
    reg                 clu_pass_end_s1;
    reg                 clu_pass_last_s1;
    reg                 clu_role1_s1;
    reg                 clu_role2_s1;
    reg                 clu_pair_a_s1;
    reg                 clu_pair_b_s1;
    reg                 clu_rem1_s1;
    reg                 clu_rem2_s1;
    reg  [WEIGHT_W-1:0] clu_w_rem_s1;
    reg  [WEIGHT_W-1:0] clu_w_pair_s1;
    reg                 clu_word_off_s1;
    reg  [GROT_W-1:0]   clu_group_rot_s1;
    reg  [ROT_W-1:0]    clu_lane_rot_s1;
    reg  [WB_W-1:0]     clu_wb_s1;
    reg  [LANES-1:0]    clu_syndrome_s1;
    reg  [MSG_W-1:0]    clu_old0_s1;
    reg  [MSG_W-1:0]    clu_old1_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_collect_s1   <= 1'b0;
            clu_emit_s1      <= 1'b0;
            clu_side_s1      <= 1'b0;
            clu_slot_s1      <= {SLOT_W{1'b0}};
            clu_word_s1      <= 1'b0;
            clu_first_s1     <= 1'b0;
            clu_last_s1      <= 1'b0;
            clu_pass_end_s1  <= 1'b0;
            clu_pass_last_s1 <= 1'b0;
            clu_role1_s1     <= 1'b0;
            clu_role2_s1     <= 1'b0;
            clu_pair_a_s1    <= 1'b0;
            clu_pair_b_s1    <= 1'b0;
            clu_rem1_s1      <= 1'b0;
            clu_rem2_s1      <= 1'b0;
            clu_w_rem_s1     <= {WEIGHT_W{1'b0}};
            clu_w_pair_s1    <= {WEIGHT_W{1'b0}};
            clu_word_off_s1  <= 1'b0;
            clu_group_rot_s1 <= {GROT_W{1'b0}};
            clu_lane_rot_s1  <= {ROT_W{1'b0}};
            clu_wb_s1        <= {WB_W{1'b0}};
        end else begin
            clu_collect_s1  <= collect_in;
            clu_emit_s1     <= emit_in;
            clu_pass_end_s1 <= pass_end_in;
            if (collect_in || emit_in) begin
                clu_side_s1      <= side_in;
                clu_slot_s1      <= slot_in;
                clu_word_s1      <= word_in;
                clu_first_s1     <= first_in;
                clu_last_s1      <= last_in;
                clu_pass_last_s1 <= pass_last_in;
                clu_role1_s1     <= role1_in;
                clu_role2_s1     <= role2_in;
                clu_pair_a_s1    <= pair_a_in;
                clu_pair_b_s1    <= pair_b_in;
                clu_rem1_s1      <= rem1_in;
                clu_rem2_s1      <= rem2_in;
                clu_w_rem_s1     <= w_rem_in;
                clu_w_pair_s1    <= w_pair_in;
                clu_word_off_s1  <= cfg_type_xchg_word_off[type_in];
                clu_group_rot_s1 <= cfg_type_xchg_group_rot[type_in*GROT_W+:GROT_W];
                clu_lane_rot_s1  <= cfg_type_xchg_lane_rot[type_in*ROT_W+:ROT_W];
                clu_wb_s1        <= wb_in;
            end
        end
    end

    always @(posedge clk) begin
        if (collect_in || emit_in) begin
            clu_syndrome_s1 <= msg_beat_syndrome;
            clu_old0_s1     <= msg_beat_old0;
            clu_old1_s1     <= msg_beat_old1;
        end
    end

    wire clu_beat_s1    = clu_collect_s1 || clu_emit_s1;
    wire role1_active_s1 = clu_beat_s1 && clu_role1_s1;
    wire role2_active_s1 = clu_beat_s1 && clu_role2_s1;

    // PREFIX MEMORY
    // Written by the fold stage of collect beats, read by emit beats on arrival.
    // The emit gap keeps the two apart.
    wire                 prefix_enable = clu_collect_s1 || emit_in;
    wire                 prefix_write  = clu_collect_s1;
    wire [PREFIX_AW-1:0] prefix_addr   = clu_collect_s1 ? {clu_side_s1, clu_word_s1, clu_slot_s1} :
                                                          {side_in, word_in, slot_in};
    wire [MSG_W-1:0]     role1_prefix_wdata;
    wire [MSG_W-1:0]     role2_prefix_wdata;
    wire                 role1_prefix_wempty;
    wire                 role2_prefix_wempty;
    wire [PREFIX_W-1:0]  prefix_rdata;

    ajk_ram_sp #(
        .DEPTH(AJK_PREFIX_DEPTH),
        .WIDTH(PREFIX_W)
    ) u_prefix (
        .clk       (clk),
        .ram_enable(prefix_enable),
        .ram_write (prefix_write),
        .ram_addr  (prefix_addr),
        .ram_wdata ({role2_prefix_wempty, role1_prefix_wempty, role2_prefix_wdata, role1_prefix_wdata}),
        .ram_rdata (prefix_rdata)
    );

    // MESSAGE STAGE
    reg                 clu_emit_s2;
    reg                 clu_word_s2;
    reg                 clu_last_s2;
    reg                 clu_role2_s2;
    reg                 clu_plane0_s2;
    reg                 clu_plane1_s2;
    reg                 clu_pair_a_s2;
    reg                 clu_pair_b_s2;
    reg                 clu_pass_last_s2;
    reg  [WEIGHT_W-1:0] clu_weight0_s2;
    reg  [WEIGHT_W-1:0] clu_weight1_s2;
    reg  [WB_W-1:0]     clu_wb_s2;
    reg  [LANES-1:0]    clu_syndrome_s2;
    reg  [MSG_W-1:0]    clu_old0_s2;
    reg  [MSG_W-1:0]    clu_old1_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_emit_s2      <= 1'b0;
            clu_word_s2      <= 1'b0;
            clu_last_s2      <= 1'b0;
            clu_role2_s2     <= 1'b0;
            clu_plane0_s2    <= 1'b0;
            clu_plane1_s2    <= 1'b0;
            clu_pair_a_s2    <= 1'b0;
            clu_pair_b_s2    <= 1'b0;
            clu_pass_last_s2 <= 1'b0;
            clu_weight0_s2   <= {WEIGHT_W{1'b0}};
            clu_weight1_s2   <= {WEIGHT_W{1'b0}};
            clu_wb_s2        <= {WB_W{1'b0}};
        end else begin
            clu_emit_s2 <= clu_emit_s1;
            if (clu_emit_s1) begin
                clu_word_s2      <= clu_word_s1;
                clu_last_s2      <= clu_last_s1;
                clu_role2_s2     <= clu_role2_s1;
                clu_plane0_s2    <= clu_role1_s1;
                clu_plane1_s2    <= clu_role2_s1 && clu_rem2_s1;
                clu_pair_a_s2    <= clu_pair_a_s1;
                clu_pair_b_s2    <= clu_pair_b_s1;
                clu_pass_last_s2 <= clu_pass_last_s1;
                clu_weight0_s2   <= clu_rem1_s1 ? clu_w_rem_s1 : clu_w_pair_s1;
                clu_weight1_s2   <= clu_w_rem_s1;
                clu_wb_s2        <= clu_wb_s1;
            end
        end
    end

    always @(posedge clk) begin
        if (clu_emit_s1) begin
            clu_syndrome_s2 <= clu_syndrome_s1;
            clu_old0_s2     <= clu_old0_s1;
            clu_old1_s2     <= clu_old1_s1;
        end
    end

    // ROLES
    wire [MSG_W-1:0]   role1_v_s1;
    // The c2 role has no pair inputs, so its extrinsic inputs are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [MSG_W-1:0]   role2_v_s1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2*MSG_W-1:0] role1_fold;
    wire [2*MSG_W-1:0] role2_fold;
    wire [MSG_W-1:0]   role1_msg_s2;
    wire [MSG_W-1:0]   role2_msg_s2;
    wire [2*MSG_W-1:0] pair_parity;
    wire [MSG_W-1:0]   pair_virtual;
    wire [MSG_W-1:0]   pair_msg_a;
    wire [MSG_W-1:0]   pair_msg_b;
    wire [MSG_W-1:0]   xchg_virtual;
    wire [MSG_W-1:0]   xchg_l2_x1;
    wire               xchg_valid_x0;
    wire               xchg_word_x0;
    wire               pair_busy;
    wire               xchg_busy;

    ajk_clu_role #(
        .LANES(LANES)
    ) u_role1 (
        .clk               (clk),
        .rst_n             (rst_n),
        .role_load_in      (collect_in || emit_in),
        .role_post_in      (msg_beat_post),
        .role_old_in       (msg_beat_old0),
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
        .role_prefix_rdata (prefix_rdata[0+:MSG_W]),
        .role_prefix_rempty(prefix_rdata[2*MSG_W]),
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
        .role_load_in      (collect_in || emit_in),
        .role_post_in      (msg_beat_post),
        .role_old_in       (msg_beat_old1),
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
        .role_prefix_rdata (prefix_rdata[MSG_W+:MSG_W]),
        .role_prefix_rempty(prefix_rdata[2*MSG_W+1]),
        .role_fold         (role2_fold),
        .role_syndrome_s2  (clu_syndrome_s2),
        .role_virtual_s2   (xchg_virtual),
        .role_msg_s2       (role2_msg_s2)
    );

    // PAIR AND EXCHANGE
    // With two words a block, the per-word results of the exchange move up a word
    // when the emit pass leaves word 0 of the role that uses them.
    wire word_end_s2 = clu_emit_s2 && clu_last_s2 && !clu_word_s2 && cfg_fold2;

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
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_lift_m       (cfg_lift_m),
        .cfg_lane_count   (cfg_lane_count),
        .cfg_lane_j       (cfg_lane_j),
        .cfg_fold2        (cfg_fold2),
        .xchg_start_s1    (clu_pass_end_s1),
        .xchg_word_off_s1 (clu_word_off_s1),
        .xchg_group_rot_s1(clu_group_rot_s1),
        .xchg_lane_rot_s1 (clu_lane_rot_s1),
        .xchg_fold1       (role1_fold),
        .xchg_fold2       (role2_fold),
        .xchg_parity      (pair_parity),
        .xchg_advance     (word_end_s2 && clu_role2_s2),
        .xchg_valid_x0    (xchg_valid_x0),
        .xchg_word_x0     (xchg_word_x0),
        .xchg_l2_x1       (xchg_l2_x1),
        .xchg_virtual     (xchg_virtual),
        .xchg_busy        (xchg_busy)
    );

    // EMIT OUTPUT
    wire [MSG_W-1:0] plane0_msg = clu_pair_a_s2 ? pair_msg_a :
                                  clu_pair_b_s2 ? pair_msg_b :
                                  role1_msg_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_em_valid     <= 1'b0;
            clu_em_plane_en  <= 2'b00;
            clu_em_weight0   <= {WEIGHT_W{1'b0}};
            clu_em_weight1   <= {WEIGHT_W{1'b0}};
            clu_em_entry     <= {AJK_ENTRY_W{1'b0}};
            clu_em_post_word <= {AJK_PWORD_W{1'b0}};
            clu_em_group_rot <= {AJK_GROT_W{1'b0}};
            clu_em_lane_rot  <= {AJK_ROT_W{1'b0}};
            clu_em_pass_last <= 1'b0;
        end else begin
            clu_em_valid <= clu_emit_s2;
            if (clu_emit_s2) begin
                clu_em_plane_en  <= {clu_plane1_s2, clu_plane0_s2};
                clu_em_weight0   <= clu_weight0_s2;
                clu_em_weight1   <= clu_weight1_s2;
                {clu_em_entry, clu_em_post_word, clu_em_group_rot, clu_em_lane_rot} <= clu_wb_s2;
                clu_em_pass_last <= clu_pass_last_s2;
            end else begin
                clu_em_plane_en  <= 2'b00;
                clu_em_pass_last <= 1'b0;
            end
        end
    end

    // A plane without a message goes out as zero, old message included. Its edge
    // entry may never have been written, and its unknown value must not reach the
    // damping arithmetic of the variable unit in simulation.
    always @(posedge clk) begin
        if (clu_emit_s2) begin
            clu_em_new0 <= clu_plane0_s2 ? plane0_msg : {MSG_W{1'b0}};
            clu_em_new1 <= clu_plane1_s2 ? role2_msg_s2 : {MSG_W{1'b0}};
            clu_em_old0 <= clu_plane0_s2 ? clu_old0_s2 : {MSG_W{1'b0}};
            clu_em_old1 <= clu_plane1_s2 ? clu_old1_s2 : {MSG_W{1'b0}};
        end
    end

    // DRAIN
    assign clu_idle = !(clu_beat_s1 || clu_emit_s2 || clu_em_valid || pair_busy || xchg_busy);

endmodule
