// Post-processor syndrome input with its FIFO of four packets.

module ajk_osd_host_synd #(
    parameter integer MAX_ROWS = 144
) (
    input wire clk,
    input wire rst_n,

    // SYNDROME STREAM
    input  wire        s_axis_synd_tvalid,
    output wire        s_axis_synd_tready,
    input  wire [63:0] s_axis_synd_tdata,
    input  wire [ 7:0] s_axis_synd_tuser,
    input  wire        s_axis_synd_tlast,

    // CONFIGURATION AND FLUSH
    input wire       cfg_enable,
    input wire [7:0] cfg_rows,
    input wire [1:0] cfg_synd_beats,
    input wire       host_flush,

    // FLOW CONTROL
    input wire [1:0] seq_rec_waiting,

    // FIFO
    output wire [         2:0] host_fifo_count,
    output wire [     4*8-1:0] host_fifo_tag,
    output wire [     4*2-1:0] host_fifo_error,
    output wire [MAX_ROWS-1:0] host_fifo_syndrome,
    input  wire                seq_fifo_pop,

    // STATE
    output wire host_synd_receiving,
    output wire host_synd_packet_done
);

    `include "ajk_osd_defs.vh"

    localparam integer DEPTH = AJK_OSD_FIFO_DEPTH;
    localparam integer PTR_W = 2;
    localparam [AJK_OSD_FIFO_CNT_W-1:0] COUNT_FULL = DEPTH[AJK_OSD_FIFO_CNT_W-1:0];

    reg host_synd_receiving_q;
    reg [AJK_OSD_FIFO_CNT_W-1:0] host_synd_count_q;  // complete packets
    reg [PTR_W-1:0] host_synd_rd_ptr_q;
    reg [PTR_W-1:0] host_synd_wr_ptr_q;  // entry of the packet being received, or of the next one
    reg [AJK_OSD_SBEAT_W-1:0] host_synd_beat_q;  // index of the next beat, saturating at 3
    reg [AJK_OSD_TAG_W-1:0] host_synd_tag_q[0:DEPTH-1];
    reg [1:0] host_synd_error_q[0:DEPTH-1];
    reg [MAX_ROWS-1:0] host_synd_bits_q[0:DEPTH-1];

    // The first beat needs room for one more packet, and ENABLE unless a soft record
    // already waits for it. A packet once started is taken through its last beat,
    // because its entry is already reserved. A flush closes the input, and ends a
    // packet in progress at once as short.
    wire host_synd_completes_job = ({1'b0, seq_rec_waiting} > host_synd_count_q);
    wire host_synd_ready = !host_flush && (host_synd_receiving_q ||
        ((cfg_enable || host_synd_completes_job) && (host_synd_count_q < COUNT_FULL)));
    wire host_synd_accept = s_axis_synd_tvalid && host_synd_ready;
    wire host_synd_first = host_synd_accept && !host_synd_receiving_q;
    wire host_synd_close = host_flush && host_synd_receiving_q;
    wire host_synd_push = (host_synd_accept && s_axis_synd_tlast) || host_synd_close;
    wire host_synd_pop = seq_fifo_pop && (host_synd_count_q != {AJK_OSD_FIFO_CNT_W{1'b0}});

    // BEAT POSITION
    // Once a beat is past the end every later one is too, so the last beat alone
    // shows a long packet.
    wire [AJK_OSD_SBEAT_W-1:0] host_synd_beat_index = host_synd_receiving_q ?
        host_synd_beat_q : {AJK_OSD_SBEAT_W{1'b0}};
    wire host_synd_beat_in_range = (host_synd_beat_index < cfg_synd_beats);
    wire host_synd_beat_short = ({1'b0, host_synd_beat_index} + 1'b1 < {1'b0, cfg_synd_beats});
    wire [1:0] host_synd_packet_error = host_synd_close ? AJK_OSD_PKT_SHORT :
        (!host_synd_beat_in_range ? AJK_OSD_PKT_LONG :
        (host_synd_beat_short ? AJK_OSD_PKT_SHORT : AJK_OSD_PKT_OK));

    // CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_synd_receiving_q <= 1'b0;
            host_synd_count_q     <= {AJK_OSD_FIFO_CNT_W{1'b0}};
            host_synd_rd_ptr_q    <= {PTR_W{1'b0}};
            host_synd_wr_ptr_q    <= {PTR_W{1'b0}};
            host_synd_beat_q      <= {AJK_OSD_SBEAT_W{1'b0}};
        end else begin
            host_synd_count_q <= host_synd_count_q + {2'd0, host_synd_push} - {2'd0, host_synd_pop};
            if (host_synd_pop) host_synd_rd_ptr_q <= host_synd_rd_ptr_q + 1'b1;
            if (host_synd_accept) begin
                host_synd_receiving_q <= !s_axis_synd_tlast;
                host_synd_beat_q <= (&host_synd_beat_index) ? host_synd_beat_index : host_synd_beat_index + 1'b1;
            end
            if (host_synd_close) host_synd_receiving_q <= 1'b0;
            if (host_synd_push) host_synd_wr_ptr_q <= host_synd_wr_ptr_q + 1'b1;
        end
    end

    // TAGS AND ERRORS
    integer entry;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (entry = 0; entry < DEPTH; entry = entry + 1) begin
                host_synd_tag_q[entry]   <= {AJK_OSD_TAG_W{1'b0}};
                host_synd_error_q[entry] <= AJK_OSD_PKT_OK;
            end
        end else begin
            if (host_synd_first) host_synd_tag_q[host_synd_wr_ptr_q] <= s_axis_synd_tuser;
            if (host_synd_push) host_synd_error_q[host_synd_wr_ptr_q] <= host_synd_packet_error;
        end
    end

    // SYNDROME BITS
    // The first beat writes the whole entry, with zeros past its own bits, so a
    // short packet leaves zeros and no entry is read before it is written.
    wire [MAX_ROWS-1:0] host_synd_write_bit;
    wire [MAX_ROWS-1:0] host_synd_write_data;

    genvar bit_index;
    generate
        for (bit_index = 0; bit_index < MAX_ROWS; bit_index = bit_index + 1) begin : g_bit
            localparam integer BEAT_INDEX = bit_index / AJK_OSD_BEAT_W;
            localparam [AJK_OSD_SBEAT_W-1:0] BEAT = BEAT_INDEX[AJK_OSD_SBEAT_W-1:0];
            localparam [AJK_OSD_ROWS_W-1:0] CHECK = bit_index;
            wire host_synd_bit_beat = (host_synd_beat_index == BEAT);
            assign host_synd_write_bit[bit_index] = host_synd_accept &&
                (host_synd_first || (host_synd_bit_beat && host_synd_beat_in_range));
            assign host_synd_write_data[bit_index] = host_synd_bit_beat && (CHECK < cfg_rows) &&
                s_axis_synd_tdata[bit_index%AJK_OSD_BEAT_W];
        end
    endgenerate

    integer row;

    always @(posedge clk) begin
        for (entry = 0; entry < DEPTH; entry = entry + 1) begin
            for (row = 0; row < MAX_ROWS; row = row + 1) begin
                if (host_synd_write_bit[row] && (host_synd_wr_ptr_q == entry[PTR_W-1:0])) begin
                    host_synd_bits_q[entry][row] <= host_synd_write_data[row];
                end
            end
        end
    end

    // OLDEST FIRST
    wire host_synd_held = (host_synd_count_q != {AJK_OSD_FIFO_CNT_W{1'b0}});

    genvar position;
    generate
        for (position = 0; position < DEPTH; position = position + 1) begin : g_position
            localparam [PTR_W-1:0] OFFSET = position;
            localparam [AJK_OSD_FIFO_CNT_W-1:0] HELD = position;
            wire [PTR_W-1:0] host_synd_entry = host_synd_rd_ptr_q + OFFSET;
            wire host_synd_shown = (HELD < host_synd_count_q);
            assign host_fifo_tag[position*AJK_OSD_TAG_W+:AJK_OSD_TAG_W] = host_synd_shown ?
                host_synd_tag_q[host_synd_entry] : {AJK_OSD_TAG_W{1'b0}};
            assign host_fifo_error[position*2+:2] = host_synd_shown ? host_synd_error_q[host_synd_entry] :
                AJK_OSD_PKT_OK;
        end
    endgenerate

    assign s_axis_synd_tready    = host_synd_ready;
    assign host_fifo_count       = host_synd_count_q;
    assign host_fifo_syndrome    = host_synd_bits_q[host_synd_rd_ptr_q] & {MAX_ROWS{host_synd_held}};
    assign host_synd_receiving   = host_synd_receiving_q;
    assign host_synd_packet_done = host_synd_push;

endmodule
