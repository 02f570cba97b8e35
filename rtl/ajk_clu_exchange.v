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
    input wire       xchg_start_s1,
    input wire       xchg_word_off_s1,
    input wire [6:0] xchg_group_rot_s1,
    input wire [6:0] xchg_group_carry_s1,      // (q·m + m) mod N
    input wire [3:0] xchg_lane_rot_s1,
    input wire [6:0] xchg_inv_group_rot_s1,    // the two group rotations undone
    input wire [6:0] xchg_inv_group_carry_s1,
    input wire [3:0] xchg_inv_lane_rot_s1,

    input wire [2*LANES*10-1:0] xchg_fold1,  // L1 per R1 word
    input wire [2*LANES*10-1:0] xchg_fold2,  // L2 per R2 word
    input wire [2*LANES*10-1:0] xchg_parity, // P per R1 word

    output wire xchg_valid_x0,
    output wire xchg_word_x0,
    output wire [LANES*10-1:0] xchg_l2_x1,  // L2 of the partner checks, c1 layout, a cycle after x0
    input wire xchg_advance,  // the emit pass leaves R2 word 0
    output wire [LANES*10-1:0] xchg_virtual,  // X of the R2 word being emitted, c2 layout
    output wire xchg_busy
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
    reg              xchg_word_off_q;
    reg [GROT_W-1:0] xchg_group_rot_q;
    reg [GROT_W-1:0] xchg_group_carry_q;
    reg [       3:0] xchg_lane_rot_q;
    reg [GROT_W-1:0] xchg_inv_group_rot_q;
    reg [GROT_W-1:0] xchg_inv_group_carry_q;
    reg [       3:0] xchg_inv_lane_rot_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            xchg_word_off_q        <= 1'b0;
            xchg_group_rot_q       <= {GROT_W{1'b0}};
            xchg_group_carry_q     <= {GROT_W{1'b0}};
            xchg_lane_rot_q        <= 4'd0;
            xchg_inv_group_rot_q   <= {GROT_W{1'b0}};
            xchg_inv_group_carry_q <= {GROT_W{1'b0}};
            xchg_inv_lane_rot_q    <= 4'd0;
        end else if (xchg_start_s1) begin
            xchg_word_off_q        <= xchg_word_off_s1;
            xchg_group_rot_q       <= xchg_group_rot_s1;
            xchg_group_carry_q     <= xchg_group_carry_s1;
            xchg_lane_rot_q        <= xchg_lane_rot_s1;
            xchg_inv_group_rot_q   <= xchg_inv_group_rot_s1;
            xchg_inv_group_carry_q <= xchg_inv_group_carry_s1;
            xchg_inv_lane_rot_q    <= xchg_inv_lane_rot_s1;
        end
    end

    // SEQUENCE
    // Words go through one at a time so that one shifter serves both. Forward
    // for R1 word w starts 2 + w cycles after the last collect beat, inverse for
    // R2 word w 4 + w cycles after it, when P of the last R1 word is ready.
    reg xchg_first_x0;
    reg xchg_second_x0;
    reg xchg_valid_x1;
    reg xchg_word_x1;
    reg xchg_valid_y0;
    reg xchg_word_y0;
    reg xchg_valid_y1;
    reg xchg_word_y1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            xchg_first_x0  <= 1'b0;
            xchg_second_x0 <= 1'b0;
            xchg_valid_x1  <= 1'b0;
            xchg_word_x1   <= 1'b0;
            xchg_valid_y0  <= 1'b0;
            xchg_word_y0   <= 1'b0;
            xchg_valid_y1  <= 1'b0;
            xchg_word_y1   <= 1'b0;
        end else begin
            xchg_first_x0  <= xchg_start_s1;
            xchg_second_x0 <= xchg_first_x0 && cfg_fold2;
            xchg_valid_x1  <= xchg_valid_x0;
            xchg_valid_y0  <= xchg_valid_x1;
            xchg_valid_y1  <= xchg_valid_y0;
            if (xchg_valid_x0) begin
                xchg_word_x1 <= xchg_word_x0;
            end
            if (xchg_valid_x1) begin
                xchg_word_y0 <= xchg_word_x1;
            end
            if (xchg_valid_y0) begin
                xchg_word_y1 <= xchg_word_y0;
            end
        end
    end

    assign xchg_valid_x0 = xchg_first_x0 || xchg_second_x0;
    assign xchg_word_x0  = xchg_second_x0;

    // FORWARD, L2 TO C1
    // Word 0 never wraps. Word 1 wraps when r = 1, and its rotation is loaded
    // while word 0 is in the shifter.
    reg [GROT_W-1:0] xchg_fwd_group_x0;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            xchg_fwd_group_x0 <= {GROT_W{1'b0}};
        end else if (xchg_start_s1) begin
            xchg_fwd_group_x0 <= xchg_group_rot_s1;
        end else if (xchg_first_x0) begin
            xchg_fwd_group_x0 <= xchg_word_off_q ? xchg_group_carry_q : xchg_group_rot_q;
        end
    end

    wire             fwd_source = cfg_fold2 && (xchg_word_x0 ^ xchg_word_off_q);
    wire [MSG_W-1:0] fwd_in = fwd_source ? xchg_fold2[MSG_W+:MSG_W] : xchg_fold2[0+:MSG_W];
    wire [MSG_W-1:0] fwd_out;
    reg  [MSG_W-1:0] xchg_l2_q;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (LLR_W),
        .INVERSE(0)
    ) u_forward (
        .shift_in      (fwd_in),
        .shift_group   (xchg_fwd_group_x0),
        .shift_lane    (xchg_lane_rot_q),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (fwd_out)
    );

    always @(posedge clk) begin
        if (xchg_valid_x0) begin
            xchg_l2_q <= fwd_out;
        end
    end

    assign xchg_l2_x1 = xchg_l2_q;

    // X = P + L1, C1 LAYOUT
    // R2 word w takes X from R1 word (w - r) mod S, shifted back with that word's rotation.
    wire              inv_source_y0 = cfg_fold2 && (xchg_word_y0 ^ xchg_word_off_q);
    wire              inv_carry_y0 = cfg_fold2 && xchg_word_off_q && !xchg_word_y0;
    wire [ MSG_W-1:0] x_sum_y0;
    reg  [ MSG_W-1:0] xchg_x_y1;
    reg  [GROT_W-1:0] xchg_inv_group_y1;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_x
            wire signed [LLR_W-1:0] parity = xchg_parity[inv_source_y0*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [LLR_W-1:0] l1 = xchg_fold1[inv_source_y0*MSG_W+lane*LLR_W+:LLR_W];
            wire signed [  LLR_W:0] sum = {parity[LLR_W-1], parity} + {l1[LLR_W-1], l1};

            assign x_sum_y0[lane*LLR_W+:LLR_W] = (sum > $signed(
                {1'b0, LLR_POS}
            )) ? LLR_POS : (sum < $signed(
                {1'b1, LLR_NEG}
            )) ? LLR_NEG : sum[LLR_W-1:0];
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            xchg_inv_group_y1 <= {GROT_W{1'b0}};
        end else if (xchg_valid_y0) begin
            xchg_inv_group_y1 <= inv_carry_y0 ? xchg_inv_group_carry_q : xchg_inv_group_rot_q;
        end
    end

    always @(posedge clk) begin
        if (xchg_valid_y0) begin
            xchg_x_y1 <= x_sum_y0;
        end
    end

    // INVERSE, X TO C2
    wire [MSG_W-1:0] inv_out;
    reg  [MSG_W-1:0] xchg_virtual_cur;
    reg  [MSG_W-1:0] xchg_virtual_next;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (LLR_W),
        .INVERSE(0)
    ) u_inverse (
        .shift_in      (xchg_x_y1),
        .shift_group   (xchg_inv_group_y1),
        .shift_lane    (xchg_inv_lane_rot_q),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (inv_out)
    );

    // Word 0 goes where the emit stage reads it, word 1 waits beside it.
    always @(posedge clk) begin
        if (xchg_valid_y1 && !xchg_word_y1) begin
            xchg_virtual_cur <= inv_out;
        end else if (xchg_advance) begin
            xchg_virtual_cur <= xchg_virtual_next;
        end
        if (xchg_valid_y1 && xchg_word_y1) begin
            xchg_virtual_next <= inv_out;
        end
    end

    assign xchg_virtual = xchg_virtual_cur;
    assign xchg_busy    = xchg_first_x0 || xchg_second_x0 || xchg_valid_x1 || xchg_valid_y0 ||
                          xchg_valid_y1;

endmodule
