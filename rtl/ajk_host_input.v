// Syndrome stream receiver with the buffer for one waiting job.

module ajk_host_input (
    input wire clk,
    input wire rst_n,

    // SYNDROME STREAM
    input  wire        s_axis_synd_tvalid,
    output wire        s_axis_synd_tready,
    input  wire [63:0] s_axis_synd_tdata,
    input  wire [ 7:0] s_axis_synd_tuser,
    input  wire        s_axis_synd_tlast,

    // CONFIGURATION
    input wire       cfg_enable,
    input wire [7:0] cfg_rows,

    // JOB HANDOFF
    output wire         host_job_valid,
    output wire [  7:0] host_job_tag,
    output wire [  1:0] host_job_error,
    output wire [143:0] host_job_syndrome,
    input  wire         seq_job_take,

    // STATE
    output wire host_input_receiving,
    output wire host_input_full
);

    `include "ajk_defs.vh"

    localparam integer LAST_BEAT_BITS = AJK_MAX_ROWS - (AJK_SYND_BEATS - 1) * AJK_BEAT_W;

    reg host_input_receiving_q;
    reg host_input_full_q;
    reg [1:0] host_input_beat_q;  // index of the next beat, saturating at 3
    reg [AJK_TAG_W-1:0] host_input_tag_q;
    reg [1:0] host_input_error_q;
    reg [AJK_MAX_ROWS-1:0] host_input_syndrome_q;

    wire host_input_ready = !host_input_full_q && (host_input_receiving_q || cfg_enable);
    wire host_input_accept = s_axis_synd_tvalid && host_input_ready;

    // BEAT POSITION
    // The index saturates at 3 and a packet needs at most 3 beats. Once a beat is
    // past the end every later one is too, so the last beat alone shows a long packet.
    wire [1:0] host_input_beat_index = host_input_receiving_q ? host_input_beat_q : 2'd0;
    wire [1:0] host_input_beats_needed = cfg_rows[7:6] + {1'b0, (cfg_rows[5:0] != 6'd0)};
    wire [1:0] host_input_beat_final = host_input_beats_needed - 1'b1;
    wire host_input_beat_in_range = (host_input_beat_index < host_input_beats_needed);
    wire host_input_beat_short = (host_input_beat_index < host_input_beat_final);

    // bits past the last check are cleared
    reg [AJK_BEAT_W-1:0] host_input_tail_mask;
    integer bit_index;

    always @(*) begin
        for (bit_index = 0; bit_index < AJK_BEAT_W; bit_index = bit_index + 1) begin
            host_input_tail_mask[bit_index] = (cfg_rows[5:0] == 6'd0) || (bit_index < cfg_rows[5:0]);
        end
    end

    wire [AJK_BEAT_W-1:0] host_input_beat_data = s_axis_synd_tdata &
        ((host_input_beat_index == host_input_beat_final) ? host_input_tail_mask : {AJK_BEAT_W{1'b1}});

    // CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_input_receiving_q <= 1'b0;
            host_input_full_q      <= 1'b0;
            host_input_beat_q      <= 2'd0;
            host_input_tag_q       <= {AJK_TAG_W{1'b0}};
            host_input_error_q     <= AJK_JOB_OK;
        end else begin
            if (seq_job_take) host_input_full_q <= 1'b0;
            if (host_input_accept) begin
                if (!host_input_receiving_q) host_input_tag_q <= s_axis_synd_tuser;
                host_input_beat_q <= (host_input_beat_index == 2'd3) ? 2'd3 : host_input_beat_index + 1'b1;
                if (s_axis_synd_tlast) begin
                    host_input_receiving_q <= 1'b0;
                    host_input_full_q <= 1'b1;
                    host_input_error_q     <= !host_input_beat_in_range ? AJK_JOB_LONG :
                                   (host_input_beat_short ? AJK_JOB_SHORT : AJK_JOB_OK);
                end else begin
                    host_input_receiving_q <= 1'b1;
                end
            end
        end
    end

    // SYNDROME BUFFER
    always @(posedge clk) begin
        if (host_input_accept) begin
            if (!host_input_receiving_q)
                host_input_syndrome_q[AJK_MAX_ROWS-1:AJK_BEAT_W] <= {(AJK_MAX_ROWS - AJK_BEAT_W) {1'b0}};
            if (host_input_beat_in_range) begin
                case (host_input_beat_index)
                    2'd0: host_input_syndrome_q[0+:AJK_BEAT_W] <= host_input_beat_data;
                    2'd1: host_input_syndrome_q[AJK_BEAT_W+:AJK_BEAT_W] <= host_input_beat_data;
                    default:
                    host_input_syndrome_q[2*AJK_BEAT_W+:LAST_BEAT_BITS] <= host_input_beat_data[LAST_BEAT_BITS-1:0];
                endcase
            end
        end
    end

    assign s_axis_synd_tready   = host_input_ready;
    assign host_job_valid       = host_input_full_q;
    assign host_job_tag         = host_input_tag_q;
    assign host_job_error       = host_input_error_q;
    assign host_job_syndrome    = host_input_syndrome_q;
    assign host_input_receiving = host_input_receiving_q;
    assign host_input_full      = host_input_full_q;

endmodule
