// Exchange between the two checks of every cluster: L2 forward to c1, X = P + L1 back to c2.

module ajk_clu_exchange #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    input wire [        3:0] cfg_lift_m,
    input wire [        6:0] cfg_lane_count,
    input wire [LANES*4-1:0] cfg_lane_j,
    input wire               cfg_fold2,

    // START, FOLD STAGE OF THE LAST COLLECT BEAT
    input wire       clu_xchg_start_s1,
    input wire       clu_xchg_word_off_s1,
    input wire [6:0] clu_xchg_group_rot_s1,
    input wire [6:0] clu_xchg_group_carry_s1,      // (q·m + m) mod N
    input wire [3:0] clu_xchg_lane_rot_s1,
    input wire [6:0] clu_xchg_inv_group_rot_s1,    // the two group rotations undone
    input wire [6:0] clu_xchg_inv_group_carry_s1,
    input wire [3:0] clu_xchg_inv_lane_rot_s1,

    input wire [2*LANES*10-1:0] clu_xchg_fold1,  // L1 per R1 word
    input wire [2*LANES*10-1:0] clu_xchg_fold2,  // L2 per R2 word
    input wire [2*LANES*10-1:0] clu_xchg_parity, // P per R1 word

    output wire clu_xchg_valid_x0,
    output wire clu_xchg_word_x0,
    output wire [LANES*10-1:0] clu_xchg_l2_x1,  // L2 of the partner checks, c1 layout, a cycle after x0
    input wire clu_xchg_advance,  // the emit pass leaves R2 word 0
    output wire [LANES*10-1:0] clu_xchg_virtual,  // X of the R2 word being emitted, c2 layout
    output wire clu_xchg_busy
);

    `include "ajk_defs.vh"

    localparam integer LLR_W = AJK_LLR_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer GROT_W = AJK_GROT_W;

    localparam integer LLR_MIN = -AJK_LLR_MAX;
    localparam signed [LLR_W-1:0] LLR_POS = AJK_LLR_MAX[LLR_W-1:0];
    localparam signed [LLR_W-1:0] LLR_NEG = LLR_MIN[LLR_W-1:0];

    genvar lane;

    // TYPE OF THE PASS
    // Check word w meets partner word (w + r) mod S, and the word that wraps
    // takes one more group. The back shift of X runs on a forward shifter with
    // the rotations already undone, so no shifter amount is computed here.
    reg              clu_xchg_word_off_q;
    reg [GROT_W-1:0] clu_xchg_group_rot_q;
    reg [GROT_W-1:0] clu_xchg_group_carry_q;
    reg [       3:0] clu_xchg_lane_rot_q;
    reg [GROT_W-1:0] clu_xchg_inv_group_rot_q;
    reg [GROT_W-1:0] clu_xchg_inv_group_carry_q;
    reg [       3:0] clu_xchg_inv_lane_rot_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_xchg_word_off_q        <= 1'b0;
            clu_xchg_group_rot_q       <= {GROT_W{1'b0}};
            clu_xchg_group_carry_q     <= {GROT_W{1'b0}};
            clu_xchg_lane_rot_q        <= 4'd0;
            clu_xchg_inv_group_rot_q   <= {GROT_W{1'b0}};
            clu_xchg_inv_group_carry_q <= {GROT_W{1'b0}};
            clu_xchg_inv_lane_rot_q    <= 4'd0;
        end else if (clu_xchg_start_s1) begin
            clu_xchg_word_off_q        <= clu_xchg_word_off_s1;
            clu_xchg_group_rot_q       <= clu_xchg_group_rot_s1;
            clu_xchg_group_carry_q     <= clu_xchg_group_carry_s1;
            clu_xchg_lane_rot_q        <= clu_xchg_lane_rot_s1;
            clu_xchg_inv_group_rot_q   <= clu_xchg_inv_group_rot_s1;
            clu_xchg_inv_group_carry_q <= clu_xchg_inv_group_carry_s1;
            clu_xchg_inv_lane_rot_q    <= clu_xchg_inv_lane_rot_s1;
        end
    end

    // SEQUENCE
    // Words go through one at a time so that one shifter serves both. Forward
    // for R1 word w starts 2 + w cycles after the last collect beat, inverse for
    // R2 word w 4 + w cycles after it, when P of the last R1 word is ready.
    reg clu_xchg_first_x0;
    reg clu_xchg_second_x0;
    reg clu_xchg_valid_x1;
    reg clu_xchg_word_x1;
    reg clu_xchg_valid_y0;
    reg clu_xchg_word_y0;
    reg clu_xchg_valid_y1;
    reg clu_xchg_word_y1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_xchg_first_x0  <= 1'b0;
            clu_xchg_second_x0 <= 1'b0;
            clu_xchg_valid_x1  <= 1'b0;
            clu_xchg_word_x1   <= 1'b0;
            clu_xchg_valid_y0  <= 1'b0;
            clu_xchg_word_y0   <= 1'b0;
            clu_xchg_valid_y1  <= 1'b0;
            clu_xchg_word_y1   <= 1'b0;
        end else begin
            clu_xchg_first_x0  <= clu_xchg_start_s1;
            clu_xchg_second_x0 <= clu_xchg_first_x0 && cfg_fold2;
            clu_xchg_valid_x1  <= clu_xchg_valid_x0;
            clu_xchg_valid_y0  <= clu_xchg_valid_x1;
            clu_xchg_valid_y1  <= clu_xchg_valid_y0;
            if (clu_xchg_valid_x0) begin
                clu_xchg_word_x1 <= clu_xchg_word_x0;
            end
            if (clu_xchg_valid_x1) begin
                clu_xchg_word_y0 <= clu_xchg_word_x1;
            end
            if (clu_xchg_valid_y0) begin
                clu_xchg_word_y1 <= clu_xchg_word_y0;
            end
        end
    end

    assign clu_xchg_valid_x0 = clu_xchg_first_x0 || clu_xchg_second_x0;
    assign clu_xchg_word_x0  = clu_xchg_second_x0;

    // FORWARD, L2 TO C1
    // Word 0 never wraps. Word 1 wraps when r = 1, and its rotation is loaded
    // while word 0 is in the shifter.
    reg [GROT_W-1:0] clu_xchg_fwd_group_x0;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_xchg_fwd_group_x0 <= {GROT_W{1'b0}};
        end else if (clu_xchg_start_s1) begin
            clu_xchg_fwd_group_x0 <= clu_xchg_group_rot_s1;
        end else if (clu_xchg_first_x0) begin
            clu_xchg_fwd_group_x0 <= clu_xchg_word_off_q ? clu_xchg_group_carry_q : clu_xchg_group_rot_q;
        end
    end

    wire clu_xchg_fwd_source = cfg_fold2 && (clu_xchg_word_x0 ^ clu_xchg_word_off_q);
    wire [MSG_W-1:0] clu_xchg_fwd_in = clu_xchg_fwd_source ? clu_xchg_fold2[MSG_W+:MSG_W] : clu_xchg_fold2[0+:MSG_W];
    wire [MSG_W-1:0] clu_xchg_fwd_out;
    reg [MSG_W-1:0] clu_xchg_l2_q;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (LLR_W),
        .INVERSE(0)
    ) u_forward (
        .shift_in      (clu_xchg_fwd_in),
        .shift_group   (clu_xchg_fwd_group_x0),
        .shift_lane    (clu_xchg_lane_rot_q),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (clu_xchg_fwd_out)
    );

    always @(posedge clk) begin
        if (clu_xchg_valid_x0) begin
            clu_xchg_l2_q <= clu_xchg_fwd_out;
        end
    end

    assign clu_xchg_l2_x1 = clu_xchg_l2_q;

    // X = P + L1, C1 LAYOUT
    // R2 word w takes X from R1 word (w - r) mod S, shifted back with that word's rotation.
    wire clu_xchg_inv_source_y0 = cfg_fold2 && (clu_xchg_word_y0 ^ clu_xchg_word_off_q);
    wire clu_xchg_inv_carry_y0 = cfg_fold2 && clu_xchg_word_off_q && !clu_xchg_word_y0;
    wire [MSG_W-1:0] clu_xchg_x_sum_y0;
    reg [MSG_W-1:0] clu_xchg_x_y1;
    reg [GROT_W-1:0] clu_xchg_inv_group_y1;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_x
            wire signed [LLR_W-1:0] parity = clu_xchg_parity[clu_xchg_inv_source_y0*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] l1 = clu_xchg_fold1[clu_xchg_inv_source_y0*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [LLR_W:0] sum = {parity[LLR_W-1], parity} + {l1[LLR_W-1], l1};

            assign clu_xchg_x_sum_y0[lane*LLR_W+:LLR_W] = (sum > $signed(
                {1'b0, LLR_POS}
            )) ? LLR_POS : (sum < $signed(
                {1'b1, LLR_NEG}
            )) ? LLR_NEG : sum[LLR_W-1:0];
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            clu_xchg_inv_group_y1 <= {GROT_W{1'b0}};
        end else if (clu_xchg_valid_y0) begin
            clu_xchg_inv_group_y1 <= clu_xchg_inv_carry_y0 ? clu_xchg_inv_group_carry_q : clu_xchg_inv_group_rot_q;
        end
    end

    always @(posedge clk) begin
        if (clu_xchg_valid_y0) begin
            clu_xchg_x_y1 <= clu_xchg_x_sum_y0;
        end
    end

    // INVERSE, X TO C2
    wire [MSG_W-1:0] clu_xchg_inv_out;
    reg  [MSG_W-1:0] clu_xchg_virtual_cur;
    reg  [MSG_W-1:0] clu_xchg_virtual_next;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (LLR_W),
        .INVERSE(0)
    ) u_inverse (
        .shift_in      (clu_xchg_x_y1),
        .shift_group   (clu_xchg_inv_group_y1),
        .shift_lane    (clu_xchg_inv_lane_rot_q),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (clu_xchg_inv_out)
    );

    // Word 0 goes where the emit stage reads it, word 1 waits beside it.
    always @(posedge clk) begin
        if (clu_xchg_valid_y1 && !clu_xchg_word_y1) begin
            clu_xchg_virtual_cur <= clu_xchg_inv_out;
        end else if (clu_xchg_advance) begin
            clu_xchg_virtual_cur <= clu_xchg_virtual_next;
        end
        if (clu_xchg_valid_y1 && clu_xchg_word_y1) begin
            clu_xchg_virtual_next <= clu_xchg_inv_out;
        end
    end

    assign clu_xchg_virtual = clu_xchg_virtual_cur;
    assign clu_xchg_busy    = clu_xchg_first_x0 || clu_xchg_second_x0 || clu_xchg_valid_x1 || clu_xchg_valid_y0 ||
                          clu_xchg_valid_y1;

endmodule
