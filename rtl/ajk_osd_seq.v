// Post-processor sequencer: pairs soft records with syndrome packets and starts one job at a time.

module ajk_osd_seq #(
    parameter integer MAX_ROWS    = 144,
    // Every unit takes the block's four size parameters, and this one needs
    // only the row count.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION AND FLUSH
    input wire cfg_enable,
    input wire cfg_force,
    input wire host_flush,
    input wire host_synd_receiving,
    input wire host_soft_receiving,

    // SYNDROME FIFO
    input  wire [         2:0] host_fifo_count,
    input  wire [        31:0] host_fifo_tag,
    input  wire [         7:0] host_fifo_error,
    input  wire [MAX_ROWS-1:0] host_fifo_syndrome,
    output wire                seq_fifo_pop,

    // ORDER BANKS
    input  wire [1:0] order_rec_count,
    input  wire       order_rec_valid,
    input  wire       order_rec_bank,
    input  wire [7:0] order_rec_tag,
    input  wire [1:0] order_rec_error,
    output wire       seq_rec_issue,
    output wire       seq_rec_release,
    input  wire       order_issue_valid,
    input  wire       order_issue_synd,

    // HARD DECISION CHECK
    input wire [2*MAX_ROWS-1:0] colgen_hx,
    input wire                  colgen_hx_busy,

    // CHAIN
    output wire seq_chain_clear,

    // OUTPUT UNIT
    output wire [MAX_ROWS-1:0] seq_syndrome,
    output wire                seq_out_valid,
    output wire [         1:0] seq_out_kind,
    output wire [         7:0] seq_out_tag,
    output wire [         2:0] seq_out_error,
    input  wire                out_cmd_ready,
    input  wire                out_done,

    // STATE
    output wire       seq_busy,
    output wire       seq_job_held,
    output wire [1:0] seq_rec_waiting
);

    `include "ajk_osd_defs.vh"

    localparam integer TAG_W = AJK_OSD_TAG_W;
    localparam integer FIFO_DEPTH = AJK_OSD_FIFO_DEPTH;

    localparam [1:0] SEQ_PAIR = 2'd0;  // waiting for a record to pair
    localparam [1:0] SEQ_JOB = 2'd1;  // the paired syndrome is in the register
    localparam [1:0] SEQ_CMD = 2'd2;  // a command is offered to the output unit
    localparam [1:0] SEQ_RUN = 2'd3;  // a decode job holds the core

    localparam [1:0] ACT_POP = 2'd0;  // on acceptance, drop the oldest packet
    localparam [1:0] ACT_RELEASE = 2'd1;  // on acceptance, free the record's bank
    localparam [1:0] ACT_START = 2'd2;  // on acceptance, start the chain and the issue

    reg [1:0] seq_state_q;
    reg seq_busy_q;
    reg seq_paired_q;  // the oldest record's syndrome has left the FIFO
    reg seq_issuing_q;  // the oldest record is being issued
    reg seq_chain_clear_q;
    reg seq_rec_issue_q;
    reg [1:0] seq_synd_error_q;
    reg [1:0] seq_cmd_kind_q;
    reg [1:0] seq_cmd_action_q;
    reg [TAG_W-1:0] seq_cmd_tag_q;
    reg [AJK_OSD_ERR_W-1:0] seq_cmd_error_q;
    reg [MAX_ROWS-1:0] seq_syndrome_q;

    // PAIRING COMPARE
    reg [FIFO_DEPTH-1:0] seq_tag_match;
    integer entry;

    always @(*) begin
        for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
            seq_tag_match[entry] = (host_fifo_count > entry[2:0]) &&
                (host_fifo_tag[TAG_W*entry+:TAG_W] == order_rec_tag);
        end
    end

    // While disabled, a record also meets an empty FIFO, which retires it, unless a
    // packet is on its way in. A flush runs only while disabled.
    wire seq_fifo_held = (host_fifo_count != 3'd0);
    wire seq_pair_open = (seq_state_q == SEQ_PAIR) && !seq_busy_q && !seq_paired_q;
    wire seq_lone_record = !cfg_enable && !host_synd_receiving && !seq_fifo_held;
    wire seq_pair_now = seq_pair_open && order_rec_valid && (seq_fifo_held || seq_lone_record);
    wire seq_head_match = seq_tag_match[0];
    wire seq_later_match = |seq_tag_match[FIFO_DEPTH-1:1];

    // FLUSH
    // Once both inputs are closed and every record has been paired or retired, the
    // packets left are retired oldest first.
    wire seq_flush_retire = seq_pair_open && host_flush && !host_synd_receiving && !host_soft_receiving &&
        (order_rec_count == 2'd0) && seq_fifo_held;

    // HARD DECISION AGAINST THE SYNDROME
    // Both vectors are zero at and past the configured row count, so no row mask is applied.
    wire [MAX_ROWS-1:0] seq_bank_hx = order_rec_bank ? colgen_hx[MAX_ROWS+:MAX_ROWS] : colgen_hx[0+:MAX_ROWS];
    wire seq_hx_equal = (seq_bank_hx == seq_syndrome_q);

    // JOB KIND
    wire seq_synd_bad = (seq_synd_error_q != AJK_OSD_PKT_OK);
    wire seq_soft_bad = (order_rec_error != AJK_OSD_PKT_OK);
    wire seq_hx_wait = !seq_synd_bad && !seq_soft_bad && !cfg_force && colgen_hx_busy;

    wire [AJK_OSD_ERR_W-1:0] seq_synd_code = (seq_synd_error_q == AJK_OSD_PKT_SHORT) ? AJK_OSD_JOB_SYND_SHORT :
        AJK_OSD_JOB_SYND_LONG;
    wire [AJK_OSD_ERR_W-1:0] seq_soft_code = (order_rec_error == AJK_OSD_PKT_SHORT) ? AJK_OSD_JOB_SOFT_SHORT :
        AJK_OSD_JOB_SOFT_LONG;

    // Only the oldest packet's length error is used.
    wire unused_fifo_error = ^host_fifo_error[2*FIFO_DEPTH-1:2];

    // COMMAND HANDSHAKE
    wire seq_cmd_take = (seq_state_q == SEQ_CMD) && out_cmd_ready;
    wire seq_issue_done = seq_issuing_q && order_issue_valid && order_issue_synd;

    // A record stops counting as waiting once it is paired or is being retired, so
    // that the syndrome input refuses a packet for it while disabled. A record that
    // will meet an empty FIFO counts as retired already while its ranks settle, and
    // from its decision on, which needs no tag compare.
    wire seq_rec_dropping = (seq_state_q == SEQ_CMD) && (seq_cmd_action_q == ACT_RELEASE);
    wire seq_rec_lone = seq_pair_open && (order_rec_count != 2'd0) && seq_lone_record;
    wire seq_rec_decided = seq_paired_q || seq_rec_dropping || seq_rec_lone;

    // CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_state_q       <= SEQ_PAIR;
            seq_busy_q        <= 1'b0;
            seq_paired_q      <= 1'b0;
            seq_issuing_q     <= 1'b0;
            seq_chain_clear_q <= 1'b0;
            seq_rec_issue_q   <= 1'b0;
            seq_synd_error_q  <= AJK_OSD_PKT_OK;
            seq_cmd_kind_q    <= AJK_OSD_CMD_ERROR;
            seq_cmd_action_q  <= ACT_POP;
            seq_cmd_tag_q     <= {TAG_W{1'b0}};
            seq_cmd_error_q   <= AJK_OSD_JOB_OK;
        end else begin
            seq_chain_clear_q <= 1'b0;
            seq_rec_issue_q   <= 1'b0;

            case (seq_state_q)
                SEQ_PAIR: begin
                    if (seq_flush_retire) begin
                        seq_state_q      <= SEQ_CMD;
                        seq_cmd_kind_q   <= AJK_OSD_CMD_ERROR;
                        seq_cmd_action_q <= ACT_POP;
                        seq_cmd_tag_q    <= host_fifo_tag[0+:TAG_W];
                        seq_cmd_error_q  <= AJK_OSD_JOB_UNPAIRED_SYND;
                    end else if (seq_pair_now) begin
                        if (seq_head_match) begin
                            seq_state_q      <= SEQ_JOB;
                            seq_paired_q     <= 1'b1;
                            seq_synd_error_q <= host_fifo_error[1:0];
                        end else if (seq_later_match) begin
                            seq_state_q      <= SEQ_CMD;
                            seq_cmd_kind_q   <= AJK_OSD_CMD_ERROR;
                            seq_cmd_action_q <= ACT_POP;
                            seq_cmd_tag_q    <= host_fifo_tag[0+:TAG_W];
                            seq_cmd_error_q  <= AJK_OSD_JOB_UNPAIRED_SYND;
                        end else begin
                            seq_state_q      <= SEQ_CMD;
                            seq_cmd_kind_q   <= AJK_OSD_CMD_ERROR;
                            seq_cmd_action_q <= ACT_RELEASE;
                            seq_cmd_tag_q    <= order_rec_tag;
                            seq_cmd_error_q  <= AJK_OSD_JOB_UNPAIRED_SOFT;
                        end
                    end
                end

                SEQ_JOB: begin
                    seq_cmd_tag_q <= order_rec_tag;
                    if (!seq_hx_wait) seq_state_q <= SEQ_CMD;
                    if (seq_synd_bad) begin
                        seq_cmd_kind_q   <= AJK_OSD_CMD_ERROR;
                        seq_cmd_action_q <= ACT_RELEASE;
                        seq_cmd_error_q  <= seq_synd_code;
                    end else if (seq_soft_bad) begin
                        seq_cmd_kind_q   <= AJK_OSD_CMD_ERROR;
                        seq_cmd_action_q <= ACT_RELEASE;
                        seq_cmd_error_q  <= seq_soft_code;
                    end else if (!cfg_force && seq_hx_equal) begin
                        seq_cmd_kind_q   <= AJK_OSD_CMD_BYPASS;
                        seq_cmd_action_q <= ACT_RELEASE;
                        seq_cmd_error_q  <= AJK_OSD_JOB_OK;
                    end else begin
                        seq_cmd_kind_q   <= AJK_OSD_CMD_DECODE;
                        seq_cmd_action_q <= ACT_START;
                        seq_cmd_error_q  <= AJK_OSD_JOB_OK;
                    end
                end

                SEQ_CMD: begin
                    if (out_cmd_ready) begin
                        case (seq_cmd_action_q)
                            ACT_START: begin
                                seq_state_q       <= SEQ_RUN;
                                seq_busy_q        <= 1'b1;
                                seq_issuing_q     <= 1'b1;
                                seq_chain_clear_q <= 1'b1;
                                seq_rec_issue_q   <= 1'b1;
                            end
                            ACT_RELEASE: begin
                                seq_state_q  <= SEQ_PAIR;
                                seq_paired_q <= 1'b0;
                            end
                            default: seq_state_q <= SEQ_PAIR;
                        endcase
                    end
                end

                default: begin
                    if (out_done) begin
                        seq_state_q <= SEQ_PAIR;
                        seq_busy_q  <= 1'b0;
                    end
                end
            endcase

            // The record is released once its syndrome beat has been issued,
            // which is long before the job's result is done.
            if (seq_issue_done) begin
                seq_issuing_q <= 1'b0;
                seq_paired_q  <= 1'b0;
            end
        end
    end

    // JOB SYNDROME
    always @(posedge clk) begin
        if (seq_pair_now && seq_head_match) seq_syndrome_q <= host_fifo_syndrome;
    end

    assign seq_fifo_pop    = (seq_pair_now && seq_head_match) || (seq_cmd_take && (seq_cmd_action_q == ACT_POP));
    assign seq_rec_release = (seq_cmd_take && (seq_cmd_action_q == ACT_RELEASE)) || seq_issue_done;
    assign seq_rec_issue   = seq_rec_issue_q;
    assign seq_chain_clear = seq_chain_clear_q;
    assign seq_syndrome    = seq_syndrome_q;
    assign seq_out_valid   = (seq_state_q == SEQ_CMD);
    assign seq_out_kind    = seq_cmd_kind_q;
    assign seq_out_tag     = seq_cmd_tag_q;
    assign seq_out_error   = seq_cmd_error_q;
    assign seq_busy        = seq_busy_q;
    assign seq_job_held    = seq_paired_q;
    assign seq_rec_waiting = order_rec_count - {1'b0, seq_rec_decided};

endmodule
