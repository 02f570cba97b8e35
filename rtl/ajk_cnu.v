// Plain check-node lanes with forward and backward boxplus recursions.

module ajk_cnu #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // READ BEATS
    input wire                msg_beat_valid,
    input wire [LANES*17-1:0] msg_beat_post,
    input wire [LANES*10-1:0] msg_beat_old0,
    input wire [        35:0] msg_beat_tag,
    input wire [   LANES-1:0] msg_beat_syndrome,

    // EMIT BEATS
    output reg                cnu_em_valid,
    output reg [LANES*10-1:0] cnu_em_new,
    output reg [LANES*10-1:0] cnu_em_old,
    output reg [         7:0] cnu_em_entry,
    output reg [         2:0] cnu_em_post_word,
    output reg [         6:0] cnu_em_group_rot,
    output reg [         3:0] cnu_em_lane_rot,
    output reg                cnu_em_pass_last,

    output wire cnu_idle
);

    `include "ajk_defs.vh"

    localparam integer LLR_W = AJK_LLR_W;
    localparam integer MAG_W = AJK_LLR_W - 1;
    localparam integer POST_W = AJK_POST_W;
    localparam integer SLOT_W = AJK_SLOT_W;
    localparam integer SLOTS = AJK_MAX_SLOTS;
    localparam integer WORDS = 2;  // one word collecting, one emitting
    localparam integer ENTRIES = WORDS * SLOTS;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer WB_W = AJK_ENTRY_W + AJK_PWORD_W + AJK_GROT_W + AJK_ROT_W;

    localparam [POST_W:0] EXT_MAX = AJK_LLR_MAX[POST_W:0];
    localparam [MAG_W-1:0] MAG_MAX = AJK_LLR_MAX[MAG_W-1:0];

    genvar lane;
    genvar word;
    genvar slot;
    genvar op;

    // BEAT DECODE
    wire              cnu_plain_in;
    wire [SLOT_W-1:0] cnu_slot_in;
    wire              cnu_first_in;
    wire              cnu_last_in;
    wire              cnu_pass_last_in;
    wire [  WB_W-1:0] cnu_wb_in;
    wire              cnu_unused_tag;

    assign cnu_plain_in = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_PLAIN);
    assign cnu_slot_in = msg_beat_tag[AJK_TAG_SLOT_LSB+:SLOT_W];
    assign cnu_first_in = msg_beat_tag[AJK_TAG_FIRST];
    assign cnu_last_in = msg_beat_tag[AJK_TAG_LAST];
    assign cnu_pass_last_in = msg_beat_tag[AJK_TAG_PASS_LAST];
    assign cnu_wb_in = {
        msg_beat_tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W],
        msg_beat_tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W],
        msg_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W],
        msg_beat_tag[AJK_TAG_LROT_LSB+:AJK_ROT_W]
    };

    // Side, check word and cluster pass only matter to the cluster unit.
    assign cnu_unused_tag   = ^{msg_beat_tag[AJK_TAG_SIDE],
                                msg_beat_tag[AJK_TAG_WORD],
                                msg_beat_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W]};

    // EXTRINSIC INPUT STAGE
    // Both recursions and the slot state hold messages as a sign bit over a
    // 9-bit magnitude, so no fold takes an absolute value on its way in or
    // negates its result on its way out. The value is unchanged because every
    // message here lies in [-511, 511]. Both differences are formed at once to
    // keep the negation off the input path, which runs straight from the ports
    // and relies on the message unit driving its read beats from flops.
    wire [MSG_W-1:0] cnu_v_in;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext
            wire [POST_W-1:0] post = msg_beat_post[lane*POST_W+:POST_W];
            wire [ LLR_W-1:0] old = msg_beat_old0[lane*LLR_W+:LLR_W];
            wire [  POST_W:0] post_ext = {post[POST_W-1], post};
            wire [  POST_W:0] old_ext = {{(POST_W - LLR_W + 1) {old[LLR_W-1]}}, old};
            wire [  POST_W:0] up = post_ext - old_ext;
            wire [  POST_W:0] down = old_ext - post_ext;
            wire              negative = up[POST_W];
            wire [  POST_W:0] distance = negative ? down : up;

            assign cnu_v_in[lane*LLR_W+:LLR_W] = {
                negative, (distance > EXT_MAX) ? MAG_MAX : distance[MAG_W-1:0]
            };
        end
    endgenerate

    reg              cnu_valid_ext;
    reg [SLOT_W-1:0] cnu_slot_ext;
    reg              cnu_first_ext;
    reg              cnu_last_ext;
    reg              cnu_pass_last_ext;
    reg [  WB_W-1:0] cnu_wb_ext;
    reg [ LANES-1:0] cnu_syndrome_ext;
    reg [ MSG_W-1:0] cnu_v_ext;
    reg [ MSG_W-1:0] cnu_old_ext;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cnu_valid_ext     <= 1'b0;
            cnu_slot_ext      <= {SLOT_W{1'b0}};
            cnu_first_ext     <= 1'b0;
            cnu_last_ext      <= 1'b0;
            cnu_pass_last_ext <= 1'b0;
        end else begin
            cnu_valid_ext <= cnu_plain_in;
            if (cnu_plain_in) begin
                cnu_slot_ext      <= cnu_slot_in;
                cnu_first_ext     <= cnu_first_in;
                cnu_last_ext      <= cnu_last_in;
                cnu_pass_last_ext <= cnu_pass_last_in;
            end
        end
    end

    always @(posedge clk) begin
        if (cnu_plain_in) begin
            cnu_wb_ext       <= cnu_wb_in;
            cnu_syndrome_ext <= msg_beat_syndrome;
            cnu_v_ext        <= cnu_v_in;
            cnu_old_ext      <= msg_beat_old0;
        end
    end

    // COLLECT CONTROL
    reg cnu_col_open;  // FIRST seen, LAST not yet
    reg cnu_col_word;  // word buffer being collected

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cnu_col_open <= 1'b0;
            cnu_col_word <= 1'b0;
        end else if (cnu_valid_ext) begin
            cnu_col_open <= !cnu_last_ext;
            if (cnu_last_ext) begin
                cnu_col_word <= !cnu_col_word;
            end
        end
    end

    // FORWARD RECURSION
    reg  [MSG_W-1:0] cnu_fwd_acc;  // fold of the slots before the one in EXT
    wire [MSG_W-1:0] cnu_fwd_next;
    wire [MSG_W-1:0] cnu_fwd_step;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fwd
            assign cnu_fwd_next[lane*LLR_W+:LLR_W] = cnu_first_ext ?
                                                     cnu_v_ext[lane*LLR_W+:LLR_W] :
                                                     cnu_fwd_step[lane*LLR_W+:LLR_W];
        end
    endgenerate

    always @(posedge clk) begin
        if (cnu_valid_ext && !cnu_last_ext) begin
            cnu_fwd_acc <= cnu_fwd_next;
        end
    end

    // SLOT STATE
    wire [ENTRIES*MSG_W-1:0] cnu_slot_v_all;
    wire [ENTRIES*MSG_W-1:0] cnu_slot_f_all;
    wire [ENTRIES*MSG_W-1:0] cnu_slot_old_all;
    wire [ ENTRIES*WB_W-1:0] cnu_slot_wb_all;

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
                localparam integer INDEX = word * SLOTS + slot;
                localparam [SLOT_W:0] INDEX_BITS = INDEX[SLOT_W:0];

                wire write_en = cnu_valid_ext && ({cnu_col_word, cnu_slot_ext} == INDEX_BITS);
                reg [MSG_W-1:0] old_q;
                reg [WB_W-1:0] wb_q;

                always @(posedge clk) begin
                    if (write_en) begin
                        old_q <= cnu_old_ext;
                        wb_q  <= cnu_wb_ext;
                    end
                end

                assign cnu_slot_old_all[INDEX*MSG_W+:MSG_W] = old_q;
                assign cnu_slot_wb_all[INDEX*WB_W+:WB_W]    = wb_q;

                // Slot 0 feeds neither recursion, so its v and F are not kept.
                if (slot == 0) begin : g_head
                    assign cnu_slot_v_all[INDEX*MSG_W+:MSG_W] = {MSG_W{1'b0}};
                    assign cnu_slot_f_all[INDEX*MSG_W+:MSG_W] = {MSG_W{1'b0}};
                end else begin : g_tail
                    reg [MSG_W-1:0] v_q;
                    reg [MSG_W-1:0] f_q;

                    always @(posedge clk) begin
                        if (write_en) begin
                            v_q <= cnu_v_ext;
                            f_q <= cnu_fwd_acc;
                        end
                    end

                    assign cnu_slot_v_all[INDEX*MSG_W+:MSG_W] = v_q;
                    assign cnu_slot_f_all[INDEX*MSG_W+:MSG_W] = f_q;
                end
            end
        end
    endgenerate

    // EMIT CONTROL
    reg               cnu_emit_active;
    reg               cnu_emit_word;
    reg  [SLOT_W-1:0] cnu_emit_slot;
    reg               cnu_emit_first;  // slot d-1, backward fold still empty
    reg               cnu_emit_pass_last;
    reg  [ LANES-1:0] cnu_emit_syndrome;
    wire              cnu_emit_start;

    assign cnu_emit_start = cnu_valid_ext && cnu_last_ext;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cnu_emit_active    <= 1'b0;
            cnu_emit_word      <= 1'b0;
            cnu_emit_slot      <= {SLOT_W{1'b0}};
            cnu_emit_first     <= 1'b0;
            cnu_emit_pass_last <= 1'b0;
        end else if (cnu_emit_start) begin
            cnu_emit_active    <= 1'b1;
            cnu_emit_word      <= cnu_col_word;
            cnu_emit_slot      <= cnu_slot_ext;
            cnu_emit_first     <= 1'b1;
            cnu_emit_pass_last <= cnu_pass_last_ext;
        end else if (cnu_emit_active) begin
            cnu_emit_first <= 1'b0;
            cnu_emit_slot  <= cnu_emit_slot - 1'b1;
            if (cnu_emit_slot == {SLOT_W{1'b0}}) begin
                cnu_emit_active <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (cnu_emit_start) begin
            cnu_emit_syndrome <= cnu_syndrome_ext;
        end
    end

    // SLOT READ STAGE
    wire [ SLOT_W:0] cnu_emit_index;
    wire [MSG_W-1:0] cnu_v_mux;
    wire [MSG_W-1:0] cnu_f_mux;
    wire [MSG_W-1:0] cnu_old_mux;
    wire [ WB_W-1:0] cnu_wb_mux;
    wire [MSG_W-1:0] cnu_fs_mux;

    assign cnu_emit_index = {cnu_emit_word, cnu_emit_slot};
    assign cnu_v_mux      = cnu_slot_v_all[cnu_emit_index*MSG_W+:MSG_W];
    assign cnu_f_mux      = cnu_slot_f_all[cnu_emit_index*MSG_W+:MSG_W];
    assign cnu_old_mux    = cnu_slot_old_all[cnu_emit_index*MSG_W+:MSG_W];
    assign cnu_wb_mux     = cnu_slot_wb_all[cnu_emit_index*WB_W+:WB_W];

    // The syndrome sign goes onto F here, which is exact because boxplus is
    // odd in each operand and sat10 is symmetric.
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign_f
            wire [LLR_W-1:0] f = cnu_f_mux[lane*LLR_W+:LLR_W];

            assign cnu_fs_mux[lane*LLR_W+:LLR_W] = {
                f[MAG_W] ^ cnu_emit_syndrome[lane], f[MAG_W-1:0]
            };
        end
    endgenerate

    reg             cnu_valid_rd;
    reg             cnu_f_empty_rd;
    reg             cnu_b_empty_rd;
    reg             cnu_pass_last_rd;
    reg [ WB_W-1:0] cnu_wb_rd;
    reg [LANES-1:0] cnu_syndrome_rd;
    reg [MSG_W-1:0] cnu_v_rd;
    reg [MSG_W-1:0] cnu_fs_rd;
    reg [MSG_W-1:0] cnu_old_rd;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cnu_valid_rd     <= 1'b0;
            cnu_f_empty_rd   <= 1'b0;
            cnu_b_empty_rd   <= 1'b0;
            cnu_pass_last_rd <= 1'b0;
        end else begin
            cnu_valid_rd <= cnu_emit_active;
            if (cnu_emit_active) begin
                cnu_f_empty_rd   <= (cnu_emit_slot == {SLOT_W{1'b0}});
                cnu_b_empty_rd   <= cnu_emit_first;
                cnu_pass_last_rd <= cnu_emit_pass_last && (cnu_emit_slot == {SLOT_W{1'b0}});
            end
        end
    end

    always @(posedge clk) begin
        if (cnu_emit_active) begin
            cnu_wb_rd       <= cnu_wb_mux;
            cnu_syndrome_rd <= cnu_emit_syndrome;
            cnu_v_rd        <= cnu_v_mux;
            cnu_fs_rd       <= cnu_fs_mux;
            cnu_old_rd      <= cnu_old_mux;
        end
    end

    // BACKWARD RECURSION AND COMBINE
    reg  [MSG_W-1:0] cnu_bwd_acc;  // fold of the slots after the one in RD
    wire [MSG_W-1:0] cnu_bwd_next;
    wire [MSG_W-1:0] cnu_bwd_step;
    wire [MSG_W-1:0] cnu_both;
    wire [MSG_W-1:0] cnu_new_mux;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bwd
            wire [LLR_W-1:0] v_k = cnu_v_rd[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] f_k = cnu_fs_rd[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] b_k = cnu_bwd_acc[lane*LLR_W+:LLR_W];
            wire             negate = cnu_syndrome_rd[lane];
            wire [LLR_W-1:0] only_b = {b_k[MAG_W] ^ negate, b_k[MAG_W-1:0]};
            wire [LLR_W-1:0] neither = {negate, MAG_MAX};
            wire [LLR_W-1:0] chosen;

            assign cnu_bwd_next[lane*LLR_W+:LLR_W] = cnu_b_empty_rd ? v_k :
                                                     cnu_bwd_step[lane*LLR_W+:LLR_W];

            assign chosen = cnu_f_empty_rd ? (cnu_b_empty_rd ? neither : only_b) :
                                             (cnu_b_empty_rd ? f_k : cnu_both[lane*LLR_W+:LLR_W]);

            // back to two's complement, where a negative zero reads as zero
            assign cnu_new_mux[lane*LLR_W+:LLR_W] = chosen[MAG_W] ?
                                                    -{1'b0, chosen[MAG_W-1:0]} :
                                                    {1'b0, chosen[MAG_W-1:0]};
        end
    endgenerate

    // BOXPLUS ON SIGN AND MAGNITUDE
    // The three folds of a lane (forward, backward and the combine of F with
    // B) share this body. The magnitude is min - (corr(|a - b|) - corr(a + b)),
    // which never leaves [0, min], so no clipping is needed.
    //
    // The table is zero from 22 on, so only the low five bits of each
    // distance are formed by a subtractor. The high four bits are compared
    // for equality or a step of one, and the final subtraction of the loss
    // selects a precomputed decrement of the bits above the third. Together these keep
    // every long carry chain out of the recursions.
    localparam integer LOW_W = 5;
    localparam integer HIGH_W = MAG_W - LOW_W;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_box
            for (op = 0; op < 3; op = op + 1) begin : g_op
                wire [LLR_W-1:0]  box_a = (op == 0) ? cnu_fwd_acc[lane*LLR_W+:LLR_W] :
                                          (op == 1) ? cnu_v_rd[lane*LLR_W+:LLR_W] :
                                                      cnu_fs_rd[lane*LLR_W+:LLR_W];
                wire [LLR_W-1:0]  box_b = (op == 0) ? cnu_v_ext[lane*LLR_W+:LLR_W] :
                                                      cnu_bwd_acc[lane*LLR_W+:LLR_W];
                wire [MAG_W-1:0] mag_a = box_a[MAG_W-1:0];
                wire [MAG_W-1:0] mag_b = box_b[MAG_W-1:0];
                wire [LOW_W-1:0] low_a = mag_a[LOW_W-1:0];
                wire [LOW_W-1:0] low_b = mag_b[LOW_W-1:0];
                wire [HIGH_W-1:0] high_a = mag_a[MAG_W-1:LOW_W];
                wire [HIGH_W-1:0] high_b = mag_b[MAG_W-1:LOW_W];

                // low parts, bit LOW_W is the borrow or carry
                wire [LOW_W:0] low_a_minus_b = {1'b0, low_a} - {1'b0, low_b};
                wire [LOW_W:0] low_b_minus_a = {1'b0, low_b} - {1'b0, low_a};
                wire [LOW_W:0] low_sum = {1'b0, low_a} + {1'b0, low_b};

                // high parts
                wire high_equal = (high_a == high_b);
                wire high_a_next = ({1'b0, high_a} == {1'b0, high_b} + 1'b1);
                wire high_b_next = ({1'b0, high_b} == {1'b0, high_a} + 1'b1);
                wire high_a_less = (high_a < high_b);
                wire high_zero = (high_a == {HIGH_W{1'b0}}) && (high_b == {HIGH_W{1'b0}});

                // order and distances below 32
                wire a_smaller = high_a_less || (high_equal && low_a_minus_b[LOW_W]);
                wire near_a_minus_b = low_a_minus_b[LOW_W] ? high_a_next : high_equal;
                wire near_b_minus_a = low_b_minus_a[LOW_W] ? high_b_next : high_equal;
                wire [MAG_W-1:0] mag_min = a_smaller ? mag_a : mag_b;
                wire [MAG_W-4:0]  top_min_less = a_smaller ? mag_a[MAG_W-1:3] - 1'b1 :
                                                             mag_b[MAG_W-1:3] - 1'b1;

                // correction terms
                wire [2:0] corr_sum;
                wire [2:0] corr_a_minus_b;
                wire [2:0] corr_b_minus_a;
                wire [2:0] corr_diff;
                wire [2:0] loss;
                wire [3:0] low_out;
                wire [MAG_W-1:0] mag_out;

                ajk_corr #(
                    .WIDTH(LOW_W + 1)
                ) u_corr_sum (
                    .corr_distance(low_sum),
                    .corr_value   (corr_sum)
                );

                ajk_corr #(
                    .WIDTH(LOW_W)
                ) u_corr_a_minus_b (
                    .corr_distance(low_a_minus_b[LOW_W-1:0]),
                    .corr_value   (corr_a_minus_b)
                );

                ajk_corr #(
                    .WIDTH(LOW_W)
                ) u_corr_b_minus_a (
                    .corr_distance(low_b_minus_a[LOW_W-1:0]),
                    .corr_value   (corr_b_minus_a)
                );

                assign corr_diff = near_a_minus_b ? corr_a_minus_b :
                                   near_b_minus_a ? corr_b_minus_a : 3'd0;
                assign loss = corr_diff - (high_zero ? corr_sum : 3'd0);

                // min - loss
                assign low_out = {1'b0, mag_min[2:0]} - {1'b0, loss};
                assign mag_out = {low_out[3] ? top_min_less : mag_min[MAG_W-1:3], low_out[2:0]};

                if (op == 0) begin : g_fwd_step
                    assign cnu_fwd_step[lane*LLR_W+:LLR_W] = {box_a[MAG_W] ^ box_b[MAG_W], mag_out};
                end else if (op == 1) begin : g_bwd_step
                    assign cnu_bwd_step[lane*LLR_W+:LLR_W] = {box_a[MAG_W] ^ box_b[MAG_W], mag_out};
                end else begin : g_both
                    assign cnu_both[lane*LLR_W+:LLR_W] = {box_a[MAG_W] ^ box_b[MAG_W], mag_out};
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (cnu_valid_rd && !cnu_f_empty_rd) begin
            cnu_bwd_acc <= cnu_bwd_next;
        end
    end

    // EMIT OUTPUT
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cnu_em_valid     <= 1'b0;
            cnu_em_pass_last <= 1'b0;
        end else begin
            cnu_em_valid     <= cnu_valid_rd;
            cnu_em_pass_last <= cnu_valid_rd && cnu_pass_last_rd;
        end
    end

    always @(posedge clk) begin
        if (cnu_valid_rd) begin
            cnu_em_new <= cnu_new_mux;
            cnu_em_old <= cnu_old_rd;
            {cnu_em_entry, cnu_em_post_word, cnu_em_group_rot, cnu_em_lane_rot} <= cnu_wb_rd;
        end
    end

    assign cnu_idle = !(cnu_valid_ext || cnu_col_open || cnu_emit_active || cnu_valid_rd ||
                        cnu_em_valid);

endmodule
