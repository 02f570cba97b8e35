// Candidate sweep: keeps the non-pivot tags of a job, costs the candidates and holds the choice.

module ajk_osd_sweep #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [7:0] cfg_singles,
    input wire [4:0] cfg_lambda,

    // CHAIN OUTPUT
    input wire                  seq_chain_clear,
    input wire                  elim_out_valid,
    input wire                  elim_out_synd,
    input wire [  MAX_ROWS-1:0] elim_out_tag,
    input wire [           8:0] elim_out_index,
    input wire [           7:0] elim_out_cost,
    input wire [MAX_ROWS*8-1:0] elim_stage_cost,

    // CHOICE
    output wire                sweep_valid,
    output wire [MAX_ROWS-1:0] sweep_bits,
    output wire                sweep_n1_valid,
    output wire [         8:0] sweep_n1_col,
    output wire                sweep_n2_valid,
    output wire [         8:0] sweep_n2_col,
    output wire [         7:0] sweep_index,
    output wire [        15:0] sweep_cost,
    input  wire                out_sweep_take
);

    `include "ajk_osd_defs.vh"

    localparam integer R = MAX_ROWS;
    localparam integer COL_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;
    localparam integer INDEX_W = AJK_OSD_INDEX_W;
    localparam integer SUM_W = AJK_OSD_SUM_W;
    localparam integer SINGLES_W = AJK_OSD_SINGLES_W;
    localparam integer LAMBDA_W = AJK_OSD_LAMBDA_W;

    // A job has at most MAX_COLS non-pivot columns. Builds with few singles or
    // pairs keep a small store of their own, whose entries past the
    // configuration limits a job never writes or reads.
    localparam integer SINGLE_KEEP = (MAX_SINGLES < MAX_COLS) ? MAX_SINGLES : MAX_COLS;
    localparam integer PAIR_KEEP = (MAX_LAMBDA < MAX_COLS) ? MAX_LAMBDA : MAX_COLS;
    localparam integer SINGLE_DEPTH = (SINGLE_KEEP > 2) ? SINGLE_KEEP : 2;
    localparam integer SINGLE_ADDR_W = $clog2(SINGLE_DEPTH);
    localparam integer PAIR_SLOTS = (PAIR_KEEP > 4) ? PAIR_KEEP : 4;
    localparam integer PAIR_W = $clog2(PAIR_SLOTS);
    localparam [PAIR_W-1:0] PAIR_TWO = 2;

    // a stored non-pivot: cost, column, tag
    localparam integer ENTRY_W = COST_W + COL_W + R;
    localparam integer ENTRY_COL_LSB = R;
    localparam integer ENTRY_COST_LSB = R + COL_W;

    localparam integer SINGLE_SIDE_W = R + 1 + COL_W + COST_W + INDEX_W;
    localparam integer PAIR_SIDE_W = R + 2 * COL_W + 2 * COST_W + INDEX_W;

    localparam [1:0] PHASE_IDLE = 2'd0;
    localparam [1:0] PHASE_COLLECT = 2'd1;
    localparam [1:0] PHASE_EVAL = 2'd2;
    localparam [1:0] PHASE_HOLD = 2'd3;

    // JOB PHASE
    reg [1:0] sweep_phase_q;
    reg [COL_W-1:0] sweep_np_count_q;  // non-pivot columns seen
    reg [R-1:0] sweep_e0_q;
    reg sweep_choose_pair_q;

    wire sweep_collect = (sweep_phase_q == PHASE_COLLECT);
    wire sweep_np_arrive = sweep_collect && elim_out_valid && !elim_out_synd;
    wire sweep_synd_arrive = sweep_collect && elim_out_valid && elim_out_synd;
    wire [COL_W-1:0] sweep_singles_wide = {{(COL_W - SINGLES_W) {1'b0}}, cfg_singles};
    wire [COL_W-1:0] sweep_lambda_wide = {{(COL_W - LAMBDA_W) {1'b0}}, cfg_lambda};
    wire sweep_keep_single = sweep_np_arrive && (sweep_np_count_q < sweep_singles_wide);
    wire sweep_keep_pair = sweep_np_arrive && (sweep_np_count_q < sweep_lambda_wide);
    wire [ENTRY_W-1:0] sweep_np_entry = {elim_out_cost, elim_out_index, elim_out_tag};

    // candidate counts of the job, fixed when the syndrome leaves the chain
    wire [   COL_W-1:0] sweep_single_count = (sweep_np_count_q < sweep_singles_wide) ? sweep_np_count_q :
                                                                              sweep_singles_wide;
    wire [COL_W-1:0] sweep_pair_count = (sweep_np_count_q < sweep_lambda_wide) ? sweep_np_count_q : sweep_lambda_wide;

    // SINGLE ISSUE
    // Index 0 (e0) goes first, then single i is read from address i - 1.
    reg sweep_single_issue_q;
    reg [SINGLES_W-1:0] sweep_single_next_q;  // index of the next single
    reg [SINGLES_W-1:0] sweep_single_last_q;
    wire [SINGLES_W-1:0] sweep_single_addr_full = sweep_single_next_q - 1'b1;
    wire sweep_single_read = sweep_single_issue_q && (sweep_single_next_q != {SINGLES_W{1'b0}});

    // PAIR ISSUE
    // Pair (i, j) of slots i < j in lexicographic order. The index counts
    // pairs over the configured lambda, so each row starts lambda - i - 1
    // indices after the one before it.
    reg sweep_pair_issue_q;
    reg [PAIR_W-1:0] sweep_pair_first_q;
    reg [PAIR_W-1:0] sweep_pair_second_q;
    reg [PAIR_W-1:0] sweep_pair_last_q;
    reg [INDEX_W-1:0] sweep_pair_index_q;
    reg [INDEX_W-1:0] sweep_pair_row_q;  // index of the current row's first pair
    wire sweep_pair_row_end = (sweep_pair_second_q == sweep_pair_last_q);
    wire sweep_pair_final = sweep_pair_row_end && (sweep_pair_first_q + 1'b1 == sweep_pair_last_q);
    wire [ INDEX_W-1:0] sweep_pair_row_next = sweep_pair_row_q + {{(INDEX_W - LAMBDA_W) {1'b0}}, cfg_lambda} -
        {{(INDEX_W - PAIR_W) {1'b0}}, sweep_pair_first_q} - 1'b1;

    // PHASE CONTROL
    reg sweep_single_rd_valid_q;
    reg sweep_single_rd_e0_q;
    reg [INDEX_W-1:0] sweep_single_rd_index_q;
    reg sweep_single_in_valid_q;
    reg sweep_pair_in_valid_q;
    wire sweep_single_tree_busy;
    wire sweep_pair_tree_busy;
    wire sweep_single_out_valid;
    wire sweep_pair_out_valid;
    wire [SUM_W-1:0] sweep_single_out_sum;
    wire [SUM_W-1:0] sweep_pair_out_sum;
    reg sweep_single_best_valid_q;
    reg [SUM_W-1:0] sweep_single_best_cost_q;
    reg sweep_pair_best_valid_q;
    reg [SUM_W-1:0] sweep_pair_best_cost_q;

    wire sweep_drained = !sweep_single_issue_q && !sweep_pair_issue_q && !sweep_single_rd_valid_q &&
        !sweep_single_in_valid_q && !sweep_pair_in_valid_q && !sweep_single_tree_busy && !sweep_pair_tree_busy;
    wire sweep_finish = (sweep_phase_q == PHASE_EVAL) && sweep_drained;
    wire [COL_W-1:0] sweep_pair_count_less = sweep_pair_count - 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sweep_phase_q        <= PHASE_IDLE;
            sweep_np_count_q     <= {COL_W{1'b0}};
            sweep_choose_pair_q  <= 1'b0;
            sweep_single_issue_q <= 1'b0;
            sweep_single_next_q  <= {SINGLES_W{1'b0}};
            sweep_single_last_q  <= {SINGLES_W{1'b0}};
            sweep_pair_issue_q   <= 1'b0;
            sweep_pair_first_q   <= {PAIR_W{1'b0}};
            sweep_pair_second_q  <= {PAIR_W{1'b0}};
            sweep_pair_last_q    <= {PAIR_W{1'b0}};
            sweep_pair_index_q   <= {INDEX_W{1'b0}};
            sweep_pair_row_q     <= {INDEX_W{1'b0}};
        end else if (seq_chain_clear) begin
            sweep_phase_q        <= PHASE_COLLECT;
            sweep_np_count_q     <= {COL_W{1'b0}};
            sweep_choose_pair_q  <= 1'b0;
            sweep_single_issue_q <= 1'b0;
            sweep_pair_issue_q   <= 1'b0;
        end else begin
            if (sweep_np_arrive) begin
                sweep_np_count_q <= sweep_np_count_q + 1'b1;
            end

            // start of evaluation
            if (sweep_synd_arrive) begin
                sweep_phase_q        <= PHASE_EVAL;
                sweep_single_issue_q <= 1'b1;
                sweep_single_next_q  <= {SINGLES_W{1'b0}};
                sweep_single_last_q  <= sweep_single_count[SINGLES_W-1:0];
                sweep_pair_issue_q   <= (sweep_pair_count > {{(COL_W - 1) {1'b0}}, 1'b1});
                sweep_pair_first_q   <= {PAIR_W{1'b0}};
                sweep_pair_second_q  <= {{(PAIR_W - 1) {1'b0}}, 1'b1};
                sweep_pair_last_q    <= sweep_pair_count_less[PAIR_W-1:0];
                sweep_pair_index_q   <= cfg_singles + 1'b1;
                sweep_pair_row_q     <= cfg_singles + 1'b1;
            end

            if (sweep_single_issue_q) begin
                sweep_single_next_q <= sweep_single_next_q + 1'b1;
                if (sweep_single_next_q == sweep_single_last_q) begin
                    sweep_single_issue_q <= 1'b0;
                end
            end

            if (sweep_pair_issue_q) begin
                if (sweep_pair_final) begin
                    sweep_pair_issue_q <= 1'b0;
                end else if (sweep_pair_row_end) begin
                    sweep_pair_first_q  <= sweep_pair_first_q + 1'b1;
                    sweep_pair_second_q <= sweep_pair_first_q + PAIR_TWO;
                    sweep_pair_row_q    <= sweep_pair_row_next;
                    sweep_pair_index_q  <= sweep_pair_row_next;
                end else begin
                    sweep_pair_second_q <= sweep_pair_second_q + 1'b1;
                    sweep_pair_index_q  <= sweep_pair_index_q + 1'b1;
                end
            end

            // end of evaluation and hand-over
            if (sweep_finish) begin
                sweep_phase_q <= PHASE_HOLD;
                sweep_choose_pair_q <= sweep_pair_best_valid_q && (sweep_pair_best_cost_q < sweep_single_best_cost_q);
            end
            if ((sweep_phase_q == PHASE_HOLD) && out_sweep_take) begin
                sweep_phase_q <= PHASE_IDLE;
            end
        end
    end

    always @(posedge clk) begin
        if (sweep_synd_arrive) begin
            sweep_e0_q <= elim_out_tag;
        end
    end

    // TAG MEMORY
    wire [ENTRY_W-1:0] sweep_single_rdata;
    wire [SINGLE_ADDR_W-1:0] sweep_single_ram_addr = sweep_keep_single ?
        sweep_np_count_q[SINGLE_ADDR_W-1:0] : sweep_single_addr_full[SINGLE_ADDR_W-1:0];

    ajk_ram_sp #(
        .DEPTH(SINGLE_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_tag_ram (
        .clk       (clk),
        .ram_enable(sweep_keep_single || sweep_single_read),
        .ram_write (sweep_keep_single),
        .ram_addr  (sweep_single_ram_addr),
        .ram_wdata (sweep_np_entry),
        .ram_rdata (sweep_single_rdata)
    );

    // PAIR SLOTS
    reg [ENTRY_W-1:0] sweep_pair_slot_q[0:PAIR_SLOTS-1];

    genvar slot;
    generate
        for (slot = 0; slot < PAIR_SLOTS; slot = slot + 1) begin : g_pair_slot
            localparam [COL_W-1:0] SLOT_AT = slot;

            always @(posedge clk) begin
                if (sweep_keep_pair && (sweep_np_count_q == SLOT_AT)) begin
                    sweep_pair_slot_q[slot] <= sweep_np_entry;
                end
            end
        end
    endgenerate

    // SINGLE READ AND TREE INPUT
    reg [R-1:0] sweep_single_in_bits_q;
    reg sweep_single_in_n1_valid_q;
    reg [COL_W-1:0] sweep_single_in_n1_col_q;
    reg [COST_W-1:0] sweep_single_in_n1_cost_q;
    reg [INDEX_W-1:0] sweep_single_in_index_q;
    wire [R-1:0] sweep_single_rd_tag = sweep_single_rd_e0_q ? {R{1'b0}} : sweep_single_rdata[R-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sweep_single_rd_valid_q <= 1'b0;
            sweep_single_in_valid_q <= 1'b0;
        end else begin
            sweep_single_rd_valid_q <= sweep_single_issue_q && !seq_chain_clear;
            sweep_single_in_valid_q <= sweep_single_rd_valid_q && !seq_chain_clear;
        end
    end

    always @(posedge clk) begin
        if (sweep_single_issue_q) begin
            sweep_single_rd_e0_q    <= (sweep_single_next_q == {SINGLES_W{1'b0}});
            sweep_single_rd_index_q <= sweep_single_next_q;
        end
        if (sweep_single_rd_valid_q) begin
            sweep_single_in_bits_q <= sweep_e0_q ^ sweep_single_rd_tag;
            sweep_single_in_n1_valid_q <= !sweep_single_rd_e0_q;
            sweep_single_in_n1_col_q   <= sweep_single_rd_e0_q ? {COL_W{1'b0}} :
                                                     sweep_single_rdata[ENTRY_COL_LSB+:COL_W];
            sweep_single_in_n1_cost_q  <= sweep_single_rd_e0_q ? {COST_W{1'b0}} :
                                                     sweep_single_rdata[ENTRY_COST_LSB+:COST_W];
            sweep_single_in_index_q <= sweep_single_rd_index_q;
        end
    end

    // PAIR READ AND TREE INPUT
    reg  [      R-1:0] sweep_pair_in_bits_q;
    reg  [  COL_W-1:0] sweep_pair_in_n1_col_q;
    reg  [ COST_W-1:0] sweep_pair_in_n1_cost_q;
    reg  [  COL_W-1:0] sweep_pair_in_n2_col_q;
    reg  [ COST_W-1:0] sweep_pair_in_n2_cost_q;
    reg  [INDEX_W-1:0] sweep_pair_in_index_q;
    wire [ENTRY_W-1:0] sweep_pair_first_entry = sweep_pair_slot_q[sweep_pair_first_q];
    wire [ENTRY_W-1:0] sweep_pair_second_entry = sweep_pair_slot_q[sweep_pair_second_q];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sweep_pair_in_valid_q <= 1'b0;
        end else begin
            sweep_pair_in_valid_q <= sweep_pair_issue_q && !seq_chain_clear;
        end
    end

    always @(posedge clk) begin
        if (sweep_pair_issue_q) begin
            sweep_pair_in_bits_q    <= sweep_e0_q ^ sweep_pair_first_entry[R-1:0] ^ sweep_pair_second_entry[R-1:0];
            sweep_pair_in_n1_col_q <= sweep_pair_first_entry[ENTRY_COL_LSB+:COL_W];
            sweep_pair_in_n1_cost_q <= sweep_pair_first_entry[ENTRY_COST_LSB+:COST_W];
            sweep_pair_in_n2_col_q <= sweep_pair_second_entry[ENTRY_COL_LSB+:COL_W];
            sweep_pair_in_n2_cost_q <= sweep_pair_second_entry[ENTRY_COST_LSB+:COST_W];
            sweep_pair_in_index_q <= sweep_pair_index_q;
        end
    end

    // COST TERMS
    reg     [(R+1)*COST_W-1:0] sweep_single_terms;
    reg     [(R+2)*COST_W-1:0] sweep_pair_terms;
    integer                    term;

    always @(*) begin
        for (term = 0; term < R; term = term + 1) begin
            sweep_single_terms[term*COST_W+:COST_W] = sweep_single_in_bits_q[term] ?
                elim_stage_cost[term*COST_W+:COST_W] : {COST_W{1'b0}};
            sweep_pair_terms[term*COST_W+:COST_W] = sweep_pair_in_bits_q[term] ?
                elim_stage_cost[term*COST_W+:COST_W] : {COST_W{1'b0}};
        end
        sweep_single_terms[R*COST_W+:COST_W]   = sweep_single_in_n1_cost_q;
        sweep_pair_terms[R*COST_W+:COST_W]     = sweep_pair_in_n1_cost_q;
        sweep_pair_terms[(R+1)*COST_W+:COST_W] = sweep_pair_in_n2_cost_q;
    end

    // COST TREES
    wire [SINGLE_SIDE_W-1:0] sweep_single_out_side;
    wire [  PAIR_SIDE_W-1:0] sweep_pair_out_side;

    ajk_osd_sweep_tree #(
        .TERMS (R + 1),
        .TERM_W(COST_W),
        .SUM_W (SUM_W),
        .SIDE_W(SINGLE_SIDE_W)
    ) u_single_tree (
        .clk(clk),
        .rst_n(rst_n),
        .tree_in_valid(sweep_single_in_valid_q),
        .tree_in_terms(sweep_single_terms),
        .tree_in_side({
            sweep_single_in_index_q,
            sweep_single_in_n1_cost_q,
            sweep_single_in_n1_col_q,
            sweep_single_in_n1_valid_q,
            sweep_single_in_bits_q
        }),
        .tree_out_valid(sweep_single_out_valid),
        .tree_out_sum(sweep_single_out_sum),
        .tree_out_side(sweep_single_out_side),
        .tree_busy(sweep_single_tree_busy)
    );

    ajk_osd_sweep_tree #(
        .TERMS (R + 2),
        .TERM_W(COST_W),
        .SUM_W (SUM_W),
        .SIDE_W(PAIR_SIDE_W)
    ) u_pair_tree (
        .clk(clk),
        .rst_n(rst_n),
        .tree_in_valid(sweep_pair_in_valid_q),
        .tree_in_terms(sweep_pair_terms),
        .tree_in_side({
            sweep_pair_in_index_q,
            sweep_pair_in_n2_cost_q,
            sweep_pair_in_n2_col_q,
            sweep_pair_in_n1_cost_q,
            sweep_pair_in_n1_col_q,
            sweep_pair_in_bits_q
        }),
        .tree_out_valid(sweep_pair_out_valid),
        .tree_out_sum(sweep_pair_out_sum),
        .tree_out_side(sweep_pair_out_side),
        .tree_busy(sweep_pair_tree_busy)
    );

    // RUNNING CHOICE
    // Each tree sees its candidates in ascending index, so a strictly lower
    // cost is needed to replace its best, and every pair index lies above
    // every single index.
    reg [R-1:0] sweep_single_best_bits_q;
    reg sweep_single_best_n1_valid_q;
    reg [COL_W-1:0] sweep_single_best_n1_col_q;
    reg [COST_W-1:0] sweep_single_best_n1_cost_q;
    reg [INDEX_W-1:0] sweep_single_best_index_q;
    reg [R-1:0] sweep_pair_best_bits_q;
    reg [COL_W-1:0] sweep_pair_best_n1_col_q;
    reg [COST_W-1:0] sweep_pair_best_n1_cost_q;
    reg [COL_W-1:0] sweep_pair_best_n2_col_q;
    reg [COST_W-1:0] sweep_pair_best_n2_cost_q;
    reg [INDEX_W-1:0] sweep_pair_best_index_q;

    wire sweep_eval = (sweep_phase_q == PHASE_EVAL);
    wire sweep_single_better = sweep_eval && sweep_single_out_valid &&
        (!sweep_single_best_valid_q || (sweep_single_out_sum < sweep_single_best_cost_q));
    wire sweep_pair_better = sweep_eval && sweep_pair_out_valid && (!sweep_pair_best_valid_q || (sweep_pair_out_sum < sweep_pair_best_cost_q));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sweep_single_best_valid_q <= 1'b0;
            sweep_pair_best_valid_q   <= 1'b0;
        end else if (seq_chain_clear) begin
            sweep_single_best_valid_q <= 1'b0;
            sweep_pair_best_valid_q   <= 1'b0;
        end else begin
            if (sweep_single_better) sweep_single_best_valid_q <= 1'b1;
            if (sweep_pair_better) sweep_pair_best_valid_q <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (sweep_single_better) begin
            sweep_single_best_cost_q <= sweep_single_out_sum;
            {sweep_single_best_index_q, sweep_single_best_n1_cost_q, sweep_single_best_n1_col_q, sweep_single_best_n1_valid_q,
             sweep_single_best_bits_q} <= sweep_single_out_side;
        end
        if (sweep_pair_better) begin
            sweep_pair_best_cost_q <= sweep_pair_out_sum;
            {sweep_pair_best_index_q, sweep_pair_best_n2_cost_q, sweep_pair_best_n2_col_q, sweep_pair_best_n1_cost_q,
             sweep_pair_best_n1_col_q, sweep_pair_best_bits_q} <= sweep_pair_out_side;
        end
    end

    // CHOICE
    wire [COST_W-1:0] sweep_n1_cost = sweep_choose_pair_q ? sweep_pair_best_n1_cost_q :
                                                            sweep_single_best_n1_cost_q;
    wire [COST_W-1:0] sweep_n2_cost = sweep_choose_pair_q ? sweep_pair_best_n2_cost_q : {COST_W{1'b0}};

    assign sweep_valid = (sweep_phase_q == PHASE_HOLD);
    assign sweep_bits = sweep_choose_pair_q ? sweep_pair_best_bits_q : sweep_single_best_bits_q;
    assign sweep_n1_valid = sweep_choose_pair_q || sweep_single_best_n1_valid_q;
    assign sweep_n1_col   = sweep_choose_pair_q ? sweep_pair_best_n1_col_q : sweep_single_best_n1_col_q;
    assign sweep_n2_valid = sweep_choose_pair_q;
    assign sweep_n2_col = sweep_choose_pair_q ? sweep_pair_best_n2_col_q : {COL_W{1'b0}};
    assign sweep_index = sweep_choose_pair_q ? sweep_pair_best_index_q : sweep_single_best_index_q;
    assign sweep_cost = sweep_choose_pair_q ? sweep_pair_best_cost_q : sweep_single_best_cost_q;

    // read by the bound checker only
    wire sweep_unused_choice_costs = ^{sweep_n1_cost, sweep_n2_cost};
    wire sweep_unused_counts = ^{sweep_single_count[COL_W-1:SINGLES_W], sweep_pair_count_less[COL_W-1:PAIR_W],
                           sweep_single_addr_full[SINGLES_W-1:SINGLE_ADDR_W]};

endmodule
