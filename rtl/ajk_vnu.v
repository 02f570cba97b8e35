// Variable unit: posterior arrays, damping, weighting and accumulation.

module ajk_vnu #(
    parameter integer LANES = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES = 3,
    parameter integer POST_WORDS = 8,  // reduced only for formal
    parameter integer PLANES = (CLUSTER_ENABLE != 0) ? 2 * CLU_ENGINES : 1,  // derived, never set
    parameter integer ENGINES = (CLUSTER_ENABLE != 0) ? CLU_ENGINES : 1  // derived, never set
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [8*10-1:0] cfg_prior,
    input wire [     3:0] cfg_block_cols,
    input wire            cfg_fold2,
    input wire [     6:0] cfg_lane_count,
    input wire [     3:0] cfg_damping,
    input wire            cfg_layered,

    // READ BEATS
    input  wire                seq_rd_valid,
    input  wire [         2:0] seq_rd_post_word,
    output reg  [LANES*17-1:0] vnu_rd_post,

    // EMIT BEATS FROM THE PLAIN CHECK UNIT
    input wire                cnu_em_valid,
    input wire [LANES*10-1:0] cnu_em_new,
    input wire [LANES*10-1:0] cnu_em_old,
    input wire [         7:0] cnu_em_entry,
    input wire [         2:0] cnu_em_post_word,
    input wire [         6:0] cnu_em_group_rot,
    input wire [         3:0] cnu_em_lane_rot,
    input wire                cnu_em_pass_last,

    // EMIT BEATS FROM THE CLUSTER UNIT
    input wire                       clu_em_valid,
    input wire [PLANES*LANES*10-1:0] clu_em_new,
    input wire [PLANES*LANES*10-1:0] clu_em_old,
    input wire [         PLANES-1:0] clu_em_plane_en,
    input wire [       PLANES*6-1:0] clu_em_weight,
    input wire [      ENGINES*8-1:0] clu_em_entry,
    input wire [                2:0] clu_em_post_word,
    input wire [                6:0] clu_em_group_rot,
    input wire [                3:0] clu_em_lane_rot,
    input wire                       clu_em_pass_last,

    // EDGE WRITE AND INVERSE SHIFT THROUGH THE MESSAGE UNIT
    output wire                       vnu_wr_valid,
    output reg  [      ENGINES*8-1:0] vnu_wr_entry,
    output reg  [         PLANES-1:0] vnu_wr_plane_en,
    output reg  [PLANES*LANES*10-1:0] vnu_wr_msg,
    output wire                       vnu_sum_valid,
    output reg  [       LANES*13-1:0] vnu_sum_delta,
    output reg  [                6:0] vnu_sum_group_rot,
    output reg  [                3:0] vnu_sum_lane_rot,
    input  wire [       LANES*13-1:0] msg_sh_delta,

    // SEQUENCER
    input  wire                  seq_job_start,
    input  wire                  seq_flood_swap,
    input  wire                  seq_layer_end,
    input  wire                  seq_snapshot,
    output reg                   vnu_acc_last,
    output reg  [   8*LANES-1:0] vnu_snap,
    output wire [8*LANES*17-1:0] vnu_post,

    output wire vnu_idle
);

    `include "ajk_defs.vh"

    localparam integer WORDS = POST_WORDS;
    localparam integer WORD_IDX = AJK_PWORD_W;
    localparam integer POST_W = AJK_POST_W;
    localparam integer LLR_W = AJK_LLR_W;
    localparam integer DELTA_W = AJK_DELTA_W;
    localparam integer WEIGHT_W = AJK_WEIGHT_W;
    localparam integer ALPHA_W = AJK_ALPHA_W;
    localparam integer ENTRY_W = AJK_ENTRY_W;
    localparam integer GROT_W = AJK_GROT_W;
    localparam integer ROT_W = AJK_ROT_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer SUM_W = LANES * DELTA_W;
    localparam integer WORD_W = LANES * POST_W;
    localparam integer ARRAY_W = WORDS * WORD_W;
    localparam integer DAMP_W = LLR_W + ALPHA_W + 2;  // (16 - a) * new + a * old + 8
    localparam integer PROD_W = LLR_W + WEIGHT_W;  // w * mu + 8
    localparam integer NEG_W = WEIGHT_W + 1;  // -w
    localparam integer OLD_TERMS = (PLANES > 1) ? 2 : 1;  // layered differences, engine 0 only
    localparam integer TERMS = PLANES + OLD_TERMS;

    localparam integer LLR_MAX = AJK_LLR_MAX;
    localparam integer LLR_MIN = -AJK_LLR_MAX;
    localparam integer UNIT = AJK_WEIGHT_ONE;
    localparam signed [LLR_W+1:0] LLR_POS = LLR_MAX[LLR_W+1:0];
    localparam signed [LLR_W+1:0] LLR_NEG = LLR_MIN[LLR_W+1:0];
    localparam [WEIGHT_W-1:0] WEIGHT_ONE = UNIT[WEIGHT_W-1:0];
    localparam signed [DAMP_W-1:0] DAMP_HALF = 1 << (AJK_ALPHA_FRAC - 1);
    localparam signed [PROD_W-1:0] PROD_HALF = 1 << (AJK_WEIGHT_FRAC - 1);
    localparam signed [PROD_W-1:0] PROD_NEG_HALF = (1 << (AJK_WEIGHT_FRAC - 1)) - 1;

    genvar lane;
    genvar word;
    genvar plane;
    genvar level;
    genvar group;

    // SATURATION
    function [LLR_W-1:0] sat_llr;
        input signed [LLR_W+1:0] value;
        begin
            if (value > LLR_POS) sat_llr = LLR_POS[LLR_W-1:0];
            else if (value < LLR_NEG) sat_llr = LLR_NEG[LLR_W-1:0];
            else sat_llr = value[LLR_W-1:0];
        end
    endfunction

    // DAMPING
    // ((16 - a) * fresh + a * stored + 8) >>> 4 is built from four rows that
    // pick stored or fresh by the bits of a, plus fresh and the rounding
    // constant, so the static alpha only steers a mux and one carry-propagate
    // add follows three carry-save levels.
    function [LLR_W-1:0] damp_llr;
        input [LLR_W-1:0] fresh;
        input [LLR_W-1:0] stored;
        input [ALPHA_W-1:0] alpha;
        reg [DAMP_W-1:0] wide_fresh;
        reg [DAMP_W-1:0] wide_stored;
        reg [DAMP_W-1:0] row0;
        reg [DAMP_W-1:0] row1;
        reg [DAMP_W-1:0] row2;
        reg [DAMP_W-1:0] row3;
        reg [DAMP_W-1:0] sum_a;
        reg [DAMP_W-1:0] carry_a;
        reg [DAMP_W-1:0] sum_b;
        reg [DAMP_W-1:0] carry_b;
        reg [DAMP_W-1:0] sum_c;
        reg [DAMP_W-1:0] carry_c;
        reg [DAMP_W-1:0] sum_d;
        reg [DAMP_W-1:0] carry_d;
        // The fraction bits only round and are dropped by the shift.
        /* verilator lint_off UNUSEDSIGNAL */
        reg [DAMP_W-1:0] total;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            wide_fresh = {{(DAMP_W - LLR_W) {fresh[LLR_W-1]}}, fresh};
            wide_stored = {{(DAMP_W - LLR_W) {stored[LLR_W-1]}}, stored};
            row0 = alpha[0] ? wide_stored : wide_fresh;
            row1 = (alpha[1] ? wide_stored : wide_fresh) << 1;
            row2 = (alpha[2] ? wide_stored : wide_fresh) << 2;
            row3 = (alpha[3] ? wide_stored : wide_fresh) << 3;

            sum_a = row0 ^ row1 ^ row2;
            carry_a = ((row0 & row1) | (row0 & row2) | (row1 & row2)) << 1;
            sum_b = row3 ^ wide_fresh ^ DAMP_HALF;
            carry_b = ((row3 & wide_fresh) | (row3 & DAMP_HALF) | (wide_fresh & DAMP_HALF)) << 1;

            sum_c = sum_a ^ carry_a ^ sum_b;
            carry_c = ((sum_a & carry_a) | (sum_a & sum_b) | (carry_a & sum_b)) << 1;

            sum_d = sum_c ^ carry_c ^ carry_b;
            carry_d = ((sum_c & carry_c) | (sum_c & carry_b) | (carry_c & carry_b)) << 1;

            total = sum_d + carry_d;
            damp_llr = sat_llr(total[DAMP_W-1:ALPHA_W]);
        end
    endfunction

    // WEIGHTING
    function [LLR_W-1:0] weigh_llr;
        input signed [NEG_W-1:0] weight;
        input signed [LLR_W-1:0] value;
        input signed [PROD_W-1:0] round;
        // The fraction bits only round and are dropped by the shift.
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [PROD_W-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            product   = weight * value + round;
            weigh_llr = sat_llr(product[PROD_W-1:AJK_WEIGHT_FRAC]);
        end
    endfunction

    // CARRY-SAVE TREE
    // Every lane's carry moves up one bit within its own lane.
    function [SUM_W-1:0] lane_carry;
        input [SUM_W-1:0] majority;
        integer index;
        begin
            lane_carry = {SUM_W{1'b0}};
            for (index = 0; index < LANES; index = index + 1) begin
                lane_carry[index*DELTA_W+:DELTA_W] = {majority[index*DELTA_W+:DELTA_W-1], 1'b0};
            end
        end
    endfunction

    function integer tree_rows;
        input integer rows;
        input integer levels;
        integer step;
        begin
            tree_rows = rows;
            for (step = 0; step < levels; step = step + 1) begin
                if (tree_rows > 2) tree_rows = 2 * (tree_rows / 3) + tree_rows % 3;
            end
        end
    endfunction

    function integer tree_depth;
        input integer rows;
        integer count;
        begin
            tree_depth = 0;
            count      = rows;
            while (count > 2) begin
                count      = 2 * (count / 3) + count % 3;
                tree_depth = tree_depth + 1;
            end
        end
    endfunction

    localparam integer TREE_LEVELS = tree_depth(TERMS);

    // EMIT MERGE
    // The check units never emit in the same cycle, so the cluster beat takes
    // the merge when it is valid. A plain beat is plane 0 with unit weight.
    wire                       vnu_from_clu_em;
    wire                       vnu_valid_em;
    wire [         PLANES-1:0] vnu_plane_en_em;
    wire [PLANES*WEIGHT_W-1:0] vnu_weight_em;
    wire [   PLANES*MSG_W-1:0] vnu_new_em;
    wire [   PLANES*MSG_W-1:0] vnu_old_em;
    wire [ENGINES*ENTRY_W-1:0] vnu_entry_em;
    wire [       WORD_IDX-1:0] vnu_word_em;
    wire [         GROT_W-1:0] vnu_group_rot_em;
    wire [          ROT_W-1:0] vnu_lane_rot_em;
    wire                       vnu_last_em;

    generate
        if (CLUSTER_ENABLE != 0) begin : g_merge
            assign vnu_from_clu_em = clu_em_valid;
            assign vnu_plane_en_em  = vnu_from_clu_em ? clu_em_plane_en :
                                      {{(PLANES - 1) {1'b0}}, 1'b1};
            assign vnu_weight_em    = vnu_from_clu_em ? clu_em_weight :
                                      {{((PLANES - 1) * WEIGHT_W) {1'b0}}, WEIGHT_ONE};
            assign vnu_word_em = vnu_from_clu_em ? clu_em_post_word : cnu_em_post_word;
            assign vnu_group_rot_em = vnu_from_clu_em ? clu_em_group_rot : cnu_em_group_rot;
            assign vnu_lane_rot_em = vnu_from_clu_em ? clu_em_lane_rot : cnu_em_lane_rot;
            assign vnu_last_em = vnu_from_clu_em ? clu_em_pass_last : cnu_em_pass_last;

            // Only plane 0 is shared with the plain unit. The other planes
            // pass straight through and are masked by their enables.
            assign vnu_new_em[MSG_W-1:0] = vnu_from_clu_em ? clu_em_new[MSG_W-1:0] : cnu_em_new;
            assign vnu_old_em[MSG_W-1:0] = vnu_from_clu_em ? clu_em_old[MSG_W-1:0] : cnu_em_old;
            assign vnu_new_em[PLANES*MSG_W-1:MSG_W] = clu_em_new[PLANES*MSG_W-1:MSG_W];
            assign vnu_old_em[PLANES*MSG_W-1:MSG_W] = clu_em_old[PLANES*MSG_W-1:MSG_W];

            // A plain beat writes engine 0's entry only.
            if (ENGINES > 1) begin : g_entries
                assign vnu_entry_em = vnu_from_clu_em ? clu_em_entry :
                                      {{((ENGINES - 1) * ENTRY_W) {1'b0}}, cnu_em_entry};
            end else begin : g_entry
                assign vnu_entry_em = vnu_from_clu_em ? clu_em_entry : cnu_em_entry;
            end
        end else begin : g_plain_only
            wire vnu_unused_clu;

            assign vnu_from_clu_em = 1'b0;
            assign vnu_plane_en_em = 1'b1;
            assign vnu_weight_em = WEIGHT_ONE;
            assign vnu_entry_em = cnu_em_entry;
            assign vnu_word_em = cnu_em_post_word;
            assign vnu_group_rot_em = cnu_em_group_rot;
            assign vnu_lane_rot_em = cnu_em_lane_rot;
            assign vnu_last_em = cnu_em_pass_last;
            assign vnu_new_em = cnu_em_new;
            assign vnu_old_em = cnu_em_old;
            assign vnu_unused_clu   = ^{clu_em_valid, clu_em_new, clu_em_old, clu_em_plane_en,
                                        clu_em_weight, clu_em_entry, clu_em_post_word,
                                        clu_em_group_rot, clu_em_lane_rot, clu_em_pass_last};
        end
    endgenerate

    assign vnu_valid_em = cnu_em_valid || vnu_from_clu_em;

    // DAMPED PLANES
    // Every plane steers its rows from its own copy of alpha, one cycle behind
    // the register, so the damp stage starts at a local flop with a small
    // fanout. Alpha changes only while the core is idle.
    reg  [PLANES*ALPHA_W-1:0] vnu_alpha;
    wire [  PLANES*MSG_W-1:0] vnu_mu_em;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_alpha <= {(PLANES * ALPHA_W) {1'b0}};
        end else begin
            vnu_alpha <= {PLANES{cfg_damping}};
        end
    end

    generate
        for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_damp_plane
            wire [ALPHA_W-1:0] alpha = vnu_alpha[plane*ALPHA_W+:ALPHA_W];

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_damp_lane
                localparam integer AT = plane * MSG_W + lane * LLR_W;

                assign vnu_mu_em[AT+:LLR_W] = damp_llr(
                    vnu_new_em[AT+:LLR_W], vnu_old_em[AT+:LLR_W], alpha
                );
            end
        end
    endgenerate

    // LAYERED DIFFERENCES
    // In layered every type is a layer of its own, so only engine 0 ever
    // carries a message and only its planes need the old contribution.
    wire [OLD_TERMS-1:0] vnu_old_en_em = vnu_plane_en_em[OLD_TERMS-1:0] & {OLD_TERMS{cfg_layered}};
    wire [OLD_TERMS*NEG_W-1:0] vnu_weight_neg_em;

    generate
        for (plane = 0; plane < OLD_TERMS; plane = plane + 1) begin : g_negate
            wire signed [WEIGHT_W-1:0] weight = vnu_weight_em[plane*WEIGHT_W+:WEIGHT_W];

            assign vnu_weight_neg_em[plane*NEG_W+:NEG_W] = -{weight[WEIGHT_W-1], weight};
        end
    endgenerate

    // DAMP STAGE
    reg                       vnu_valid_damp;
    reg                       vnu_last_damp;
    reg [       WORD_IDX-1:0] vnu_word_damp;
    reg [         GROT_W-1:0] vnu_group_rot_damp;
    reg [          ROT_W-1:0] vnu_lane_rot_damp;
    reg [PLANES*WEIGHT_W-1:0] vnu_weight_damp;
    reg [OLD_TERMS*NEG_W-1:0] vnu_weight_neg_damp;
    reg [      OLD_TERMS-1:0] vnu_old_en_damp;
    reg [OLD_TERMS*MSG_W-1:0] vnu_old_damp;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_valid_damp <= 1'b0;
        end else begin
            vnu_valid_damp <= vnu_valid_em;
        end
    end

    always @(posedge clk) begin
        if (vnu_valid_em) begin
            vnu_last_damp       <= vnu_last_em;
            vnu_word_damp       <= vnu_word_em;
            vnu_group_rot_damp  <= vnu_group_rot_em;
            vnu_lane_rot_damp   <= vnu_lane_rot_em;
            vnu_weight_damp     <= vnu_weight_em;
            vnu_weight_neg_damp <= vnu_weight_neg_em;
            vnu_old_en_damp     <= vnu_old_en_em;
            vnu_old_damp        <= vnu_old_em[OLD_TERMS*MSG_W-1:0];
            vnu_wr_entry        <= vnu_entry_em;
            vnu_wr_plane_en     <= vnu_plane_en_em;
            vnu_wr_msg          <= vnu_mu_em;
        end
    end

    assign vnu_wr_valid = vnu_valid_damp;

    // WEIGHTED CONTRIBUTIONS
    // A plane without a message contributes 0, whatever its data holds. The
    // old contribution is negated through the weight, because
    // -((w * mu + 8) >>> 4) equals (-w * mu + 7) >>> 4 and sat10 is symmetric.
    wire [TERMS*MSG_W-1:0] vnu_contrib_damp;

    generate
        for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_weight_plane
            wire signed [NEG_W-1:0] weight = {
                vnu_weight_damp[plane*WEIGHT_W+WEIGHT_W-1],
                vnu_weight_damp[plane*WEIGHT_W+:WEIGHT_W]
            };

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_weight_lane
                localparam integer AT = plane * MSG_W + lane * LLR_W;

                assign vnu_contrib_damp[AT+:LLR_W] = vnu_wr_plane_en[plane] ? weigh_llr(
                    weight, vnu_wr_msg[AT+:LLR_W], PROD_HALF
                ) : {LLR_W{1'b0}};
            end
        end

        for (plane = 0; plane < OLD_TERMS; plane = plane + 1) begin : g_weight_old
            wire signed [NEG_W-1:0] weight = vnu_weight_neg_damp[plane*NEG_W+:NEG_W];

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_weight_lane
                localparam integer AT = plane * MSG_W + lane * LLR_W;

                assign vnu_contrib_damp[PLANES*MSG_W+AT+:LLR_W] = vnu_old_en_damp[plane] ?
                    weigh_llr(
                    weight, vnu_old_damp[AT+:LLR_W], PROD_NEG_HALF
                ) : {LLR_W{1'b0}};
            end
        end
    endgenerate

    // WEIGHT STAGE
    reg                   vnu_valid_weight;
    reg                   vnu_last_weight;
    reg [   WORD_IDX-1:0] vnu_word_weight;
    reg [     GROT_W-1:0] vnu_group_rot_weight;
    reg [      ROT_W-1:0] vnu_lane_rot_weight;
    reg [TERMS*MSG_W-1:0] vnu_contrib_weight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_valid_weight <= 1'b0;
        end else begin
            vnu_valid_weight <= vnu_valid_damp;
        end
    end

    always @(posedge clk) begin
        if (vnu_valid_damp) begin
            vnu_last_weight      <= vnu_last_damp;
            vnu_word_weight      <= vnu_word_damp;
            vnu_group_rot_weight <= vnu_group_rot_damp;
            vnu_lane_rot_weight  <= vnu_lane_rot_damp;
            vnu_contrib_weight   <= vnu_contrib_damp;
        end
    end

    // PLANE SUM
    // Carry-save levels of full adders reduce the terms to two rows, and one
    // carry-propagate add per lane finishes the sum. The terms and the sum
    // fit the delta width, so every lane works modulo its width.
    wire [TERMS*SUM_W-1:0] vnu_terms_weight;
    wire [    2*SUM_W-1:0] vnu_rows_weight;
    wire [      SUM_W-1:0] vnu_delta_weight;

    generate
        for (plane = 0; plane < TERMS; plane = plane + 1) begin : g_term
            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_term_lane
                wire [LLR_W-1:0] value = vnu_contrib_weight[plane*MSG_W+lane*LLR_W+:LLR_W];

                assign vnu_terms_weight[plane*SUM_W+lane*DELTA_W+:DELTA_W] = {
                    {(DELTA_W - LLR_W) {value[LLR_W-1]}}, value
                };
            end
        end

        if (TREE_LEVELS == 0) begin : g_no_tree
            assign vnu_rows_weight = vnu_terms_weight;
        end else begin : g_tree
            for (level = 0; level < TREE_LEVELS; level = level + 1) begin : g_level
                localparam integer ROWS_IN = tree_rows(TERMS, level);
                localparam integer GROUPS = ROWS_IN / 3;
                localparam integer ROWS_OUT = 2 * GROUPS + ROWS_IN % 3;

                wire [ ROWS_IN*SUM_W-1:0] rows_in;
                wire [ROWS_OUT*SUM_W-1:0] rows_out;

                if (level == 0) begin : g_first
                    assign rows_in = vnu_terms_weight;
                end else begin : g_next
                    assign rows_in = g_level[level-1].rows_out;
                end

                for (group = 0; group < GROUPS; group = group + 1) begin : g_adder
                    wire [SUM_W-1:0] a = rows_in[(3*group)*SUM_W+:SUM_W];
                    wire [SUM_W-1:0] b = rows_in[(3*group+1)*SUM_W+:SUM_W];
                    wire [SUM_W-1:0] c = rows_in[(3*group+2)*SUM_W+:SUM_W];

                    assign rows_out[(2*group)*SUM_W+:SUM_W] = a ^ b ^ c;
                    assign rows_out[(2*group+1)*SUM_W+:SUM_W] = lane_carry(
                        (a & b) | (a & c) | (b & c)
                    );
                end

                if (ROWS_IN % 3 != 0) begin : g_pass
                    assign rows_out[ROWS_OUT*SUM_W-1:2*GROUPS*SUM_W] =
                        rows_in[ROWS_IN*SUM_W-1:3*GROUPS*SUM_W];
                end
            end

            assign vnu_rows_weight = g_level[TREE_LEVELS-1].rows_out;
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum
            assign vnu_delta_weight[lane*DELTA_W+:DELTA_W] =
                vnu_rows_weight[lane*DELTA_W+:DELTA_W] +
                vnu_rows_weight[SUM_W+lane*DELTA_W+:DELTA_W];
        end
    endgenerate

    // SUM STAGE
    reg                vnu_valid_sum;
    reg                vnu_last_sum;
    reg [WORD_IDX-1:0] vnu_word_sum;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_valid_sum <= 1'b0;
        end else begin
            vnu_valid_sum <= vnu_valid_weight;
        end
    end

    always @(posedge clk) begin
        if (vnu_valid_weight) begin
            vnu_last_sum      <= vnu_last_weight;
            vnu_word_sum      <= vnu_word_weight;
            vnu_sum_delta     <= vnu_delta_weight;
            vnu_sum_group_rot <= vnu_group_rot_weight;
            vnu_sum_lane_rot  <= vnu_lane_rot_weight;
        end
    end

    assign vnu_sum_valid = vnu_valid_sum;

    // PRIORS
    // Word k belongs to block column k, or k / 2 when a block folds into two
    // words. Lanes past the lane count and words past the block columns hold 0.
    wire [       LANES-1:0] vnu_lane_used;
    wire [       WORDS-1:0] vnu_word_used;
    wire [WORDS*POST_W-1:0] vnu_prior_value;
    wire [     ARRAY_W-1:0] vnu_lambda;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_used
            localparam [AJK_LANE_CNT_W-1:0] LANE_ID = lane;

            assign vnu_lane_used[lane] = (LANE_ID < cfg_lane_count);
        end

        for (word = 0; word < WORDS; word = word + 1) begin : g_prior
            localparam [AJK_BCOL_W-1:0] COLUMN_ONE = word;
            localparam [AJK_BCOL_W-1:0] COLUMN_TWO = word / 2;

            wire [AJK_BCOL_W-1:0] column = cfg_fold2 ? COLUMN_TWO : COLUMN_ONE;
            wire signed [LLR_W-1:0] prior = cfg_prior[column*LLR_W+:LLR_W];

            assign vnu_word_used[word] = ({1'b0, column} < cfg_block_cols);
            assign vnu_prior_value[word*POST_W+:POST_W] = vnu_word_used[word] ?
                {{(POST_W - LLR_W) {prior[LLR_W-1]}}, prior} : {POST_W{1'b0}};

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                assign vnu_lambda[(word*LANES+lane)*POST_W+:POST_W] = vnu_lane_used[lane] ?
                    vnu_prior_value[word*POST_W+:POST_W] : {POST_W{1'b0}};
            end
        end
    endgenerate

    // POSTERIOR ARRAYS
    // Word k is current in array vnu_owner[k] and accumulates into the other
    // one. A word's first accumulation after a swap or layer end starts from
    // the prior in flooding and from the current value in layered.
    reg [ARRAY_W-1:0] vnu_array0;
    reg [ARRAY_W-1:0] vnu_array1;
    reg [WORDS-1:0] vnu_owner;
    reg [WORDS-1:0] vnu_touched;

    // SEQUENCER PULSES
    // Pulses are registered before they reach the arrays, because each one
    // fans out to every posterior bit. A read or snapshot in the cycle of a
    // pulse or in the cycle after it sees the arrays as they will be once it
    // has been applied.
    reg vnu_start_apply;
    reg vnu_swap_apply;
    reg vnu_layer_end_apply;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_start_apply     <= 1'b0;
            vnu_swap_apply      <= 1'b0;
            vnu_layer_end_apply <= 1'b0;
        end else begin
            vnu_start_apply     <= seq_job_start;
            vnu_swap_apply      <= seq_flood_swap;
            vnu_layer_end_apply <= seq_layer_end;
        end
    end

    // OWNER VIEW
    wire             vnu_view_start = seq_job_start || vnu_start_apply;
    wire             vnu_view_swap = seq_flood_swap || vnu_swap_apply;
    wire             vnu_view_flip = vnu_view_swap || seq_layer_end || vnu_layer_end_apply;
    wire [WORDS-1:0] vnu_view_array;
    wire [WORDS-1:0] vnu_view_lambda;

    assign vnu_view_array  = vnu_view_start ? {WORDS{1'b0}} :
                             (vnu_owner ^ (vnu_touched & {WORDS{vnu_view_flip}}));
    assign vnu_view_lambda = vnu_view_start ? {WORDS{1'b1}} :
                             (~vnu_touched & {WORDS{vnu_view_swap}});

    // WORD SELECT
    // A word index past the arrays selects nothing and reads 0.
    function [WORD_W-1:0] word_of;
        input [ARRAY_W-1:0] array;
        input [WORD_IDX-1:0] index;
        integer k;
        begin
            word_of = {WORD_W{1'b0}};
            for (k = 0; k < WORDS; k = k + 1) begin
                if (index == k[WORD_IDX-1:0]) word_of = array[k*WORD_W+:WORD_W];
            end
        end
    endfunction

    function bit_of;
        input [WORDS-1:0] bits;
        input [WORD_IDX-1:0] index;
        integer k;
        begin
            bit_of = 1'b0;
            for (k = 0; k < WORDS; k = k + 1) begin
                if (index == k[WORD_IDX-1:0]) bit_of = bits[k];
            end
        end
    endfunction

    // BASE READ
    // The word a beat adds to is read while the message unit shifts the sum.
    // When the beat ahead accumulates into the same word in that cycle, its
    // result is forwarded in place of the stale read.
    wire [WORD_W-1:0] vnu_base_array0_sum = word_of(vnu_array0, vnu_word_sum);
    wire [WORD_W-1:0] vnu_base_array1_sum = word_of(vnu_array1, vnu_word_sum);
    wire vnu_base_owner_sum = bit_of(vnu_owner, vnu_word_sum);
    wire vnu_base_touched_sum = bit_of(vnu_touched, vnu_word_sum);
    wire [WORD_W-1:0] vnu_base_current_sum = vnu_base_owner_sum ? vnu_base_array1_sum :
                                                                  vnu_base_array0_sum;
    wire [WORD_W-1:0] vnu_base_next_sum    = vnu_base_owner_sum ? vnu_base_array0_sum :
                                                                  vnu_base_array1_sum;
    wire [WORD_W-1:0] vnu_base_lambda_sum = word_of(vnu_lambda, vnu_word_sum);
    wire [WORD_W-1:0] vnu_base_sum;
    wire vnu_forward_sum;

    assign vnu_base_sum = vnu_base_touched_sum ? vnu_base_next_sum :
                          (cfg_layered ? vnu_base_current_sum : vnu_base_lambda_sum);

    // SHIFT STAGE
    reg                 vnu_valid_shift;
    reg                 vnu_last_shift;
    reg  [WORD_IDX-1:0] vnu_word_shift;
    reg                 vnu_forward_shift;
    reg  [  WORD_W-1:0] vnu_base_shift;
    reg  [  WORD_W-1:0] vnu_result_acc;  // last accumulated word
    reg  [ 2*WORDS-1:0] vnu_write_shift;  // array a, word k at a * WORDS + k
    wire [ 2*WORDS-1:0] vnu_write_sum;

    assign vnu_forward_sum = vnu_valid_shift && (vnu_word_shift == vnu_word_sum);

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_write_select
            wire hit = (vnu_word_sum == word);

            assign vnu_write_sum[word]       = hit && vnu_owner[word];
            assign vnu_write_sum[WORDS+word] = hit && !vnu_owner[word];
        end
    endgenerate

    // The word enables are registered here so that each one leaves a flip-flop.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_valid_shift <= 1'b0;
            vnu_write_shift <= {(2 * WORDS) {1'b0}};
        end else begin
            vnu_valid_shift <= vnu_valid_sum;
            vnu_write_shift <= vnu_valid_sum ? vnu_write_sum : {(2 * WORDS) {1'b0}};
        end
    end

    always @(posedge clk) begin
        if (vnu_valid_sum) begin
            vnu_last_shift    <= vnu_last_sum;
            vnu_word_shift    <= vnu_word_sum;
            vnu_forward_shift <= vnu_forward_sum;
            vnu_base_shift    <= vnu_base_sum;
        end
    end

    // ACCUMULATION
    wire [WORD_W-1:0] vnu_base_acc = vnu_forward_shift ? vnu_result_acc : vnu_base_shift;
    wire [WORD_W-1:0] vnu_sum_acc;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_acc
            wire signed [ POST_W-1:0] base = vnu_base_acc[lane*POST_W+:POST_W];
            wire signed [DELTA_W-1:0] delta = msg_sh_delta[lane*DELTA_W+:DELTA_W];

            assign vnu_sum_acc[lane*POST_W+:POST_W] =
                base + {{(POST_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
        end
    endgenerate

    always @(posedge clk) begin
        if (vnu_valid_shift) begin
            vnu_result_acc <= vnu_sum_acc;
        end
    end

    // ARRAY WRITE
    integer word_index;

    always @(posedge clk) begin
        for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
            if (vnu_start_apply ||
                (vnu_swap_apply && !vnu_touched[word_index] && vnu_owner[word_index])) begin
                vnu_array0[word_index*WORD_W+:WORD_W] <= vnu_lambda[word_index*WORD_W+:WORD_W];
            end else if (vnu_write_shift[word_index]) begin
                vnu_array0[word_index*WORD_W+:WORD_W] <= vnu_sum_acc;
            end

            if (vnu_start_apply ||
                (vnu_swap_apply && !vnu_touched[word_index] && !vnu_owner[word_index])) begin
                vnu_array1[word_index*WORD_W+:WORD_W] <= vnu_lambda[word_index*WORD_W+:WORD_W];
            end else if (vnu_write_shift[WORDS+word_index]) begin
                vnu_array1[word_index*WORD_W+:WORD_W] <= vnu_sum_acc;
            end
        end
    end

    // OWNER AND TOUCHED BITS
    wire [WORDS-1:0] vnu_hit_shift;

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_hit
            assign vnu_hit_shift[word] = (vnu_word_shift == word);
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_owner   <= {WORDS{1'b0}};
            vnu_touched <= {WORDS{1'b0}};
        end else if (vnu_start_apply) begin
            vnu_owner   <= {WORDS{1'b0}};
            vnu_touched <= {WORDS{1'b0}};
        end else if (vnu_swap_apply) begin
            vnu_owner   <= ~vnu_owner;
            vnu_touched <= {WORDS{1'b0}};
        end else if (vnu_layer_end_apply) begin
            vnu_owner   <= vnu_owner ^ vnu_touched;
            vnu_touched <= {WORDS{1'b0}};
        end else if (vnu_valid_shift) begin
            vnu_touched <= vnu_touched | vnu_hit_shift;
        end
    end

    // DRAIN FLAG
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_acc_last <= 1'b0;
        end else begin
            vnu_acc_last <= vnu_valid_shift && vnu_last_shift;
        end
    end

    // POSTERIOR READ
    wire [WORD_W-1:0] vnu_read_array0 = word_of(vnu_array0, seq_rd_post_word);
    wire [WORD_W-1:0] vnu_read_array1 = word_of(vnu_array1, seq_rd_post_word);
    wire [WORD_W-1:0] vnu_read_lambda = word_of(vnu_lambda, seq_rd_post_word);
    wire              vnu_read_from_lambda = bit_of(vnu_view_lambda, seq_rd_post_word);
    wire              vnu_read_from_array1 = bit_of(vnu_view_array, seq_rd_post_word);

    always @(posedge clk) begin
        if (seq_rd_valid) begin
            vnu_rd_post <= vnu_read_from_lambda ? vnu_read_lambda :
                           vnu_read_from_array1 ? vnu_read_array1 : vnu_read_array0;
        end
    end

    // CURRENT POSTERIORS AND SNAPSHOT
    wire [8*LANES-1:0] vnu_view_sign;

    generate
        for (word = 0; word < AJK_POST_WORDS; word = word + 1) begin : g_current
            if (word < WORDS) begin : g_word
                wire [WORD_W-1:0] array0 = vnu_array0[word*WORD_W+:WORD_W];
                wire [WORD_W-1:0] array1 = vnu_array1[word*WORD_W+:WORD_W];

                assign vnu_post[word*WORD_W+:WORD_W] = vnu_owner[word] ? array1 : array0;

                for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign
                    localparam integer SIGN = (word * LANES + lane) * POST_W + POST_W - 1;

                    assign vnu_view_sign[word*LANES+lane] = vnu_view_lambda[word] ? vnu_lambda[SIGN] :
                        vnu_view_array[word] ? vnu_array1[SIGN] : vnu_array0[SIGN];
                end
            end else begin : g_absent
                assign vnu_post[word*WORD_W+:WORD_W]    = {WORD_W{1'b0}};
                assign vnu_view_sign[word*LANES+:LANES] = {LANES{1'b0}};
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (seq_snapshot) begin
            vnu_snap <= vnu_view_sign;
        end
    end

    assign vnu_idle = !(vnu_valid_damp || vnu_valid_weight || vnu_valid_sum || vnu_valid_shift);

endmodule
