// Pair inputs of the c1 role, parity LLR, virtual input V and the two pair messages.

module ajk_clu_pair #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // CAPTURE, FOLD STAGE OF THE COLLECT PASS
    input wire                clu_pair_cap_a_s1,   // beat on slot 1a
    input wire                clu_pair_cap_b_s1,   // beat on slot 1b
    input wire                clu_pair_launch_s1,  // last beat of an R1 word
    input wire                clu_pair_word_s1,
    input wire [LANES*10-1:0] clu_pair_v_s1,       // extrinsic inputs of the c1 role

    // EXCHANGE
    input wire                  clu_pair_valid_x0,  // R1 word enters the exchange
    input wire                  clu_pair_word_x0,
    input wire [  LANES*10-1:0] clu_pair_l2_x1,     // L2 of the partner checks, c1 layout
    input wire [2*LANES*10-1:0] clu_pair_fold1,     // L1 per word

    // EMIT
    input wire clu_pair_advance,  // the emit pass leaves R1 word 0

    output wire [2*LANES*10-1:0] clu_pair_parity,   // P per word
    output wire [  LANES*10-1:0] clu_pair_virtual,  // V of the word being emitted
    output wire [  LANES*10-1:0] clu_pair_msg_a,    // message on slot 1a, same word
    output wire [  LANES*10-1:0] clu_pair_msg_b,    // message on slot 1b, same word
    output wire                  clu_pair_busy
);

    `include "ajk_defs.vh"

    localparam integer LLR_W = AJK_LLR_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer E11_W = LLR_W + 1;  // va + vb
    localparam integer PM_W = E11_W + 1;  // max* over E11 operands
    localparam integer D_W = LLR_W + 2;  // vb + L1 + L2
    localparam integer DM_W = D_W + 1;  // max* over D operands
    localparam integer E11_VEC = LANES * E11_W;
    localparam integer PM_VEC = LANES * PM_W;
    localparam integer D_VEC = LANES * D_W;
    localparam integer DM_VEC = LANES * DM_W;

    localparam integer LLR_MIN = -AJK_LLR_MAX;
    localparam signed [LLR_W-1:0] LLR_POS = AJK_LLR_MAX[LLR_W-1:0];
    localparam signed [LLR_W-1:0] LLR_NEG = LLR_MIN[LLR_W-1:0];

    genvar lane;

    // PAIR INPUTS
    // The parity stage takes its max* operands already negated from these
    // registers, so that it holds one max* and nothing else.
    reg [MSG_W-1:0] clu_pair_va_q[0:1];
    reg [MSG_W-1:0] clu_pair_vb_q[0:1];
    reg [E11_VEC-1:0] clu_pair_neg_e11_q;
    reg [E11_VEC-1:0] clu_pair_neg_va_q;
    reg [E11_VEC-1:0] clu_pair_neg_vb_q;
    wire [E11_VEC-1:0] clu_pair_neg_e11_next;
    wire [E11_VEC-1:0] clu_pair_neg_va_next;
    wire [E11_VEC-1:0] clu_pair_neg_vb_next;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_e11
            wire signed [LLR_W-1:0] v = clu_pair_v_s1[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] va = clu_pair_cap_a_s1 ? v : clu_pair_va_q[clu_pair_word_s1][lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] vb = clu_pair_cap_b_s1 ? v : clu_pair_vb_q[clu_pair_word_s1][lane*LLR_W+:LLR_W];
            wire signed [E11_W-1:0] va_ext = {va[LLR_W-1], va};
            wire signed [E11_W-1:0] vb_ext = {vb[LLR_W-1], vb};

            assign clu_pair_neg_e11_next[lane*E11_W+:E11_W] = -va_ext - vb_ext;
            assign clu_pair_neg_va_next[lane*E11_W+:E11_W]  = -va_ext;
            assign clu_pair_neg_vb_next[lane*E11_W+:E11_W]  = -vb_ext;
        end
    endgenerate

    always @(posedge clk) begin
        if (clu_pair_cap_a_s1) begin
            clu_pair_va_q[clu_pair_word_s1] <= clu_pair_v_s1;
        end
        if (clu_pair_cap_b_s1) begin
            clu_pair_vb_q[clu_pair_word_s1] <= clu_pair_v_s1;
        end
        if (clu_pair_cap_a_s1 || clu_pair_cap_b_s1) begin
            clu_pair_neg_e11_q <= clu_pair_neg_e11_next;
            clu_pair_neg_va_q  <= clu_pair_neg_va_next;
            clu_pair_neg_vb_q  <= clu_pair_neg_vb_next;
        end
    end

    // PARITY, TWO STAGES
    reg               clu_pair_valid_p1;
    reg               clu_pair_word_p1;
    reg               clu_pair_valid_p2;
    reg               clu_pair_word_p2;
    reg  [PM_VEC-1:0] clu_pair_even_p2;  // max*(0, -E11)
    reg  [PM_VEC-1:0] clu_pair_odd_p2;  // max*(-vb, -va)
    reg  [ MSG_W-1:0] clu_pair_parity_q                  [0:1];
    wire [PM_VEC-1:0] clu_pair_even_next;
    wire [PM_VEC-1:0] clu_pair_odd_next;
    wire [ MSG_W-1:0] clu_pair_parity_next;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_pair_valid_p1 <= 1'b0;
            clu_pair_word_p1  <= 1'b0;
            clu_pair_valid_p2 <= 1'b0;
            clu_pair_word_p2  <= 1'b0;
        end else begin
            clu_pair_valid_p1 <= clu_pair_launch_s1;
            clu_pair_valid_p2 <= clu_pair_valid_p1;
            if (clu_pair_launch_s1) begin
                clu_pair_word_p1 <= clu_pair_word_s1;
            end
            if (clu_pair_valid_p1) begin
                clu_pair_word_p2 <= clu_pair_word_p1;
            end
        end
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_parity
            wire signed [PM_W-1:0] even;
            wire signed [PM_W-1:0] odd;
            wire signed [  PM_W:0] diff;

            ajk_maxstar #(
                .WIDTH(E11_W)
            ) u_even (
                .max_x  ({E11_W{1'b0}}),
                .max_y  (clu_pair_neg_e11_q[lane*E11_W+:E11_W]),
                .max_out(even)
            );

            ajk_maxstar #(
                .WIDTH(E11_W)
            ) u_odd (
                .max_x  (clu_pair_neg_vb_q[lane*E11_W+:E11_W]),
                .max_y  (clu_pair_neg_va_q[lane*E11_W+:E11_W]),
                .max_out(odd)
            );

            assign clu_pair_even_next[lane*PM_W+:PM_W] = even;
            assign clu_pair_odd_next[lane*PM_W+:PM_W] = odd;

            assign diff = {clu_pair_even_p2[lane*PM_W+PM_W-1], clu_pair_even_p2[lane*PM_W+:PM_W]} -
                          {clu_pair_odd_p2[lane*PM_W+PM_W-1], clu_pair_odd_p2[lane*PM_W+:PM_W]};

            assign clu_pair_parity_next[lane*LLR_W+:LLR_W] = (diff > $signed(
                {{(PM_W - LLR_W + 1) {1'b0}}, LLR_POS}
            )) ? LLR_POS : (diff < $signed(
                {{(PM_W - LLR_W + 1) {1'b1}}, LLR_NEG}
            )) ? LLR_NEG : diff[LLR_W-1:0];
        end
    endgenerate

    always @(posedge clk) begin
        if (clu_pair_valid_p1) begin
            clu_pair_even_p2 <= clu_pair_even_next;
            clu_pair_odd_p2  <= clu_pair_odd_next;
        end
        if (clu_pair_valid_p2) begin
            clu_pair_parity_q[clu_pair_word_p2] <= clu_pair_parity_next;
        end
    end

    // PAIR MESSAGES
    // Both pair messages are formed as max*(0, -(v + W)) - max*(-W, -v), where v is
    // vb for slot 1a and va for slot 1b. max* moves with a common offset of its
    // operands, so this equals the message with the final subtraction of its own
    // input, exactly, and saves that subtraction.
    reg                clu_pair_valid_x1;
    reg                clu_pair_word_x1;
    reg                clu_pair_valid_x2;
    reg                clu_pair_word_x2;
    reg                clu_pair_valid_x3;
    reg                clu_pair_word_x3;
    reg  [E11_VEC-1:0] clu_pair_vbl1_x1;
    reg  [E11_VEC-1:0] clu_pair_val1_x1;
    reg  [  D_VEC-1:0] clu_pair_neg_w_x2;
    reg  [  D_VEC-1:0] clu_pair_neg_d01_x2;
    reg  [  D_VEC-1:0] clu_pair_neg_d10_x2;
    reg  [  D_VEC-1:0] clu_pair_neg_va_x2;
    reg  [  D_VEC-1:0] clu_pair_neg_vb_x2;
    reg  [  MSG_W-1:0] clu_pair_l2_x2;
    reg  [ DM_VEC-1:0] clu_pair_a_even_x3;
    reg  [ DM_VEC-1:0] clu_pair_a_odd_x3;
    reg  [ DM_VEC-1:0] clu_pair_b_even_x3;
    reg  [ DM_VEC-1:0] clu_pair_b_odd_x3;
    reg  [  MSG_W-1:0] clu_pair_virtual_cur;
    reg  [  MSG_W-1:0] clu_pair_virtual_next;
    reg  [  MSG_W-1:0] clu_pair_msg_a_cur;
    reg  [  MSG_W-1:0] clu_pair_msg_a_next;
    reg  [  MSG_W-1:0] clu_pair_msg_b_cur;
    reg  [  MSG_W-1:0] clu_pair_msg_b_next;

    wire [E11_VEC-1:0] clu_pair_vbl1_next;
    wire [E11_VEC-1:0] clu_pair_val1_next;
    wire [  D_VEC-1:0] clu_pair_neg_w_next;
    wire [  D_VEC-1:0] clu_pair_neg_d01_next;
    wire [  D_VEC-1:0] clu_pair_neg_d10_next;
    wire [  D_VEC-1:0] clu_pair_neg_va_x2_next;
    wire [  D_VEC-1:0] clu_pair_neg_vb_x2_next;
    wire [  MSG_W-1:0] clu_pair_virtual_new;
    wire [ DM_VEC-1:0] clu_pair_a_even_next;
    wire [ DM_VEC-1:0] clu_pair_a_odd_next;
    wire [ DM_VEC-1:0] clu_pair_b_even_next;
    wire [ DM_VEC-1:0] clu_pair_b_odd_next;
    wire [  MSG_W-1:0] clu_pair_msg_a_new;
    wire [  MSG_W-1:0] clu_pair_msg_b_new;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_pair_valid_x1 <= 1'b0;
            clu_pair_word_x1  <= 1'b0;
            clu_pair_valid_x2 <= 1'b0;
            clu_pair_word_x2  <= 1'b0;
            clu_pair_valid_x3 <= 1'b0;
            clu_pair_word_x3  <= 1'b0;
        end else begin
            clu_pair_valid_x1 <= clu_pair_valid_x0;
            clu_pair_valid_x2 <= clu_pair_valid_x1;
            clu_pair_valid_x3 <= clu_pair_valid_x2;
            if (clu_pair_valid_x0) begin
                clu_pair_word_x1 <= clu_pair_word_x0;
            end
            if (clu_pair_valid_x1) begin
                clu_pair_word_x2 <= clu_pair_word_x1;
            end
            if (clu_pair_valid_x2) begin
                clu_pair_word_x3 <= clu_pair_word_x2;
            end
        end
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_exchange
            // x0: inputs plus L1
            wire signed [LLR_W-1:0] l1_x0 = clu_pair_fold1[clu_pair_word_x0*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] va_x0 = clu_pair_va_q[clu_pair_word_x0][lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] vb_x0 = clu_pair_vb_q[clu_pair_word_x0][lane*LLR_W+:LLR_W];

            assign clu_pair_vbl1_next[lane*E11_W+:E11_W] = {vb_x0[LLR_W-1], vb_x0} + {l1_x0[LLR_W-1], l1_x0};
            assign clu_pair_val1_next[lane*E11_W+:E11_W] = {va_x0[LLR_W-1], va_x0} + {l1_x0[LLR_W-1], l1_x0};

            // x1: the negated max* operands
            wire signed [LLR_W-1:0] l1_x1 = clu_pair_fold1[clu_pair_word_x1*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] l2_x1 = clu_pair_l2_x1[lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] va_x1 = clu_pair_va_q[clu_pair_word_x1][lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] vb_x1 = clu_pair_vb_q[clu_pair_word_x1][lane*LLR_W+:LLR_W];
            wire signed [D_W-1:0] l1_ext = {{2{l1_x1[LLR_W-1]}}, l1_x1};
            wire signed [D_W-1:0] l2_ext = {{2{l2_x1[LLR_W-1]}}, l2_x1};
            wire signed [D_W-1:0] vbl1_x1 = {
                clu_pair_vbl1_x1[lane*E11_W+E11_W-1], clu_pair_vbl1_x1[lane*E11_W+:E11_W]
            };
            wire signed [D_W-1:0] val1_x1 = {
                clu_pair_val1_x1[lane*E11_W+E11_W-1], clu_pair_val1_x1[lane*E11_W+:E11_W]
            };

            assign clu_pair_neg_w_next[lane*D_W+:D_W] = -l1_ext - l2_ext;
            assign clu_pair_neg_d01_next[lane*D_W+:D_W] = -vbl1_x1 - l2_ext;
            assign clu_pair_neg_d10_next[lane*D_W+:D_W] = -val1_x1 - l2_ext;
            assign clu_pair_neg_va_x2_next[lane*D_W+:D_W] = -{{2{va_x1[LLR_W-1]}}, va_x1};
            assign clu_pair_neg_vb_x2_next[lane*D_W+:D_W] = -{{2{vb_x1[LLR_W-1]}}, vb_x1};

            // x2: V and the four max* terms
            wire signed [LLR_W-1:0] parity_x2 = clu_pair_parity_q[clu_pair_word_x2][lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] l2_x2 = clu_pair_l2_x2[lane*LLR_W+:LLR_W];
            wire signed [E11_W-1:0] v_sum     = {parity_x2[LLR_W-1], parity_x2} + {l2_x2[LLR_W-1], l2_x2};
            wire signed [D_W-1:0] neg_w = clu_pair_neg_w_x2[lane*D_W+:D_W];
            wire signed [D_W-1:0] neg_va = clu_pair_neg_va_x2[lane*D_W+:D_W];
            wire signed [D_W-1:0] neg_vb = clu_pair_neg_vb_x2[lane*D_W+:D_W];
            wire signed [D_W-1:0] neg_d01 = clu_pair_neg_d01_x2[lane*D_W+:D_W];
            wire signed [D_W-1:0] neg_d10 = clu_pair_neg_d10_x2[lane*D_W+:D_W];
            wire signed [DM_W-1:0] a_even;
            wire signed [DM_W-1:0] a_odd;
            wire signed [DM_W-1:0] b_even;
            wire signed [DM_W-1:0] b_odd;

            assign clu_pair_virtual_new[lane*LLR_W+:LLR_W] = (v_sum > $signed(
                {1'b0, LLR_POS}
            )) ? LLR_POS : (v_sum < $signed(
                {1'b1, LLR_NEG}
            )) ? LLR_NEG : v_sum[LLR_W-1:0];

            ajk_maxstar #(
                .WIDTH(D_W)
            ) u_a_even (
                .max_x  ({D_W{1'b0}}),
                .max_y  (neg_d01),
                .max_out(a_even)
            );

            ajk_maxstar #(
                .WIDTH(D_W)
            ) u_a_odd (
                .max_x  (neg_w),
                .max_y  (neg_vb),
                .max_out(a_odd)
            );

            ajk_maxstar #(
                .WIDTH(D_W)
            ) u_b_even (
                .max_x  ({D_W{1'b0}}),
                .max_y  (neg_d10),
                .max_out(b_even)
            );

            ajk_maxstar #(
                .WIDTH(D_W)
            ) u_b_odd (
                .max_x  (neg_w),
                .max_y  (neg_va),
                .max_out(b_odd)
            );

            assign clu_pair_a_even_next[lane*DM_W+:DM_W] = a_even;
            assign clu_pair_a_odd_next[lane*DM_W+:DM_W]  = a_odd;
            assign clu_pair_b_even_next[lane*DM_W+:DM_W] = b_even;
            assign clu_pair_b_odd_next[lane*DM_W+:DM_W]  = b_odd;

            // x3: differences and saturation
            wire signed [DM_W:0] a_diff = {clu_pair_a_even_x3[lane*DM_W+DM_W-1], clu_pair_a_even_x3[lane*DM_W+:DM_W]} -
                                          {clu_pair_a_odd_x3[lane*DM_W+DM_W-1], clu_pair_a_odd_x3[lane*DM_W+:DM_W]};
            wire signed [DM_W:0] b_diff = {clu_pair_b_even_x3[lane*DM_W+DM_W-1], clu_pair_b_even_x3[lane*DM_W+:DM_W]} -
                                          {clu_pair_b_odd_x3[lane*DM_W+DM_W-1], clu_pair_b_odd_x3[lane*DM_W+:DM_W]};

            assign clu_pair_msg_a_new[lane*LLR_W+:LLR_W] = (a_diff > $signed(
                {{(DM_W - LLR_W + 1) {1'b0}}, LLR_POS}
            )) ? LLR_POS : (a_diff < $signed(
                {{(DM_W - LLR_W + 1) {1'b1}}, LLR_NEG}
            )) ? LLR_NEG : a_diff[LLR_W-1:0];
            assign clu_pair_msg_b_new[lane*LLR_W+:LLR_W] = (b_diff > $signed(
                {{(DM_W - LLR_W + 1) {1'b0}}, LLR_POS}
            )) ? LLR_POS : (b_diff < $signed(
                {{(DM_W - LLR_W + 1) {1'b1}}, LLR_NEG}
            )) ? LLR_NEG : b_diff[LLR_W-1:0];
        end
    endgenerate

    always @(posedge clk) begin
        if (clu_pair_valid_x0) begin
            clu_pair_vbl1_x1 <= clu_pair_vbl1_next;
            clu_pair_val1_x1 <= clu_pair_val1_next;
        end
        if (clu_pair_valid_x1) begin
            clu_pair_neg_w_x2   <= clu_pair_neg_w_next;
            clu_pair_neg_d01_x2 <= clu_pair_neg_d01_next;
            clu_pair_neg_d10_x2 <= clu_pair_neg_d10_next;
            clu_pair_neg_va_x2  <= clu_pair_neg_va_x2_next;
            clu_pair_neg_vb_x2  <= clu_pair_neg_vb_x2_next;
            clu_pair_l2_x2      <= clu_pair_l2_x1;
        end
        if (clu_pair_valid_x2) begin
            clu_pair_a_even_x3 <= clu_pair_a_even_next;
            clu_pair_a_odd_x3  <= clu_pair_a_odd_next;
            clu_pair_b_even_x3 <= clu_pair_b_even_next;
            clu_pair_b_odd_x3  <= clu_pair_b_odd_next;
        end
    end

    // WORD BEING EMITTED
    // Word 0 is written straight into the registers that the emit stage reads and
    // word 1 waits beside them, so that the emit stage has no word select. The
    // exchange has written both long before the emit pass leaves word 0.
    always @(posedge clk) begin
        if (clu_pair_valid_x2 && !clu_pair_word_x2) begin
            clu_pair_virtual_cur <= clu_pair_virtual_new;
        end else if (clu_pair_advance) begin
            clu_pair_virtual_cur <= clu_pair_virtual_next;
        end
        if (clu_pair_valid_x2 && clu_pair_word_x2) begin
            clu_pair_virtual_next <= clu_pair_virtual_new;
        end
        if (clu_pair_valid_x3 && !clu_pair_word_x3) begin
            clu_pair_msg_a_cur <= clu_pair_msg_a_new;
            clu_pair_msg_b_cur <= clu_pair_msg_b_new;
        end else if (clu_pair_advance) begin
            clu_pair_msg_a_cur <= clu_pair_msg_a_next;
            clu_pair_msg_b_cur <= clu_pair_msg_b_next;
        end
        if (clu_pair_valid_x3 && clu_pair_word_x3) begin
            clu_pair_msg_a_next <= clu_pair_msg_a_new;
            clu_pair_msg_b_next <= clu_pair_msg_b_new;
        end
    end

    // OUTPUTS
    assign clu_pair_parity = {clu_pair_parity_q[1], clu_pair_parity_q[0]};
    assign clu_pair_virtual = clu_pair_virtual_cur;
    assign clu_pair_msg_a = clu_pair_msg_a_cur;
    assign clu_pair_msg_b = clu_pair_msg_b_cur;
    assign clu_pair_busy    = clu_pair_valid_p1 || clu_pair_valid_p2 || clu_pair_valid_x1 || clu_pair_valid_x2 ||
                          clu_pair_valid_x3;

endmodule
