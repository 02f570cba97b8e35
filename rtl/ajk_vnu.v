// Variable unit: posterior arrays, damping, weighting and accumulation.

module ajk_vnu #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,

    // CONFIGURATION
    input  wire [8*10-1:0]       cfg_prior,
    input  wire [3:0]            cfg_block_cols,
    input  wire                  cfg_fold2,
    input  wire [6:0]            cfg_lane_count,
    input  wire [3:0]            cfg_damping,
    input  wire                  cfg_layered,

    // READ BEATS
    input  wire                  seq_rd_valid,
    input  wire [2:0]            seq_rd_post_word,
    output reg  [LANES*17-1:0]   vnu_rd_post,

    // EMIT BEATS FROM THE PLAIN CHECK UNIT
    input  wire                  cnu_em_valid,
    input  wire [LANES*10-1:0]   cnu_em_new,
    input  wire [LANES*10-1:0]   cnu_em_old,
    input  wire [7:0]            cnu_em_entry,
    input  wire [2:0]            cnu_em_post_word,
    input  wire [6:0]            cnu_em_group_rot,
    input  wire [3:0]            cnu_em_lane_rot,
    input  wire                  cnu_em_pass_last,

    // EMIT BEATS FROM THE CLUSTER UNIT
    input  wire                  clu_em_valid,
    input  wire [LANES*10-1:0]   clu_em_new0,
    input  wire [LANES*10-1:0]   clu_em_new1,
    input  wire [LANES*10-1:0]   clu_em_old0,
    input  wire [LANES*10-1:0]   clu_em_old1,
    input  wire [1:0]            clu_em_plane_en,
    input  wire [5:0]            clu_em_weight0,
    input  wire [5:0]            clu_em_weight1,
    input  wire [7:0]            clu_em_entry,
    input  wire [2:0]            clu_em_post_word,
    input  wire [6:0]            clu_em_group_rot,
    input  wire [3:0]            clu_em_lane_rot,
    input  wire                  clu_em_pass_last,

    // EDGE WRITE AND INVERSE SHIFT THROUGH THE MESSAGE UNIT
    output wire                  vnu_wr_valid,
    output reg  [7:0]            vnu_wr_entry,
    output reg  [1:0]            vnu_wr_plane_en,
    output reg  [LANES*10-1:0]   vnu_wr_msg0,
    output reg  [LANES*10-1:0]   vnu_wr_msg1,
    output wire                  vnu_sum_valid,
    output reg  [LANES*12-1:0]   vnu_sum_delta,
    output reg  [6:0]            vnu_sum_group_rot,
    output reg  [3:0]            vnu_sum_lane_rot,
    input  wire [LANES*12-1:0]   msg_sh_delta,

    // SEQUENCER
    input  wire                  seq_job_start,
    input  wire                  seq_flood_swap,
    input  wire                  seq_layer_end,
    input  wire                  seq_snapshot,
    output reg                   vnu_acc_last,
    output reg  [8*LANES-1:0]    vnu_snap,
    output wire [8*LANES*17-1:0] vnu_post,

    output wire                  vnu_idle
);

