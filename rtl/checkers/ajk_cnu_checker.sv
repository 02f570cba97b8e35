// Assertions on word framing, spacing, emit count and saturation of the plain check-node unit.

module ajk_cnu_checker #(
    parameter int LANES = 121
) (
    input logic                clk,
    input logic                rst_n,

    // PORTS
    input logic                msg_beat_valid,
    input logic [LANES*10-1:0] msg_beat_old0,
    input logic [35:0]         msg_beat_tag,
    input logic [LANES-1:0]    msg_beat_syndrome,
    input logic                cnu_em_valid,
    input logic [LANES*10-1:0] cnu_em_new,
    input logic [LANES*10-1:0] cnu_em_old,
    input logic                cnu_em_pass_last,
    input logic                cnu_idle,

    // INTERNALS
    input logic                cnu_valid_ext,
    input logic                cnu_last_ext,
    input logic                cnu_col_word,
    input logic                cnu_emit_active,
    input logic                cnu_emit_word,
    input logic [2:0]          cnu_emit_slot
);

`include "ajk_defs.vh"

    // A word's LAST read beat at the ports comes out as its first emit this many cycles later.
    localparam int EMIT_LAT = 4;
    localparam int PIPE = EMIT_LAT - 1;

    // PLAIN BEATS
    logic                  plain;
    logic [AJK_SLOT_W-1:0] slot;
    logic                  first;
    logic                  last;
    logic                  pass_last;
    logic [AJK_SLOT_W:0]   slot_count;

    assign plain      = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_PLAIN);
    assign slot       = msg_beat_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W];
    assign first      = msg_beat_tag[AJK_TAG_FIRST];
    assign last       = msg_beat_tag[AJK_TAG_LAST];
    assign pass_last  = msg_beat_tag[AJK_TAG_PASS_LAST];
    assign slot_count = slot + 1'b1;

    function automatic logic has_full_scale(input logic [LANES*10-1:0] word);
        has_full_scale = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
            if (word[lane*10+:10] == 10'h200) has_full_scale = 1'b1;
        end
    endfunction

    // WORD MODEL
    logic                  word_open;
    logic [AJK_SLOT_W-1:0] word_slot;
    logic [LANES-1:0]      word_syndrome;
    logic [AJK_SLOT_W:0]   spacing_wait;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            word_open     <= 1'b0;
            word_slot     <= '0;
            word_syndrome <= '0;
            spacing_wait  <= '0;
        end else begin
            if (plain) begin
                word_open <= !last;
                word_slot <= slot;
                if (first) word_syndrome <= msg_beat_syndrome;
            end
            if (plain && last) spacing_wait <= {1'b0, slot};
            else if (spacing_wait != 0) spacing_wait <= spacing_wait - 1'b1;
        end
    end

    // EMIT MODEL
    logic [PIPE-1:0]       pipe_valid;
    logic [AJK_SLOT_W:0]   pipe_count [PIPE];
    logic [PIPE-1:0]       pipe_pass_last;
    logic [AJK_SLOT_W:0]   emits_left;
    logic                  emits_pass_last;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pipe_valid      <= '0;
            pipe_pass_last  <= '0;
            emits_left      <= '0;
            emits_pass_last <= 1'b0;
            for (int stage = 0; stage < PIPE; stage++) pipe_count[stage] <= '0;
        end else begin
            pipe_valid     <= {pipe_valid[PIPE-2:0], plain && last};
            pipe_pass_last <= {pipe_pass_last[PIPE-2:0], pass_last};
            pipe_count[0]  <= slot_count;
            for (int stage = 1; stage < PIPE; stage++) pipe_count[stage] <= pipe_count[stage-1];
            if (pipe_valid[PIPE-1]) begin
                emits_left      <= pipe_count[PIPE-1];
                emits_pass_last <= pipe_pass_last[PIPE-1];
            end else if (emits_left != 0) begin
                emits_left <= emits_left - 1'b1;
            end
        end
    end

    // FRAMING
    a_first_slot_zero :
    assert property (@(posedge clk) disable iff (!rst_n) plain && first |-> slot == 0)
    else $error("cnu: FIRST beat on slot %0d", $sampled(slot));

    a_first_when_closed :
    assert property (@(posedge clk) disable iff (!rst_n) plain && first |-> !word_open)
    else $error("cnu: FIRST beat while a word is open");

    a_next_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        plain && !first |-> word_open && slot == word_slot + 1'b1)
    else $error("cnu: beat on slot %0d out of order", $sampled(slot));

    a_word_syndrome :
    assert property (@(posedge clk) disable iff (!rst_n)
        plain && !first |-> msg_beat_syndrome == word_syndrome)
    else $error("cnu: syndrome changed inside a word");

    // The unit keeps the drain flag of a LAST beat only, so one anywhere else would be lost.
    a_pass_last_on_last :
    assert property (@(posedge clk) disable iff (!rst_n) plain && pass_last |-> last)
    else $error("cnu: PASS_LAST on a beat that is not the last of its word");

    // SPACING
    // A word emits in the d cycles after its LAST beat, so the next LAST must
    // come at least d cycles later. For words issued on consecutive cycles this
    // is the sequencer's start rule.
    a_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) plain && last |-> spacing_wait == 0)
    else $error("cnu: LAST beat %0d cycles too early for the previous emit",
                $sampled(spacing_wait));

    a_emitter_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_valid_ext && cnu_last_ext |-> !cnu_emit_active || cnu_emit_slot == 0)
    else $error("cnu: emit started while another word is emitting");

    a_buffer_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_valid_ext && cnu_emit_active |-> cnu_col_word != cnu_emit_word)
    else $error("cnu: collect overwrites the word being emitted");

    // EMIT COUNT
    a_emit_window :
    assert property (@(posedge clk) disable iff (!rst_n) cnu_em_valid == (emits_left != 0))
    else $error("cnu: emit valid %0b with %0d emits expected", $sampled(cnu_em_valid),
                $sampled(emits_left));

    a_pass_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_em_pass_last == (emits_left == 1 && emits_pass_last))
    else $error("cnu: PASS_LAST %0b on the wrong emit", $sampled(cnu_em_pass_last));

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_idle == !(word_open || (|pipe_valid) || emits_left != 0))
    else $error("cnu: idle %0b disagrees with the beats in flight", $sampled(cnu_idle));

    // SATURATION
    a_old_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) plain |-> !has_full_scale(msg_beat_old0))
    else $error("cnu: stored message of -512 on a read beat");

    a_new_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_em_valid |-> !has_full_scale(cnu_em_new))
    else $error("cnu: new message of -512");

    a_emit_old_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnu_em_valid |-> !has_full_scale(cnu_em_old))
    else $error("cnu: emitted old message of -512");

endmodule

bind ajk_cnu ajk_cnu_checker #(
    .LANES(LANES)
) u_ajk_cnu_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .msg_beat_valid   (msg_beat_valid),
    .msg_beat_old0    (msg_beat_old0),
    .msg_beat_tag     (msg_beat_tag),
    .msg_beat_syndrome(msg_beat_syndrome),
    .cnu_em_valid     (cnu_em_valid),
    .cnu_em_new       (cnu_em_new),
    .cnu_em_old       (cnu_em_old),
    .cnu_em_pass_last (cnu_em_pass_last),
    .cnu_idle         (cnu_idle),
    .cnu_valid_ext    (cnu_valid_ext),
    .cnu_last_ext     (cnu_last_ext),
    .cnu_col_word     (cnu_col_word),
    .cnu_emit_active  (cnu_emit_active),
    .cnu_emit_word    (cnu_emit_word),
    .cnu_emit_slot    (cnu_emit_slot)
);
