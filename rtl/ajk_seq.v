// Sequencer: job and iteration control, read-beat issue, early stop, abort and oscillation counts.

module ajk_seq #(
    parameter integer LANES              = 121,
    parameter integer CLUSTER_ENABLE     = 1,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CLU_ENGINES        = 3
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [                 3:0] cfg_lift_m,
    input wire                        cfg_fold2,
    input wire [                 6:0] cfg_lane_count,
    input wire [                 7:0] cfg_rows,
    input wire [                 7:0] cfg_iter_cap,
    input wire                        cfg_layered,
    input wire [             4*4-1:0] cfg_row_weight,
    input wire [                 3:0] cfg_row_plain,
    input wire [            32*3-1:0] cfg_slot_bcol,
    input wire [                31:0] cfg_slot_word_off,
    input wire [            32*7-1:0] cfg_slot_group_rot,
    input wire [            32*4-1:0] cfg_slot_lane_rot,
    input wire [                 4:0] cfg_cpass_count,
    input wire [            16*2-1:0] cfg_cpass_row1,
    input wire [            16*2-1:0] cfg_cpass_row2,
    input wire [  16*CLU_ENGINES-1:0] cfg_cpass_engine_en,
    input wire [16*CLU_ENGINES*8-1:0] cfg_cpass_entry,

    // HOST
    input  wire         host_job_valid,
    input  wire [  7:0] host_job_tag,
    input  wire [  1:0] host_job_error,
    input  wire [143:0] host_job_syndrome,
    output wire         seq_job_take,
    output wire         seq_busy,
    input  wire         host_abort_valid,
    input  wire [  7:0] host_abort_tag,

    // READ BEATS
    output wire                     seq_rd_valid,
    output wire [              2:0] seq_rd_post_word,
    output wire [CLU_ENGINES*8-1:0] seq_rd_entry,
    output wire [  CLU_ENGINES-1:0] seq_rd_engine_en,
    output wire [              6:0] seq_rd_group_rot,
    output wire [              3:0] seq_rd_lane_rot,
    output wire                     seq_rd_first_iter,
    output wire [             35:0] seq_rd_tag,
    output wire [        LANES-1:0] seq_rd_syndrome,
    output reg                      seq_bank,

    // VARIABLE UNIT
    output wire               seq_job_start,
    output wire               seq_flood_swap,
    output wire               seq_layer_end,
    output wire               seq_snapshot,
    input  wire               vnu_acc_last,
    input  wire [8*LANES-1:0] vnu_snap,

    // OUTPUT UNIT
    output reg  [  4*LANES-1:0] seq_syndrome,
    output wire                 seq_chk_start,
    input  wire                 out_chk_done,
    input  wire [          8:0] out_chk_resid,
    output wire                 seq_done_valid,
    output reg  [          7:0] seq_done_tag,
    output reg  [          7:0] seq_done_iter,
    output reg                  seq_done_aborted,
    output reg  [          1:0] seq_done_error,
    output wire [8*LANES*4-1:0] seq_osc_count,
    input  wire                 out_done_ready,
    input  wire                 out_idle,

    // DRAIN
    input wire msg_idle,
    input wire cnu_idle,
    input wire clu_idle,
    input wire vnu_idle
);

    `include "ajk_defs.vh"

    localparam integer ITER_W = AJK_ITER_W;

    // JOB STATES
    localparam [3:0] ST_IDLE = 4'd0;
    localparam [3:0] ST_START = 4'd1;  // load priors and snapshot them
    localparam [3:0] ST_PRIOR_CHK = 4'd2;
    localparam [3:0] ST_RUN = 4'd3;  // beats of an iteration or a layer in flight
    localparam [3:0] ST_HOLD = 4'd4;  // flooding, iteration drained, previous check busy
    localparam [3:0] ST_CHK = 4'd5;
    localparam [3:0] ST_WAIT_CHK = 4'd6;  // no iteration running, check busy
    localparam [3:0] ST_END = 4'd7;  // estimate fixed, drain and hand over

    reg [3:0] seq_state;
    reg seq_job_bad;  // packet error, not decoded
    reg [ITER_W-1:0] seq_iter_run;  // iteration issued last
    reg [ITER_W-1:0] seq_iter_end;  // iteration drained last
    reg seq_chk_busy;
    reg [ITER_W-1:0] seq_chk_iter;  // iteration of the estimate under check
    reg seq_chk_final;  // that iteration is the cap
    reg seq_abort_pending;

    // BEAT GENERATOR CONTROL
    wire seq_beat_busy;
    wire seq_beat_iter_done;
    wire seq_beat_load;
    reg seq_beat_go;
    wire seq_beat_stop;

    // EVENTS
    wire seq_flooding = !cfg_layered;
    wire seq_all_idle = !seq_beat_busy && msg_idle && cnu_idle && clu_idle && vnu_idle;
    wire seq_chk_pass = (out_chk_resid == {AJK_RESID_W{1'b0}});
    wire seq_chk_done = out_chk_done && seq_chk_busy;
    wire seq_chk_end = seq_chk_done && (seq_chk_pass || seq_chk_final || seq_abort_pending);
    wire seq_chk_continue = seq_chk_done && !seq_chk_end;
    wire seq_acc_last = vnu_acc_last && (seq_state == ST_RUN) && !seq_chk_end;
    wire seq_iter_more = (seq_iter_run < cfg_iter_cap);
    wire seq_cap_zero = (cfg_iter_cap == {ITER_W{1'b0}});

    // An iteration ends at the drain of its last group. In flooding it may have
    // to wait for the check of the previous estimate, because out holds one
    // estimate under check at a time.
    wire seq_layer_next = seq_acc_last && !seq_flooding && !seq_beat_iter_done;
    wire seq_iter_drained = seq_acc_last && (seq_flooding || seq_beat_iter_done);
    wire seq_swap_now     = seq_flooding && ((seq_iter_drained && (!seq_chk_busy || seq_chk_continue)) ||
                                     ((seq_state == ST_HOLD) && seq_chk_continue));
    wire seq_snap_now = seq_flooding ? seq_swap_now : seq_iter_drained;

    // The next job waits for the packing of the previous one, which still reads the
    // posteriors and the last checked estimate.
    assign seq_job_take   = host_job_valid && (seq_state == ST_IDLE) && out_idle;
    assign seq_busy       = (seq_state != ST_IDLE);
    assign seq_job_start  = (seq_state == ST_START);
    assign seq_flood_swap = seq_swap_now;
    assign seq_layer_end  = seq_acc_last && !seq_flooding;
    assign seq_snapshot   = (seq_state == ST_START) || seq_snap_now;
    assign seq_chk_start  = (seq_state == ST_PRIOR_CHK) || (seq_state == ST_CHK);
    assign seq_done_valid = (seq_state == ST_END) && seq_all_idle && out_done_ready;
    assign seq_beat_load  = seq_job_take && (host_job_error == AJK_JOB_OK);
    assign seq_beat_stop  = (seq_state == ST_END) || seq_chk_end;

    // JOB CONTROL
    // The next group is released in the cycle of the swap or layer end, so its
    // first beat reads the new posteriors one cycle later. The snapshot is taken
    // in that same cycle, because the variable unit shows a snapshot the arrays
    // as they are after a job start, swap or layer end of the same cycle.
    always @(*) begin
        case (seq_state)
            ST_START:    seq_beat_go = seq_flooding && !seq_cap_zero;
            ST_RUN:      seq_beat_go = seq_layer_next || (seq_swap_now && seq_iter_more);
            ST_HOLD:     seq_beat_go = seq_swap_now && seq_iter_more;
            ST_WAIT_CHK: seq_beat_go = seq_chk_continue;
            default:     seq_beat_go = 1'b0;
        endcase
    end

    wire seq_iter_go = seq_beat_go && seq_beat_iter_done;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_state <= ST_IDLE;
        end else begin
            case (seq_state)
                ST_IDLE: begin
                    if (seq_job_take) begin
                        seq_state <= (host_job_error == AJK_JOB_OK) ? ST_START : ST_END;
                    end
                end
                ST_START: begin
                    seq_state <= ST_PRIOR_CHK;
                end
                ST_PRIOR_CHK: begin
                    seq_state <= (seq_flooding && !seq_cap_zero) ? ST_RUN : ST_WAIT_CHK;
                end
                ST_RUN: begin
                    if (seq_chk_end) begin
                        seq_state <= ST_END;
                    end else if (seq_iter_drained) begin
                        seq_state <= seq_snap_now ? ST_CHK : ST_HOLD;
                    end
                end
                ST_HOLD: begin
                    if (seq_chk_end) begin
                        seq_state <= ST_END;
                    end else if (seq_chk_continue) begin
                        seq_state <= ST_CHK;
                    end
                end
                ST_CHK: begin
                    seq_state <= (seq_iter_run != seq_iter_end) ? ST_RUN : ST_WAIT_CHK;
                end
                ST_WAIT_CHK: begin
                    if (seq_chk_end) begin
                        seq_state <= ST_END;
                    end else if (seq_chk_continue) begin
                        seq_state <= ST_RUN;
                    end
                end
                ST_END: begin
                    if (seq_done_valid) begin
                        seq_state <= ST_IDLE;
                    end
                end
                default: begin
                    seq_state <= ST_IDLE;
                end
            endcase
        end
    end

    // ITERATIONS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_iter_run <= {ITER_W{1'b0}};
            seq_iter_end <= {ITER_W{1'b0}};
            seq_bank     <= 1'b0;
        end else if (seq_job_take) begin
            seq_iter_run <= {ITER_W{1'b0}};
            seq_iter_end <= {ITER_W{1'b0}};
            seq_bank     <= 1'b0;
        end else begin
            if (seq_iter_go) begin
                seq_iter_run <= seq_iter_run + 1'b1;
                seq_bank     <= !seq_bank;
            end
            if (seq_iter_drained) begin
                seq_iter_end <= seq_iter_run;
            end
        end
    end

    // CHECKS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_chk_busy  <= 1'b0;
            seq_chk_iter  <= {ITER_W{1'b0}};
            seq_chk_final <= 1'b0;
        end else if (seq_state == ST_PRIOR_CHK) begin
            seq_chk_busy  <= 1'b1;
            seq_chk_iter  <= {ITER_W{1'b0}};
            seq_chk_final <= seq_cap_zero;
        end else if (seq_state == ST_CHK) begin
            seq_chk_busy  <= 1'b1;
            seq_chk_iter  <= seq_iter_end;
            seq_chk_final <= (seq_iter_end == cfg_iter_cap);
        end else if (out_chk_done) begin
            seq_chk_busy <= 1'b0;
        end
    end

    // ABORT
    // A request counts only for a check that completes in a later cycle, and
    // only while the job's final check is still to come.
    wire seq_abort_take = host_abort_valid && seq_busy && !seq_job_bad &&
                      (seq_state != ST_END) && !seq_chk_end && (host_abort_tag == seq_done_tag);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_abort_pending <= 1'b0;
        end else if (seq_job_take || seq_done_valid) begin
            seq_abort_pending <= 1'b0;
        end else if (seq_abort_take) begin
            seq_abort_pending <= 1'b1;
        end
    end

    // JOB RECORD
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seq_job_bad      <= 1'b0;
            seq_done_tag     <= 8'd0;
            seq_done_iter    <= 8'd0;
            seq_done_aborted <= 1'b0;
            seq_done_error   <= 2'd0;
        end else if (seq_job_take) begin
            seq_job_bad      <= (host_job_error != AJK_JOB_OK);
            seq_done_tag     <= host_job_tag;
            seq_done_iter    <= 8'd0;
            seq_done_aborted <= 1'b0;
            seq_done_error   <= host_job_error;
        end else if (seq_chk_end) begin
            seq_done_iter    <= seq_chk_iter;
            seq_done_aborted <= seq_abort_pending && !seq_chk_pass;
        end
    end

    // SYNDROME
    wire [4*LANES-1:0] seq_unpack_words;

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

    // READ BEATS
    ajk_seq_beat #(
        .LANES         (LANES),
        .CLUSTER_ENABLE(CLUSTER_ENABLE),
        .CLU_ENGINES   (CLU_ENGINES)
    ) u_beat (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_fold2          (cfg_fold2),
        .cfg_lane_count     (cfg_lane_count),
        .cfg_lift_m         (cfg_lift_m),
        .cfg_layered        (cfg_layered),
        .cfg_row_weight     (cfg_row_weight),
        .cfg_row_plain      (cfg_row_plain),
        .cfg_slot_bcol      (cfg_slot_bcol),
        .cfg_slot_word_off  (cfg_slot_word_off),
        .cfg_slot_group_rot (cfg_slot_group_rot),
        .cfg_slot_lane_rot  (cfg_slot_lane_rot),
        .cfg_cpass_count    (cfg_cpass_count),
        .cfg_cpass_row1     (cfg_cpass_row1),
        .cfg_cpass_row2     (cfg_cpass_row2),
        .cfg_cpass_engine_en(cfg_cpass_engine_en),
        .cfg_cpass_entry    (cfg_cpass_entry),
        .seq_beat_load      (seq_beat_load),
        .seq_beat_go        (seq_beat_go),
        .seq_beat_stop      (seq_beat_stop),
        .seq_beat_busy      (seq_beat_busy),
        .seq_beat_iter_done (seq_beat_iter_done),
        .seq_syndrome       (seq_syndrome),
        .seq_rd_valid       (seq_rd_valid),
        .seq_rd_post_word   (seq_rd_post_word),
        .seq_rd_entry       (seq_rd_entry),
        .seq_rd_engine_en   (seq_rd_engine_en),
        .seq_rd_group_rot   (seq_rd_group_rot),
        .seq_rd_lane_rot    (seq_rd_lane_rot),
        .seq_rd_first_iter  (seq_rd_first_iter),
        .seq_rd_tag         (seq_rd_tag),
        .seq_rd_syndrome    (seq_rd_syndrome)
    );

    // OSCILLATION COUNTS
    generate
        if (SOFT_OUTPUT_ENABLE != 0) begin : g_osc
            reg seq_osc_snap_valid;
            reg seq_osc_snap_prior;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    seq_osc_snap_valid <= 1'b0;
                    seq_osc_snap_prior <= 1'b0;
                end else begin
                    seq_osc_snap_valid <= seq_snapshot;
                    seq_osc_snap_prior <= (seq_state == ST_START);
                end
            end

            ajk_seq_osc #(
                .LANES(LANES)
            ) u_osc (
                .clk               (clk),
                .rst_n             (rst_n),
                .seq_osc_clear     (seq_job_start),
                .seq_osc_snap_valid(seq_osc_snap_valid),
                .seq_osc_snap_prior(seq_osc_snap_prior),
                .vnu_snap          (vnu_snap),
                .seq_osc_count     (seq_osc_count)
            );
        end else begin : g_no_osc
            wire unused_snap = ^vnu_snap;

            assign seq_osc_count = {(8 * LANES * AJK_OSC_W) {1'b0}};
        end
    endgenerate

endmodule
