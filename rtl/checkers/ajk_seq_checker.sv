// Assertions on job hand-over, beat order and spacing, drains, checks and abort of the sequencer.

module ajk_seq_checker #(
    parameter int LANES              = 121,
    parameter int CLUSTER_ENABLE     = 1,
    parameter int SOFT_OUTPUT_ENABLE = 1,
    parameter int CLU_ENGINES        = 3
) (
    input logic               clk,
    input logic               rst_n,

    input logic [7:0]         cfg_iter_cap,
    input logic               cfg_layered,
    input logic               cfg_fold2,
    input logic [3:0]         cfg_row_plain,
    input logic [16*CLU_ENGINES-1:0] cfg_cpass_engine_en,

    input logic               host_job_valid,
    input logic [7:0]         host_job_tag,
    input logic [1:0]         host_job_error,
    input logic               seq_job_take,
    input logic               seq_busy,
    input logic               host_abort_valid,
    input logic [7:0]         host_abort_tag,

    input logic               seq_rd_valid,
    input logic               seq_rd_first_iter,
    input logic [CLU_ENGINES-1:0] seq_rd_engine_en,
    input logic [CLU_ENGINES*8-1:0] seq_rd_entry,
    input logic [35:0]        seq_rd_tag,
    input logic               seq_bank,

    input logic               seq_job_start,
    input logic               seq_flood_swap,
    input logic               seq_layer_end,
    input logic               seq_snapshot,
    input logic               vnu_acc_last,

    input logic               seq_chk_start,
    input logic               out_chk_done,
    input logic [8:0]         out_chk_resid,
    input logic               seq_done_valid,
    input logic [7:0]         seq_done_tag,
    input logic [7:0]         seq_done_iter,
    input logic               seq_done_aborted,
    input logic [1:0]         seq_done_error,
    input logic               out_done_ready,
    input logic               out_idle,

    input logic               msg_idle,
    input logic               cnu_idle,
    input logic               clu_idle,
    input logic               vnu_idle
);

