// Syndrome input unit and check-word unpack, seen from the sequencer as in the top.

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
    output wire [        7:0] seq_job_tag,
    output wire [        1:0] seq_job_error,
    output wire [4*LANES-1:0] seq_job_words,
    output wire               host_input_receiving,
    output wire               host_input_full
);

    `include "ajk_defs.vh"

    // PROOF START
    // This register's initial value holds reset in the first cycle, which makes every run start
    // from reset. rst_n stays free for later resets.
    reg  formal_started = 1'b0;
    wire core_rst_n = rst_n && formal_started;

    always @(posedge clk) begin
        formal_started <= 1'b1;
    end

    // COMMITTED CHECK COUNT
    // A commit runs only while ENABLE is low and the input side is idle, and ENABLE is set only
    // by a commit that leaves 1 to 144 checks. The count is therefore held while a packet is
    // received or a job waits, and no packet starts with a count outside that range. These rules
    // are written as logic because the proofs read no assumptions from this file.
    reg [7:0] cfg_rows;
    wire       cfg_rows_hold = host_input_receiving || host_input_full ||
                               (s_axis_synd_tvalid && s_axis_synd_tready);
    wire cfg_enable = cfg_enable_next && (cfg_rows >= 8'd1) && (cfg_rows <= AJK_MAX_ROWS[7:0]);

    always @(posedge clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
            cfg_rows <= 8'd0;
        end else if (!cfg_rows_hold) begin
            cfg_rows <= cfg_rows_next;
        end
    end

    // INPUT UNIT
    wire         host_job_valid;
    wire [  7:0] host_job_tag;
    wire [  1:0] host_job_error;
    wire [143:0] host_job_syndrome;

    ajk_host_input u_input (
        .clk                 (clk),
        .rst_n               (core_rst_n),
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

    // CHECK WORDS
    // The unpack sees the syndrome only in the cycle in which the sequencer takes the job. The
    // words registered then are unchanged, and the masked check bits (seq_unpack_checks_in) are
    // zero in every other cycle, so a proof can cut the design there.
    wire [4*LANES-1:0] seq_unpack_words;

    ajk_seq_unpack #(
        .LANES(LANES)
    ) u_unpack (
        .seq_unpack_syndrome(seq_job_take ? host_job_syndrome : 144'd0),
        .cfg_fold2          (cfg_fold2),
        .cfg_lane_count     (cfg_lane_count),
        .cfg_lift_m         (cfg_lift_m),
        .cfg_rows           (cfg_rows),
        .seq_unpack_words   (seq_unpack_words)
    );

    // JOB TAKE
    // The sequencer registers the tag, error code and check words only in the cycle in which it
    // takes a job, so they are compared in that cycle only.
    assign seq_job_take  = host_job_valid && seq_idle;
    assign seq_job_tag   = seq_job_take ? host_job_tag : 8'd0;
    assign seq_job_error = seq_job_take ? host_job_error : 2'd0;
    assign seq_job_words = seq_job_take ? seq_unpack_words : {(4 * LANES) {1'b0}};

endmodule
