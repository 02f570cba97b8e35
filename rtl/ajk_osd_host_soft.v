// Post-processor soft input: record framing and the beats to the order unit.

module ajk_osd_host_soft (
    input wire clk,
    input wire rst_n,

    // SOFT STREAM
    input  wire        s_axis_soft_tvalid,
    output wire        s_axis_soft_tready,
    input  wire [63:0] s_axis_soft_tdata,
    input  wire [ 7:0] s_axis_soft_tuser,
    input  wire        s_axis_soft_tlast,

    // CONFIGURATION
    input wire [8:0] cfg_cols,
    input wire [6:0] cfg_soft_beats,

    // FLOW CONTROL
    input wire order_bank_free,
    input wire host_flush,
    input wire host_regs_ctrl_hold,

    // BEATS
    output wire        host_soft_beat,
    output wire        host_soft_first,
    output wire [47:0] host_soft_data,
    output wire [ 8:0] host_soft_col,
    output wire        host_soft_done,
    output wire [ 7:0] host_soft_tag,
    output wire [ 1:0] host_soft_error,

    // STATE
    output wire host_soft_receiving,
    output wire host_soft_record_done
);

    `include "ajk_osd_defs.vh"

    localparam integer LANES = AJK_OSD_SOFT_LANES;

    reg host_soft_live_q;  // low in reset, where a free bank alone would raise tready
    reg host_soft_receiving_q;
    reg [AJK_OSD_FBEAT_W-1:0] host_soft_beat_q;  // index of the next beat, saturating
    reg [1:0] host_soft_settle_q;  // cycles since the last record ended
    reg host_soft_beat_out_q;
    reg host_soft_first_out_q;
    reg [LANES*AJK_OSD_SOFT_W-1:0] host_soft_data_q;
    reg [AJK_OSD_COLS_W-1:0] host_soft_col_q;
    reg host_soft_done_q;
    reg [AJK_OSD_TAG_W-1:0] host_soft_tag_q;
    reg [1:0] host_soft_error_q;

    // The first beat is held off for two cycles after a record ends, so that the
    // order unit has counted that record before its bank is seen as free, and while a
    // commit may change the record's length. A flush closes the input, and ends a
    // record in progress at once as short.
    wire host_soft_start_open = host_soft_live_q && order_bank_free && !(|host_soft_settle_q) && !host_regs_ctrl_hold;
    wire host_soft_ready = !host_flush && (host_soft_receiving_q || host_soft_start_open);
    wire host_soft_accept = s_axis_soft_tvalid && host_soft_ready;
    wire host_soft_end = host_soft_accept && s_axis_soft_tlast;
    wire host_soft_close = host_flush && host_soft_receiving_q;
    wire host_soft_record_end = host_soft_end || host_soft_close;

    // BEAT POSITION
    wire [AJK_OSD_FBEAT_W-1:0] host_soft_beat_index = host_soft_receiving_q ?
        host_soft_beat_q : {AJK_OSD_FBEAT_W{1'b0}};
    wire host_soft_beat_in_range = (host_soft_beat_index < cfg_soft_beats);
    wire host_soft_beat_short = ({1'b0, host_soft_beat_index} + 1'b1 < {1'b0, cfg_soft_beats});
    wire [1:0] host_soft_record_error = host_soft_close ? AJK_OSD_PKT_SHORT :
        (!host_soft_beat_in_range ? AJK_OSD_PKT_LONG :
        (host_soft_beat_short ? AJK_OSD_PKT_SHORT : AJK_OSD_PKT_OK));
    wire [AJK_OSD_COLS_W-1:0] host_soft_beat_col = {host_soft_beat_index, 2'b00};

    // fields past the last column are cleared
    reg [LANES*AJK_OSD_SOFT_W-1:0] host_soft_fields;
    integer lane;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            host_soft_fields[lane*AJK_OSD_SOFT_W+:AJK_OSD_SOFT_W] =
                ((host_soft_beat_col + lane[AJK_OSD_COLS_W-1:0]) < cfg_cols) ?
                s_axis_soft_tdata[lane*AJK_OSD_SOFT_FIELD_W+:AJK_OSD_SOFT_W] : {AJK_OSD_SOFT_W{1'b0}};
        end
    end

    wire unused_flags = ^{
        s_axis_soft_tdata[63:60], s_axis_soft_tdata[47:44], s_axis_soft_tdata[31:28], s_axis_soft_tdata[15:12]
    };

    // CONTROL
    // The first beat goes to the order unit even when it holds no configured
    // column, so that a record taken before the first commit still fills a bank.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_soft_live_q      <= 1'b0;
            host_soft_receiving_q <= 1'b0;
            host_soft_beat_q      <= {AJK_OSD_FBEAT_W{1'b0}};
            host_soft_settle_q    <= 2'b00;
            host_soft_beat_out_q  <= 1'b0;
            host_soft_first_out_q <= 1'b0;
            host_soft_done_q      <= 1'b0;
            host_soft_tag_q       <= {AJK_OSD_TAG_W{1'b0}};
            host_soft_error_q     <= AJK_OSD_PKT_OK;
        end else begin
            host_soft_live_q      <= 1'b1;
            host_soft_settle_q    <= {host_soft_settle_q[0], host_soft_record_end};
            host_soft_beat_out_q  <= host_soft_accept && (host_soft_beat_in_range || !host_soft_receiving_q);
            host_soft_first_out_q <= host_soft_accept && !host_soft_receiving_q;
            host_soft_done_q      <= host_soft_record_end;
            if (host_soft_accept) begin
                host_soft_receiving_q <= !s_axis_soft_tlast;
                host_soft_beat_q <= (&host_soft_beat_index) ? host_soft_beat_index : host_soft_beat_index + 1'b1;
                if (!host_soft_receiving_q) host_soft_tag_q <= s_axis_soft_tuser;
            end
            if (host_soft_close) host_soft_receiving_q <= 1'b0;
            if (host_soft_record_end) host_soft_error_q <= host_soft_record_error;
        end
    end

    // BEAT DATA
    always @(posedge clk) begin
        if (host_soft_accept) begin
            host_soft_data_q <= host_soft_fields;
            host_soft_col_q  <= host_soft_beat_col;
        end
    end

    assign s_axis_soft_tready    = host_soft_ready;
    assign host_soft_beat        = host_soft_beat_out_q;
    assign host_soft_first       = host_soft_first_out_q;
    assign host_soft_data        = host_soft_data_q;
    assign host_soft_col         = host_soft_col_q;
    assign host_soft_done        = host_soft_done_q;
    assign host_soft_tag         = host_soft_tag_q;
    assign host_soft_error       = host_soft_error_q;
    assign host_soft_receiving   = host_soft_receiving_q || (|host_soft_settle_q);
    assign host_soft_record_done = host_soft_record_end;

endmodule
