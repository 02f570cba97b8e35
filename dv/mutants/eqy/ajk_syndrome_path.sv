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
    input wire       cfg_enable_next,
    input wire       cfg_fold2,
    input wire [6:0] cfg_lane_count,
    input wire [3:0] cfg_lift_m,
    input wire [7:0] cfg_rows_next,

    // SEQUENCER
    input  wire               seq_idle,              // sequencer and output unit both idle
    output wire               seq_job_take,
    output wire               host_job_valid,
    output wire [        7:0] host_job_tag,
    output wire [        1:0] host_job_error,
    output wire               host_input_receiving,
    output wire               host_input_full,
    output reg  [4*LANES-1:0] seq_syndrome
);

    `include "ajk_defs.vh"

    wire [143:0] host_job_syndrome;

    // COMMITTED CHECK COUNT
    // A commit needs the input side idle and leaves 1 to 144 checks, and ENABLE can only be set
    // after one, so the count is held while a packet is received or a job waits. Proofs read no
    // assumptions from this file, so these rules are written as logic.
    wire       cfg_enable;
    reg  [7:0] cfg_rows;
    wire       cfg_rows_hold = host_input_receiving || host_input_full ||
                               (s_axis_synd_tvalid && s_axis_synd_tready);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_rows <= 8'd0;
        end else if (!cfg_rows_hold && (cfg_rows_next >= 8'd1) &&
                     (cfg_rows_next <= AJK_MAX_ROWS[7:0])) begin
            cfg_rows <= cfg_rows_next;
        end
    end

    assign cfg_enable = cfg_enable_next && (cfg_rows != 8'd0);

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

endmodule
