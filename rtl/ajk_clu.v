// Cluster-region check unit: the cluster engines of one pass side by side, fed from one beat.

module ajk_clu #(
    parameter integer LANES       = 121,
    parameter integer CLU_ENGINES = 3
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [                 3:0] cfg_lift_m,
    input wire [                 6:0] cfg_lane_count,
    input wire [         LANES*4-1:0] cfg_lane_j,
    input wire                        cfg_fold2,
    input wire [                31:0] cfg_type_row1,
    input wire [                31:0] cfg_type_row2,
    input wire [                47:0] cfg_type_slot1a,
    input wire [                47:0] cfg_type_slot1b,
    input wire [                47:0] cfg_type_slot2a,
    input wire [                47:0] cfg_type_slot2b,
    input wire [                95:0] cfg_type_w_rem,
    input wire [                95:0] cfg_type_w_pair,
    input wire [                15:0] cfg_type_xchg_word_off,
    input wire [               111:0] cfg_type_xchg_group_rot,
    input wire [                63:0] cfg_type_xchg_lane_rot,
    input wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input wire [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    input wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry,

    // READ BEATS
    input wire                              msg_beat_valid,
    input wire [              LANES*17-1:0] msg_beat_post,
    input wire [2*CLU_ENGINES*LANES*10-1:0] msg_beat_old,
    input wire [                      35:0] msg_beat_tag,
    input wire [                 LANES-1:0] msg_beat_syndrome,

    // EMIT BEATS
    output reg                               clu_em_valid,
    output wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_new,
    output wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_old,
    output wire [         2*CLU_ENGINES-1:0] clu_em_plane_en,
    output wire [       2*CLU_ENGINES*6-1:0] clu_em_weight,
    output reg  [         CLU_ENGINES*8-1:0] clu_em_entry,
    output reg  [                       2:0] clu_em_post_word,
    output reg  [                       6:0] clu_em_group_rot,
    output reg  [                       3:0] clu_em_lane_rot,
    output reg                               clu_em_pass_last,

    output wire clu_idle
);

    `include "ajk_defs.vh"

    localparam integer ENGINES = CLU_ENGINES;
    localparam integer LLR_W = AJK_LLR_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer SLOT_W = AJK_SLOT_W;
    localparam integer TYPE_W = AJK_TYPE_W;
    localparam integer TYPES = AJK_MAX_TYPES;
    localparam integer CPASS_W = AJK_CPASS_W;
    localparam integer ENTRY_W = AJK_ENTRY_W;
    localparam integer ROW_W = AJK_ROW_W;
    localparam integer GROT_W = AJK_GROT_W;
    localparam integer ROT_W = AJK_ROT_W;
    localparam integer WEIGHT_W = AJK_WEIGHT_W;
    localparam integer WB_W = AJK_PWORD_W + AJK_GROT_W + AJK_ROT_W;

    genvar type_index;
    genvar engine;

    // DERIVED CONFIGURATION
    // Registered because the configuration is static while a job is in the core
    // and no read beat reaches this unit in the cycle after a commit's last
    // write (the cluster checker asserts it).
    reg  [       TYPES-1:0] clu_type_same_row;
    reg  [TYPES*GROT_W-1:0] clu_type_group_carry;  // (q·m + m) mod N
    reg  [TYPES*GROT_W-1:0] clu_type_inv_group_rot;  // (N - q·m) mod N
    reg  [TYPES*GROT_W-1:0] clu_type_inv_group_carry;  // (N - carry) mod N
    reg  [ TYPES*ROT_W-1:0] clu_type_inv_lane_rot;  // (m - b) mod m

    // q·m never passes N - m, the rotation of the last group, so the wrapped
    // rotation needs no compare behind its add and N - m - q·m is already
    // (N - carry) mod N.
    wire [      GROT_W-1:0] clu_lift_m = {{(GROT_W - AJK_LIFT_W) {1'b0}}, cfg_lift_m};
    wire [      GROT_W-1:0] clu_last_group = cfg_lane_count - clu_lift_m;

    generate
        for (type_index = 0; type_index < TYPES; type_index = type_index + 1) begin : g_type
            wire [ROW_W-1:0] row1 = cfg_type_row1[type_index*ROW_W+:ROW_W];
            wire [ROW_W-1:0] row2 = cfg_type_row2[type_index*ROW_W+:ROW_W];
            wire [GROT_W-1:0] group_rot = cfg_type_xchg_group_rot[type_index*GROT_W+:GROT_W];
            wire [ROT_W-1:0] lane_rot = cfg_type_xchg_lane_rot[type_index*ROT_W+:ROT_W];
            wire [GROT_W-1:0] group_carry = (group_rot == clu_last_group) ? {GROT_W{1'b0}} : group_rot + clu_lift_m;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    clu_type_same_row[type_index]                       <= 1'b0;
                    clu_type_group_carry[type_index*GROT_W+:GROT_W]     <= {GROT_W{1'b0}};
                    clu_type_inv_group_rot[type_index*GROT_W+:GROT_W]   <= {GROT_W{1'b0}};
                    clu_type_inv_group_carry[type_index*GROT_W+:GROT_W] <= {GROT_W{1'b0}};
                    clu_type_inv_lane_rot[type_index*ROT_W+:ROT_W]      <= {ROT_W{1'b0}};
                end else begin
                    clu_type_same_row[type_index] <= (row1 == row2);
                    clu_type_group_carry[type_index*GROT_W+:GROT_W] <= group_carry;
                    clu_type_inv_group_rot[type_index*GROT_W+:GROT_W]     <=
                        (group_rot == {GROT_W{1'b0}}) ? {GROT_W{1'b0}} : cfg_lane_count - group_rot;
                    clu_type_inv_group_carry[type_index*GROT_W+:GROT_W] <= clu_last_group - group_rot;
                    clu_type_inv_lane_rot[type_index*ROT_W+:ROT_W]        <=
                        (lane_rot == {ROT_W{1'b0}}) ? {ROT_W{1'b0}} : cfg_lift_m - lane_rot;
                end
            end
        end
    endgenerate

    // BEAT DECODE
    wire [1:0] clu_kind_in = msg_beat_tag[AJK_TAG_KIND_LSB+:2];
    wire clu_collect_in = msg_beat_valid && (clu_kind_in == AJK_KIND_COLLECT);
    wire clu_emit_in = msg_beat_valid && (clu_kind_in == AJK_KIND_EMIT);
    wire clu_side_in = msg_beat_tag[AJK_TAG_SIDE];
    wire [SLOT_W-1:0] clu_slot_in = msg_beat_tag[AJK_TAG_SLOT_LSB+:SLOT_W];
    wire clu_word_in = msg_beat_tag[AJK_TAG_WORD];
    wire [CPASS_W-1:0] clu_cpass_in = msg_beat_tag[AJK_TAG_CPASS_LSB+:CPASS_W];
    wire clu_first_in = msg_beat_tag[AJK_TAG_FIRST];
    wire clu_last_in = msg_beat_tag[AJK_TAG_LAST];
    wire clu_pass_last_in = msg_beat_tag[AJK_TAG_PASS_LAST];
    wire [ENTRY_W-1:0] clu_entry_tag_in = msg_beat_tag[AJK_TAG_ENTRY_LSB+:ENTRY_W];
    wire [WB_W-1:0] clu_wb_in = {
        msg_beat_tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W],
        msg_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W],
        msg_beat_tag[AJK_TAG_LROT_LSB+:AJK_ROT_W]
    };

    // PASS TABLE
    // Engine 0 writes back to the tag's entry. The other engines take their
    // pass's entry base plus 8·w + k.
    wire [ENGINES-1:0] clu_engine_en_in;
    wire [ENGINES*TYPE_W-1:0] clu_engine_type_in;
    wire [ENGINES*ENTRY_W-1:0] clu_engine_entry_in;

    generate
        for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_pass_table
            wire [ENTRY_W-1:0] entry_base = cfg_cpass_entry[(clu_cpass_in*ENGINES+engine)*ENTRY_W+:ENTRY_W];

            assign clu_engine_en_in[engine] = cfg_cpass_engine_en[clu_cpass_in*ENGINES+engine];
            assign clu_engine_type_in[engine*TYPE_W+:TYPE_W] = cfg_cpass_type[(clu_cpass_in*ENGINES+engine)*TYPE_W+:TYPE_W];

            if (engine == 0) begin : g_tag_entry
                // Only the tag's entry is used for engine 0, so its base is left unread.
                /* verilator lint_off UNUSEDSIGNAL */
                wire [ENTRY_W-1:0] unused_base = entry_base;
                /* verilator lint_on UNUSEDSIGNAL */
                assign clu_engine_entry_in[0+:ENTRY_W] = clu_entry_tag_in;
            end else begin : g_table_entry
                assign clu_engine_entry_in[engine*ENTRY_W+:ENTRY_W] =
                    entry_base + {{(ENTRY_W - 4) {1'b0}}, clu_word_in, clu_slot_in};
            end
        end
    endgenerate

    // SHARED STAGES
    reg                       clu_beat_s1;
    reg                       clu_emit_s1;
    reg                       clu_pass_last_s1;
    reg [           WB_W-1:0] clu_wb_s1;
    reg [ENGINES*ENTRY_W-1:0] clu_entry_s1;
    reg [          LANES-1:0] clu_syndrome_s1;
    reg                       clu_emit_s2;
    reg                       clu_pass_last_s2;
    reg [           WB_W-1:0] clu_wb_s2;
    reg [ENGINES*ENTRY_W-1:0] clu_entry_s2;
    reg [          LANES-1:0] clu_syndrome_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_beat_s1      <= 1'b0;
            clu_emit_s1      <= 1'b0;
            clu_pass_last_s1 <= 1'b0;
            clu_wb_s1        <= {WB_W{1'b0}};
            clu_entry_s1     <= {(ENGINES * ENTRY_W) {1'b0}};
            clu_emit_s2      <= 1'b0;
            clu_pass_last_s2 <= 1'b0;
            clu_wb_s2        <= {WB_W{1'b0}};
            clu_entry_s2     <= {(ENGINES * ENTRY_W) {1'b0}};
        end else begin
            clu_beat_s1 <= clu_collect_in || clu_emit_in;
            clu_emit_s1 <= clu_emit_in;
            clu_emit_s2 <= clu_emit_s1;
            if (clu_emit_in) begin
                clu_pass_last_s1 <= clu_pass_last_in;
                clu_wb_s1        <= clu_wb_in;
                clu_entry_s1     <= clu_engine_entry_in;
            end
            if (clu_emit_s1) begin
                clu_pass_last_s2 <= clu_pass_last_s1;
                clu_wb_s2        <= clu_wb_s1;
                clu_entry_s2     <= clu_entry_s1;
            end
        end
    end

    always @(posedge clk) begin
        if (clu_collect_in || clu_emit_in) begin
            clu_syndrome_s1 <= msg_beat_syndrome;
        end
        if (clu_emit_s1) begin
            clu_syndrome_s2 <= clu_syndrome_s1;
        end
    end

    // ENGINES
    // The engines' emit flags are read only by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ENGINES-1:0] clu_engine_em_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ENGINES-1:0] clu_engine_idle;
    wire [ENGINES-1:0] clu_engine_collect_in = {ENGINES{clu_collect_in}} & clu_engine_en_in;
    wire [ENGINES-1:0] clu_engine_emit_in = {ENGINES{clu_emit_in}} & clu_engine_en_in;

    generate
        for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
            ajk_clu_engine #(
                .LANES(LANES)
            ) u_engine (
                .clk                     (clk),
                .rst_n                   (rst_n),
                .cfg_lift_m              (cfg_lift_m),
                .cfg_lane_count          (cfg_lane_count),
                .cfg_lane_j              (cfg_lane_j),
                .cfg_fold2               (cfg_fold2),
                .cfg_type_slot1a         (cfg_type_slot1a),
                .cfg_type_slot1b         (cfg_type_slot1b),
                .cfg_type_slot2a         (cfg_type_slot2a),
                .cfg_type_slot2b         (cfg_type_slot2b),
                .cfg_type_w_rem          (cfg_type_w_rem),
                .cfg_type_w_pair         (cfg_type_w_pair),
                .cfg_type_xchg_word_off  (cfg_type_xchg_word_off),
                .cfg_type_xchg_group_rot (cfg_type_xchg_group_rot),
                .cfg_type_xchg_lane_rot  (cfg_type_xchg_lane_rot),
                .clu_type_same_row       (clu_type_same_row),
                .clu_type_group_carry    (clu_type_group_carry),
                .clu_type_inv_group_rot  (clu_type_inv_group_rot),
                .clu_type_inv_group_carry(clu_type_inv_group_carry),
                .clu_type_inv_lane_rot   (clu_type_inv_lane_rot),
                .clu_engine_collect_in   (clu_engine_collect_in[engine]),
                .clu_engine_emit_in      (clu_engine_emit_in[engine]),
                .clu_engine_type_in      (clu_engine_type_in[engine*TYPE_W+:TYPE_W]),
                .clu_engine_side_in      (clu_side_in),
                .clu_engine_slot_in      (clu_slot_in),
                .clu_engine_word_in      (clu_word_in),
                .clu_engine_first_in     (clu_first_in),
                .clu_engine_last_in      (clu_last_in),
                .clu_engine_post_in      (msg_beat_post),
                .clu_engine_old_in       (msg_beat_old[engine*2*MSG_W+:2*MSG_W]),
                .clu_syndrome_s1         (clu_syndrome_s1),
                .clu_syndrome_s2         (clu_syndrome_s2),
                .clu_engine_em_valid     (clu_engine_em_valid[engine]),
                .clu_engine_em_plane_en  (clu_em_plane_en[engine*2+:2]),
                .clu_engine_em_new       (clu_em_new[engine*2*MSG_W+:2*MSG_W]),
                .clu_engine_em_old       (clu_em_old[engine*2*MSG_W+:2*MSG_W]),
                .clu_engine_em_weight    (clu_em_weight[engine*2*WEIGHT_W+:2*WEIGHT_W]),
                .clu_engine_idle         (clu_engine_idle[engine])
            );
        end
    endgenerate

    // EMIT BEAT
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_em_valid     <= 1'b0;
            clu_em_entry     <= {(ENGINES * ENTRY_W) {1'b0}};
            clu_em_post_word <= {AJK_PWORD_W{1'b0}};
            clu_em_group_rot <= {AJK_GROT_W{1'b0}};
            clu_em_lane_rot  <= {AJK_ROT_W{1'b0}};
            clu_em_pass_last <= 1'b0;
        end else begin
            clu_em_valid     <= clu_emit_s2;
            clu_em_pass_last <= clu_emit_s2 && clu_pass_last_s2;
            if (clu_emit_s2) begin
                clu_em_entry <= clu_entry_s2;
                {clu_em_post_word, clu_em_group_rot, clu_em_lane_rot} <= clu_wb_s2;
            end
        end
    end

    // DRAIN
    assign clu_idle = !(clu_beat_s1 || clu_emit_s2 || clu_em_valid) && (&clu_engine_idle);

endmodule
