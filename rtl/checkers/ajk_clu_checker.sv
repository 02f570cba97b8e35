// Assertions on pass framing, engine lockstep, emit planes and prefix memory use of the cluster unit.

module ajk_clu_checker #(
    parameter int LANES       = 121,
    parameter int CLU_ENGINES = 3
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic [                       3:0] cfg_lift_m,
    input logic [                       6:0] cfg_lane_count,
    input logic [               LANES*4-1:0] cfg_lane_j,
    input logic                              cfg_fold2,
    input logic [                     111:0] cfg_type_xchg_group_rot,
    input logic [                      63:0] cfg_type_xchg_lane_rot,
    input logic [                      31:0] cfg_type_row1,
    input logic [                      31:0] cfg_type_row2,
    input logic [        16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input logic [      16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    input logic [      16*CLU_ENGINES*8-1:0] cfg_cpass_entry,
    input logic                              msg_beat_valid,
    input logic [                      35:0] msg_beat_tag,
    input logic                              clu_em_valid,
    input logic [2*CLU_ENGINES*LANES*10-1:0] clu_em_new,
    input logic [2*CLU_ENGINES*LANES*10-1:0] clu_em_old,
    input logic [         2*CLU_ENGINES-1:0] clu_em_plane_en,
    input logic [       2*CLU_ENGINES*6-1:0] clu_em_weight,
    input logic                              clu_em_pass_last,
    input logic                              clu_idle,

    // INTERNALS
    input logic [CLU_ENGINES-1:0] clu_engine_collect_in,
    input logic [CLU_ENGINES-1:0] clu_engine_emit_in,
    input logic [CLU_ENGINES-1:0] clu_engine_em_valid
);

    `include "ajk_defs.vh"

    localparam int ENGINES = CLU_ENGINES;
    localparam int PLANES = 2 * CLU_ENGINES;
    localparam int MSG_W = LANES * 10;
    localparam int EMIT_LAT = 3;  // emit read beat at the ports to its emit beat

    initial begin
        a_engine_count :
        assert (CLU_ENGINES >= 1 && CLU_ENGINES <= AJK_MAX_ENGINES)
        else
            $error(
                "clu: CLU_ENGINES is %0d, supported values are 1 to %0d",
                CLU_ENGINES,
                AJK_MAX_ENGINES
            );
    end

    // BEAT FIELDS
    logic                   collect;
    logic                   emit;
    logic                   side;
    logic [ AJK_SLOT_W-1:0] slot;
    logic                   word;
    logic [AJK_CPASS_W-1:0] beat_pass;
    logic                   first;
    logic                   last;
    logic [ AJK_TYPE_W-1:0] lead_type;
    logic                   same_row;
    logic [    ENGINES-1:0] pass_engines;
    logic [AJK_ENTRY_W-1:0] lead_entry;

    assign collect = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_COLLECT);
    assign emit = msg_beat_valid && (msg_beat_tag[AJK_TAG_KIND_LSB+:2] == AJK_KIND_EMIT);
    assign side = msg_beat_tag[AJK_TAG_SIDE];
    assign slot = msg_beat_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W];
    assign word = msg_beat_tag[AJK_TAG_WORD];
    assign beat_pass = msg_beat_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W];
    assign first = msg_beat_tag[AJK_TAG_FIRST];
    assign last = msg_beat_tag[AJK_TAG_LAST];
    assign lead_type = cfg_cpass_type[beat_pass*ENGINES*AJK_TYPE_W+:AJK_TYPE_W];
    assign same_row = cfg_type_row1[lead_type*2+:2] == cfg_type_row2[lead_type*2+:2];
    assign pass_engines = cfg_cpass_engine_en[beat_pass*ENGINES+:ENGINES];
    assign lead_entry = cfg_cpass_entry[beat_pass*ENGINES*AJK_ENTRY_W+:AJK_ENTRY_W] +
        AJK_ENTRY_W'({word, slot});

    function automatic logic has_full_scale(input logic [MSG_W-1:0] value);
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
    logic                   pass_open;  // collect pass in progress
    logic                   pass_done;  // collect pass complete, emit pass allowed
    logic                   pass_same_row;
    logic [AJK_CPASS_W-1:0] pass_index;
    logic                   at_side;  // position of the last beat
    logic                   at_word;
    logic [ AJK_SLOT_W-1:0] at_slot;
    logic                   at_last;
    logic                   emit_open;  // emit pass begun
    logic [   AJK_SLOT_W:0] word_beats                                             [0:3];
    logic [            7:0] since_collect;

    logic                   start_ok;
    logic                   next_side;
    logic                   next_word;
    logic                   final_word;
    logic                   collect_ok;
    logic                   emit_ok;
    logic [   AJK_SLOT_W:0] emit_first_slot;

    assign start_ok = !side && !word && (slot == '0) && first;
    assign final_word = (at_word == cfg_fold2) && (at_side == !pass_same_row);
    assign next_word = (at_word == cfg_fold2) ? 1'b0 : 1'b1;
    assign next_side = (at_word == cfg_fold2) ? 1'b1 : at_side;
    assign emit_first_slot = word_beats[{side, word}] - 1'b1;

    always_comb begin
        collect_ok = start_ok;
        if (pass_open && !start_ok && beat_pass == pass_index) begin
            if (!at_last) begin
                collect_ok = (side == at_side) && (word == at_word) && (slot == at_slot + 1'b1) && !first;
            end else if (!final_word) begin
                collect_ok = (side == next_side) && (word == next_word) && (slot == '0) && first;
            end
        end
    end

    always_comb begin
        emit_ok = 1'b0;
        if (pass_done && beat_pass == pass_index && since_collect >= 8'(AJK_CLU_EMIT_GAP)) begin
            if (!emit_open) begin
                emit_ok = !side && !word && first && ({1'b0, slot} == emit_first_slot);
            end else if (!at_last) begin
                emit_ok = (side == at_side) && (word == at_word) && (slot == at_slot - 1'b1) && !first;
            end else if (!final_word) begin
                emit_ok = (side == next_side) && (word == next_word) && first && ({1'b0, slot} == emit_first_slot);
            end
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pass_open     <= 1'b0;
            pass_done     <= 1'b0;
            pass_same_row <= 1'b0;
            pass_index    <= '0;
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
    else
        $error(
            "clu: emit beat without a complete collect pass, before the emit gap, or out of order"
        );

    // CONFIGURATION
    // The unit registers values derived from the configuration and copies of
    // the lift for its shifters, so the configuration must have been stable
    // for a cycle whenever a beat is inside.
    a_cfg_static :
    assert property (@(posedge clk) disable iff (!rst_n) collect || emit || !clu_idle |-> $stable(
        {
            cfg_lift_m,
            cfg_lane_count,
            cfg_lane_j,
            cfg_fold2,
            cfg_type_row1,
            cfg_type_row2,
            cfg_type_xchg_group_rot,
            cfg_type_xchg_lane_rot
        }
    ))
    else $error("clu: configuration changed while a cluster beat was inside the unit");

    // PASS TABLE
    a_pass_has_engine :
    assert property (@(posedge clk) disable iff (!rst_n) collect || emit |-> pass_engines[0])
    else $error("clu: cluster beat of pass %0d, whose engine 0 is idle", beat_pass);

    a_lead_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect || emit |-> lead_entry == msg_beat_tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W])
    else $error("clu: engine 0's entry from the pass table differs from the beat tag's entry");

    // ENGINE LOCKSTEP
    // Every engine enabled in the beat's pass takes the beat and no other engine
    // does, and every engine that took an emit read beat emits in the cycle of
    // the emit beat.
    logic [ENGINES-1:0] emit_engines;

    assign emit_engines = emit ? pass_engines : '0;

    a_engines_take_collect :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_engine_collect_in == (collect ? pass_engines : '0))
    else
        $error(
            "clu: collect beat taken by engines %b, pass enables %b",
            clu_engine_collect_in,
            pass_engines
        );

    a_engines_take_emit :
    assert property (@(posedge clk) disable iff (!rst_n) clu_engine_emit_in == emit_engines)
    else
        $error(
            "clu: emit read beat taken by engines %b, pass enables %b",
            clu_engine_emit_in,
            pass_engines
        );

    a_engines_emit_together :
    assert property (@(posedge clk) disable iff (!rst_n) clu_engine_em_valid == (clu_em_valid ? $past(
        emit_engines, EMIT_LAT
    ) : '0))
    else
        $error(
            "clu: engines %b emitted, not the engines of the emit beat's pass", clu_engine_em_valid
        );

    // EMIT COUNT
    a_emit_follows_read :
    assert property (@(posedge clk) disable iff (!rst_n) emit |-> ##EMIT_LAT clu_em_valid)
    else $error("clu: emit read beat without its emit beat");

    a_emit_has_read :
    assert property (@(posedge clk) disable iff (!rst_n) clu_em_valid |-> $past(emit, EMIT_LAT))
    else $error("clu: emit beat without an emit read beat");

    a_quiet_outputs :
    assert property (@(posedge clk) disable iff (!rst_n)
        !clu_em_valid |-> (clu_em_plane_en == '0) && !clu_em_pass_last)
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

    // PLANES
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
        a_plane_in_pass :
        assert property (@(posedge clk) disable iff (!rst_n)
            clu_em_plane_en[engine*2+:2] != 2'b00 |-> $past(
            emit_engines[engine], EMIT_LAT
        ))
        else $error("clu: engine %0d emits a plane outside a pass that enables it", engine);
    end

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
        a_plane_off_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            clu_em_valid && !clu_em_plane_en[plane] |->
                (clu_em_new[plane*MSG_W+:MSG_W] === '0) && (clu_em_old[plane*MSG_W+:MSG_W] === '0) &&
                (clu_em_weight[plane*6+:6] === '0))
        else
            $error(
                "clu: plane %0d carries no message but its new, old or weight field is not 0", plane
            );

        a_new_in_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            clu_em_valid && clu_em_plane_en[plane] |-> !has_full_scale(
            clu_em_new[plane*MSG_W+:MSG_W]
        ))
        else $error("clu: plane %0d message of -512", plane);
    end

    a_new_known :
    assert property (@(posedge clk) disable iff (!rst_n) clu_em_valid |-> !$isunknown(
        {clu_em_new, clu_em_old, clu_em_weight, clu_em_plane_en}
    ))
    else $error("clu: unknown bits on an emit beat");

endmodule

// Prefix memory use of one engine: reads only of entries written in the pass,
// never beside a write, and the read-ahead register holds the entry of the
// emit beat that uses it.
module ajk_clu_engine_checker (
    input logic clk,
    input logic rst_n,

    input logic       clu_engine_collect_in,
    input logic       clu_engine_emit_in,
    input logic       clu_engine_side_in,
    input logic       clu_engine_word_in,
    input logic [2:0] clu_engine_slot_in,
    input logic       clu_engine_first_in,
    input logic       clu_prefix_enable,
    input logic       clu_prefix_write,
    input logic [4:0] clu_prefix_addr,
    input logic       clu_collect_s1,
    input logic       clu_emit_s1,
    input logic       clu_side_s1,
    input logic       clu_word_s1,
    input logic [2:0] clu_slot_s1
);

    logic        pass_start;
    logic        clu_prefix_read;
    logic [31:0] prefix_written;
    logic        read_q;
    logic [ 4:0] read_addr_q;
    logic        hold_valid;
    logic [ 4:0] hold_addr;

    assign pass_start = clu_engine_collect_in && !clu_engine_side_in && !clu_engine_word_in && (clu_engine_slot_in == '0) &&
        clu_engine_first_in;
    assign clu_prefix_read = clu_prefix_enable && !clu_prefix_write;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            prefix_written <= '0;
            read_q         <= 1'b0;
            read_addr_q    <= '0;
            hold_valid     <= 1'b0;
            hold_addr      <= '0;
        end else begin
            read_q      <= clu_prefix_read;
            read_addr_q <= clu_prefix_addr;
            if (pass_start) begin
                prefix_written <= '0;
            end else if (clu_prefix_enable && clu_prefix_write) begin
                prefix_written[clu_prefix_addr] <= 1'b1;
            end
            if (pass_start) begin
                hold_valid <= 1'b0;
            end else if (read_q) begin
                hold_valid <= 1'b1;
                hold_addr  <= read_addr_q;
            end
        end
    end

    a_prefix_written :
    assert property (@(posedge clk) disable iff (!rst_n) clu_prefix_read |-> prefix_written[clu_prefix_addr])
    else
        $error(
            "clu engine: prefix entry %0d read before it was written in the pass", clu_prefix_addr
        );

    a_prefix_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(clu_collect_s1 && clu_engine_emit_in))
    else $error("clu engine: prefix write and emit read beat in the same cycle");

    a_prefix_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        clu_emit_s1 |-> hold_valid && (hold_addr == {clu_side_s1, clu_word_s1, clu_slot_s1}))
    else
        $error(
            "clu engine: the read-ahead register does not hold the prefix of the emit beat in its fold stage"
        );

endmodule

bind ajk_clu ajk_clu_checker #(
    .LANES      (LANES),
    .CLU_ENGINES(CLU_ENGINES)
) u_ajk_clu_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_lift_m             (cfg_lift_m),
    .cfg_lane_count         (cfg_lane_count),
    .cfg_lane_j             (cfg_lane_j),
    .cfg_fold2              (cfg_fold2),
    .cfg_type_xchg_group_rot(cfg_type_xchg_group_rot),
    .cfg_type_xchg_lane_rot (cfg_type_xchg_lane_rot),
    .cfg_type_row1          (cfg_type_row1),
    .cfg_type_row2          (cfg_type_row2),
    .cfg_cpass_engine_en    (cfg_cpass_engine_en),
    .cfg_cpass_type         (cfg_cpass_type),
    .cfg_cpass_entry        (cfg_cpass_entry),
    .msg_beat_valid         (msg_beat_valid),
    .msg_beat_tag           (msg_beat_tag),
    .clu_em_valid           (clu_em_valid),
    .clu_em_new             (clu_em_new),
    .clu_em_old             (clu_em_old),
    .clu_em_plane_en        (clu_em_plane_en),
    .clu_em_weight          (clu_em_weight),
    .clu_em_pass_last       (clu_em_pass_last),
    .clu_idle               (clu_idle),
    .clu_engine_collect_in  (clu_engine_collect_in),
    .clu_engine_emit_in     (clu_engine_emit_in),
    .clu_engine_em_valid    (clu_engine_em_valid)
);

bind ajk_clu_engine ajk_clu_engine_checker u_ajk_clu_engine_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .clu_engine_collect_in(clu_engine_collect_in),
    .clu_engine_emit_in   (clu_engine_emit_in),
    .clu_engine_side_in   (clu_engine_side_in),
    .clu_engine_word_in   (clu_engine_word_in),
    .clu_engine_slot_in   (clu_engine_slot_in),
    .clu_engine_first_in  (clu_engine_first_in),
    .clu_prefix_enable    (clu_prefix_enable),
    .clu_prefix_write     (clu_prefix_write),
    .clu_prefix_addr      (clu_prefix_addr),
    .clu_collect_s1       (clu_collect_s1),
    .clu_emit_s1          (clu_emit_s1),
    .clu_side_s1          (clu_side_s1),
    .clu_word_s1          (clu_word_s1),
    .clu_slot_s1          (clu_slot_s1)
);
