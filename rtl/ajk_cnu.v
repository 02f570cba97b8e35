// Plain check-node lanes with forward and backward boxplus recursions.

module ajk_cnu #(
    parameter integer LANES = 121
) (
    input  wire                clk,
    input  wire                rst_n,

    // READ BEATS
    input  wire                msg_beat_valid,
    input  wire [LANES*17-1:0] msg_beat_post,
    input  wire [LANES*10-1:0] msg_beat_old0,
    input  wire [35:0]         msg_beat_tag,
    input  wire [LANES-1:0]    msg_beat_syndrome,

    // EMIT BEATS
    output reg                 cnu_em_valid,
    output reg  [LANES*10-1:0] cnu_em_new,
    output reg  [LANES*10-1:0] cnu_em_old,
    output reg  [7:0]          cnu_em_entry,
    output reg  [2:0]          cnu_em_post_word,
    output reg  [6:0]          cnu_em_group_rot,
    output reg  [3:0]          cnu_em_lane_rot,
    output reg                 cnu_em_pass_last,

    output wire                cnu_idle
);

`include "ajk_defs.vh"

    localparam integer LLR_W   = AJK_LLR_W;
    localparam integer POST_W  = AJK_POST_W;
    localparam integer SLOT_W  = AJK_SLOT_W;
    localparam integer SLOTS   = AJK_MAX_SLOTS;
    localparam integer WORDS   = 2;                  // one word collecting, one emitting
    localparam integer ENTRIES = WORDS * SLOTS;
    localparam integer MSG_W   = LANES * LLR_W;
    localparam integer WB_W    = AJK_ENTRY_W + AJK_PWORD_W + AJK_GROT_W + AJK_ROT_W;

    localparam integer            LLR_MIN = -AJK_LLR_MAX;
    localparam signed [POST_W:0]  EXT_MAX = AJK_LLR_MAX[POST_W:0];
    localparam signed [POST_W:0]  EXT_MIN = LLR_MIN[POST_W:0];
    localparam signed [LLR_W-1:0] LLR_POS = AJK_LLR_MAX[LLR_W-1:0];
    localparam signed [LLR_W-1:0] LLR_NEG = LLR_MIN[LLR_W-1:0];

    genvar lane;
    genvar word;
    genvar slot;

    // BEAT DECODE
    wire                   cnu_plain_in;
    wire [SLOT_W-1:0]      cnu_slot_in;
    wire                   cnu_first_in;
    wire                   cnu_last_in;
    wire                   cnu_pass_last_in;
    wire [WB_W-1:0]        cnu_wb_in;
    wire                   cnu_unused_tag;

    assign cnu_plain_in     = msg_beat_valid &&
                              (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_PLAIN);
    assign cnu_slot_in      = msg_beat_tag[AJK_TAG_SLOT_LSB+:SLOT_W];
    assign cnu_first_in     = msg_beat_tag[AJK_TAG_FIRST];
    assign cnu_last_in      = msg_beat_tag[AJK_TAG_LAST];
    assign cnu_pass_last_in = msg_beat_tag[AJK_TAG_PASS_LAST];
    assign cnu_wb_in        = {msg_beat_tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W],
                               msg_beat_tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W],
                               msg_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W],
                               msg_beat_tag[AJK_TAG_LROT_LSB+:AJK_ROT_W]};

    // Side, check word and cluster pass only matter to the cluster unit.
    assign cnu_unused_tag   = ^{msg_beat_tag[AJK_TAG_SIDE],
                                msg_beat_tag[AJK_TAG_WORD],
                                msg_beat_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W]};

    // EXTRINSIC INPUT STAGE
    // The subtraction works straight from the ports. It relies on the message
    // unit driving its read beats from flops.
    wire [MSG_W-1:0]       cnu_v_in;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext
            wire [POST_W-1:0]      post = msg_beat_post[lane*POST_W+:POST_W];
            wire [LLR_W-1:0]       old  = msg_beat_old0[lane*LLR_W+:LLR_W];
            wire signed [POST_W:0] diff = {post[POST_W-1], post} -
                                          {{(POST_W - LLR_W + 1) {old[LLR_W-1]}}, old};

            assign cnu_v_in[lane*LLR_W+:LLR_W] = (diff > EXT_MAX) ? LLR_POS :
                                                 (diff < EXT_MIN) ? LLR_NEG :
                                                 diff[LLR_W-1:0];
        end
    endgenerate

    reg                    cnu_valid_ext;
    reg  [SLOT_W-1:0]      cnu_slot_ext;
    reg                    cnu_first_ext;
    reg                    cnu_last_ext;
    reg                    cnu_pass_last_ext;
    reg  [WB_W-1:0]        cnu_wb_ext;
    reg  [LANES-1:0]       cnu_syndrome_ext;
    reg  [MSG_W-1:0]       cnu_v_ext;
    reg  [MSG_W-1:0]       cnu_old_ext;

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
    reg                    cnu_col_open;         // FIRST seen, LAST not yet
    reg                    cnu_col_word;         // word buffer being collected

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
    reg  [MSG_W-1:0]       cnu_fwd_acc;          // fold of the slots before the one in EXT
    wire [MSG_W-1:0]       cnu_fwd_next;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fwd
            wire [LLR_W-1:0] v_k = cnu_v_ext[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] f_k = cnu_fwd_acc[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] fwd_step;

            ajk_boxplus u_boxplus (
                .box_a  (f_k),
                .box_b  (v_k),
                .box_out(fwd_step)
            );

            assign cnu_fwd_next[lane*LLR_W+:LLR_W] = cnu_first_ext ? v_k : fwd_step;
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
    wire [ENTRIES*WB_W-1:0]  cnu_slot_wb_all;

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
                localparam integer      INDEX      = word * SLOTS + slot;
                localparam [SLOT_W:0]   INDEX_BITS = INDEX[SLOT_W:0];

                wire                    write_en = cnu_valid_ext &&
                                                   ({cnu_col_word, cnu_slot_ext} == INDEX_BITS);
                reg  [MSG_W-1:0]        old_q;
                reg  [WB_W-1:0]         wb_q;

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
    reg                    cnu_emit_active;
    reg                    cnu_emit_word;
    reg  [SLOT_W-1:0]      cnu_emit_slot;
    reg                    cnu_emit_first;       // slot d-1, backward fold still empty
    reg                    cnu_emit_pass_last;
    reg  [LANES-1:0]       cnu_emit_syndrome;
    wire                   cnu_emit_start;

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
    wire [SLOT_W:0]        cnu_emit_index;
    wire [MSG_W-1:0]       cnu_v_mux;
    wire [MSG_W-1:0]       cnu_f_mux;
    wire [MSG_W-1:0]       cnu_old_mux;
    wire [WB_W-1:0]        cnu_wb_mux;
    wire [MSG_W-1:0]       cnu_fs_mux;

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

            assign cnu_fs_mux[lane*LLR_W+:LLR_W] = cnu_emit_syndrome[lane] ? -f : f;
        end
    endgenerate

    reg                    cnu_valid_rd;
    reg                    cnu_f_empty_rd;
    reg                    cnu_b_empty_rd;
    reg                    cnu_pass_last_rd;
    reg  [WB_W-1:0]        cnu_wb_rd;
    reg  [LANES-1:0]       cnu_syndrome_rd;
    reg  [MSG_W-1:0]       cnu_v_rd;
    reg  [MSG_W-1:0]       cnu_fs_rd;
    reg  [MSG_W-1:0]       cnu_old_rd;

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
    reg  [MSG_W-1:0]       cnu_bwd_acc;          // fold of the slots after the one in RD
    wire [MSG_W-1:0]       cnu_bwd_next;
    wire [MSG_W-1:0]       cnu_new_mux;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bwd
            wire [LLR_W-1:0] v_k = cnu_v_rd[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] f_k = cnu_fs_rd[lane*LLR_W+:LLR_W];
            wire [LLR_W-1:0] b_k = cnu_bwd_acc[lane*LLR_W+:LLR_W];
            wire             negate = cnu_syndrome_rd[lane];
            wire [LLR_W-1:0] bwd_step;
            wire [LLR_W-1:0] both;
            wire [LLR_W-1:0] only_b;
            wire [LLR_W-1:0] neither;

            ajk_boxplus u_boxplus_bwd (
                .box_a  (v_k),
                .box_b  (b_k),
                .box_out(bwd_step)
            );

            ajk_boxplus u_boxplus_mu (
                .box_a  (f_k),
                .box_b  (b_k),
                .box_out(both)
            );

            assign only_b  = negate ? -b_k : b_k;
            assign neither = negate ? LLR_NEG : LLR_POS;

            assign cnu_bwd_next[lane*LLR_W+:LLR_W] = cnu_b_empty_rd ? v_k : bwd_step;
            assign cnu_new_mux[lane*LLR_W+:LLR_W]  = cnu_f_empty_rd ?
                                                     (cnu_b_empty_rd ? neither : only_b) :
                                                     (cnu_b_empty_rd ? f_k : both);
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
