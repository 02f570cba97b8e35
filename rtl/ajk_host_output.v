// Result and soft record buffers with their output streams.

module ajk_host_output #(
    parameter integer SOFT_OUTPUT_ENABLE = 1
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [8:0] cfg_columns,

    // RECORDS FROM THE OUTPUT UNIT
    input  wire              out_res_valid,
    input  wire [      63:0] out_res_status,
    input  wire [     287:0] out_res_correction,
    output wire              host_res_ready,
    input  wire              out_soft_valid,
    input  wire [288*16-1:0] out_soft_record,
    output wire              host_soft_ready,

    // RESULT STREAM
    output wire        m_axis_res_tvalid,
    input  wire        m_axis_res_tready,
    output wire [63:0] m_axis_res_tdata,
    output wire [ 7:0] m_axis_res_tuser,
    output wire        m_axis_res_tlast,

    // SOFT STREAM
    output wire        m_axis_soft_tvalid,
    input  wire        m_axis_soft_tready,
    output wire [63:0] m_axis_soft_tdata,
    output wire [ 7:0] m_axis_soft_tuser,
    output wire        m_axis_soft_tlast,

    // BUFFER STATE
    output wire host_output_empty
);

    `include "ajk_defs.vh"

    localparam integer RESULT_BEATS = AJK_CORR_BEATS + 1;
    localparam integer RESULT_BITS = RESULT_BEATS * AJK_BEAT_W;
    localparam integer CORR_PAD = AJK_CORR_BEATS * AJK_BEAT_W - AJK_MAX_COLUMNS;
    localparam integer SOFT_BITS = AJK_MAX_COLUMNS * AJK_SOFT_COL_W;
    localparam integer SOFT_COUNT_W = 7;

    // RESULT BUFFER
    reg host_output_result_full_q;
    reg host_output_result_free_q;
    reg [2:0] host_output_result_left_q;  // beats still to send
    reg [AJK_TAG_W-1:0] host_output_result_tag_q;
    reg [RESULT_BITS-1:0] host_output_result_data_q;

    wire host_output_result_load = out_res_valid && !host_output_result_full_q;
    wire host_output_result_send = host_output_result_full_q && m_axis_res_tready;
    wire host_output_result_last = (host_output_result_left_q == 3'd1);
    wire [2:0] host_output_column_words = cfg_columns[8:6] + {2'd0, (cfg_columns[5:0] != 6'd0)};
    wire [2:0] host_output_result_beats = host_output_column_words + 3'd1;
    wire       host_output_result_full_next = host_output_result_load || (host_output_result_full_q && !(host_output_result_send && host_output_result_last));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_output_result_full_q <= 1'b0;
            host_output_result_free_q <= 1'b0;
            host_output_result_left_q <= 3'd0;
            host_output_result_tag_q  <= {AJK_TAG_W{1'b0}};
        end else begin
            host_output_result_full_q <= host_output_result_full_next;
            host_output_result_free_q <= !host_output_result_full_next;
            if (host_output_result_load) begin
                host_output_result_left_q <= host_output_result_beats;
                host_output_result_tag_q  <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
            end else if (host_output_result_send) begin
                host_output_result_left_q <= host_output_result_left_q - 1'b1;
            end
        end
    end

    // the buffer shifts one beat down on every transfer
    always @(posedge clk) begin
        if (host_output_result_load) begin
            host_output_result_data_q <= {{CORR_PAD{1'b0}}, out_res_correction, out_res_status};
        end else if (host_output_result_send) begin
            host_output_result_data_q <= {
                {AJK_BEAT_W{1'b0}}, host_output_result_data_q[RESULT_BITS-1:AJK_BEAT_W]
            };
        end
    end

    assign host_res_ready    = host_output_result_free_q;
    assign m_axis_res_tvalid = host_output_result_full_q;
    assign m_axis_res_tdata  = host_output_result_data_q[AJK_BEAT_W-1:0];
    assign m_axis_res_tuser  = host_output_result_tag_q;
    assign m_axis_res_tlast  = host_output_result_last;

    // SOFT BUFFER
    generate
        if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
            reg host_output_soft_full_q;
            reg host_output_soft_free_q;
            reg [SOFT_COUNT_W-1:0] host_output_soft_left_q;
            reg [AJK_TAG_W-1:0] host_output_soft_tag_q;
            reg [SOFT_BITS-1:0] host_output_soft_data_q;

            wire host_output_soft_load = out_soft_valid && !host_output_soft_full_q;
            wire host_output_soft_send = host_output_soft_full_q && m_axis_soft_tready;
            wire host_output_soft_last = (host_output_soft_left_q == {{(SOFT_COUNT_W - 1) {1'b0}}, 1'b1});
            wire [6:0] host_output_soft_quads = cfg_columns[8:2] + {6'd0, (cfg_columns[1:0] != 2'd0)};
            wire       host_output_soft_full_next  = host_output_soft_load || (host_output_soft_full_q && !(host_output_soft_send && host_output_soft_last));

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    host_output_soft_full_q <= 1'b0;
                    host_output_soft_free_q <= 1'b0;
                    host_output_soft_left_q <= {SOFT_COUNT_W{1'b0}};
                    host_output_soft_tag_q  <= {AJK_TAG_W{1'b0}};
                end else begin
                    host_output_soft_full_q <= host_output_soft_full_next;
                    host_output_soft_free_q <= !host_output_soft_full_next;
                    if (host_output_soft_load) begin
                        host_output_soft_left_q <= host_output_soft_quads;
                        host_output_soft_tag_q  <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
                    end else if (host_output_soft_send) begin
                        host_output_soft_left_q <= host_output_soft_left_q - 1'b1;
                    end
                end
            end

            always @(posedge clk) begin
                if (host_output_soft_load) begin
                    host_output_soft_data_q <= out_soft_record;
                end else if (host_output_soft_send) begin
                    host_output_soft_data_q <= {
                        {AJK_BEAT_W{1'b0}}, host_output_soft_data_q[SOFT_BITS-1:AJK_BEAT_W]
                    };
                end
            end

            assign host_soft_ready    = host_output_soft_free_q;
            assign m_axis_soft_tvalid = host_output_soft_full_q;
            assign m_axis_soft_tdata  = host_output_soft_data_q[AJK_BEAT_W-1:0];
            assign m_axis_soft_tuser  = host_output_soft_tag_q;
            assign m_axis_soft_tlast  = host_output_soft_last;
            assign host_output_empty  = !host_output_result_full_q && !host_output_soft_full_q;
        end else begin : g_no_soft
            reg host_output_soft_free_q;

            // ready stays low in reset like every other ready
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) host_output_soft_free_q <= 1'b0;
                else host_output_soft_free_q <= 1'b1;
            end

            wire unused_soft = out_soft_valid ^ m_axis_soft_tready ^ (^out_soft_record);

            assign host_soft_ready    = host_output_soft_free_q;
            assign m_axis_soft_tvalid = 1'b0;
            assign m_axis_soft_tdata  = {AJK_BEAT_W{1'b0}};
            assign m_axis_soft_tuser  = {AJK_TAG_W{1'b0}};
            assign m_axis_soft_tlast  = 1'b0;
            assign host_output_empty  = !host_output_result_full_q;
        end
    endgenerate

endmodule
