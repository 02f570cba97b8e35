// One role of the cluster check lanes: extrinsic inputs, prefix and suffix folds, rem messages.

module ajk_clu_role #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // ARRIVAL STAGE
    input wire                clu_role_load_in,  // a collect or emit beat arrives
    input wire [LANES*17-1:0] clu_role_post_in,
    input wire [LANES*10-1:0] clu_role_old_in,

    // FOLD STAGE
    input wire clu_role_active_s1,  // the beat carries this role
    input wire clu_role_collect_s1,
    input wire clu_role_first_s1,
    input wire clu_role_last_s1,
    input wire clu_role_rem_s1,  // the slot is a rem slot of this role
    input wire clu_role_word_s1,
    input wire [LANES-1:0] clu_role_syndrome_s1,
    output wire [LANES*10-1:0] clu_role_v_s1,
    output wire [LANES*10-1:0] clu_role_prefix_wdata,
    output wire clu_role_prefix_wempty,
    input wire [LANES*10-1:0] clu_role_prefix_rdata,
    input wire clu_role_prefix_rempty,
    output wire [2*LANES*10-1:0] clu_role_fold,  // signed fold over the rem slots, per word

    // MESSAGE STAGE
    input  wire [   LANES-1:0] clu_role_syndrome_s2,
    input  wire [LANES*10-1:0] clu_role_virtual_s2,   // V or X of the beat's word
    output wire [LANES*10-1:0] clu_role_msg_s2
);

    `include "ajk_defs.vh"

    localparam integer LLR_W = AJK_LLR_W;
    localparam integer POST_W = AJK_POST_W;
    localparam integer MSG_W = LANES * LLR_W;

    localparam integer LLR_MIN = -AJK_LLR_MAX;
    localparam signed [POST_W:0] EXT_MAX = AJK_LLR_MAX[POST_W:0];
    localparam signed [POST_W:0] EXT_MIN = LLR_MIN[POST_W:0];
    localparam signed [LLR_W-1:0] LLR_POS = AJK_LLR_MAX[LLR_W-1:0];
    localparam signed [LLR_W-1:0] LLR_NEG = LLR_MIN[LLR_W-1:0];

    genvar lane;

    // EXTRINSIC INPUT
    wire [MSG_W-1:0] clu_role_ext_v_in;
    reg  [MSG_W-1:0] clu_role_v_q;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext
            wire signed [POST_W-1:0] post = clu_role_post_in[lane*POST_W+:POST_W];
            wire signed [LLR_W-1:0] old = clu_role_old_in[lane*LLR_W+:LLR_W];
            wire signed [POST_W:0]   diff = {post[POST_W-1], post} -
                                            {{(POST_W - LLR_W + 1) {old[LLR_W-1]}}, old};

            assign clu_role_ext_v_in[lane*LLR_W+:LLR_W] = (diff > EXT_MAX) ? LLR_POS :
                                                 (diff < EXT_MIN) ? LLR_NEG :
                                                 diff[LLR_W-1:0];
        end
    endgenerate

    always @(posedge clk) begin
        if (clu_role_load_in) begin
            clu_role_v_q <= clu_role_ext_v_in;
        end
    end

    assign clu_role_v_s1 = clu_role_v_q;

    // FOLD REGISTER
    // The collect pass folds forward with the syndrome sign applied to the first
    // rem input, so prefixes and the final fold carry (-1)^s. The emit pass
    // reuses the register for the unsigned suffix fold.
    reg  [MSG_W-1:0] clu_role_fold_q;
    reg              clu_role_fold_empty_q;
    reg  [MSG_W-1:0] clu_role_word_fold_q                                                  [0:1];
    wire             clu_role_fold_empty_in = clu_role_first_s1 || clu_role_fold_empty_q;
    wire             clu_role_fold_empty_next = clu_role_fold_empty_in && !clu_role_rem_s1;
    wire [MSG_W-1:0] clu_role_fold_next;
    wire [MSG_W-1:0] clu_role_fold_final;
    wire [MSG_W-1:0] clu_role_fb_next;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fold
            wire signed [LLR_W-1:0] v = clu_role_v_q[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] acc = clu_role_fold_q[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] prefix = clu_role_prefix_rdata[lane*LLR_W+:LLR_W];
            wire                    negate = clu_role_syndrome_s1[lane];
            wire signed [LLR_W-1:0] step;
            wire signed [LLR_W-1:0] pair_fb;
            wire signed [LLR_W-1:0] start;
            wire signed [LLR_W-1:0] next;

            ajk_boxplus u_step (
                .box_a  (acc),
                .box_b  (v),
                .box_out(step)
            );

            assign start = (clu_role_collect_s1 && negate) ? -v : v;
            assign next = clu_role_fold_empty_in ? start : step;
            assign clu_role_fold_next[lane*LLR_W+:LLR_W] = next;
            assign clu_role_fold_final[lane*LLR_W+:LLR_W] = clu_role_fold_empty_next ? (negate ? LLR_NEG : LLR_POS) :
                                                   clu_role_rem_s1 ? next : acc;

            // Prefix against suffix. An empty prefix leaves the suffix, which still
            // needs the syndrome sign that the prefix would have carried.
            ajk_boxplus u_fb (
                .box_a  (prefix),
                .box_b  (acc),
                .box_out(pair_fb)
            );

            assign clu_role_fb_next[lane*LLR_W+:LLR_W] = clu_role_prefix_rempty ? (negate ? -acc : acc) :
                                                clu_role_fold_empty_in ? prefix : pair_fb;
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_role_fold_empty_q <= 1'b1;
        end else if (clu_role_active_s1) begin
            clu_role_fold_empty_q <= clu_role_fold_empty_next;
        end
    end

    always @(posedge clk) begin
        if (clu_role_active_s1 && clu_role_rem_s1) begin
            clu_role_fold_q <= clu_role_fold_next;
        end
        if (clu_role_active_s1 && clu_role_collect_s1 && clu_role_last_s1) begin
            clu_role_word_fold_q[clu_role_word_s1] <= clu_role_fold_final;
        end
    end

    assign clu_role_prefix_wdata  = clu_role_fold_q;
    assign clu_role_prefix_wempty = clu_role_fold_empty_in;
    assign clu_role_fold          = {clu_role_word_fold_q[1], clu_role_word_fold_q[0]};

    // MESSAGE
    reg [MSG_W-1:0] clu_role_fb_q;
    reg             clu_role_fb_empty_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_role_fb_empty_q <= 1'b0;
        end else if (clu_role_active_s1 && !clu_role_collect_s1) begin
            clu_role_fb_empty_q <= clu_role_prefix_rempty && clu_role_fold_empty_in;
        end
    end

    always @(posedge clk) begin
        if (clu_role_active_s1 && !clu_role_collect_s1) begin
            clu_role_fb_q <= clu_role_fb_next;
        end
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_msg
            wire signed [LLR_W-1:0] fb = clu_role_fb_q[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] virt = clu_role_virtual_s2[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] combined;

            ajk_boxplus u_final (
                .box_a  (fb),
                .box_b  (virt),
                .box_out(combined)
            );

            assign clu_role_msg_s2[lane*LLR_W+:LLR_W] = !clu_role_fb_empty_q ? combined :
                                                    clu_role_syndrome_s2[lane] ? -virt : virt;
        end
    endgenerate

endmodule
