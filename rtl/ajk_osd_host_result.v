// Post-processor result buffer of one result and its output stream.

module ajk_osd_host_result #(
    parameter integer MAX_COLS = 288
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [2:0] cfg_corr_beats,

    // RESULT FROM THE OUTPUT UNIT
    input  wire                out_res_valid,
    input  wire [        63:0] out_res_status,
    input  wire [MAX_COLS-1:0] out_res_corr,
    output wire                host_res_ready,

    // RESULT STREAM
    output wire        m_axis_res_tvalid,
    input  wire        m_axis_res_tready,
    output wire [63:0] m_axis_res_tdata,
    output wire [ 7:0] m_axis_res_tuser,
    output wire        m_axis_res_tlast,

    // COUNTED EVENTS
    output wire host_result_sent,
    output wire host_result_bypass
);

    `include "ajk_osd_defs.vh"

    localparam integer CORR_BEATS = (MAX_COLS + AJK_OSD_BEAT_W - 1) / AJK_OSD_BEAT_W;
    localparam integer RESULT_BITS = (CORR_BEATS + 1) * AJK_OSD_BEAT_W;
    localparam integer CORR_PAD = CORR_BEATS * AJK_OSD_BEAT_W - MAX_COLS;
    localparam integer LEFT_W = 3;

    reg host_result_full_q;
    reg host_result_free_q;
    reg [LEFT_W-1:0] host_result_left_q;  // beats still to send
    reg [AJK_OSD_TAG_W-1:0] host_result_tag_q;
    reg host_result_bypass_q;
    reg [RESULT_BITS-1:0] host_result_data_q;

    wire host_result_load = out_res_valid && host_result_free_q;
    wire host_result_send = host_result_full_q && m_axis_res_tready;
    wire host_result_last = (host_result_left_q == {{(LEFT_W - 1) {1'b0}}, 1'b1});
    wire host_result_full_next = host_result_load ||
        (host_result_full_q && !(host_result_send && host_result_last));

    // a bypassed job has OSD and ERROR at 0
    wire host_result_is_bypass = !out_res_status[AJK_OSD_RES_OSD] &&
        (out_res_status[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W] == AJK_OSD_JOB_OK);

    // RESULT LENGTH
    // A result keeps the length of the configuration that decoded it. The count follows
    // the configuration only while the output unit offers no result, because a commit can
    // run once the core is free, while a result still waits there or in this buffer.
    reg [2:0] host_result_corr_beats_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_result_corr_beats_q <= 3'd0;
        end else if (!out_res_valid) begin
            host_result_corr_beats_q <= cfg_corr_beats;
        end
    end

    // CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_result_full_q   <= 1'b0;
            host_result_free_q   <= 1'b0;
            host_result_left_q   <= {LEFT_W{1'b0}};
            host_result_tag_q    <= {AJK_OSD_TAG_W{1'b0}};
            host_result_bypass_q <= 1'b0;
        end else begin
            host_result_full_q <= host_result_full_next;
            host_result_free_q <= !host_result_full_next;
            if (host_result_load) begin
                host_result_left_q   <= host_result_corr_beats_q + 1'b1;
                host_result_tag_q    <= out_res_status[AJK_OSD_RES_TAG_LSB+:AJK_OSD_TAG_W];
                host_result_bypass_q <= host_result_is_bypass;
            end else if (host_result_send) begin
                host_result_left_q <= host_result_left_q - 1'b1;
            end
        end
    end

    // BEATS
    wire [RESULT_BITS-AJK_OSD_BEAT_W-1:0] host_result_corr_wide;

    generate
        if (CORR_PAD > 0) begin : g_pad
            assign host_result_corr_wide = {{CORR_PAD{1'b0}}, out_res_corr};
        end else begin : g_no_pad
            assign host_result_corr_wide = out_res_corr;
        end
    endgenerate

    // the buffer shifts one beat down on every transfer
    always @(posedge clk) begin
        if (host_result_load) begin
            host_result_data_q <= {host_result_corr_wide, out_res_status};
        end else if (host_result_send) begin
            host_result_data_q <= {{AJK_OSD_BEAT_W{1'b0}}, host_result_data_q[RESULT_BITS-1:AJK_OSD_BEAT_W]};
        end
    end

    assign host_res_ready     = host_result_free_q;
    assign m_axis_res_tvalid  = host_result_full_q;
    assign m_axis_res_tdata   = host_result_data_q[AJK_OSD_BEAT_W-1:0];
    assign m_axis_res_tuser   = host_result_tag_q;
    assign m_axis_res_tlast   = host_result_last;
    assign host_result_sent   = host_result_send && host_result_last;
    assign host_result_bypass = host_result_bypass_q;

endmodule