`include "ajk_defs.vh"

    localparam integer WORDS    = AJK_POST_WORDS;
    localparam integer WORD_IDX = AJK_PWORD_W;
    localparam integer POST_W   = AJK_POST_W;
    localparam integer LLR_W    = AJK_LLR_W;
    localparam integer DELTA_W  = AJK_DELTA_W;
    localparam integer WEIGHT_W = AJK_WEIGHT_W;
    localparam integer ALPHA_W  = AJK_ALPHA_W;
    localparam integer ENTRY_W  = AJK_ENTRY_W;
    localparam integer GROT_W   = AJK_GROT_W;
    localparam integer ROT_W    = AJK_ROT_W;
    localparam integer MSG_W    = LANES * LLR_W;
    localparam integer SUM_W    = LANES * DELTA_W;
    localparam integer WORD_W   = LANES * POST_W;
    localparam integer ARRAY_W  = WORDS * WORD_W;
    localparam integer DAMP_W   = LLR_W + ALPHA_W + 2;   // (16 - a) * new + a * old + 8
    localparam integer PROD_W   = LLR_W + WEIGHT_W;      // w * mu + 8

    localparam integer               LLR_MAX    = AJK_LLR_MAX;
    localparam integer               LLR_MIN    = -AJK_LLR_MAX;
    localparam integer               UNIT       = AJK_WEIGHT_ONE;
    localparam signed [LLR_W+1:0]    LLR_POS    = LLR_MAX[LLR_W+1:0];
    localparam signed [LLR_W+1:0]    LLR_NEG    = LLR_MIN[LLR_W+1:0];
    localparam        [WEIGHT_W-1:0] WEIGHT_ONE = UNIT[WEIGHT_W-1:0];
    localparam        [ALPHA_W:0]    ALPHA_ONE  = 1 << AJK_ALPHA_FRAC;
    localparam signed [DAMP_W-1:0]   DAMP_HALF  = 1 << (AJK_ALPHA_FRAC - 1);
    localparam signed [PROD_W-1:0]   PROD_HALF  = 1 << (AJK_WEIGHT_FRAC - 1);

    genvar lane;
    genvar word;

    // SATURATION
    function [LLR_W-1:0] sat_llr;
        input signed [LLR_W+1:0] value;
        begin
            if (value > LLR_POS) sat_llr = LLR_POS[LLR_W-1:0];
            else if (value < LLR_NEG) sat_llr = LLR_NEG[LLR_W-1:0];
            else sat_llr = value[LLR_W-1:0];
        end
    endfunction

    // EMIT MERGE
    // The check units never emit in the same cycle, so the cluster beat simply
    // takes the merge when it is valid.
    wire                em_from_clu;
    wire                em_valid;
    wire [1:0]          em_plane_en;
    wire [WEIGHT_W-1:0] em_weight0;
    wire [WEIGHT_W-1:0] em_weight1;
    wire [MSG_W-1:0]    em_new0;
    wire [MSG_W-1:0]    em_old0;
    wire [MSG_W-1:0]    em_new1;
    wire [MSG_W-1:0]    em_old1;
    wire [ENTRY_W-1:0]  em_entry;
    wire [WORD_IDX-1:0] em_post_word;
    wire [GROT_W-1:0]   em_group_rot;
    wire [ROT_W-1:0]    em_lane_rot;
    wire                em_pass_last;

    generate
        if (CLUSTER_ENABLE != 0) begin : g_merge
            assign em_from_clu  = clu_em_valid;
            assign em_plane_en  = em_from_clu ? clu_em_plane_en : 2'b01;
            assign em_weight0   = em_from_clu ? clu_em_weight0 : WEIGHT_ONE;
            assign em_weight1   = clu_em_weight1;
            assign em_new0      = em_from_clu ? clu_em_new0 : cnu_em_new;
            assign em_old0      = em_from_clu ? clu_em_old0 : cnu_em_old;
            assign em_new1      = clu_em_new1;
            assign em_old1      = clu_em_old1;
            assign em_entry     = em_from_clu ? clu_em_entry : cnu_em_entry;
            assign em_post_word = em_from_clu ? clu_em_post_word : cnu_em_post_word;
            assign em_group_rot = em_from_clu ? clu_em_group_rot : cnu_em_group_rot;
            assign em_lane_rot  = em_from_clu ? clu_em_lane_rot : cnu_em_lane_rot;
            assign em_pass_last = em_from_clu ? clu_em_pass_last : cnu_em_pass_last;
        end else begin : g_plain_only
            wire unused_clu;

            assign em_from_clu  = 1'b0;
            assign em_plane_en  = 2'b01;
            assign em_weight0   = WEIGHT_ONE;
            assign em_weight1   = {WEIGHT_W{1'b0}};
            assign em_new0      = cnu_em_new;
            assign em_old0      = cnu_em_old;
            assign em_new1      = {MSG_W{1'b0}};
            assign em_old1      = {MSG_W{1'b0}};
            assign em_entry     = cnu_em_entry;
            assign em_post_word = cnu_em_post_word;
            assign em_group_rot = cnu_em_group_rot;
            assign em_lane_rot  = cnu_em_lane_rot;
            assign em_pass_last = cnu_em_pass_last;
            assign unused_clu   = ^{clu_em_valid, clu_em_new0, clu_em_new1, clu_em_old0,
                                    clu_em_old1, clu_em_plane_en, clu_em_weight0,
                                    clu_em_weight1, clu_em_entry, clu_em_post_word,
                                    clu_em_group_rot, clu_em_lane_rot, clu_em_pass_last};
        end
    endgenerate

    assign em_valid = cnu_em_valid || em_from_clu;

    // DAMPING
    // mu_new + ((a * (mu_old - mu_new) + 8) >>> 4) is formed as
    // ((16 - a) * mu_new + a * mu_old + 8) >>> 4, which is the same value and
    // needs a single carry-propagate add.
    wire [ALPHA_W:0] alpha_new = ALPHA_ONE - {1'b0, cfg_damping};
    wire [MSG_W-1:0] mu0_em;
    wire [MSG_W-1:0] mu1_em;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_damp
            wire signed [LLR_W-1:0]  new0 = em_new0[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  old0 = em_old0[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  new1 = em_new1[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  old1 = em_old1[lane*LLR_W+:LLR_W];
            wire signed [DAMP_W-1:0] total0;
            wire signed [DAMP_W-1:0] total1;
            wire                     unused_fraction;

            assign total0 = $signed({1'b0, alpha_new}) * new0 +
                            $signed({1'b0, cfg_damping}) * old0 + DAMP_HALF;
            assign total1 = $signed({1'b0, alpha_new}) * new1 +
                            $signed({1'b0, cfg_damping}) * old1 + DAMP_HALF;

            assign mu0_em[lane*LLR_W+:LLR_W] = sat_llr(total0[DAMP_W-1:ALPHA_W]);
            assign mu1_em[lane*LLR_W+:LLR_W] = sat_llr(total1[DAMP_W-1:ALPHA_W]);
            assign unused_fraction = ^{total0[ALPHA_W-1:0], total1[ALPHA_W-1:0]};
        end
    endgenerate

    // DAMP STAGE
    // A plane that carries no message is cleared along with its weight, and
    // the old message is cleared in flooding, so their contributions are 0
    // and unknown values on an idle plane never reach the sum.
    reg                valid_damp;
    reg                last_damp;
    reg [WORD_IDX-1:0] word_damp;
    reg [GROT_W-1:0]   group_rot_damp;
    reg [ROT_W-1:0]    lane_rot_damp;
    reg [WEIGHT_W-1:0] weight0_damp;
    reg [WEIGHT_W-1:0] weight1_damp;
    reg [MSG_W-1:0]    old0_damp;
    reg [MSG_W-1:0]    old1_damp;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_damp <= 1'b0;
        end else begin
            valid_damp <= em_valid;
        end
    end

    always @(posedge clk) begin
        if (em_valid) begin
            last_damp       <= em_pass_last;
            word_damp       <= em_post_word;
            group_rot_damp  <= em_group_rot;
            lane_rot_damp   <= em_lane_rot;
            weight0_damp    <= em_plane_en[0] ? em_weight0 : {WEIGHT_W{1'b0}};
            weight1_damp    <= em_plane_en[1] ? em_weight1 : {WEIGHT_W{1'b0}};
            old0_damp       <= (em_plane_en[0] && cfg_layered) ? em_old0 : {MSG_W{1'b0}};
            old1_damp       <= (em_plane_en[1] && cfg_layered) ? em_old1 : {MSG_W{1'b0}};
            vnu_wr_entry    <= em_entry;
            vnu_wr_plane_en <= em_plane_en;
            vnu_wr_msg0     <= em_plane_en[0] ? mu0_em : {MSG_W{1'b0}};
            vnu_wr_msg1     <= em_plane_en[1] ? mu1_em : {MSG_W{1'b0}};
        end
    end

    assign vnu_wr_valid = valid_damp;

    // WEIGHTING
    wire [MSG_W-1:0] weighted0_damp;
    wire [MSG_W-1:0] weighted1_damp;
    wire [MSG_W-1:0] weighted_old0_damp;
    wire [MSG_W-1:0] weighted_old1_damp;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_weight
            wire signed [LLR_W-1:0]  mu0  = vnu_wr_msg0[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  mu1  = vnu_wr_msg1[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  old0 = old0_damp[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]  old1 = old1_damp[lane*LLR_W+:LLR_W];
            wire signed [PROD_W-1:0] product0;
            wire signed [PROD_W-1:0] product1;
            wire signed [PROD_W-1:0] product_old0;
            wire signed [PROD_W-1:0] product_old1;
            wire                     unused_fraction;

            assign product0     = $signed(weight0_damp) * mu0 + PROD_HALF;
            assign product1     = $signed(weight1_damp) * mu1 + PROD_HALF;
            assign product_old0 = $signed(weight0_damp) * old0 + PROD_HALF;
            assign product_old1 = $signed(weight1_damp) * old1 + PROD_HALF;

            assign weighted0_damp[lane*LLR_W+:LLR_W] =
                sat_llr(product0[PROD_W-1:AJK_WEIGHT_FRAC]);
            assign weighted1_damp[lane*LLR_W+:LLR_W] =
                sat_llr(product1[PROD_W-1:AJK_WEIGHT_FRAC]);
            assign weighted_old0_damp[lane*LLR_W+:LLR_W] =
                sat_llr(product_old0[PROD_W-1:AJK_WEIGHT_FRAC]);
            assign weighted_old1_damp[lane*LLR_W+:LLR_W] =
                sat_llr(product_old1[PROD_W-1:AJK_WEIGHT_FRAC]);
            assign unused_fraction = ^{product0[AJK_WEIGHT_FRAC-1:0], product1[AJK_WEIGHT_FRAC-1:0],
                                       product_old0[AJK_WEIGHT_FRAC-1:0],
                                       product_old1[AJK_WEIGHT_FRAC-1:0]};
        end
    endgenerate

    // WEIGHT STAGE
    reg                valid_weight;
    reg                last_weight;
    reg [WORD_IDX-1:0] word_weight;
    reg [GROT_W-1:0]   group_rot_weight;
    reg [ROT_W-1:0]    lane_rot_weight;
    reg [MSG_W-1:0]    contrib0_weight;
    reg [MSG_W-1:0]    contrib1_weight;
    reg [MSG_W-1:0]    contrib_old0_weight;
    reg [MSG_W-1:0]    contrib_old1_weight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_weight <= 1'b0;
        end else begin
            valid_weight <= valid_damp;
        end
    end

    always @(posedge clk) begin
        if (valid_damp) begin
            last_weight         <= last_damp;
            word_weight         <= word_damp;
            group_rot_weight    <= group_rot_damp;
            lane_rot_weight     <= lane_rot_damp;
            contrib0_weight     <= weighted0_damp;
            contrib1_weight     <= weighted1_damp;
            contrib_old0_weight <= weighted_old0_damp;
            contrib_old1_weight <= weighted_old1_damp;
        end
    end

    // PLANE SUM
    wire [SUM_W-1:0] delta_weight;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum
            wire signed [LLR_W-1:0]   c0     = contrib0_weight[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]   c1     = contrib1_weight[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]   c_old0 = contrib_old0_weight[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0]   c_old1 = contrib_old1_weight[lane*LLR_W+:LLR_W];
            wire signed [DELTA_W-1:0] total;

            if (CLUSTER_ENABLE != 0) begin : g_two_planes
                assign total = $signed({{2{c0[LLR_W-1]}}, c0}) - $signed({{2{c_old0[LLR_W-1]}}, c_old0}) +
                           $signed({{2{c1[LLR_W-1]}}, c1}) - $signed({{2{c_old1[LLR_W-1]}}, c_old1});
            end else begin : g_one_plane
                wire unused_plane1 = ^{c1, c_old1};

                assign total = $signed({{2{c0[LLR_W-1]}}, c0}) -
                               $signed({{2{c_old0[LLR_W-1]}}, c_old0});
            end

            assign delta_weight[lane*DELTA_W+:DELTA_W] = total;
        end
    endgenerate

    // SUM STAGE
    reg                valid_sum;
    reg                last_sum;
    reg [WORD_IDX-1:0] word_sum;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_sum <= 1'b0;
        end else begin
            valid_sum <= valid_weight;
        end
    end

    always @(posedge clk) begin
        if (valid_weight) begin
            last_sum          <= last_weight;
            word_sum          <= word_weight;
            vnu_sum_delta     <= delta_weight;
            vnu_sum_group_rot <= group_rot_weight;
            vnu_sum_lane_rot  <= lane_rot_weight;
        end
    end

    assign vnu_sum_valid = valid_sum;

    // PRIORS
    // Word k belongs to block column k, or k / 2 when a block folds into two
    // words. Lanes past the lane count and words past the block columns hold 0.
    wire [LANES-1:0]        lane_used;
    wire [WORDS-1:0]        word_used;
    wire [WORDS*POST_W-1:0] prior_value;
    wire [ARRAY_W-1:0]      lambda;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_used
            localparam [AJK_LANE_CNT_W-1:0] LANE_ID = lane;

            assign lane_used[lane] = (LANE_ID < cfg_lane_count);
        end

        for (word = 0; word < WORDS; word = word + 1) begin : g_prior
            localparam [AJK_BCOL_W-1:0] COLUMN_ONE = word;
            localparam [AJK_BCOL_W-1:0] COLUMN_TWO = word / 2;

            wire [AJK_BCOL_W-1:0]   column = cfg_fold2 ? COLUMN_TWO : COLUMN_ONE;
            wire signed [LLR_W-1:0] prior  = cfg_prior[column*LLR_W+:LLR_W];

            assign word_used[word] = ({1'b0, column} < cfg_block_cols);
            assign prior_value[word*POST_W+:POST_W] = word_used[word] ?
                {{(POST_W - LLR_W) {prior[LLR_W-1]}}, prior} : {POST_W{1'b0}};

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                assign lambda[(word*LANES+lane)*POST_W+:POST_W] = lane_used[lane] ?
                    prior_value[word*POST_W+:POST_W] : {POST_W{1'b0}};
            end
        end
    endgenerate

    // POSTERIOR ARRAYS
    // Word k is current in array owner[k] and accumulates into the other one.
    // A word's first accumulation after a swap or layer end starts from the
    // prior in flooding and from the current value in layered.
    reg [ARRAY_W-1:0] post_array [0:1];
    reg [WORDS-1:0]   owner;
    reg [WORDS-1:0]   touched;

    // SEQUENCER PULSES
    // Pulses are registered before they reach the arrays, because each one
    // fans out to every posterior bit. A read or snapshot in the cycle of a
    // pulse or in the cycle after it sees the arrays as they will be once it
    // has been applied.
    reg start_apply;
    reg swap_apply;
    reg layer_end_apply;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            start_apply     <= 1'b0;
            swap_apply      <= 1'b0;
            layer_end_apply <= 1'b0;
        end else begin
            start_apply     <= seq_job_start;
            swap_apply      <= seq_flood_swap;
            layer_end_apply <= seq_layer_end;
        end
    end

    // OWNER VIEW
    wire             view_start = seq_job_start || start_apply;
    wire             view_swap  = seq_flood_swap || swap_apply;
    wire             view_flip  = view_swap || seq_layer_end || layer_end_apply;
    wire [WORDS-1:0] view_array;
    wire [WORDS-1:0] view_lambda;

    assign view_array  = view_start ? {WORDS{1'b0}} : (owner ^ (touched & {WORDS{view_flip}}));
    assign view_lambda = view_start ? {WORDS{1'b1}} : (~touched & {WORDS{view_swap}});

    // BASE READ
    // The word a beat adds to is read while the message unit shifts the sum.
    // When the beat ahead accumulates into the same word in that cycle, its
    // result is forwarded in place of the stale read.
    wire [WORD_W-1:0] base_array0  = post_array[0][word_sum*WORD_W+:WORD_W];
    wire [WORD_W-1:0] base_array1  = post_array[1][word_sum*WORD_W+:WORD_W];
    wire              base_owner   = owner[word_sum];
    wire [WORD_W-1:0] base_current = base_owner ? base_array1 : base_array0;
    wire [WORD_W-1:0] base_next    = base_owner ? base_array0 : base_array1;
    wire [WORD_W-1:0] base_lambda  = lambda[word_sum*WORD_W+:WORD_W];
    wire [WORD_W-1:0] base_sum;
    wire              forward_sum;

    assign base_sum = touched[word_sum] ? base_next : (cfg_layered ? base_current : base_lambda);

    // SHIFT STAGE
    reg                valid_shift;
    reg                last_shift;
    reg [WORD_IDX-1:0] word_shift;
    reg                forward_shift;
    reg [WORD_W-1:0]   base_shift;
    reg [WORD_W-1:0]   result_acc;  // last accumulated word
    reg [2*WORDS-1:0]  write_shift; // array a, word k at a * WORDS + k
    wire [2*WORDS-1:0] write_sum;

    assign forward_sum = valid_shift && (word_shift == word_sum);

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_write_select
            wire hit = (word_sum == word);

            assign write_sum[word]       = hit && owner[word];
            assign write_sum[WORDS+word] = hit && !owner[word];
        end
    endgenerate

    // The word enables are registered here so that each one leaves a flip-flop.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_shift <= 1'b0;
            write_shift <= {(2 * WORDS) {1'b0}};
        end else begin
            valid_shift <= valid_sum;
            write_shift <= valid_sum ? write_sum : {(2 * WORDS) {1'b0}};
        end
    end

    always @(posedge clk) begin
        if (valid_sum) begin
            last_shift    <= last_sum;
            word_shift    <= word_sum;
            forward_shift <= forward_sum;
            base_shift    <= base_sum;
        end
    end

    // ACCUMULATION
    wire [WORD_W-1:0] acc_base = forward_shift ? result_acc : base_shift;
    wire [WORD_W-1:0] acc_result;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_acc
            wire signed [POST_W-1:0]  base  = acc_base[lane*POST_W+:POST_W];
            wire signed [DELTA_W-1:0] delta = msg_sh_delta[lane*DELTA_W+:DELTA_W];

            assign acc_result[lane*POST_W+:POST_W] =
                base + {{(POST_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
        end
    endgenerate

    always @(posedge clk) begin
        if (valid_shift) begin
            result_acc <= acc_result;
        end
    end

    // ARRAY WRITE
    integer array_index;
    integer word_index;

    always @(posedge clk) begin
        for (array_index = 0; array_index < 2; array_index = array_index + 1) begin
            for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
                if (start_apply ||
                    (swap_apply && !touched[word_index] &&
                     (owner[word_index] != array_index[0]))) begin
                    post_array[array_index][word_index*WORD_W+:WORD_W] <=
                        lambda[word_index*WORD_W+:WORD_W];
                end else if (write_shift[array_index*WORDS+word_index]) begin
                    post_array[array_index][word_index*WORD_W+:WORD_W] <= acc_result;
                end
            end
        end
    end

    // OWNER AND TOUCHED BITS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            owner   <= {WORDS{1'b0}};
            touched <= {WORDS{1'b0}};
        end else if (start_apply) begin
            owner   <= {WORDS{1'b0}};
            touched <= {WORDS{1'b0}};
        end else if (swap_apply) begin
            owner   <= ~owner;
            touched <= {WORDS{1'b0}};
        end else if (layer_end_apply) begin
            owner   <= owner ^ touched;
            touched <= {WORDS{1'b0}};
        end else if (valid_shift) begin
            touched <= touched | ({{(WORDS - 1) {1'b0}}, 1'b1} << word_shift);
        end
    end

    // DRAIN FLAG
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            vnu_acc_last <= 1'b0;
        end else begin
            vnu_acc_last <= valid_shift && last_shift;
        end
    end

    // POSTERIOR READ
    wire [WORD_W-1:0] read_array0 = post_array[0][seq_rd_post_word*WORD_W+:WORD_W];
    wire [WORD_W-1:0] read_array1 = post_array[1][seq_rd_post_word*WORD_W+:WORD_W];
    wire [WORD_W-1:0] read_lambda = lambda[seq_rd_post_word*WORD_W+:WORD_W];

    always @(posedge clk) begin
        if (seq_rd_valid) begin
            vnu_rd_post <= view_lambda[seq_rd_post_word] ? read_lambda :
                           view_array[seq_rd_post_word] ? read_array1 : read_array0;
        end
    end

    // CURRENT POSTERIORS AND SNAPSHOT
    wire [8*LANES-1:0] view_sign;

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_current
            wire [WORD_W-1:0] array0 = post_array[0][word*WORD_W+:WORD_W];
            wire [WORD_W-1:0] array1 = post_array[1][word*WORD_W+:WORD_W];

            assign vnu_post[word*WORD_W+:WORD_W] = owner[word] ? array1 : array0;

            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign
                localparam integer SIGN = (word * LANES + lane) * POST_W + POST_W - 1;

                assign view_sign[word*LANES+lane] = view_lambda[word] ? lambda[SIGN] :
                    view_array[word] ? post_array[1][SIGN] : post_array[0][SIGN];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (seq_snapshot) begin
            vnu_snap <= view_sign;
        end
    end

    assign vnu_idle = !(valid_damp || valid_weight || valid_sum || valid_shift);

endmodule
