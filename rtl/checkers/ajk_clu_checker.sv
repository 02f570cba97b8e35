// Assertions on pass framing, emit count, prefix memory use and saturation of the cluster unit.

module ajk_clu_checker #(
    parameter int LANES = 121
) (
    input logic                clk,
    input logic                rst_n,

    // PORTS
    input logic                cfg_fold2,
    input logic [31:0]         cfg_type_row1,
    input logic [31:0]         cfg_type_row2,
    input logic                msg_beat_valid,
    input logic [35:0]         msg_beat_tag,
    input logic                clu_em_valid,
    input logic [LANES*10-1:0] clu_em_new0,
    input logic [LANES*10-1:0] clu_em_new1,
    input logic [1:0]          clu_em_plane_en,
    input logic                clu_em_pass_last,
    input logic                clu_idle,

    // INTERNALS
    input logic                prefix_enable,
    input logic                prefix_write,
    input logic [4:0]          prefix_addr,
    input logic                clu_collect_s1
);

`include "ajk_defs.vh"

    localparam int EMIT_LAT = 3;    // emit read beat at the ports to its emit beat

    // BEAT FIELDS
    logic                  collect;
    logic                  emit;
    logic                  side;
    logic [AJK_SLOT_W-1:0] slot;
    logic                  word;
    logic [AJK_TYPE_W-1:0] beat_type;
    logic                  first;
    logic                  last;
    logic                  same_row;

    assign collect   = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_COLLECT);
    assign emit      = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT);
    assign side      = msg_beat_tag[AJK_TAG_SIDE];
    assign slot      = msg_beat_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W];
    assign word      = msg_beat_tag[AJK_TAG_WORD];
    assign beat_type = msg_beat_tag[AJK_TAG_TYPE_LSB+:AJK_TYPE_W];
    assign first     = msg_beat_tag[AJK_TAG_FIRST];
    assign last      = msg_beat_tag[AJK_TAG_LAST];
    assign same_row  = cfg_type_row1[beat_type*2+:2] == cfg_type_row2[beat_type*2+:2];

    function automatic logic has_full_scale(input logic [LANES*10-1:0] value);
        has_full_scale = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
            if (value[lane*10+:10] == 10'h200) has_full_scale = 1'b1;
        end
    endfunction

    // PASS MODEL
    // A collect pass walks R1 words then R2 words with slots ascending. The
    // emit pass walks the same words with slots descending, and each word has
    // as many emit beats as it had collect beats. A new collect pass may cut
    // off a pass that the sequencer dropped.
    logic                  pass_open;      // collect pass in progress
    logic                  pass_done;      // collect pass complete, emit pass allowed
    logic                  pass_same_row;
    logic [AJK_TYPE_W-1:0] pass_type;
    logic                  at_side;        // position of the last beat
    logic                  at_word;
    logic [AJK_SLOT_W-1:0] at_slot;
    logic                  at_last;
    logic                  emit_open;      // emit pass begun
    logic [AJK_SLOT_W:0]   word_beats [0:3];
    logic [7:0]            since_collect;

    logic                  start_ok;
    logic                  next_side;
    logic                  next_word;
    logic                  final_word;
    logic                  collect_ok;
    logic                  emit_ok;
    logic [AJK_SLOT_W:0]   emit_first_slot;

    assign start_ok        = !side && !word && (slot == '0) && first;
    assign final_word      = (at_word == cfg_fold2) && (at_side == !pass_same_row);
    assign next_word       = (at_word == cfg_fold2) ? 1'b0 : 1'b1;
    assign next_side       = (at_word == cfg_fold2) ? 1'b1 : at_side;
    assign emit_first_slot = word_beats[{side, word}] - 1'b1;

    always_comb begin
        collect_ok = start_ok;
        if (pass_open && !start_ok && beat_type == pass_type) begin
            if (!at_last) begin
                collect_ok = (side == at_side) && (word == at_word) && (slot == at_slot + 1'b1) && !first;
            end else if (!final_word) begin
                collect_ok = (side == next_side) && (word == next_word) && (slot == '0) && first;
            end
        end
    end

    always_comb begin
        emit_ok = 1'b0;
        if (pass_done && beat_type == pass_type && since_collect >= 8'(AJK_CLU_EMIT_GAP)) begin
            if (!emit_open) begin
                emit_ok = !side && !word && first && ({1'b0, slot} == emit_first_slot);
            end else if (!at_last) begin
                emit_ok = (side == at_side) && (word == at_word) && (slot == at_slot - 1'b1) && !first;
            end else if (!final_word) begin
                emit_ok = (side == next_side) && (word == next_word) && first &&
                          ({1'b0, slot} == emit_first_slot);
            end
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pass_open     <= 1'b0;
            pass_done     <= 1'b0;
            pass_same_row <= 1'b0;
            pass_type     <= '0;
            at_side       <= 1'b0;
            at_word       <= 1'b0;
            at_slot       <= '0;
            at_last       <= 1'b0;
            emit_open     <= 1'b0;
            since_collect <= '0;
            for (int index = 0; index < 4; index++) word_beats[index] <= '0;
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
                    pass_type     <= beat_type;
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

    a_collect_order :
    assert property (@(posedge clk) disable iff (!rst_n) collect |-> collect_ok)
    else $error("clu: collect beat out of pass order");

    a_collect_first_flag :
    assert property (@(posedge clk) disable iff (!rst_n) collect && first |-> slot == '0)
    else $error("clu: collect beat marked first on a slot other than 0");

    a_emit_last_flag :
    assert property (@(posedge clk) disable iff (!rst_n) emit && last |-> slot == '0)
    else $error("clu: emit beat marked last on a slot other than 0");

    a_emit_order :
    assert property (@(posedge clk) disable iff (!rst_n) emit |-> emit_ok)
    else $error("clu: emit beat without a complete collect pass, before the emit gap, or out of order");

    // PREFIX MEMORY
    logic [31:0] prefix_written;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            prefix_written <= '0;
        end else if (collect && start_ok) begin
            prefix_written <= '0;
        end else if (prefix_enable && prefix_write) begin
            prefix_written[prefix_addr] <= 1'b1;
        end
    end

    a_prefix_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        prefix_enable && !prefix_write |-> prefix_written[prefix_addr])
    else $error("clu: prefix entry read before it was written in the pass");

    a_prefix_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(clu_collect_s1 && emit))
    else $error("clu: prefix write and emit read in the same cycle");

    // EMIT COUNT
    a_emit_follows_read :
    assert property (@(posedge clk) disable iff (!rst_n) emit |-> ##EMIT_LAT clu_em_valid)
    else $error("clu: emit read beat without its emit beat");

    a_emit_has_read :
    assert property (@(posedge clk) disable iff (!rst_n) clu_em_valid |-> $past(emit, EMIT_LAT))
    else $error("clu: emit beat without an emit read beat");

    a_quiet_outputs :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clu_em_valid |-> (clu_em_plane_en == 2'b00) && !clu_em_pass_last)
    else $error("clu: plane enable or drain flag without an emit beat");

    a_busy_with_beat :
    assert property (@(posedge clk) disable iff (!rst_n) collect || emit |=> !clu_idle)
    else $error("clu: idle with a beat inside");

    a_busy_until_emit :
    assert property (@(posedge clk) disable iff (!rst_n) emit |=> !clu_idle [* EMIT_LAT])
    else $error("clu: idle before an emit beat left");

    a_idle_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_idle && !msg_beat_valid |=> !clu_em_valid ##1 !clu_em_valid)
    else $error("clu: emit beat after the unit reported idle");

    // SATURATION
    a_new0_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_em_valid && clu_em_plane_en[0] |-> !has_full_scale(clu_em_new0))
    else $error("clu: plane 0 message of -512");

    a_new1_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_em_valid && clu_em_plane_en[1] |-> !has_full_scale(clu_em_new1))
    else $error("clu: plane 1 message of -512");

    a_new_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_em_valid |-> !$isunknown({clu_em_new0, clu_em_new1, clu_em_plane_en}))
    else $error("clu: unknown bits on an emit beat");

endmodule

bind ajk_clu ajk_clu_checker #(
    .LANES(LANES)
) u_ajk_clu_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_fold2       (cfg_fold2),
    .cfg_type_row1   (cfg_type_row1),
    .cfg_type_row2   (cfg_type_row2),
    .msg_beat_valid  (msg_beat_valid),
    .msg_beat_tag    (msg_beat_tag),
    .clu_em_valid    (clu_em_valid),
    .clu_em_new0     (clu_em_new0),
    .clu_em_new1     (clu_em_new1),
    .clu_em_plane_en (clu_em_plane_en),
    .clu_em_pass_last(clu_em_pass_last),
    .clu_idle        (clu_idle),
    .prefix_enable   (prefix_enable),
    .prefix_write    (prefix_write),
    .prefix_addr     (prefix_addr),
    .clu_collect_s1  (clu_collect_s1)
);
