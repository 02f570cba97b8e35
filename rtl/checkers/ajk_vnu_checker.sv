// Assertions bound into the variable unit.

module ajk_vnu_checker #(
    parameter integer LANES      = 121,
    parameter integer PLANES     = 6,
    parameter integer POST_WORDS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [               79:0] cfg_prior,
    input logic [                3:0] cfg_block_cols,
    input logic                       cfg_fold2,
    input logic [                6:0] cfg_lane_count,
    input logic                       cfg_layered,
    input logic                       seq_rd_valid,
    input logic [                2:0] seq_rd_post_word,
    input logic [       LANES*17-1:0] vnu_rd_post,
    input logic                       cnu_em_valid,
    input logic [                2:0] cnu_em_post_word,
    input logic                       clu_em_valid,
    input logic [                2:0] clu_em_post_word,
    input logic [         PLANES-1:0] clu_em_plane_en,
    input logic                       seq_job_start,
    input logic                       seq_flood_swap,
    input logic                       seq_layer_end,
    input logic                       seq_snapshot,
    input logic                       vnu_valid_em,
    input logic [         PLANES-1:0] vnu_plane_en_em,
    input logic [PLANES*LANES*10-1:0] vnu_new_em,
    input logic [PLANES*LANES*10-1:0] vnu_old_em,
    input logic [       PLANES*6-1:0] vnu_weight_em,
    input logic                       vnu_start_apply,
    input logic                       vnu_swap_apply,
    input logic                       vnu_layer_end_apply,
    input logic                       vnu_valid_damp,
    input logic                       vnu_valid_weight,
    input logic                       vnu_valid_sum,
    input logic                       vnu_valid_shift,
    input logic                       vnu_last_shift,
    input logic [                2:0] vnu_word_shift,
    input logic [     POST_WORDS-1:0] vnu_word_used,
    input logic [     POST_WORDS-1:0] vnu_owner,
    input logic [   2*POST_WORDS-1:0] vnu_write_shift,
    input logic                       vnu_read_from_lambda,
    input logic                       vnu_read_from_array1,
    input logic [       LANES*17-1:0] vnu_base_acc,
    input logic                       vnu_sum_valid,
    input logic [       LANES*13-1:0] vnu_sum_delta,
    input logic [       LANES*13-1:0] msg_sh_delta,
    input logic                       vnu_acc_last,
    input logic [     8*LANES*17-1:0] vnu_post,
    input logic                       vnu_idle
);

    localparam integer WORDS = POST_WORDS;
    localparam integer POST_W = 17;
    localparam integer DELTA_W = 13;
    localparam integer WORD_W = LANES * POST_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // POSTERIOR OVERFLOW
    logic [LANES-1:0] overflow;

    always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
            logic signed [17:0] base;
            logic signed [17:0] delta;
            logic signed [17:0] sum;
            base = 18'($signed(vnu_base_acc[lane*POST_W+:POST_W]));
            delta = 18'($signed(msg_sh_delta[lane*DELTA_W+:DELTA_W]));
            sum = base + delta;
            overflow[lane] = (sum > 18'sd65535) || (sum < -18'sd65536);
        end
    end

    a_no_overflow :
    assert property (vnu_valid_shift |-> (overflow == '0));

    // CONTROL KNOWN
    a_control_known :
    assert property (!$isunknown(
        {
            seq_rd_valid,
            cnu_em_valid,
            clu_em_valid,
            seq_job_start,
            seq_flood_swap,
            seq_layer_end,
            seq_snapshot
        }
    ));

    a_plane_en_known :
    assert property (clu_em_valid |-> !$isunknown(clu_em_plane_en));

    // EMIT SOURCES
    a_one_emit_source :
    assert property (!(cnu_em_valid && clu_em_valid));

    // Every type is a layer of its own, so a layered beat carries engine 0 only.
    a_layered_engine_zero :
    assert property ((clu_em_valid && cfg_layered) |-> ((clu_em_plane_en >> 2) == '0));

    // PLANE SUM
    // A plane without a message may carry unknown values, but the sum of a
    // beat whose enabled planes are known must be known.
    logic em_known;

    always_comb begin
        em_known = !$isunknown(vnu_plane_en_em);
        for (int plane = 0; plane < PLANES; plane++) begin
            if (vnu_plane_en_em[plane] && $isunknown(
                    {vnu_new_em[plane*LANES*10+:LANES*10], vnu_old_em[plane*LANES*10+:LANES*10],
                            vnu_weight_em[plane*6+:6]}
                )) begin
                em_known = 1'b0;
            end
        end
    end

    a_sum_known :
    assert property ((vnu_valid_em && em_known) |-> ##3 (vnu_sum_valid && !$isunknown(
        vnu_sum_delta
    )));

    // WRITE PATH TIMING
    a_write_timing :
    assert property (vnu_valid_em |=> vnu_valid_damp);

    a_sum_timing :
    assert property (vnu_valid_em |-> ##3 vnu_sum_valid);

    a_acc_timing :
    assert property (vnu_valid_em |-> ##4 vnu_valid_shift);

    // ACCUMULATION
    a_word_used :
    assert property (vnu_valid_shift |-> (32'(vnu_word_shift) < WORDS) && vnu_word_used[vnu_word_shift]);

    // The base of a beat is read one cycle before its accumulation, and both
    // must see the same owners and touched bits.
    a_no_pulse_on_accumulation :
    assert property ((vnu_valid_sum || vnu_valid_shift) |->
                     !(seq_job_start || seq_flood_swap || seq_layer_end ||
                       vnu_start_apply || vnu_swap_apply || vnu_layer_end_apply));

    a_pulses_apart :
    assert property ((vnu_start_apply || vnu_swap_apply || vnu_layer_end_apply) |->
                     !(seq_job_start || seq_flood_swap || seq_layer_end));

    a_one_pulse :
    assert property ($onehot0({seq_job_start, seq_flood_swap, seq_layer_end}));

    a_swap_in_flooding :
    assert property (seq_flood_swap |-> !cfg_layered);

    a_layer_end_in_layered :
    assert property (seq_layer_end |-> cfg_layered);

    // OWNERSHIP MODEL
    // Posteriors as the schedule defines them, built from the pulses, the
    // emit beats and the accumulation time T + 4 alone.
    logic [WORDS*WORD_W-1:0] lambda;

    always_comb begin
        for (int word = 0; word < WORDS; word++) begin
            int column;
            column = cfg_fold2 ? word / 2 : word;
            for (int lane = 0; lane < LANES; lane++) begin
                lambda[(word*LANES+lane)*POST_W+:POST_W] =
                    (column < cfg_block_cols && lane < cfg_lane_count) ?
                    POST_W'($signed(cfg_prior[column*10+:10])) : '0;
            end
        end
    end

    logic [             3:0]      emit_valid_q;
    logic [             3:0][2:0] emit_word_q;
    logic                         model_live;
    logic [       WORDS-1:0]      model_owner;
    logic [       WORDS-1:0]      model_owner_q;
    logic [       WORDS-1:0]      model_touched;
    logic [       WORDS-1:0]      model_fresh;
    logic [WORDS*WORD_W-1:0]      model_current;
    logic [WORDS*WORD_W-1:0]      model_next;
    logic                         emit_valid;
    logic [             2:0]      emit_word;
    logic                         model_acc;
    logic [             2:0]      model_acc_word;

    assign emit_valid     = cnu_em_valid || clu_em_valid;
    assign emit_word      = clu_em_valid ? clu_em_post_word : cnu_em_post_word;
    assign model_acc      = emit_valid_q[3];
    assign model_acc_word = emit_word_q[3];

    // State after the pulses of this cycle, as a read in this cycle sees it
    logic [       WORDS-1:0] view_owner;
    logic [       WORDS-1:0] view_fresh;
    logic [WORDS*WORD_W-1:0] view_current;

    always_comb begin
        view_owner   = model_owner;
        view_fresh   = model_fresh;
        view_current = model_current;
        for (int word = 0; word < WORDS; word++) begin
            if (seq_job_start) begin
                view_owner[word] = 1'b0;
                view_fresh[word] = 1'b1;
                view_current[word*WORD_W+:WORD_W] = lambda[word*WORD_W+:WORD_W];
            end else if (seq_flood_swap) begin
                view_owner[word] = !model_owner[word];
                view_fresh[word] = !model_touched[word];
                view_current[word*WORD_W+:WORD_W] = model_touched[word] ?
                    model_next[word*WORD_W+:WORD_W] : lambda[word*WORD_W+:WORD_W];
            end else if (seq_layer_end && model_touched[word]) begin
                view_owner[word] = !model_owner[word];
                view_fresh[word] = 1'b0;
                view_current[word*WORD_W+:WORD_W] = model_next[word*WORD_W+:WORD_W];
            end
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            emit_valid_q  <= '0;
            model_live    <= 1'b0;
            model_owner   <= '0;
            model_owner_q <= '0;
            model_touched <= '0;
            model_fresh   <= '0;
        end else begin
            emit_valid_q  <= {emit_valid_q[2:0], emit_valid};
            model_owner_q <= model_owner;
            model_owner   <= view_owner;
            model_fresh   <= view_fresh;
            if (seq_job_start) model_live <= 1'b1;
            if (seq_job_start || seq_flood_swap || seq_layer_end) begin
                model_touched <= '0;
            end else if (model_acc && 32'(model_acc_word) < WORDS) begin
                model_touched[model_acc_word] <= 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        logic [WORD_W-1:0] base;
        logic [WORD_W-1:0] total;
        emit_word_q   <= {emit_word_q[2:0], emit_word};
        model_current <= view_current;
        if (model_acc && 32'(model_acc_word) < WORDS) begin
            base = model_touched[model_acc_word] ? model_next[model_acc_word*WORD_W+:WORD_W] :
                   cfg_layered ? model_current[model_acc_word*WORD_W+:WORD_W] :
                                 lambda[model_acc_word*WORD_W+:WORD_W];
            for (int lane = 0; lane < LANES; lane++) begin
                total[lane*POST_W+:POST_W] = base[lane*POST_W+:POST_W] +
                    POST_W'($signed(msg_sh_delta[lane*DELTA_W+:DELTA_W]));
            end
            model_next[model_acc_word*WORD_W+:WORD_W] <= total;
        end
    end

    wire read_checked = model_live && seq_rd_valid && (32'(seq_rd_post_word) < WORDS);
    logic [WORD_W-1:0] read_expect;

    always_comb begin
        read_expect = '0;
        for (int word = 0; word < WORDS; word++) begin
            if (32'(seq_rd_post_word) == word) read_expect = view_current[word*WORD_W+:WORD_W];
        end
    end

    // Layered: a read sees the owner array and never the one accumulating.
    a_layered_read_owner :
    assert property ((read_checked && cfg_layered) |->
                     (vnu_read_from_lambda ? view_fresh[seq_rd_post_word] :
                      vnu_read_from_array1 == view_owner[seq_rd_post_word]));

    // Flooding: a read sees the current array, or the prior of a word not
    // accumulated since the job start or in the iteration just ended.
    a_flooding_read_current :
    assert property ((read_checked && !cfg_layered) |->
                     (vnu_read_from_lambda ? view_fresh[seq_rd_post_word] :
                      vnu_read_from_array1 == view_owner[seq_rd_post_word]));

    // Accumulation writes the array that is not the owner.
    a_acc_other_array :
    assert property ((model_live && vnu_valid_shift) |->
                     ((vnu_write_shift & {model_owner, ~model_owner}) == '0));

    // Touched words flip their owner exactly once at a layer end, and the
    // rest keep it.
    a_owner_flip :
    assert property (model_live |-> (vnu_owner == model_owner_q));

    // Every accumulated beat reaches its word exactly once.
    a_read_value :
    assert property (read_checked |=> (vnu_rd_post == $past(read_expect)));

    a_current_value :
    assert property ((model_live && !(seq_job_start || seq_flood_swap || seq_layer_end ||
                                      vnu_start_apply || vnu_swap_apply || vnu_layer_end_apply)) |->
                     (vnu_post[WORDS*WORD_W-1:0] == model_current));

    // DRAIN FLAG
    a_acc_last_flagged :
    assert property (vnu_acc_last |-> $past(vnu_valid_shift && vnu_last_shift));

    a_acc_last_follows :
    assert property ((vnu_valid_shift && vnu_last_shift) |=> vnu_acc_last);

    // IDLE
    a_idle_empty :
    assert property (vnu_idle |-> !(vnu_valid_damp || vnu_valid_weight || vnu_valid_sum || vnu_valid_shift));

endmodule

bind ajk_vnu ajk_vnu_checker #(
    .LANES     (LANES),
    .PLANES    (PLANES),
    .POST_WORDS(POST_WORDS)
) u_vnu_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_prior           (cfg_prior),
    .cfg_block_cols      (cfg_block_cols),
    .cfg_fold2           (cfg_fold2),
    .cfg_lane_count      (cfg_lane_count),
    .cfg_layered         (cfg_layered),
    .seq_rd_valid        (seq_rd_valid),
    .seq_rd_post_word    (seq_rd_post_word),
    .vnu_rd_post         (vnu_rd_post),
    .cnu_em_valid        (cnu_em_valid),
    .cnu_em_post_word    (cnu_em_post_word),
    .clu_em_valid        (clu_em_valid),
    .clu_em_post_word    (clu_em_post_word),
    .clu_em_plane_en     (clu_em_plane_en),
    .seq_job_start       (seq_job_start),
    .seq_flood_swap      (seq_flood_swap),
    .seq_layer_end       (seq_layer_end),
    .seq_snapshot        (seq_snapshot),
    .vnu_valid_em        (vnu_valid_em),
    .vnu_plane_en_em     (vnu_plane_en_em),
    .vnu_new_em          (vnu_new_em),
    .vnu_old_em          (vnu_old_em),
    .vnu_weight_em       (vnu_weight_em),
    .vnu_start_apply     (vnu_start_apply),
    .vnu_swap_apply      (vnu_swap_apply),
    .vnu_layer_end_apply (vnu_layer_end_apply),
    .vnu_valid_damp      (vnu_valid_damp),
    .vnu_valid_weight    (vnu_valid_weight),
    .vnu_valid_sum       (vnu_valid_sum),
    .vnu_valid_shift     (vnu_valid_shift),
    .vnu_last_shift      (vnu_last_shift),
    .vnu_word_shift      (vnu_word_shift),
    .vnu_word_used       (vnu_word_used),
    .vnu_owner           (vnu_owner),
    .vnu_write_shift     (vnu_write_shift),
    .vnu_read_from_lambda(vnu_read_from_lambda),
    .vnu_read_from_array1(vnu_read_from_array1),
    .vnu_base_acc        (vnu_base_acc),
    .vnu_sum_valid       (vnu_sum_valid),
    .vnu_sum_delta       (vnu_sum_delta),
    .msg_sh_delta        (msg_sh_delta),
    .vnu_acc_last        (vnu_acc_last),
    .vnu_post            (vnu_post),
    .vnu_idle            (vnu_idle)
);
