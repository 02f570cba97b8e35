// Cluster unit under the pass order of its checker, for mutant proofs.

module ajk_clu_pass_formal #(
    parameter integer LANES       = 121,
    parameter integer CLU_ENGINES = 3
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                       3:0] cfg_lift_m,
    input  wire [                       6:0] cfg_lane_count,
    input  wire [               LANES*4-1:0] cfg_lane_j,
    input  wire                              cfg_fold2,
    input  wire [                      31:0] cfg_type_row1,
    input  wire [                      31:0] cfg_type_row2,
    input  wire [                      47:0] cfg_type_slot1a,
    input  wire [                      47:0] cfg_type_slot1b,
    input  wire [                      47:0] cfg_type_slot2a,
    input  wire [                      47:0] cfg_type_slot2b,
    input  wire [                      95:0] cfg_type_w_rem,
    input  wire [                      95:0] cfg_type_w_pair,
    input  wire [                      15:0] cfg_type_xchg_word_off,
    input  wire [                     111:0] cfg_type_xchg_group_rot,
    input  wire [                      63:0] cfg_type_xchg_lane_rot,
    input  wire [        16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input  wire [      16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    input  wire [      16*CLU_ENGINES*8-1:0] cfg_cpass_entry,
    input  wire                              msg_beat_valid,
    input  wire [              LANES*17-1:0] msg_beat_post,
    input  wire [2*CLU_ENGINES*LANES*10-1:0] msg_beat_old,
    input  wire [                      35:0] msg_beat_tag,
    input  wire [                 LANES-1:0] msg_beat_syndrome,
    output wire                              clu_em_valid,
    output wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_new,
    output wire [2*CLU_ENGINES*LANES*10-1:0] clu_em_old,
    output wire [         2*CLU_ENGINES-1:0] clu_em_plane_en,
    output wire [       2*CLU_ENGINES*6-1:0] clu_em_weight,
    output wire [         CLU_ENGINES*8-1:0] clu_em_entry,
    output wire [                       2:0] clu_em_post_word,
    output wire [                       6:0] clu_em_group_rot,
    output wire [                       3:0] clu_em_lane_rot,
    output wire                              clu_em_pass_last,
    output wire                              clu_idle
);

    `include "ajk_defs.vh"

ajk_clu #(
        .LANES      (LANES),
        .CLU_ENGINES(CLU_ENGINES)
    ) u_clu (
        .clk(clk),
        .rst_n(rst_n),
        .cfg_lift_m(cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j(cfg_lane_j),
        .cfg_fold2(cfg_fold2),
        .cfg_type_row1(cfg_type_row1),
        .cfg_type_row2(cfg_type_row2),
        .cfg_type_slot1a(cfg_type_slot1a),
        .cfg_type_slot1b(cfg_type_slot1b),
        .cfg_type_slot2a(cfg_type_slot2a),
        .cfg_type_slot2b(cfg_type_slot2b),
        .cfg_type_w_rem(cfg_type_w_rem),
        .cfg_type_w_pair(cfg_type_w_pair),
        .cfg_type_xchg_word_off(cfg_type_xchg_word_off),
        .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
        .cfg_type_xchg_lane_rot(cfg_type_xchg_lane_rot),
        .cfg_cpass_engine_en(cfg_cpass_engine_en),
        .cfg_cpass_type(cfg_cpass_type),
        .cfg_cpass_entry(cfg_cpass_entry),
        .msg_beat_valid(msg_beat_valid),
        .msg_beat_post(msg_beat_post),
        .msg_beat_old(msg_beat_old),
        .msg_beat_tag(msg_beat_tag),
        .msg_beat_syndrome(msg_beat_syndrome),
        .clu_em_valid(clu_em_valid),
        .clu_em_new(clu_em_new),
        .clu_em_old(clu_em_old),
        .clu_em_plane_en(clu_em_plane_en),
        .clu_em_weight(clu_em_weight),
        .clu_em_entry(clu_em_entry),
        .clu_em_post_word(clu_em_post_word),
        .clu_em_group_rot(clu_em_group_rot),
        .clu_em_lane_rot(clu_em_lane_rot),
        .clu_em_pass_last(clu_em_pass_last),
        .clu_idle(clu_idle)
    );

    // PASS ORDER
    // The pass model of the cluster unit's checker, with a_collect_order and
    // a_emit_order taken here as assumptions.
    localparam integer ENGINES = CLU_ENGINES;

    wire collect = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_COLLECT);
    wire emit = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT);
    wire side = msg_beat_tag[AJK_TAG_SIDE];
    wire [AJK_SLOT_W-1:0] slot = msg_beat_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W];
    wire word = msg_beat_tag[AJK_TAG_WORD];
    wire [AJK_CPASS_W-1:0] beat_pass = msg_beat_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W];
    wire first = msg_beat_tag[AJK_TAG_FIRST];
    wire last = msg_beat_tag[AJK_TAG_LAST];
    wire [AJK_TYPE_W-1:0] lead_type = cfg_cpass_type[beat_pass*ENGINES*AJK_TYPE_W+:AJK_TYPE_W];
    wire same_row = cfg_type_row1[lead_type*2+:2] == cfg_type_row2[lead_type*2+:2];

    reg pass_open;
    reg pass_done;
    reg pass_same_row;
    reg [AJK_CPASS_W-1:0] pass_index;
    reg at_side;
    reg at_word;
    reg [AJK_SLOT_W-1:0] at_slot;
    reg at_last;
    reg emit_open;
    reg [AJK_SLOT_W:0] word_beats[0:3];
    reg [7:0] since_collect;

    wire start_ok = !side && !word && (slot == 0) && first;
    wire final_word = (at_word == cfg_fold2) && (at_side == !pass_same_row);
    wire next_word = (at_word == cfg_fold2) ? 1'b0 : 1'b1;
    wire next_side = (at_word == cfg_fold2) ? 1'b1 : at_side;
    wire [AJK_SLOT_W:0] emit_first_slot = word_beats[{side, word}] - 1'b1;
    reg collect_ok;
    reg emit_ok;

    always @(*) begin
        collect_ok = start_ok;
        if (pass_open && !start_ok && beat_pass == pass_index) begin
            if (!at_last) begin
                collect_ok = (side == at_side) && (word == at_word) && (slot == at_slot + 1'b1) && !first;
            end else if (!final_word) begin
                collect_ok = (side == next_side) && (word == next_word) && (slot == 0) && first;
            end
        end
    end

    always @(*) begin
        emit_ok = 1'b0;
        if (pass_done && beat_pass == pass_index && since_collect >= AJK_CLU_EMIT_GAP) begin
            if (!emit_open) begin
                emit_ok = !side && !word && first && ({1'b0, slot} == emit_first_slot);
            end else if (!at_last) begin
                emit_ok = (side == at_side) && (word == at_word) && (slot == at_slot - 1'b1) && !first;
            end else if (!final_word) begin
                emit_ok = (side == next_side) && (word == next_word) && first && ({1'b0, slot} == emit_first_slot);
            end
        end
    end

    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pass_open     <= 1'b0;
            pass_done     <= 1'b0;
            pass_same_row <= 1'b0;
            pass_index    <= 0;
            at_side       <= 1'b0;
            at_word       <= 1'b0;
            at_slot       <= 0;
            at_last       <= 1'b0;
            emit_open     <= 1'b0;
            since_collect <= 0;
            for (index = 0; index < 4; index = index + 1) word_beats[index] <= 0;
        end else begin
            if (since_collect != 8'hFF) since_collect <= since_collect + 1'b1;
            if (collect) begin
                since_collect <= 8'd1;
                at_side       <= side;
                at_word       <= word;
                at_slot       <= slot;
                at_last       <= last;
                emit_open     <= 1'b0;
                pass_done     <= 1'b0;
                pass_open     <= 1'b1;
                if (start_ok) begin
                    pass_index    <= beat_pass;
                    pass_same_row <= same_row;
                end
                if (last) begin
                    word_beats[{side, word}] <= {1'b0, slot} + 1'b1;
                    if ((word == cfg_fold2) && (side == !same_row)) begin
                        pass_open <= 1'b0;
                        pass_done <= 1'b1;
                    end
                end
            end else if (emit) begin
                emit_open <= 1'b1;
                at_side   <= side;
                at_word   <= word;
                at_slot   <= slot;
                at_last   <= last;
                if (last && (word == cfg_fold2) && (side == !pass_same_row)) begin
                    pass_done <= 1'b0;
                    emit_open <= 1'b0;
                end
            end
        end
    end

    // CONFIGURATION
    // Every configuration input is held while a beat is in the unit. The
    // checker's a_cfg_static holds only the fields that the unit registers.
    localparam integer CFG_W = 12 + LANES * 4 + 64 + 4 * 48 + 2 * 96 + 16 + 112 + 64 + 16 * ENGINES * 13;

    wire [CFG_W-1:0] cfg_all = {
        cfg_lift_m,
        cfg_lane_count,
        cfg_lane_j,
        cfg_fold2,
        cfg_type_row1,
        cfg_type_row2,
        cfg_type_slot1a,
        cfg_type_slot1b,
        cfg_type_slot2a,
        cfg_type_slot2b,
        cfg_type_w_rem,
        cfg_type_w_pair,
        cfg_type_xchg_word_off,
        cfg_type_xchg_group_rot,
        cfg_type_xchg_lane_rot,
        cfg_cpass_engine_en,
        cfg_cpass_type,
        cfg_cpass_entry
    };
    reg [CFG_W-1:0] cfg_past;

    always @(posedge clk) begin
        cfg_past <= cfg_all;
    end

    always @(*) begin
        if (rst_n) begin
            if (collect) assume (collect_ok);
            if (emit) assume (emit_ok);
            if (collect || emit || !clu_idle) assume (cfg_all == cfg_past);
        end
    end

endmodule
