// Syndrome path from the stream input to the sequencer's check words, connected as in the top.

module ajk_syndrome_path #(
    parameter integer LANES = 121
) (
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
    input wire       cfg_fold2,
    input wire [6:0] cfg_lane_count,
    input wire [3:0] cfg_lift_m,
    input wire [7:0] cfg_rows,

    // SEQUENCER
    input  wire               seq_idle,              // sequencer and output unit both idle
    output wire               seq_job_take,
    output wire               host_job_valid,
    output wire [        7:0] host_job_tag,
    output wire [        1:0] host_job_error,
    output wire [      143:0] host_job_syndrome,
    output wire               host_input_receiving,
    output wire               host_input_full,
    output reg  [4*LANES-1:0] seq_syndrome
);

    `include "ajk_defs.vh"

    // INPUT UNIT
    ajk_host_input u_input (
        .clk                 (clk),
        .rst_n               (rst_n),
        .s_axis_synd_tvalid  (s_axis_synd_tvalid),
        .s_axis_synd_tready  (s_axis_synd_tready),
        .s_axis_synd_tdata   (s_axis_synd_tdata),
        .s_axis_synd_tuser   (s_axis_synd_tuser),
        .s_axis_synd_tlast   (s_axis_synd_tlast),
        .cfg_enable          (cfg_enable),
        .cfg_rows            (cfg_rows),
        .host_job_valid      (host_job_valid),
        .host_job_tag        (host_job_tag),
        .host_job_error      (host_job_error),
        .host_job_syndrome   (host_job_syndrome),
        .seq_job_take        (seq_job_take),
        .host_input_receiving(host_input_receiving),
        .host_input_full     (host_input_full)
    );

    // SEQUENCER SIDE
    wire [4*LANES-1:0] seq_unpack_words;

    assign seq_job_take = host_job_valid && seq_idle;

    ajk_seq_unpack #(
        .LANES(LANES)
    ) u_unpack (
        .seq_unpack_syndrome(host_job_syndrome),
        .cfg_fold2          (cfg_fold2),
        .cfg_lane_count     (cfg_lane_count),
        .cfg_lift_m         (cfg_lift_m),
        .cfg_rows           (cfg_rows),
        .seq_unpack_words   (seq_unpack_words)
    );

    always @(posedge clk) begin
        if (seq_job_take) begin
            seq_syndrome <= seq_unpack_words;
        end
    end

    // ENVIRONMENT
    // The configuration rules of the syndrome input's own proof, which every simulation also
    // checks as assertions. The committed configuration changes only in a commit, and a commit
    // needs the input side idle and leaves at least one and at most 144 checks.
    reg [7:0] rows_prev;

    always @(posedge clk) begin
        rows_prev <= cfg_rows;
    end

    always @(*) begin
        assume (rst_n || !cfg_enable);
        if (rst_n) begin
            assume (!(cfg_enable || host_input_receiving) ||
                    (cfg_rows >= 8'd1 && cfg_rows <= AJK_MAX_ROWS[7:0]));
            assume (!(host_input_receiving || host_input_full) || cfg_rows == rows_prev);
        end
    end

endmodule
