// Tags held by the post-processor's units against the result order's tag queues, for proof and simulation.

module ajk_osd_pair_checker (
    input wire clk,
    input wire rst_n,

    // RESULT ORDER QUEUES
    input wire [         1:0] props_release,
    input wire                live,
    input wire                res_open,
    input wire                synd_open,
    input wire                soft_open,
    input wire [         7:0] synd_first_tag,
    input wire [         7:0] soft_first_tag,
    input wire [     8*8-1:0] synd_queue,
    input wire [     8*8-1:0] soft_queue,
    input wire [         2:0] synd_head,
    input wire [         2:0] soft_head,
    input wire [         3:0] synd_count,
    input wire [         3:0] soft_count,

    // RESET SYNCHRONIZER
    input wire [1:0] core_release,

    // SYNDROME FIFO
    input wire           synd_receiving,
    input wire [    2:0] fifo_count,
    input wire [    1:0] fifo_read,
    input wire [    1:0] fifo_write,
    input wire [4*8-1:0] fifo_tags,

    // SOFT INPUT
    input wire       soft_receiving,
    input wire       soft_done,
    input wire [1:0] soft_settle,
    input wire [7:0] soft_tag,

    // ORDER BANKS
    input wire        fill_bank,
    input wire        oldest_bank,
    input wire [ 1:0] bank_held,
    input wire [15:0] bank_tags,

    // SEQUENCER
    input wire [1:0] seq_state,
    input wire       seq_busy,
    input wire       seq_paired,
    input wire       seq_issuing,
    input wire [1:0] cmd_kind,
    input wire [1:0] cmd_action,
    input wire [7:0] cmd_tag,
    input wire [2:0] cmd_error,

    // OUTPUT UNIT
    input wire [2:0] out_state,
    input wire       out_done,
    input wire [7:0] out_tag,
    input wire [2:0] out_error,

    // RESULT BUFFER
    input wire        result_full,
    input wire        result_free,
    input wire [63:0] result_beat
);

    `include "ajk_osd_defs.vh"

    // Copies of the sequencer's and output unit's state encodings, which are local to those
    // units. A change there must be made here too.
    localparam [1:0] SEQ_PAIR = 2'd0;
    localparam [1:0] SEQ_JOB = 2'd1;
    localparam [1:0] SEQ_CMD = 2'd2;
    localparam [1:0] SEQ_RUN = 2'd3;
    localparam [1:0] ACT_POP = 2'd0;
    localparam [1:0] ACT_RELEASE = 2'd1;
    localparam [1:0] ACT_START = 2'd2;
    localparam [2:0] OUT_IDLE = 3'd0;
    localparam [2:0] OUT_SWEEP = 3'd1;
    localparam [2:0] OUT_COUNT = 3'd4;
    localparam [2:0] OUT_RESULT = 3'd5;

    localparam integer TAG_W = AJK_OSD_TAG_W;
    localparam integer ERR_W = AJK_OSD_ERR_W;

    // HEADS OF THE FIFO AND THE BANKS
    wire [TAG_W-1:0] fifo_head_tag = fifo_tags[TAG_W*fifo_read+:TAG_W];
    wire [TAG_W-1:0] record_tag = bank_tags[TAG_W*oldest_bank+:TAG_W];
    wire [TAG_W-1:0] younger_tag = bank_tags[TAG_W*(!oldest_bank)+:TAG_W];
    wire [TAG_W-1:0] open_tag = fifo_tags[TAG_W*fifo_write+:TAG_W];

    // JOBS PAST THE SEQUENCER
    // The output unit gives a decode or bypass command the code OK, as does this.
    wire [ERR_W-1:0] cmd_code = (cmd_kind == AJK_OSD_CMD_DECODE || cmd_kind == AJK_OSD_CMD_BYPASS) ?
        AJK_OSD_JOB_OK : cmd_error;
    wire buffer_job = result_full && !res_open;
    wire [TAG_W-1:0] buffer_tag = result_beat[AJK_OSD_RES_TAG_LSB+:TAG_W];
    wire [ERR_W-1:0] buffer_code = result_beat[AJK_OSD_RES_ERR_LSB+:ERR_W];
    wire out_job = (out_state != OUT_IDLE);
    wire out_decoding = (out_state >= OUT_SWEEP) && (out_state <= OUT_COUNT);
    wire seq_job = (seq_state == SEQ_JOB);
    wire seq_command = (seq_state == SEQ_CMD) && (cmd_action != ACT_POP);
    wire [TAG_W-1:0] seq_tag = seq_job ? record_tag : cmd_tag;
    wire seq_synd = seq_job || (seq_command && cmd_code != AJK_OSD_JOB_UNPAIRED_SOFT);

    // The oldest record leaves the bank only after its job has been decided.
    wire record_decided = seq_paired || ((seq_state == SEQ_CMD) && (cmd_action == ACT_RELEASE));

    // EXPECTED QUEUES
    // Oldest first: the result buffer, the output unit, the sequencer, then
    // the FIFO's packets, or the records in the banks and the one just ended.
    reg [8*TAG_W-1:0] expect_synd;
    reg [8*TAG_W-1:0] expect_soft;
    reg [        3:0] expect_synd_count;
    reg [        3:0] expect_soft_count;
    reg [        1:0] fifo_slot;
    integer           entry;

    always @(*) begin
        expect_synd       = {(8 * TAG_W) {1'b0}};
        expect_soft       = {(8 * TAG_W) {1'b0}};
        expect_synd_count = 4'd0;
        expect_soft_count = 4'd0;
        fifo_slot         = 2'd0;

        if (buffer_job && buffer_code != AJK_OSD_JOB_UNPAIRED_SOFT) begin
            expect_synd[TAG_W*expect_synd_count+:TAG_W] = buffer_tag;
            expect_synd_count = expect_synd_count + 4'd1;
        end
        if (buffer_job && buffer_code != AJK_OSD_JOB_UNPAIRED_SYND) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = buffer_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end

        if (out_job && out_error != AJK_OSD_JOB_UNPAIRED_SOFT) begin
            expect_synd[TAG_W*expect_synd_count+:TAG_W] = out_tag;
            expect_synd_count = expect_synd_count + 4'd1;
        end
        if (out_job && out_error != AJK_OSD_JOB_UNPAIRED_SYND) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = out_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end

        if (seq_synd) begin
            expect_synd[TAG_W*expect_synd_count+:TAG_W] = seq_tag;
            expect_synd_count = expect_synd_count + 4'd1;
        end
        if (seq_job || seq_command) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = seq_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end

        for (entry = 0; entry < AJK_OSD_FIFO_DEPTH; entry = entry + 1) begin
            fifo_slot = fifo_read + entry[1:0];
            if (entry < fifo_count) begin
                expect_synd[TAG_W*expect_synd_count+:TAG_W] = fifo_tags[TAG_W*fifo_slot+:TAG_W];
                expect_synd_count = expect_synd_count + 4'd1;
            end
        end

        if (bank_held[oldest_bank] && !record_decided) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = record_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end
        if (bank_held[!oldest_bank]) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = younger_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end
        if (soft_done) begin
            expect_soft[TAG_W*expect_soft_count+:TAG_W] = soft_tag;
            expect_soft_count = expect_soft_count + 4'd1;
        end
    end

    wire [7:0] synd_match;
    wire [7:0] soft_match;

    genvar place;
    generate
        for (place = 0; place < 8; place = place + 1) begin : g_place
            localparam [3:0] PLACE = place;
            wire [2:0] synd_slot = synd_head + PLACE[2:0];
            wire [2:0] soft_slot = soft_head + PLACE[2:0];
            assign synd_match[place] = (PLACE >= expect_synd_count) ||
                (expect_synd[TAG_W*place+:TAG_W] == synd_queue[TAG_W*synd_slot+:TAG_W]);
            assign soft_match[place] = (PLACE >= expect_soft_count) ||
                (expect_soft[TAG_W*place+:TAG_W] == soft_queue[TAG_W*soft_slot+:TAG_W]);
        end
    endgenerate

    // RESET
    osd_pair_reset_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) props_release == core_release);

    // INPUTS
    osd_pair_fifo_pointers :
    assert property (@(posedge clk) disable iff (!live)
                     fifo_count <= AJK_OSD_FIFO_DEPTH[2:0] && fifo_write == fifo_read + fifo_count[1:0] &&
                     (!synd_receiving || fifo_count < AJK_OSD_FIFO_DEPTH[2:0]));

    osd_pair_synd_open :
    assert property (@(posedge clk) disable iff (!live)
                     synd_receiving == synd_open && (!synd_receiving || open_tag == synd_first_tag));

    osd_pair_soft_open :
    assert property (@(posedge clk) disable iff (!live)
                     soft_receiving == soft_open && (!soft_receiving || soft_tag == soft_first_tag));

    osd_pair_soft_settle :
    assert property (@(posedge clk) disable iff (!live)
                     soft_done == soft_settle[0] && (!soft_receiving || soft_settle == 2'b00));

    // BANKS
    osd_pair_banks :
    assert property (@(posedge clk) disable iff (!live)
                     fill_bank == (oldest_bank ^ bank_held[0] ^ bank_held[1]) &&
                     (!bank_held[!oldest_bank] || bank_held[oldest_bank]) &&
                     (!(soft_receiving || soft_done) || !bank_held[fill_bank]));

    // SEQUENCER
    osd_pair_seq_state :
    assert property (@(posedge clk) disable iff (!live)
                     seq_busy == (seq_state == SEQ_RUN) && cmd_action != 2'd3 &&
                     (!seq_issuing || (seq_paired && (seq_state == SEQ_RUN || seq_state == SEQ_PAIR))) &&
                     (!seq_paired || bank_held[oldest_bank]) &&
                     (!seq_paired || seq_state == SEQ_JOB || seq_state == SEQ_CMD || seq_issuing) &&
                     (seq_state != SEQ_JOB || seq_paired));

    osd_pair_seq_command :
    assert property (@(posedge clk) disable iff (!live)
                     seq_state != SEQ_CMD ||
                     (cmd_action == ACT_POP && cmd_code == AJK_OSD_JOB_UNPAIRED_SYND && fifo_count != 3'd0 &&
                      cmd_tag == fifo_head_tag && !seq_paired) ||
                     (cmd_action == ACT_START && cmd_kind == AJK_OSD_CMD_DECODE && seq_paired && cmd_tag == record_tag) ||
                     (cmd_action == ACT_RELEASE && cmd_kind != AJK_OSD_CMD_DECODE && bank_held[oldest_bank] && cmd_tag == record_tag &&
                      cmd_code != AJK_OSD_JOB_UNPAIRED_SYND && seq_paired == (cmd_code != AJK_OSD_JOB_UNPAIRED_SOFT)));

    // OUTPUT UNIT AND RESULT BUFFER
    osd_pair_out_state :
    assert property (@(posedge clk) disable iff (!live)
                     out_state <= OUT_RESULT && (!out_done || out_state == OUT_RESULT) &&
                     (!out_decoding || seq_state == SEQ_RUN) &&
                     (seq_state != SEQ_RUN || out_decoding || (out_state == OUT_RESULT && out_done)));

    osd_pair_result_buffer :
    assert property (@(posedge clk) disable iff (!live) !(result_free && result_full) && (!res_open || result_full));

    // QUEUES
    osd_pair_synd_queue :
    assert property (@(posedge clk) disable iff (!live) expect_synd_count == synd_count && (&synd_match));

    osd_pair_soft_queue :
    assert property (@(posedge clk) disable iff (!live) expect_soft_count == soft_count && (&soft_match));

endmodule

bind ajk_osd_top ajk_osd_pair_checker u_ajk_osd_pair_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .props_release (u_ajk_osd_top_props.release_q),
    .live          (u_ajk_osd_top_props.live),
    .res_open      (u_ajk_osd_top_props.res_open_q),
    .synd_open     (u_ajk_osd_top_props.synd_open_q),
    .soft_open     (u_ajk_osd_top_props.soft_open_q),
    .synd_first_tag(u_ajk_osd_top_props.synd_first_tag_q),
    .soft_first_tag(u_ajk_osd_top_props.soft_first_tag_q),
    .synd_queue    ({
        u_ajk_osd_top_props.synd_tag_q[7],
        u_ajk_osd_top_props.synd_tag_q[6],
        u_ajk_osd_top_props.synd_tag_q[5],
        u_ajk_osd_top_props.synd_tag_q[4],
        u_ajk_osd_top_props.synd_tag_q[3],
        u_ajk_osd_top_props.synd_tag_q[2],
        u_ajk_osd_top_props.synd_tag_q[1],
        u_ajk_osd_top_props.synd_tag_q[0]
    }),
    .soft_queue    ({
        u_ajk_osd_top_props.soft_tag_q[7],
        u_ajk_osd_top_props.soft_tag_q[6],
        u_ajk_osd_top_props.soft_tag_q[5],
        u_ajk_osd_top_props.soft_tag_q[4],
        u_ajk_osd_top_props.soft_tag_q[3],
        u_ajk_osd_top_props.soft_tag_q[2],
        u_ajk_osd_top_props.soft_tag_q[1],
        u_ajk_osd_top_props.soft_tag_q[0]
    }),
    .synd_head     (u_ajk_osd_top_props.synd_head_q),
    .soft_head     (u_ajk_osd_top_props.soft_head_q),
    .synd_count    (u_ajk_osd_top_props.synd_count_q),
    .soft_count    (u_ajk_osd_top_props.soft_count_q),
    .core_release  (u_reset_sync.rst_sync_stage),
    .synd_receiving(u_host.u_synd.host_synd_receiving_q),
    .fifo_count    (u_host.u_synd.host_synd_count_q),
    .fifo_read     (u_host.u_synd.host_synd_rd_ptr_q),
    .fifo_write    (u_host.u_synd.host_synd_wr_ptr_q),
    .fifo_tags     ({
        u_host.u_synd.host_synd_tag_q[3],
        u_host.u_synd.host_synd_tag_q[2],
        u_host.u_synd.host_synd_tag_q[1],
        u_host.u_synd.host_synd_tag_q[0]
    }),
    .soft_receiving(u_host.u_soft.host_soft_receiving_q),
    .soft_done     (u_host.u_soft.host_soft_done_q),
    .soft_settle   (u_host.u_soft.host_soft_settle_q),
    .soft_tag      (u_host.u_soft.host_soft_tag_q),
    .fill_bank     (u_order.order_fill_bank_q),
    .oldest_bank   (u_order.order_oldest_q),
    .bank_held     (u_order.order_held_q),
    .bank_tags     (u_order.order_tag_q),
    .seq_state     (u_seq.seq_state_q),
    .seq_busy      (u_seq.seq_busy_q),
    .seq_paired    (u_seq.seq_paired_q),
    .seq_issuing   (u_seq.seq_issuing_q),
    .cmd_kind      (u_seq.seq_cmd_kind_q),
    .cmd_action    (u_seq.seq_cmd_action_q),
    .cmd_tag       (u_seq.seq_cmd_tag_q),
    .cmd_error     (u_seq.seq_cmd_error_q),
    .out_state     (u_out.out_state_q),
    .out_done      (u_out.out_done_q),
    .out_tag       (u_out.out_tag_q),
    .out_error     (u_out.out_error_q),
    .result_full   (u_host.u_result.host_result_full_q),
    .result_free   (u_host.u_result.host_result_free_q),
    .result_beat   (u_host.u_result.host_result_data_q[63:0])
);