`include "ajk_defs.vh"

    // BEAT FIELDS
    logic [1:0]            kind;
    logic [AJK_SLOT_W-1:0] slot;
    logic                  first;
    logic                  last;
    logic                  pass_last;
    logic [AJK_CPASS_W-1:0] cpass;
    logic                  side;
    logic                  word;

    assign kind      = seq_rd_tag[AJK_TAG_KIND_LSB+:2];
    assign slot      = seq_rd_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W];
    assign first     = seq_rd_tag[AJK_TAG_FIRST];
    assign last      = seq_rd_tag[AJK_TAG_LAST];
    assign pass_last = seq_rd_tag[AJK_TAG_PASS_LAST];
    assign cpass     = seq_rd_tag[AJK_TAG_CPASS_LSB+:AJK_CPASS_W];
    assign side      = seq_rd_tag[AJK_TAG_SIDE];
    assign word      = seq_rd_tag[AJK_TAG_WORD];

    // CLUSTER PASS MODEL
    // A pass opens at its first collect beat (first slot of R1's first word) and
    // holds its pass index and engine mask until the next pass or plain row.
    logic                   cpass_open;
    logic [AJK_CPASS_W-1:0] cpass_held;
    logic [CLU_ENGINES-1:0] engine_en_held;
    logic                   cpass_start;
    logic [CLU_ENGINES-1:0] cpass_engines;

    assign cpass_start   = seq_rd_valid && kind == AJK_KIND_COLLECT && first && !side && !word;
    assign cpass_engines = cfg_cpass_engine_en[cpass*CLU_ENGINES+:CLU_ENGINES];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cpass_open     <= 1'b0;
            cpass_held     <= '0;
            engine_en_held <= '0;
        end else if (seq_job_take) begin
            cpass_open <= 1'b0;
        end else if (cpass_start) begin
            cpass_open     <= 1'b1;
            cpass_held     <= cpass;
            engine_en_held <= seq_rd_engine_en;
        end else if (seq_rd_valid && kind == AJK_KIND_PLAIN) begin
            cpass_open <= 1'b0;
        end
    end

    // PLAIN ENTRY MODEL
    // Plain rows run first in every iteration and own engine 0's entries in pass
    // order, 8S a row, because commit places the first cluster pass at (plain rows)·8S.
    logic [2:0]             plain_rows;
    logic [2:0]             plain_index;
    logic                   plain_row_end;
    logic [AJK_ENTRY_W-1:0] plain_entry;

    assign plain_rows    = 3'(cfg_row_plain[0]) + 3'(cfg_row_plain[1]) + 3'(cfg_row_plain[2]) +
                           3'(cfg_row_plain[3]);
    assign plain_row_end = seq_rd_valid && kind == AJK_KIND_PLAIN && last && (word == cfg_fold2);
    assign plain_entry   = cfg_fold2 ? {1'b0, plain_index, word, slot} : {2'b00, plain_index, slot};

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            plain_index <= '0;
        end else if (seq_job_take) begin
            plain_index <= '0;
        end else if (plain_row_end) begin
            plain_index <= (plain_index + 3'd1 == plain_rows) ? 3'd0 : plain_index + 3'd1;
        end
    end

    // JOB MODEL
    // Checks of a job come in estimate order, so the n-th check of a job is of x(n).
    logic       job_open;
    logic [7:0] job_tag;
    logic [1:0] job_error;
    logic [8:0] chk_count;
    logic       chk_busy;
    logic       abort_pending;
    logic       ended;
    logic [7:0] end_iter;
    logic       end_aborted;
    logic       end_now;
    logic       abort_taken;

    assign end_now     = out_chk_done && chk_busy &&
                         ((out_chk_resid == '0) || abort_pending ||
                          ({1'b0, cfg_iter_cap} == chk_count - 9'd1));
    assign abort_taken = host_abort_valid && job_open && seq_busy && (job_error == AJK_JOB_OK) &&
                         !ended && !end_now && (host_abort_tag == job_tag);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_open      <= 1'b0;
            job_tag       <= '0;
            job_error     <= '0;
            chk_count     <= '0;
            chk_busy      <= 1'b0;
            abort_pending <= 1'b0;
            ended         <= 1'b0;
            end_iter      <= '0;
            end_aborted   <= 1'b0;
        end else begin
            if (seq_job_take) begin
                job_open      <= 1'b1;
                job_tag       <= host_job_tag;
                job_error     <= host_job_error;
                chk_count     <= '0;
                abort_pending <= 1'b0;
                ended         <= (host_job_error != AJK_JOB_OK);
                end_iter      <= '0;
                end_aborted   <= 1'b0;
            end
            if (seq_done_valid) begin
                job_open <= 1'b0;
            end
            if (seq_chk_start) begin
                chk_busy  <= 1'b1;
                chk_count <= chk_count + 9'd1;
            end else if (out_chk_done) begin
                chk_busy <= 1'b0;
            end
            if (abort_taken) begin
                abort_pending <= 1'b1;
            end
            if (end_now) begin
                ended       <= 1'b1;
                end_iter    <= chk_count[7:0] - 8'd1;
                end_aborted <= abort_pending && (out_chk_resid != '0);
            end
        end
    end

    // ITERATION MODEL
    // Flooding counts swaps and layered counts iteration-end snapshots, so the
    // count is zero exactly while iteration 1 is issued.
    logic [8:0] iter_count;
    logic       prior_snap_seen;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            iter_count      <= '0;
            prior_snap_seen <= 1'b0;
        end else if (seq_job_take) begin
            iter_count      <= '0;
            prior_snap_seen <= 1'b0;
        end else begin
            if (seq_snapshot) begin
                prior_snap_seen <= 1'b1;
            end
            if (cfg_layered ? (seq_snapshot && prior_snap_seen) : seq_flood_swap) begin
                iter_count <= iter_count + 9'd1;
            end
        end
    end

    // DRAIN MODEL
    logic drain_wait;    // a drain-flagged beat is not yet accumulated
    logic acc_seen;      // its accumulation came and nothing has used it
    logic drained;

    assign drained = vnu_acc_last || (acc_seen && !drain_wait);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            drain_wait <= 1'b0;
            acc_seen   <= 1'b0;
        end else if (seq_job_take) begin
            drain_wait <= 1'b0;
            acc_seen   <= 1'b0;
        end else begin
            if (seq_rd_valid && pass_last) begin
                drain_wait <= 1'b1;
            end else if (vnu_acc_last) begin
                drain_wait <= 1'b0;
            end
            if (seq_flood_swap || seq_layer_end) begin
                acc_seen <= 1'b0;
            end else if (vnu_acc_last) begin
                acc_seen <= 1'b1;
            end
        end
    end

    // SPACING MODEL
    int unsigned cycle;
    int unsigned word_start;
    int unsigned prev_start;
    int unsigned prev_d;
    logic        prev_valid;
    int unsigned collect_last_at;
    logic        collect_seen;
    logic        emit_open;
    int unsigned cur_d;

    assign cur_d = 32'(slot) + 1;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cycle           <= 0;
            word_start      <= 0;
            prev_start      <= 0;
            prev_d          <= 0;
            prev_valid      <= 1'b0;
            collect_last_at <= 0;
            collect_seen    <= 1'b0;
            emit_open       <= 1'b0;
        end else begin
            cycle <= cycle + 1;
            if (seq_job_take) begin
                prev_valid   <= 1'b0;
                collect_seen <= 1'b0;
            end else if (seq_rd_valid) begin
                if (kind == AJK_KIND_PLAIN && first) begin
                    word_start <= cycle;
                end
                if (kind == AJK_KIND_PLAIN && last) begin
                    prev_start <= first ? cycle : word_start;
                    prev_d     <= cur_d;
                    prev_valid <= 1'b1;
                end
                if (kind == AJK_KIND_COLLECT) begin
                    collect_last_at <= cycle;
                    collect_seen    <= 1'b1;
                    emit_open       <= 1'b0;
                end
                if (kind == AJK_KIND_EMIT) begin
                    emit_open <= 1'b1;
                end
            end
        end
    end

    // Start of the word that ends with this LAST beat.
    int unsigned this_start;
    int unsigned spacing_min;

    assign this_start  = first ? cycle : word_start;
    assign spacing_min = (2 * prev_d > prev_d + cur_d) ? 2 * prev_d - cur_d : prev_d;

    // JOB HAND-OVER
    a_take_when_free: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take |-> host_job_valid && !seq_busy && !job_open && out_idle);

    a_busy_after_take: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take |=> seq_busy);

    a_busy_holds_job: assert property (@(posedge clk) disable iff (!rst_n)
        seq_busy == job_open);

    a_done_in_job: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid |-> job_open && ended && seq_done_tag == job_tag);

    a_done_then_free: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid |=> !seq_busy);

    a_done_when_drained: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid |-> out_done_ready && msg_idle && cnu_idle && clu_idle && vnu_idle &&
                           !seq_rd_valid);

    a_done_fields: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid |-> seq_done_error == job_error && seq_done_iter == end_iter &&
                           seq_done_aborted == end_aborted);

    a_done_cap: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_error == AJK_JOB_OK |-> seq_done_iter <= cfg_iter_cap);

    a_error_not_decoded: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take && host_job_error != AJK_JOB_OK |=>
            !seq_job_start && !seq_snapshot && !seq_chk_start && !seq_rd_valid);

    // START AND CHECKS
    a_start_budget: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take && host_job_error == AJK_JOB_OK && !cfg_layered && cfg_iter_cap != 0 |->
            ##1 (seq_job_start && seq_snapshot) ##1 (seq_chk_start && seq_rd_valid && first));

    a_start_with_snapshot: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_start |-> seq_snapshot);

    a_snapshot_then_check: assert property (@(posedge clk) disable iff (!rst_n)
        seq_snapshot |=> seq_chk_start);

    a_check_after_snapshot: assert property (@(posedge clk) disable iff (!rst_n)
        seq_chk_start |-> $past(seq_snapshot));

    a_one_check: assert property (@(posedge clk) disable iff (!rst_n)
        seq_chk_start |-> !chk_busy);

    a_check_answered: assert property (@(posedge clk) disable iff (!rst_n)
        out_chk_done |-> chk_busy);

    a_no_work_when_free: assert property (@(posedge clk) disable iff (!rst_n)
        !seq_busy |-> !seq_rd_valid && !seq_job_start && !seq_flood_swap && !seq_layer_end &&
                      !seq_snapshot && !seq_chk_start && !seq_done_valid);

    // SCHEDULE
    a_swap_flooding: assert property (@(posedge clk) disable iff (!rst_n)
        seq_flood_swap |-> !cfg_layered && drained);

    a_layer_end_layered: assert property (@(posedge clk) disable iff (!rst_n)
        seq_layer_end |-> cfg_layered && drained);

    a_swap_with_snapshot: assert property (@(posedge clk) disable iff (!rst_n)
        seq_flood_swap |-> seq_snapshot);

    a_snapshot_cause: assert property (@(posedge clk) disable iff (!rst_n)
        seq_snapshot |-> seq_job_start || seq_flood_swap || (cfg_layered && seq_layer_end));

    a_acc_after_drain_flag: assert property (@(posedge clk) disable iff (!rst_n)
        vnu_acc_last |-> drain_wait);

    a_acc_used_layered: assert property (@(posedge clk) disable iff (!rst_n)
        vnu_acc_last && cfg_layered && !ended && !end_now |-> seq_layer_end);

    a_acc_used_flooding: assert property (@(posedge clk) disable iff (!rst_n)
        vnu_acc_last && !cfg_layered && !ended && !end_now |-> seq_flood_swap || chk_busy);

    a_no_beat_in_drain: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid |-> !drain_wait);

    a_no_work_after_end: assert property (@(posedge clk) disable iff (!rst_n)
        ended |-> !seq_flood_swap && !seq_layer_end && !seq_snapshot && !seq_chk_start &&
                  !(seq_rd_valid && first));

    a_first_iter_flag: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid |-> seq_rd_first_iter == (iter_count == 0));

    a_bank_stable: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && $past(seq_rd_valid) |-> $stable(seq_bank));

    a_iter_within_cap: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid |-> iter_count < {1'b0, cfg_iter_cap});

    a_no_cluster_beats: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && CLUSTER_ENABLE == 0 |-> kind == AJK_KIND_PLAIN);

    // ENGINES
    a_plain_engine0: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_PLAIN |->
            seq_rd_engine_en == CLU_ENGINES'(1) && cpass == '0);

    a_plain_entry: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_PLAIN |-> seq_rd_entry[AJK_ENTRY_W-1:0] == plain_entry);

    a_cpass_engines_enabled: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind != AJK_KIND_PLAIN |->
            (seq_rd_engine_en & ~cpass_engines) == '0 && seq_rd_engine_en[0]);

    a_cpass_steady: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind != AJK_KIND_PLAIN && !cpass_start |->
            cpass_open && cpass == cpass_held && seq_rd_engine_en == engine_en_held);

    // SPACING
    a_plain_spacing: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_PLAIN && last && prev_valid |->
            this_start - prev_start >= spacing_min);

    a_emit_gap: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_EMIT && !emit_open |->
            collect_seen && cycle - collect_last_at >= AJK_CLU_EMIT_GAP);

    a_slot_order: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && !last |=>
            !seq_rd_valid || (seq_rd_tag[AJK_TAG_KIND_LSB+:2] == $past(kind) &&
             seq_rd_tag[AJK_TAG_SLOT_LSB+:AJK_SLOT_W] ==
                 ($past(kind) == AJK_KIND_EMIT ? $past(slot) - 3'd1 : $past(slot) + 3'd1)));

    a_plain_emit_clear: assert property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_EMIT && !emit_open && prev_valid |->
            cycle >= prev_start + 2 * prev_d);

    // ABORT
    a_abort_pending_ends: assert property (@(posedge clk) disable iff (!rst_n)
        out_chk_done && chk_busy && abort_pending |=> ended);

    a_aborted_decoded: assert property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_aborted |-> seq_done_error == AJK_JOB_OK);

    // COVERAGE
    c_end_aborted: cover property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_aborted);

    c_end_prior: cover property (@(posedge clk) disable iff (!rst_n)
        seq_done_valid && seq_done_error == AJK_JOB_OK && seq_done_iter == 0);

    c_swap_waits_check: cover property (@(posedge clk) disable iff (!rst_n)
        vnu_acc_last && !cfg_layered && !seq_flood_swap && chk_busy);

    c_end_drops_iteration: cover property (@(posedge clk) disable iff (!rst_n)
        end_now && !cfg_layered && !ended && drain_wait);

    c_emit_pass: cover property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_EMIT && pass_last);

    c_shared_pass: cover property (@(posedge clk) disable iff (!rst_n)
        seq_rd_valid && kind == AJK_KIND_EMIT && $countones(seq_rd_engine_en) > 1);

endmodule

bind ajk_seq ajk_seq_checker #(
    .LANES             (LANES),
    .CLUSTER_ENABLE    (CLUSTER_ENABLE),
    .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
    .CLU_ENGINES       (CLU_ENGINES)
) u_seq_checker (
    .*
);
