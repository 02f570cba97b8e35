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
    input  wire seq_beat_load,      // new job, park on iteration 1
    input  wire seq_beat_go,        // issue the parked drain group
    input  wire seq_beat_stop,      // stop at the next word boundary
    output wire seq_beat_busy,
    output reg  seq_beat_iter_done, // parked on the start of an iteration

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
    reg                       seq_beat_active_cur;
    reg                       seq_beat_armed_cur;  // parked, waits for seq_beat_go
    reg [                1:0] seq_beat_kind_cur;
    reg [          ROW_W-1:0] seq_beat_row_cur;
    reg                       seq_beat_word_cur;
    reg                       seq_beat_side_cur;
    reg [         SLOT_W-1:0] seq_beat_slot_cur;
    reg [        CPASS_W-1:0] seq_beat_cpass_cur;
    reg [         PASS_W-1:0] seq_beat_pass_cur;
    reg                       seq_beat_first_iter_cur;
    reg [          GAP_W-1:0] seq_beat_gap_cur;  // idle cycles before the next beat
    reg [            D_W-1:0] seq_beat_cnu_tail_cur;  // cycles left in the plain unit's emit window

    // STATIC CONFIGURATION
    // Values that depend on the configuration alone are registered every cycle
    // and not reset, to keep them off the cursor paths. The configuration is
    // static for many cycles before a job can start.
    reg [AJK_MAX_CPASSES-1:0] seq_beat_cpass_two_rows_q;  // R2 differs from R1
    reg [AJK_MAX_CPASSES-1:0] seq_beat_cpass_last_q;  // no cluster pass follows
    reg                       seq_beat_cpass_any_q;
    reg                       seq_beat_plain_has_first_q;
    reg [          ROW_W-1:0] seq_beat_plain_first_row_q;
    reg [          ROW_W-1:0] seq_beat_cpass_first_row_q;

    genvar pass;
    generate
        for (pass = 0; pass < AJK_MAX_CPASSES; pass = pass + 1) begin : g_cpass_static
            always @(posedge clk) begin
                seq_beat_cpass_two_rows_q[pass] <= (cfg_cpass_row1[pass*ROW_W+:ROW_W] != cfg_cpass_row2[pass*ROW_W+:ROW_W]);
                seq_beat_cpass_last_q[pass] <= (pass + 1 >= cfg_cpass_count);
            end
        end
    endgenerate

    always @(posedge clk) begin
        seq_beat_cpass_any_q <= HAS_CLUSTER && (cfg_cpass_count != 5'd0);
        seq_beat_plain_has_first_q <= |cfg_row_plain;
        seq_beat_plain_first_row_q <= cfg_row_plain[0] ? 2'd0 : cfg_row_plain[1] ? 2'd1 : cfg_row_plain[2] ? 2'd2 : 2'd3;
        seq_beat_cpass_first_row_q <= cfg_cpass_row1[ROW_W-1:0];
    end

    // ROW AND PASS LOOKUP
    wire [    D_W-1:0] seq_beat_row_d           [0:AJK_MAX_BLOCK_ROWS-1];
    wire [  ROW_W-1:0] seq_beat_cpass_row1_cur;
    wire [  ROW_W-1:0] seq_beat_cpass_row2_cur;
    wire [CPASS_W-1:0] seq_beat_cpass_next;
    wire [  ROW_W-1:0] seq_beat_cpass_row1_next;
    wire               seq_beat_cpass_two_rows;
    wire               seq_beat_cpass_has_next;

    genvar row;
    generate
        for (row = 0; row < AJK_MAX_BLOCK_ROWS; row = row + 1) begin : g_row_d
            assign seq_beat_row_d[row] = cfg_row_weight[row*D_W+:D_W];
        end
    endgenerate

    assign seq_beat_cpass_row1_cur  = cfg_cpass_row1[seq_beat_cpass_cur*ROW_W+:ROW_W];
    assign seq_beat_cpass_row2_cur  = cfg_cpass_row2[seq_beat_cpass_cur*ROW_W+:ROW_W];
    assign seq_beat_cpass_next      = seq_beat_cpass_cur + 1'b1;
    assign seq_beat_cpass_row1_next = cfg_cpass_row1[seq_beat_cpass_next*ROW_W+:ROW_W];
    assign seq_beat_cpass_two_rows  = seq_beat_cpass_two_rows_q[seq_beat_cpass_cur];
    assign seq_beat_cpass_has_next  = !seq_beat_cpass_last_q[seq_beat_cpass_cur];

    // PLAIN ROW ORDER
    wire [      3:0] seq_beat_plain_above;
    wire             seq_beat_plain_has_next;
    wire [ROW_W-1:0] seq_beat_plain_next_row;

    assign seq_beat_plain_above = cfg_row_plain & ~((4'd2 << seq_beat_row_cur) - 4'd1);
    assign seq_beat_plain_has_next = |seq_beat_plain_above;
    assign seq_beat_plain_next_row = seq_beat_plain_above[1] ? 2'd1 : seq_beat_plain_above[2] ? 2'd2 : 2'd3;

    // POSITION
    wire [   D_W-1:0] seq_beat_d_cur;
    wire [SLOT_W-1:0] seq_beat_slot_top_cur;
    wire              seq_beat_kind_emit;
    wire              seq_beat_kind_collect;
    wire              seq_beat_kind_plain;
    wire              seq_beat_word_first;
    wire              seq_beat_word_last;
    wire              seq_beat_row_last_word;
    wire              seq_beat_phase_last_word;
    wire              seq_beat_pass_end;
    wire              seq_beat_pass_has_next;
    wire              seq_beat_iter_end;
    wire              seq_beat_collect_end;

    assign seq_beat_d_cur = seq_beat_row_d[seq_beat_row_cur];
    assign seq_beat_slot_top_cur = seq_beat_d_cur[SLOT_W-1:0] - 1'b1;
    assign seq_beat_kind_emit = (seq_beat_kind_cur == AJK_KIND_EMIT);
    assign seq_beat_kind_collect = (seq_beat_kind_cur == AJK_KIND_COLLECT);
    assign seq_beat_kind_plain = (seq_beat_kind_cur == AJK_KIND_PLAIN);
    assign seq_beat_word_first      = seq_beat_kind_emit ? (seq_beat_slot_cur == seq_beat_slot_top_cur) : (seq_beat_slot_cur == {SLOT_W{1'b0}});
    assign seq_beat_word_last       = seq_beat_kind_emit ? (seq_beat_slot_cur == {SLOT_W{1'b0}}) : (seq_beat_slot_cur == seq_beat_slot_top_cur);
    assign seq_beat_row_last_word = !cfg_fold2 || seq_beat_word_cur;
    assign seq_beat_phase_last_word = seq_beat_row_last_word && (seq_beat_kind_plain || seq_beat_side_cur || !seq_beat_cpass_two_rows);
    assign seq_beat_collect_end     = seq_beat_kind_collect && seq_beat_word_last && seq_beat_phase_last_word;
    assign seq_beat_pass_end        = !seq_beat_kind_collect && seq_beat_word_last && seq_beat_phase_last_word;
    assign seq_beat_pass_has_next   = seq_beat_kind_plain ? (seq_beat_plain_has_next || seq_beat_cpass_any_q) : seq_beat_cpass_has_next;
    assign seq_beat_iter_end = seq_beat_pass_end && !seq_beat_pass_has_next;

    // ISSUE
    wire seq_beat_hold;
    wire seq_beat_kill;
    wire seq_beat_fire;

    assign seq_beat_hold = (seq_beat_gap_cur != {GAP_W{1'b0}}) || (seq_beat_kind_emit && (seq_beat_cnu_tail_cur != {D_W{1'b0}}));
    assign seq_beat_kill = seq_beat_active_cur && seq_beat_stop && seq_beat_word_first;
    assign seq_beat_fire = seq_beat_active_cur && (!seq_beat_armed_cur || seq_beat_go) && !seq_beat_hold && !seq_beat_kill;

    // NEXT PASS
    reg  [        1:0] seq_beat_next_kind;
    reg  [  ROW_W-1:0] seq_beat_next_row;
    reg  [CPASS_W-1:0] seq_beat_next_cpass;
    reg  [  GAP_W-1:0] seq_beat_next_gap;
    wire [    D_W-1:0] seq_beat_plain_next_d;
    wire [    D_W-1:0] seq_beat_plain_spacing;

    assign seq_beat_plain_next_d = seq_beat_row_d[seq_beat_plain_next_row];
    assign seq_beat_plain_spacing = (seq_beat_d_cur > seq_beat_plain_next_d) ? seq_beat_d_cur - seq_beat_plain_next_d : {D_W{1'b0}};

    always @(*) begin
        seq_beat_next_kind  = AJK_KIND_COLLECT;
        seq_beat_next_row   = seq_beat_cpass_first_row_q;
        seq_beat_next_cpass = {CPASS_W{1'b0}};
        seq_beat_next_gap   = {GAP_W{1'b0}};
        if (seq_beat_kind_plain && seq_beat_plain_has_next) begin
            seq_beat_next_kind = AJK_KIND_PLAIN;
            seq_beat_next_row  = seq_beat_plain_next_row;
            seq_beat_next_gap  = seq_beat_plain_spacing;
        end else if (!seq_beat_kind_plain) begin
            seq_beat_next_row   = seq_beat_cpass_row1_next;
            seq_beat_next_cpass = seq_beat_cpass_next;
        end
        if (cfg_layered) begin
            seq_beat_next_gap = {GAP_W{1'b0}};
        end
    end

    // CURSOR UPDATE
    wire [1:0] seq_beat_first_kind = seq_beat_plain_has_first_q ? AJK_KIND_PLAIN : AJK_KIND_COLLECT;
    wire [ROW_W-1:0] seq_beat_first_row = seq_beat_plain_has_first_q ? seq_beat_plain_first_row_q : seq_beat_cpass_first_row_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_beat_active_cur     <= 1'b0;
            seq_beat_armed_cur      <= 1'b0;
            seq_beat_kind_cur       <= AJK_KIND_PLAIN;
            seq_beat_row_cur        <= {ROW_W{1'b0}};
            seq_beat_word_cur       <= 1'b0;
            seq_beat_side_cur       <= 1'b0;
            seq_beat_slot_cur       <= {SLOT_W{1'b0}};
            seq_beat_cpass_cur      <= {CPASS_W{1'b0}};
            seq_beat_pass_cur       <= {PASS_W{1'b0}};
            seq_beat_first_iter_cur <= 1'b0;
            seq_beat_gap_cur        <= {GAP_W{1'b0}};
            seq_beat_iter_done      <= 1'b0;
        end else if (seq_beat_load) begin
            seq_beat_active_cur     <= 1'b1;
            seq_beat_armed_cur      <= 1'b1;
            seq_beat_kind_cur       <= seq_beat_first_kind;
            seq_beat_row_cur        <= seq_beat_first_row;
            seq_beat_word_cur       <= 1'b0;
            seq_beat_side_cur       <= 1'b0;
            seq_beat_slot_cur       <= {SLOT_W{1'b0}};
            seq_beat_cpass_cur      <= {CPASS_W{1'b0}};
            seq_beat_pass_cur       <= {PASS_W{1'b0}};
            seq_beat_first_iter_cur <= 1'b1;
            seq_beat_gap_cur        <= {GAP_W{1'b0}};
            seq_beat_iter_done      <= 1'b1;
        end else if (seq_beat_kill) begin
            seq_beat_active_cur <= 1'b0;
            seq_beat_armed_cur  <= 1'b0;
        end else if (seq_beat_active_cur && !seq_beat_armed_cur && seq_beat_hold) begin
            if (seq_beat_gap_cur != {GAP_W{1'b0}}) begin
                seq_beat_gap_cur <= seq_beat_gap_cur - 1'b1;
            end
        end else if (seq_beat_fire) begin
            seq_beat_armed_cur <= 1'b0;
            seq_beat_iter_done <= 1'b0;
            if (seq_beat_iter_end) begin
                // Park on the first pass of the next iteration.
                seq_beat_armed_cur      <= 1'b1;
                seq_beat_iter_done      <= 1'b1;
                seq_beat_first_iter_cur <= 1'b0;
                seq_beat_kind_cur       <= seq_beat_first_kind;
                seq_beat_row_cur        <= seq_beat_first_row;
                seq_beat_cpass_cur      <= {CPASS_W{1'b0}};
                seq_beat_pass_cur       <= {PASS_W{1'b0}};
                seq_beat_gap_cur        <= {GAP_W{1'b0}};
                seq_beat_word_cur       <= 1'b0;
                seq_beat_side_cur       <= 1'b0;
                seq_beat_slot_cur       <= {SLOT_W{1'b0}};
            end else if (seq_beat_pass_end) begin
                // Go on to the next pass, or park on it in layered mode.
                seq_beat_armed_cur <= cfg_layered;
                seq_beat_kind_cur  <= seq_beat_next_kind;
                seq_beat_row_cur   <= seq_beat_next_row;
                seq_beat_cpass_cur <= seq_beat_next_cpass;
                seq_beat_gap_cur   <= seq_beat_next_gap;
                seq_beat_pass_cur  <= seq_beat_pass_cur + 1'b1;
                seq_beat_word_cur  <= 1'b0;
                seq_beat_side_cur  <= 1'b0;
                seq_beat_slot_cur  <= {SLOT_W{1'b0}};
            end else if (seq_beat_collect_end) begin
                seq_beat_kind_cur <= AJK_KIND_EMIT;
                seq_beat_row_cur  <= seq_beat_cpass_row1_cur;
                seq_beat_word_cur <= 1'b0;
                seq_beat_side_cur <= 1'b0;
                seq_beat_slot_cur <= seq_beat_row_d[seq_beat_cpass_row1_cur][SLOT_W-1:0] - 1'b1;
                seq_beat_gap_cur  <= EMIT_IDLE;
            end else if (seq_beat_word_last) begin
                if (!seq_beat_row_last_word) begin
                    seq_beat_word_cur <= 1'b1;
                    seq_beat_slot_cur <= seq_beat_kind_emit ? seq_beat_slot_top_cur : {SLOT_W{1'b0}};
                end else begin
                    seq_beat_side_cur <= 1'b1;
                    seq_beat_row_cur <= seq_beat_cpass_row2_cur;
                    seq_beat_word_cur <= 1'b0;
                    seq_beat_slot_cur <= seq_beat_kind_emit ? seq_beat_row_d[seq_beat_cpass_row2_cur][SLOT_W-1:0] - 1'b1 : {SLOT_W{1'b0}};
                end
            end else begin
                seq_beat_slot_cur <= seq_beat_kind_emit ? seq_beat_slot_cur - 1'b1 : seq_beat_slot_cur + 1'b1;
            end
        end
    end

    // PLAIN EMIT WINDOW
    // A plain word is emitted in the d cycles after its last read beat. The first
    // emit beat of a cluster pass waits for that window to close so that the two
    // check units never emit in the same cycle.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_beat_cnu_tail_cur <= {D_W{1'b0}};
        end else if (seq_beat_fire && seq_beat_kind_plain && seq_beat_word_last) begin
            seq_beat_cnu_tail_cur <= seq_beat_d_cur;
        end else if (seq_beat_cnu_tail_cur != {D_W{1'b0}}) begin
            seq_beat_cnu_tail_cur <= seq_beat_cnu_tail_cur - 1'b1;
        end
    end

    // BEAT FIELDS
    wire [          4:0] seq_beat_slot_index;
    wire [          2:0] seq_beat_slot_bcol;
    wire                 seq_beat_slot_word_off;
    wire [          6:0] seq_beat_slot_group_rot;
    wire [          3:0] seq_beat_slot_lane_rot;
    wire                 seq_beat_word_col;
    wire                 seq_beat_word_wrap;
    wire [          7:0] seq_beat_group_sum;
    wire [          6:0] seq_beat_group_excess;
    wire [          2:0] seq_beat_post_word;
    wire [          4:0] seq_beat_entry_word;
    wire [          1:0] seq_beat_check_word;
    wire [          3:0] seq_beat_entry_low;
    wire [        E-1:0] seq_beat_engine_en;
    wire [E*ENTRY_W-1:0] seq_beat_entry;
    wire [         35:0] seq_beat_tag;

    assign seq_beat_slot_index = {seq_beat_row_cur, seq_beat_slot_cur};
    assign seq_beat_slot_bcol = cfg_slot_bcol[seq_beat_slot_index*3+:3];
    assign seq_beat_slot_word_off = cfg_slot_word_off[seq_beat_slot_index];
    assign seq_beat_slot_group_rot = cfg_slot_group_rot[seq_beat_slot_index*7+:7];
    assign seq_beat_slot_lane_rot = cfg_slot_lane_rot[seq_beat_slot_index*4+:4];

    assign seq_beat_word_col = seq_beat_word_cur ^ seq_beat_slot_word_off;
    assign seq_beat_word_wrap = cfg_fold2 && seq_beat_word_cur && seq_beat_slot_word_off;
    assign seq_beat_group_sum = {1'b0, seq_beat_slot_group_rot} + (seq_beat_word_wrap ? {4'd0, cfg_lift_m} : 8'd0);
    assign seq_beat_group_excess = seq_beat_group_sum[6:0] - cfg_lane_count;
    assign seq_beat_post_word = cfg_fold2 ? {seq_beat_slot_bcol[1:0], seq_beat_word_col} : seq_beat_slot_bcol;
    assign seq_beat_entry_word = cfg_fold2 ? {seq_beat_pass_cur[3:0], seq_beat_word_cur} : seq_beat_pass_cur;
    assign seq_beat_check_word = cfg_fold2 ? {seq_beat_row_cur[0], seq_beat_word_cur} : seq_beat_row_cur;
    assign seq_beat_entry_low = cfg_fold2 ? {seq_beat_word_cur, seq_beat_slot_cur} : {1'b0, seq_beat_slot_cur};

    // ENGINES AND ENTRIES
    // A plain beat reads engine 0 at the plain numbering. A cluster beat reads
    // every engine of its pass, each at its own entry base from the pass table.
    assign seq_beat_engine_en = (seq_beat_kind_plain || !HAS_CLUSTER) ? ENGINE0_ONLY :
                                                      cfg_cpass_engine_en[seq_beat_cpass_cur*E+:E];

    genvar engine;
    generate
        for (engine = 0; engine < E; engine = engine + 1) begin : g_entry
            wire [ENTRY_W-1:0] entry_base = cfg_cpass_entry[(seq_beat_cpass_cur*E+engine)*ENTRY_W+:ENTRY_W];

            if (engine == 0) begin : g_first
                assign seq_beat_entry[0+:ENTRY_W] = (seq_beat_kind_plain || !HAS_CLUSTER) ? {seq_beat_entry_word, seq_beat_slot_cur} :
                                                        (entry_base | {4'd0, seq_beat_entry_low});
            end else begin : g_other
                assign seq_beat_entry[engine*ENTRY_W+:ENTRY_W] = (!seq_beat_kind_plain && seq_beat_engine_en[engine]) ?
                    (entry_base | {4'd0, seq_beat_entry_low}) : {ENTRY_W{1'b0}};
            end
        end
    endgenerate

    assign seq_beat_tag[AJK_TAG_KIND_LSB+:2] = seq_beat_kind_cur;
    assign seq_beat_tag[AJK_TAG_SIDE] = seq_beat_side_cur;
    assign seq_beat_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W] = seq_beat_slot_cur;
    assign seq_beat_tag[AJK_TAG_WORD] = seq_beat_word_cur;
    assign seq_beat_tag[AJK_TAG_CPASS_LSB+:CPASS_W] = seq_beat_kind_plain ? {CPASS_W{1'b0}} : seq_beat_cpass_cur;
    assign seq_beat_tag[AJK_TAG_FIRST] = seq_beat_word_first;
    assign seq_beat_tag[AJK_TAG_LAST] = seq_beat_word_last;
    assign seq_beat_tag[AJK_TAG_PASS_LAST] = cfg_layered ? seq_beat_pass_end : seq_beat_iter_end;
    assign seq_beat_tag[AJK_TAG_ENTRY_LSB+:AJK_ENTRY_W] = seq_beat_entry[ENTRY_W-1:0];
    assign seq_beat_tag[AJK_TAG_PWORD_LSB+:AJK_PWORD_W] = seq_beat_post_word;
    assign seq_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W]   =
        (seq_beat_group_sum < {1'b0, cfg_lane_count}) ? seq_beat_group_sum[6:0] : seq_beat_group_excess;
    assign seq_beat_tag[AJK_TAG_LROT_LSB+:AJK_ROT_W] = seq_beat_slot_lane_rot;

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
            seq_rd_valid <= seq_beat_fire;
            if (seq_beat_fire) begin
                seq_rd_post_word  <= seq_beat_post_word;
                seq_rd_entry      <= seq_beat_entry;
                seq_rd_engine_en  <= seq_beat_engine_en;
                seq_rd_group_rot  <= seq_beat_tag[AJK_TAG_GROT_LSB+:AJK_GROT_W];
                seq_rd_lane_rot   <= seq_beat_slot_lane_rot;
                seq_rd_first_iter <= seq_beat_first_iter_cur;
                seq_rd_tag        <= seq_beat_tag;
            end
        end
    end

    always @(posedge clk) begin
        if (seq_beat_fire) begin
            seq_rd_syndrome <= seq_syndrome[seq_beat_check_word*LANES+:LANES];
        end
    end

    assign seq_beat_busy = (seq_beat_active_cur && !seq_beat_armed_cur) || seq_rd_valid;

endmodule
