// Result and soft record buffers with their output streams.

module ajk_host_output #(
    parameter integer SOFT_OUTPUT_ENABLE = 1
) (
    input  wire             clk,
    input  wire             rst_n,

    // CONFIGURATION
    input  wire [8:0]       cfg_columns,

    // RECORDS FROM THE OUTPUT UNIT
    input  wire             out_res_valid,
    input  wire [63:0]      out_res_status,
    input  wire [287:0]     out_res_correction,
    output wire             host_res_ready,
    input  wire             out_soft_valid,
    input  wire [288*16-1:0] out_soft_record,
    output wire             host_soft_ready,

    // RESULT STREAM
    output wire             m_axis_res_tvalid,
    input  wire             m_axis_res_tready,
    output wire [63:0]      m_axis_res_tdata,
    output wire [7:0]       m_axis_res_tuser,
    output wire             m_axis_res_tlast,

    // SOFT STREAM
    output wire             m_axis_soft_tvalid,
    input  wire             m_axis_soft_tready,
    output wire [63:0]      m_axis_soft_tdata,
    output wire [7:0]       m_axis_soft_tuser,
    output wire             m_axis_soft_tlast
);

`include "ajk_defs.vh"

    localparam integer RESULT_BEATS = AJK_CORR_BEATS + 1;
    localparam integer RESULT_BITS  = RESULT_BEATS * AJK_BEAT_W;
    localparam integer CORR_PAD     = AJK_CORR_BEATS * AJK_BEAT_W - AJK_MAX_COLUMNS;
    localparam integer SOFT_BITS    = AJK_MAX_COLUMNS * AJK_SOFT_COL_W;
    localparam integer SOFT_COUNT_W = 7;

    // RESULT BUFFER
    reg                    result_full_q;
    reg                    result_free_q;
    reg  [2:0]             result_left_q;  // beats still to send
    reg  [AJK_TAG_W-1:0]   result_tag_q;
    reg  [RESULT_BITS-1:0] result_data_q;

    wire       result_load  = out_res_valid && !result_full_q;
    wire       result_send  = result_full_q && m_axis_res_tready;
    wire       result_last  = (result_left_q == 3'd1);
    wire [2:0] column_words = cfg_columns[8:6] + {2'd0, (cfg_columns[5:0] != 6'd0)};
    wire [2:0] result_beats = column_words + 3'd1;
    wire       result_full_next = result_load || (result_full_q && !(result_send && result_last));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            result_full_q <= 1'b0;
            result_free_q <= 1'b0;
            result_left_q <= 3'd0;
            result_tag_q  <= {AJK_TAG_W{1'b0}};
        end else begin
            result_full_q <= result_full_next;
            result_free_q <= !result_full_next;
            if (result_load) begin
                result_left_q <= result_beats;
                result_tag_q  <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
            end else if (result_send) begin
                result_left_q <= result_left_q - 1'b1;
            end
        end
    end

    // the buffer shifts one beat down on every transfer
    always @(posedge clk) begin
        if (result_load) begin
            result_data_q <= {{CORR_PAD{1'b0}}, out_res_correction, out_res_status};
        end else if (result_send) begin
            result_data_q <= {{AJK_BEAT_W{1'b0}}, result_data_q[RESULT_BITS-1:AJK_BEAT_W]};
        end
    end

    assign host_res_ready    = result_free_q;
    assign m_axis_res_tvalid = result_full_q;
    assign m_axis_res_tdata  = result_data_q[AJK_BEAT_W-1:0];
    assign m_axis_res_tuser  = result_tag_q;
    assign m_axis_res_tlast  = result_last;

    // SOFT BUFFER
    generate
        if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
            reg                     soft_full_q;
            reg                     soft_free_q;
            reg  [SOFT_COUNT_W-1:0] soft_left_q;
            reg  [AJK_TAG_W-1:0]    soft_tag_q;
            reg  [SOFT_BITS-1:0]    soft_data_q;

            wire       soft_load       = out_soft_valid && !soft_full_q;
            wire       soft_send       = soft_full_q && m_axis_soft_tready;
            wire       soft_last       = (soft_left_q == {{(SOFT_COUNT_W - 1) {1'b0}}, 1'b1});
            wire [6:0] soft_quads      = cfg_columns[8:2] + {6'd0, (cfg_columns[1:0] != 2'd0)};
            wire       soft_full_next  = soft_load || (soft_full_q && !(soft_send && soft_last));

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    soft_full_q <= 1'b0;
                    soft_free_q <= 1'b0;
                    soft_left_q <= {SOFT_COUNT_W{1'b0}};
                    soft_tag_q  <= {AJK_TAG_W{1'b0}};
                end else begin
                    soft_full_q <= soft_full_next;
                    soft_free_q <= !soft_full_next;
                    if (soft_load) begin
                        soft_left_q <= soft_quads;
                        soft_tag_q  <= out_res_status[AJK_RES_TAG_LSB+:AJK_TAG_W];
                    end else if (soft_send) begin
                        soft_left_q <= soft_left_q - 1'b1;
                    end
                end
            end

            always @(posedge clk) begin
                if (soft_load) begin
                    soft_data_q <= out_soft_record;
                end else if (soft_send) begin
                    soft_data_q <= {{AJK_BEAT_W{1'b0}}, soft_data_q[SOFT_BITS-1:AJK_BEAT_W]};
                end
            end

            assign host_soft_ready    = soft_free_q;
            assign m_axis_soft_tvalid = soft_full_q;
            assign m_axis_soft_tdata  = soft_data_q[AJK_BEAT_W-1:0];
            assign m_axis_soft_tuser  = soft_tag_q;
            assign m_axis_soft_tlast  = soft_last;
        end else begin : g_no_soft
            reg soft_free_q;

            // ready stays low in reset like every other ready
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) soft_free_q <= 1'b0;
                else soft_free_q <= 1'b1;
            end

            wire unused_soft = out_soft_valid ^ m_axis_soft_tready ^ (^out_soft_record);

            assign host_soft_ready    = soft_free_q;
            assign m_axis_soft_tvalid = 1'b0;
            assign m_axis_soft_tdata  = {AJK_BEAT_W{1'b0}};
            assign m_axis_soft_tuser  = {AJK_TAG_W{1'b0}};
            assign m_axis_soft_tlast  = 1'b0;
        end
    endgenerate

endmodule
