// Read-beat generator that walks the passes of an iteration word by word and slot by slot.

module ajk_seq_beat #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire                        cfg_fold2,
    input wire [                 6:0] cfg_lane_count,
    input wire [                 3:0] cfg_lift_m,
    input wire                        cfg_layered,
    input wire [             4*4-1:0] cfg_row_weight,
    input wire [                 3:0] cfg_row_plain,
    input wire [            32*3-1:0] cfg_slot_bcol,
    input wire [                31:0] cfg_slot_word_off,
    input wire [            32*7-1:0] cfg_slot_group_rot,
    input wire [            32*4-1:0] cfg_slot_lane_rot,
    input wire [                 4:0] cfg_cpass_count,
    input wire [            16*2-1:0] cfg_cpass_row1,
    input wire [            16*2-1:0] cfg_cpass_row2,
    input wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry,

    // CONTROL
    input  wire beat_load,      // new job, park on iteration 1
    input  wire beat_go,        // issue the parked drain group
    input  wire beat_stop,      // stop at the next word boundary
    output wire beat_busy,
    output reg  beat_iter_done, // parked on the start of an iteration

    input wire [4*LANES-1:0] seq_syndrome,

    // READ BEATS
    output reg                     seq_rd_valid,
    output reg [              2:0] seq_rd_post_word,
    output reg [CLU_ENGINES*8-1:0] seq_rd_entry,
    output reg [  CLU_ENGINES-1:0] seq_rd_engine_en,
    output reg [              6:0] seq_rd_group_rot,
    output reg [              3:0] seq_rd_lane_rot,
    output reg                     seq_rd_first_iter,
    output reg [             35:0] seq_rd_tag,
    output reg [        LANES-1:0] seq_rd_syndrome
);

    `include "ajk_defs.vh"

    localparam integer ROW_W = AJK_ROW_W;
    localparam integer SLOT_W = AJK_SLOT_W;
    localparam integer CPASS_W = AJK_CPASS_W;
    localparam integer E = CLU_ENGINES;
    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam [E-1:0] ENGINE0_ONLY = 1;
    localparam integer ENTRY_W = AJK_ENTRY_W;
    localparam integer PASS_W = 5;  // four plain rows and sixteen cluster passes
    localparam integer GAP_W = 4;
    localparam integer D_W = 4;

    localparam integer EMIT_IDLE_CYCLES = AJK_CLU_EMIT_GAP - 1;
    localparam [GAP_W-1:0] EMIT_IDLE = EMIT_IDLE_CYCLES[GAP_W-1:0];

    // CURSOR
    reg                       beat_active_cur;
    reg                       beat_armed_cur;  // parked, waits for beat_go
    reg [                1:0] beat_kind_cur;
    reg [          ROW_W-1:0] beat_row_cur;
    reg                       beat_word_cur;
    reg                       beat_side_cur;
    reg [         SLOT_W-1:0] beat_slot_cur;
    reg [        CPASS_W-1:0] beat_cpass_cur;
    reg [         PASS_W-1:0] beat_pass_cur;
    reg                       beat_first_iter_cur;
    reg [          GAP_W-1:0] beat_gap_cur;  // idle cycles before the next beat
    reg [            D_W-1:0] beat_cnu_tail_cur;  // cycles left in the plain unit's emit window

    // STATIC CONFIGURATION
    // Values that depend on the configuration alone are registered every cycle
    // and not reset, to keep them off the cursor paths. The configuration is
    // static for many cycles before a job can start.
    reg [AJK_MAX_CPASSES-1:0] cpass_two_rows_q;  // R2 differs from R1
    reg [AJK_MAX_CPASSES-1:0] cpass_last_q;  // no cluster pass follows
    reg                       cpass_any_q;
    reg                       plain_has_first_q;
    reg [          ROW_W-1:0] plain_first_row_q;
    reg [          ROW_W-1:0] cpass_first_row_q;

    genvar pass;
    generate
        for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin : g_cpass_static
            always @(posedge clk) begin
                cpass_two_rows_q[pass] <= (cfg_cpass_row1[pass*ROW_W+:ROW_W] != cfg_cpass_row2[pass*ROW_W+:ROW_W]);
                cpass_last_q[pass] <= (pass + 1 >= cfg_cpass_count);
            end
        end
    endgenerate

    always @(posedge clk) begin
        cpass_any_q <= HAS_CLUSTER && (cfg_cpass_count != 5'd0);
        plain_has_first_q <= |cfg_row_plain;
        plain_first_row_q <= cfg_row_plain[0] ? 2'd0 : cfg_row_plain[1] ? 2'd1 : cfg_row_plain[2] ? 2'd2 : 2'd3;
        cpass_first_row_q <= cfg_cpass_row1[ROW_W-1:0];
    end

    // ROW AND PASS LOOKUP
    wire [    D_W-1:0] row_d           [0:AJK_MAX_BLOCK_ROWS-1];
    wire [  ROW_W-1:0] cpass_row1_cur;
    wire [  ROW_W-1:0] cpass_row2_cur;
    wire [CPASS_W-1:0] cpass_next;
    wire [  ROW_W-1:0] cpass_row1_next;
    wire               cpass_two_rows;
    wire               cpass_has_next;

    genvar row;
    generate
        for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin : g_row_d
            assign row_d[row] = cfg_row_weight[row*D_W+:D_W];
        end
    endgenerate

    assign cpass_row1_cur  = cfg_cpass_row1[beat_cpass_cur*ROW_W+:ROW_W];
    assign cpass_row2_cur  = cfg_cpass_row2[beat_cpass_cur*ROW_W+:ROW_W];
    assign cpass_next      = beat_cpass_cur + 1'b1;
    assign cpass_row1_next = cfg_cpass_row1[cpass_next*ROW_W+:ROW_W];
    assign cpass_two_rows  = cpass_two_rows_q[beat_cpass_cur];
    assign cpass_has_next  = !cpass_last_q[beat_cpass_cur];

    // PLAIN ROW ORDER
    wire [      3:0] plain_above;
    wire             plain_has_next;
    wire [ROW_W-1:0] plain_next_row;

    assign plain_above    = cfg_row_plain & ~((4'd2 << beat_row_cur) - 4'd1);
    assign plain_has_next = |plain_above;
    assign plain_next_row = plain_above[1] ? 2'd1 : plain_above[2] ? 2'd2 : 2'd3;

    // POSITION
    wire [   D_W-1:0] d_cur;
    wire [SLOT_W-1:0] slot_top_cur;
    wire              kind_emit;
    wire              kind_collect;
    wire              kind_plain;
    wire              word_first;
    wire              word_last;
    wire              row_last_word;
    wire              phase_last_word;
    wire              pass_end;
    wire              pass_has_next;
    wire              iter_end;
    wire              collect_end;

    assign d_cur           = row_d[beat_row_cur];
    assign slot_top_cur    = d_cur[SLOT_W-1:0] - 1'b1;
    assign kind_emit       = (beat_kind_cur == AJK_KIND_EMIT);
    assign kind_collect    = (beat_kind_cur == AJK_KIND_COLLECT);
    assign kind_plain      = (beat_kind_cur == AJK_KIND_PLAIN);
    assign word_first      = kind_emit ? (beat_slot_cur == slot_top_cur) : (beat_slot_cur == {SLOT_W{1'b0}});
    assign word_last       = kind_emit ? (beat_slot_cur == {SLOT_W{1'b0}}) : (beat_slot_cur == slot_top_cur);
    assign row_last_word   = !cfg_fold2 || beat_word_cur;
    assign phase_last_word = row_last_word && (kind_plain || beat_side_cur || !cpass_two_rows);
    assign collect_end     = kind_collect && word_last && phase_last_word;
    assign pass_end        = !kind_collect && word_last && phase_last_word;
    assign pass_has_next   = kind_plain ? (plain_has_next || cpass_any_q) : cpass_has_next;
    assign iter_end        = pass_end && !pass_has_next;

    // ISSUE
    wire beat_hold;
    wire beat_kill;
    wire beat_fire;

    assign beat_hold = (beat_gap_cur != {GAP_W{1'b0}}) || (kind_emit && (beat_cnu_tail_cur != {D_W{1'b0}}));
    assign beat_kill = beat_active_cur && beat_stop && word_first;
    assign beat_fire = beat_active_cur && (!beat_armed_cur || beat_go) && !beat_hold && !beat_kill;

    // NEXT PASS
    reg  [        1:0] next_kind;
    reg  [  ROW_W-1:0] next_row;
    reg  [CPASS_W-1:0] next_cpass;
    reg  [  GAP_W-1:0] next_gap;
    wire [    D_W-1:0] plain_next_d;
    wire [    D_W-1:0] plain_spacing;

    assign plain_next_d  = row_d[plain_next_row];
    assign plain_spacing = (d_cur > plain_next_d) ? d_cur - plain_next_d : {D_W{1'b0}};

    always @(*) begin
        next_kind  = AJK_KIND_COLLECT;
        next_row   = cpass_first_row_q;
        next_cpass = {CPASS_W{1'b0}};
        next_gap   = {GAP_W{1'b0}};
        if (kind_plain && plain_has_next) begin
            next_kind = AJK_KIND_PLAIN;
            next_row  = plain_next_row;
            next_gap  = plain_spacing;
        end else if (!kind_plain) begin
            next_row   = cpass_row1_next;
            next_cpass = cpass_next;
        end
        if (cfg_layered) begin
            next_gap = {GAP_W{1'b0}};
        end
    end

    // CURSOR UPDATE
    wire [      1:0] first_kind = plain_has_first_q ? AJK_KIND_PLAIN : AJK_KIND_COLLECT;
    wire [ROW_W-1:0] first_row = plain_has_first_q ? plain_first_row_q : cpass_first_row_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat_active_cur     <= 1'b0;
            beat_armed_cur      <= 1'b0;
            beat_kind_cur       <= AJK_KIND_PLAIN;
            beat_row_cur        <= {ROW_W{1'b0}};
            beat_word_cur       <= 1'b0;
            beat_side_cur       <= 1'b0;
            beat_slot_cur       <= {SLOT_W{1'b0}};
            beat_cpass_cur      <= {CPASS_W{1'b0}};
            beat_pass_cur       <= {PASS_W{1'b0}};
            beat_first_iter_cur <= 1'b0;
            beat_gap_cur        <= {GAP_W{1'b0}};
            beat_iter_done      <= 1'b0;
        end else if (beat_load) begin
            beat_active_cur     <= 1'b1;
            beat_armed_cur      <= 1'b1;
            beat_kind_cur       <= first_kind;
            beat_row_cur        <= first_row;
            beat_word_cur       <= 1'b0;
            beat_side_cur       <= 1'b0;
            beat_slot_cur       <= {SLOT_W{1'b0}};
            beat_cpass_cur      <= {CPASS_W{1'b0}};
            beat_pass_cur       <= {PASS_W{1'b0}};
            beat_first_iter_cur <= 1'b1;
            beat_gap_cur        <= {GAP_W{1'b0}};
            beat_iter_done      <= 1'b1;
        end else if (beat_kill) begin
            beat_active_cur <= 1'b0;
            beat_armed_cur  <= 1'b0;
        end else if (beat_active_cur && !beat_armed_cur && beat_hold) begin
            if (beat_gap_cur != {GAP_W{1'b0}}) begin
                beat_gap_cur <= beat_gap_cur - 1'b1;
            end
        end else if (beat_fire) begin
            beat_armed_cur <= 1'b0;
            beat_iter_done <= 1'b0;
            if (iter_end) begin
                // Park on the first pass of the next iteration.
                beat_armed_cur      <= 1'b1;
                beat_iter_done      <= 1'b1;
                beat_first_iter_cur <= 1'b0;
                beat_kind_cur       <= first_kind;
                beat_row_cur        <= first_row;
                beat_cpass_cur      <= {CPASS_W{1'b0}};
                beat_pass_cur       <= {PASS_W{1'b0}};
                beat_gap_cur        <= {GAP_W{1'b0}};
                beat_word_cur       <= 1'b0;
                beat_side_cur       <= 1'b0;
                beat_slot_cur       <= {SLOT_W{1'b0}};
            end else if (pass_end) begin
                // Go on to the next pass, or park on it in layered mode.
                beat_armed_cur <= cfg_layered;
                beat_kind_cur  <= next_kind;
                beat_row_cur   <= next_row;
                beat_cpass_cur <= next_cpass;
                beat_gap_cur   <= next_gap;
                beat_pass_cur  <= beat_pass_cur + 1'b1;
                beat_word_cur  <= 1'b0;
                beat_side_cur  <= 1'b0;
                beat_slot_cur  <= {SLOT_W{1'b0}};
            end else if (collect_end) begin
                beat_kind_cur <= AJK_KIND_EMIT;
                beat_row_cur  <= cpass_row1_cur;
                beat_word_cur <= 1'b0;
                beat_side_cur <= 1'b0;
                beat_slot_cur <= row_d[cpass_row1_cur][SLOT_W-1:0] - 1'b1;
                beat_gap_cur  <= EMIT_IDLE;
            end else if (word_last) begin
                if (!row_last_word) begin
                    beat_word_cur <= 1'b1;
                    beat_slot_cur <= kind_emit ? slot_top_cur : {SLOT_W{1'b0}};
                end else begin
                    beat_side_cur <= 1'b1;
                    beat_row_cur  <= cpass_row2_cur;
                    beat_word_cur <= 1'b0;
                    beat_slot_cur <= kind_emit ? row_d[cpass_row2_cur][SLOT_W-1:0] - 1'b1 : {SLOT_W{1'b0}};
                end
            end else begin
                beat_slot_cur <= kind_emit ? beat_slot_cur - 1'b1 : beat_slot_cur + 1'b1;
            end
        end
    end

    // PLAIN EMIT WINDOW
    // A plain word is emitted in the d cycles after its last read beat. The first
    // emit beat of a cluster pass waits for that window to close so that the two
    // check units never emit in the same cycle.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            beat_cnu_tail_cur <= {D_W{1'b0}};
        end else if (beat_fire && kind_plain && word_last) begin
            beat_cnu_tail_cur <= d_cur;
        end else if (beat_cnu_tail_cur != {D_W{1'b0}}) begin
            beat_cnu_tail_cur <= beat_cnu_tail_cur - 1'b1;
        end
    end

    // BEAT FIELDS
    wire [          4:0] slot_index;
    wire [          2:0] slot_bcol;
    wire                 slot_word_off;
    wire [          6:0] slot_group_rot;
    wire [          3:0] slot_lane_rot;
    wire                 word_col;
    wire                 word_wrap;
    wire [          7:0] group_sum;
    wire [          6:0] group_excess;
    wire [          2:0] post_word;
    wire [          4:0] entry_word;
    wire [          1:0] check_word;
    wire [          3:0] entry_low;
    wire [        E-1:0] engine_en;
    wire [E*ENTRY_W-1:0] entry;
    wire [         35:0] tag;

    assign slot_index = {beat_row_cur, beat_slot_cur};
    assign slot_bcol = cfg_slot_bcol[slot_index*3+:3];
    assign slot_word_off = cfg_slot_word_off[slot_index];
    assign slot_group_rot = cfg_slot_group_rot[slot_index*7+:7];
    assign slot_lane_rot = cfg_slot_lane_rot[slot_index*4+:4];

    assign word_col = beat_word_cur ^ slot_word_off;
    assign word_wrap = cfg_fold2 && beat_word_cur && slot_word_off;
    assign group_sum = {1'b0, slot_group_rot} + (word_wrap ? {4'd0, cfg_lift_m} : 8'd0);
    assign group_excess = group_sum[6:0] - cfg_lane_count;
    assign post_word = cfg_fold2 ? {slot_bcol[1:0], word_col} : slot_bcol;
    assign entry_word = cfg_fold2 ? {beat_pass_cur[3:0], beat_word_cur} : beat_pass_cur;
    assign check_word = cfg_fold2 ? {beat_row_cur[0], beat_word_cur} : beat_row_cur;
    assign entry_low = cfg_fold2 ? {beat_word_cur, beat_slot_cur} : {1'b0, beat_slot_cur};

    // ENGINES AND ENTRIES
    // A plain beat reads engine 0 at the plain numbering. A cluster beat reads
    // every engine of its pass, each at its own entry base from the pass table.
    assign engine_en = (kind_plain || !HAS_CLUSTER) ? ENGINE0_ONLY :
                                                      cfg_cpass_engine_en[beat_cpass_cur*E+:E];

    genvar engine;
    generate
        for (engine = 0; engine < E; engine = engine + 1) begin : g_entry
            wire [ENTRY_W-1:0] entry_base = cfg_cpass_entry[(beat_cpass_cur*E+engine)*ENTRY_W+:ENTRY_W];

            if (engine == 0) begin : g_first
                assign entry[0+:ENTRY_W] = (kind_plain || !HAS_CLUSTER) ? {entry_word, beat_slot_cur} :
                                                        (entry_base | {4'd0, entry_low});
            end else begin : g_other
                assign entry[engine*ENTRY_W+:ENTRY_W] = (!kind_plain && engine_en[engine]) ?
                    (entry_base | {4'd0, entry_low}) : {ENTRY_W{1'b0}};
            end
        end
    endgenerate

    assign tag[AJK_TAG_KIND_LSB+:2] = beat_kind_cur;
    assign tag[AJK_TAG_SIDE] = beat_side_cur;
    assign tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W] = beat_slot_cur;
    assign tag[AJK_TAG_WORD] = beat_word_cur;
    assign tag[AJK_TAG_CPASS_LSB+:CPASS_W] = kind_plain ? {CPASS_W{1'b0}} : beat_cpass_cur;
    assign tag[AJK_TAG_FIRST] = word_first;
    assign tag[AJK_TAG_LAST] = word_last;
    assign tag[AJK_TAG_PASS_LAST] = cfg_layered ? pass_end : iter_end;
    assign tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W] = entry[ENTRY_W-1:0];
    assign tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W] = post_word;
    assign tag[AJK_TAG_GROT_LSB+:AJK_GROT_W]   =
        (group_sum < {1'b0, cfg_lane_count}) ? group_sum[6:0] : group_excess;
    assign tag[AJK_TAG_LROT_LSB+:AJK_ROT_W] = slot_lane_rot;

    // READ BEAT OUTPUT
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_rd_valid      <= 1'b0;
            seq_rd_post_word  <= 3'd0;
            seq_rd_entry      <= {(E * ENTRY_W) {1'b0}};
            seq_rd_engine_en  <= {E{1'b0}};
            seq_rd_group_rot  <= 7'd0;
            seq_rd_lane_rot   <= 4'd0;
            seq_rd_first_iter <= 1'b0;
            seq_rd_tag        <= 36'd0;
        end else begin
            seq_rd_valid <= beat_fire;
            if (beat_fire) begin
                seq_rd_post_word  <= post_word;
                seq_rd_entry      <= entry;
                seq_rd_engine_en  <= engine_en;
                seq_rd_group_rot  <= tag[AJK_TAG_GROT_LSB+:AJK_GROT_W];
                seq_rd_lane_rot   <= slot_lane_rot;
                seq_rd_first_iter <= beat_first_iter_cur;
                seq_rd_tag        <= tag;
            end
        end
    end

    always @(posedge clk) begin
        if (beat_fire) begin
            seq_rd_syndrome <= seq_syndrome[check_word*LANES+:LANES];
        end
    end

    assign beat_busy = (beat_active_cur && !beat_armed_cur) || seq_rd_valid;

endmodule
