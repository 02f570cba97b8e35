// Unit testbench of the elimination chain against a GF(2) oracle.

`timescale 1ns / 1ps

module tb_osd_elim #(
    parameter int MAX_ROWS = 144,
    parameter int JOBS     = 96
);

    `include "ajk_osd_defs.vh"

    localparam int R = MAX_ROWS;
    localparam int INDEX_SPACE = 512;  // nine-bit column indices
    // Small chains get streams longer than their rank, so most columns leave.
    localparam int MAX_STREAM = (R < 64) ? 3 * R : AJK_OSD_MAX_COLS;
    localparam int LATENCY_SLACK = 16;  // cycles past one a stage
    localparam int RESET_JOB = JOBS / 2;  // this job is cut by a reset
    localparam int WATCHDOG = JOBS * (MAX_STREAM + 4 * R + 96) + 2000;

    typedef logic [R-1:0] vec_t;

    // CLOCK AND RESET
    logic            clk = 1'b0;
    logic            rst_n = 1'b0;
    longint unsigned cycle = 0;

    always #5 clk = ~clk;
    always @(posedge clk) cycle <= cycle + 1;

    // DUT
    logic [  AJK_OSD_ROWS_W-1:0] cfg_rows;
    logic                        seq_chain_clear;
    logic                        colgen_col_valid;
    logic                        colgen_col_synd;
    vec_t                        colgen_col_vec;
    logic [  AJK_OSD_COLS_W-1:0] colgen_col_index;
    logic [  AJK_OSD_COST_W-1:0] colgen_col_cost;

    logic                        elim_out_valid;
    logic                        elim_out_synd;
    vec_t                        elim_out_vec;
    vec_t                        elim_out_tag;
    logic [  AJK_OSD_COLS_W-1:0] elim_out_index;
    logic [  AJK_OSD_COST_W-1:0] elim_out_cost;
    logic [               R-1:0] elim_stage_valid;
    logic [R*AJK_OSD_COLS_W-1:0] elim_stage_col;
    logic [R*AJK_OSD_COST_W-1:0] elim_stage_cost;
    logic [  AJK_OSD_RANK_W-1:0] elim_rank;

    ajk_osd_elim #(
        .MAX_ROWS(MAX_ROWS)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_rows        (cfg_rows),
        .seq_chain_clear (seq_chain_clear),
        .colgen_col_valid(colgen_col_valid),
        .colgen_col_synd (colgen_col_synd),
        .colgen_col_vec  (colgen_col_vec),
        .colgen_col_index(colgen_col_index),
        .colgen_col_cost (colgen_col_cost),
        .elim_out_valid  (elim_out_valid),
        .elim_out_synd   (elim_out_synd),
        .elim_out_vec    (elim_out_vec),
        .elim_out_tag    (elim_out_tag),
        .elim_out_index  (elim_out_index),
        .elim_out_cost   (elim_out_cost),
        .elim_stage_valid(elim_stage_valid),
        .elim_stage_col  (elim_stage_col),
        .elim_stage_cost (elim_stage_cost),
        .elim_rank       (elim_rank)
    );

    // RANDOM NUMBERS
    // A generator of our own keeps every simulator on the same sequence for a seed.
    int unsigned rnd_state = 32'h2545_f491;

    function automatic int unsigned rnd();
        rnd_state = rnd_state ^ (rnd_state << 13);
        rnd_state = rnd_state ^ (rnd_state >> 17);
        rnd_state = rnd_state ^ (rnd_state << 5);
        return rnd_state;
    endfunction

    function automatic int rnd_range(int low, int high);
        return low + int'(rnd() % unsigned'(high - low + 1));
    endfunction

    function automatic bit rnd_bit();
        return rnd() >> 31;
    endfunction

    function automatic vec_t rnd_vec(int rows);
        vec_t v;
        for (int b = 0; b < R; b++) v[b] = (b < rows) ? rnd_bit() : 1'b0;
        return v;
    endfunction

    function automatic vec_t sparse_vec(int rows);
        vec_t v = '0;
        int   weight = rnd_range(1, (rows < 4) ? rows : 4);
        for (int n = 0; n < weight; n++) v[rnd_range(0, rows-1)] = 1'b1;
        return v;
    endfunction

    // JOB UNDER TEST
    localparam int MATRIX_SPARSE = 0;
    localparam int MATRIX_DENSE = 1;
    localparam int MATRIX_LOW_RANK = 2;
    localparam int MATRIX_REPEATS = 3;  // zero and duplicate columns
    localparam int MATRIX_IDENTITY = 4;  // full rank: unit columns among random ones
    localparam int MATRIX_NARROW = 5;  // fewer columns than rows
    localparam int MATRIX_KINDS = 6;

    localparam int SYND_ZERO = 0;
    localparam int SYND_IMAGE = 1;
    localparam int SYND_RANDOM = 2;
    localparam int SYND_SINGLE = 3;
    localparam int SYND_COLUMN = 4;
    localparam int SYND_KINDS = 5;

    string matrix_name[MATRIX_KINDS] = '{"sparse", "dense", "low rank", "repeats", "identity", "narrow"};
    string synd_name  [  SYND_KINDS] = '{"zero", "in image", "random", "single bit", "a column"};

    int    job_rows;
    int    job_cols;
    int    job_matrix;
    int    job_synd;
    vec_t  h_nat      [ INDEX_SPACE];
    int    cost_nat   [ INDEX_SPACE];
    int    order      [ INDEX_SPACE];
    vec_t  syndrome;

    function automatic void make_job(int job);
        vec_t basis[R];
        int basis_size;
        int pick;

        job_matrix = (job < MATRIX_KINDS) ? job : rnd_range(0, MATRIX_KINDS - 1);
        job_synd   = (job < SYND_KINDS) ? job : rnd_range(0, SYND_KINDS - 1);
        pick       = rnd_range(0, 9);
        job_rows   = (job == 0 || pick < 4) ? R : (pick < 5) ? rnd_range(1, 3) : rnd_range(1, R);
        job_cols   = rnd_range(1, MAX_STREAM);
        if (job_matrix == MATRIX_NARROW) job_cols = rnd_range(1, job_rows);
        if (job_matrix == MATRIX_IDENTITY && job_cols < job_rows) job_cols = job_rows;

        basis_size = rnd_range(0, job_rows - 1);
        for (int k = 0; k < basis_size; k++) basis[k] = rnd_vec(job_rows);

        for (int q = 0; q < job_cols; q++) begin
            cost_nat[q] = rnd_range(0, 255);
            case (job_matrix)
                MATRIX_DENSE: h_nat[q] = rnd_vec(job_rows);
                MATRIX_LOW_RANK: begin
                    h_nat[q] = '0;
                    for (int k = 0; k < basis_size; k++) if (rnd_bit()) h_nat[q] ^= basis[k];
                end
                MATRIX_REPEATS: begin
                    pick = rnd_range(0, 9);
                    if (pick < 2) h_nat[q] = '0;
                    else if (pick < 5 && q > 0) h_nat[q] = h_nat[rnd_range(0, q-1)];
                    else h_nat[q] = sparse_vec(job_rows);
                end
                MATRIX_IDENTITY: begin
                    h_nat[q] = (q < job_rows) ? vec_t'(1) << q : sparse_vec(job_rows);
                end
                default: h_nat[q] = sparse_vec(job_rows);
            endcase
        end

        // random order: a shuffle of the natural indices
        for (int t = 0; t < job_cols; t++) order[t] = t;
        for (int t = job_cols - 1; t > 0; t--) begin
            int u = rnd_range(0, t);
            int held = order[t];
            order[t] = order[u];
            order[u] = held;
        end

        case (job_synd)
            SYND_ZERO: syndrome = '0;
            SYND_IMAGE: begin
                syndrome = '0;
                for (int q = 0; q < job_cols; q++) if (rnd_range(0, 3) == 0) syndrome ^= h_nat[q];
            end
            SYND_SINGLE: syndrome = vec_t'(1) << rnd_range(0, job_rows - 1);
            SYND_COLUMN: syndrome = h_nat[rnd_range(0, job_cols-1)];
            default: syndrome = rnd_vec(job_rows);
        endcase
    endfunction

    // ORACLE
    // Columns in order, each reduced by the pivots found before it in the
    // order found, then the syndrome the same way.
    typedef struct {
        int   index;
        int   cost;
        vec_t tag;
    } leave_t;

    int     exp_rank;
    vec_t   exp_pivot_vec  [R];
    int     exp_pivot_check[R];
    vec_t   exp_pivot_tag  [R];
    int     exp_pivot_col  [R];
    int     exp_pivot_cost [R];
    leave_t exp_leave      [$];
    vec_t   exp_residual;
    vec_t   exp_e0;

    function automatic int lowest_one(vec_t v);
        for (int b = 0; b < R; b++) if (v[b]) return b;
        return -1;
    endfunction

    function automatic void reduce(inout vec_t v, inout vec_t tag);
        for (int k = 0; k < exp_rank; k++) begin
            if (v[exp_pivot_check[k]]) begin
                v ^= exp_pivot_vec[k];
                tag ^= exp_pivot_tag[k];
            end
        end
    endfunction

    function automatic void oracle();
        exp_rank = 0;
        exp_leave.delete();
        for (int t = 0; t < job_cols; t++) begin
            int   q = order[t];
            vec_t v = h_nat[q];
            vec_t tag = '0;
            reduce(v, tag);
            if (v != '0) begin
                exp_pivot_vec[exp_rank]   = v;
                exp_pivot_check[exp_rank] = lowest_one(v);
                exp_pivot_tag[exp_rank]   = tag | (vec_t'(1) << exp_rank);
                exp_pivot_col[exp_rank]   = q;
                exp_pivot_cost[exp_rank]  = cost_nat[q];
                exp_rank++;
            end else begin
                leave_t l;
                l.index = q;
                l.cost  = cost_nat[q];
                l.tag   = tag;
                exp_leave.push_back(l);
            end
        end
        exp_residual = syndrome;
        exp_e0       = '0;
        reduce(exp_residual, exp_e0);
    endfunction

    // Self-check of the oracle on facts that hold for any elimination:
    // H·A = h for every leaving column, H·e0 = s ⊕ z, and a pivot count
    // equal to the rank found by a plain Gauss-Jordan pass.
    function automatic vec_t tag_product(vec_t tag);
        vec_t sum = '0;
        for (int k = 0; k < exp_rank; k++) if (tag[k]) sum ^= h_nat[exp_pivot_col[k]];
        return sum;
    endfunction

    function automatic int gauss_rank();
        vec_t rows_left[INDEX_SPACE];
        int   rank = 0;
        for (int q = 0; q < job_cols; q++) rows_left[q] = h_nat[q];
        for (int b = 0; b < R; b++) begin
            int found = -1;
            for (int q = 0; q < job_cols && found < 0; q++) begin
                if (rows_left[q][b]) found = q;
            end
            if (found >= 0) begin
                vec_t p = rows_left[found];
                rows_left[found] = '0;
                for (int q = 0; q < job_cols; q++) if (rows_left[q][b]) rows_left[q] ^= p;
                rank++;
            end
        end
        return rank;
    endfunction

    function automatic int oracle_self_check();
        int bad = 0;
        foreach (exp_leave[n]) begin
            if (tag_product(exp_leave[n].tag) != h_nat[exp_leave[n].index]) bad++;
        end
        if ((tag_product(exp_e0) ^ exp_residual) != syndrome) bad++;
        if (gauss_rank() != exp_rank) bad++;
        for (int k = 0; k < exp_rank; k++) begin
            for (int j = 0; j < k; j++) if (exp_pivot_vec[k][exp_pivot_check[j]]) bad++;
        end
        return bad;
    endfunction

    // MONITOR
    typedef struct {
        bit              synd;
        vec_t            vec;
        vec_t            tag;
        int              index;
        int              cost;
        longint unsigned at;
    } out_t;

    out_t                                   got_q      [$];
    logic            [               R-1:0] snap_valid;
    logic            [R*AJK_OSD_COLS_W-1:0] snap_col;
    logic            [R*AJK_OSD_COST_W-1:0] snap_cost;
    logic            [  AJK_OSD_RANK_W-1:0] snap_rank;
    bit                                     synd_left;
    longint unsigned                        synd_in_at;

    always @(posedge clk) begin
        if (rst_n && elim_out_valid) begin
            out_t o;
            o.synd  = elim_out_synd;
            o.vec   = elim_out_vec;
            o.tag   = elim_out_tag;
            o.index = int'(elim_out_index);
            o.cost  = int'(elim_out_cost);
            o.at    = cycle;
            got_q.push_back(o);
            if (elim_out_synd) begin
                snap_valid = elim_stage_valid;
                snap_col   = elim_stage_col;
                snap_cost  = elim_stage_cost;
                snap_rank  = elim_rank;
                synd_left  = 1'b1;
            end
        end
    end

    // CHECKS
    int job_errors;
    int jobs_passed = 0;
    int jobs_failed = 0;
    bit early_rows_change;
    int rows_passed = 0;
    int rows_failed = 0;
    int max_latency = 0;

    function automatic void mismatch(string what);
        job_errors++;
        if (job_errors <= 8) $display("  mismatch: %s", what);
    endfunction

    function automatic void check_stages(string when, logic [R-1:0] valid, logic [R*AJK_OSD_COLS_W-1:0] col,
                                         logic [R*AJK_OSD_COST_W-1:0] cost, logic [AJK_OSD_RANK_W-1:0] rank);
        if (int'(rank) != exp_rank) mismatch($sformatf("%s: rank %0d, expected %0d", when, rank, exp_rank));
        for (int k = 0; k < R; k++) begin
            if (valid[k] != (k < exp_rank)) begin
                mismatch($sformatf("%s: stage %0d valid %0b, expected %0b", when, k, valid[k], k < exp_rank));
            end else if (k < exp_rank) begin
                if (int'(col[k*AJK_OSD_COLS_W+:AJK_OSD_COLS_W]) != exp_pivot_col[k]) begin
                    mismatch($sformatf(
                             "%s: pivot %0d column %0d, expected %0d",
                             when,
                             k,
                             col[k*AJK_OSD_COLS_W+:AJK_OSD_COLS_W],
                             exp_pivot_col[k]
                             ));
                end
                if (int'(cost[k*AJK_OSD_COST_W+:AJK_OSD_COST_W]) != exp_pivot_cost[k]) begin
                    mismatch($sformatf(
                             "%s: pivot %0d cost %0d, expected %0d",
                             when,
                             k,
                             cost[k*AJK_OSD_COST_W+:AJK_OSD_COST_W],
                             exp_pivot_cost[k]
                             ));
                end
            end
        end
    endfunction

    function automatic void check_outputs();
        int n_col = 0;
        foreach (got_q[n]) begin
            out_t o = got_q[n];
            if (o.synd) begin
                if (n != got_q.size() - 1) mismatch("syndrome left before a column");
                if (o.vec !== exp_residual)
                    mismatch($sformatf("residual %h, expected %h", o.vec, exp_residual));
                if (o.tag !== exp_e0) mismatch($sformatf("e0 %h, expected %h", o.tag, exp_e0));
            end else if (n_col >= exp_leave.size()) begin
                mismatch($sformatf("extra column %0d left the chain", o.index));
            end else begin
                leave_t l = exp_leave[n_col];
                if (o.index != l.index)
                    mismatch($sformatf("leaving column %0d is %0d, expected %0d", n_col, o.index, l.index));
                if (o.cost != l.cost)
                    mismatch($sformatf("column %0d cost %0d, expected %0d", l.index, o.cost, l.cost));
                if (o.vec !== '0) mismatch($sformatf("column %0d left with vector %h", l.index, o.vec));
                if (o.tag !== l.tag)
                    mismatch($sformatf("column %0d tag %h, expected %h", l.index, o.tag, l.tag));
                n_col++;
            end
        end
        if (n_col < exp_leave.size())
            mismatch($sformatf("%0d of %0d columns left the chain", n_col, exp_leave.size()));
    endfunction

    // DRIVER
    task automatic drive_idle();
        colgen_col_valid <= 1'b0;
        colgen_col_synd  <= 1'b0;
        colgen_col_vec   <= vec_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        colgen_col_index <= AJK_OSD_COLS_W'($urandom);
        colgen_col_cost  <= AJK_OSD_COST_W'($urandom);
    endtask

    task automatic drive_beat(bit synd, vec_t vec, int index, int cost);
        colgen_col_valid <= 1'b1;
        colgen_col_synd  <= synd;
        colgen_col_vec   <= vec;
        colgen_col_index <= AJK_OSD_COLS_W'(index);
        colgen_col_cost  <= AJK_OSD_COST_W'(cost);
    endtask

    task automatic reset_pulse(int low_cycles);
        rst_n <= 1'b0;
        drive_idle();
        seq_chain_clear <= 1'b0;
        repeat (low_cycles) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
    endtask

    // One job: clear, the columns in order on consecutive cycles, the syndrome,
    // then wait for the syndrome to leave. A cut job is ended by a reset after
    // a random number of beats, and only the emptied chain is checked.
    task automatic run_job(int job, bit cut);
        int cut_at = -1;
        int limit;
        int gap;
        int bad_oracle;
        int prev_rows;
        string desc;

        make_job(job);
        if (cut) cut_at = rnd_range(1, job_cols);
        oracle();
        bad_oracle = oracle_self_check();
        desc = $sformatf(
            "job %0d: %0d rows, %0d columns, %s matrix, %s syndrome, rank %0d, residual %s",
            job,
            job_rows,
            job_cols,
            matrix_name[job_matrix],
            synd_name[job_synd],
            exp_rank,
            (exp_residual == '0) ? "zero" : "nonzero"
        );
        job_errors = 0;
        prev_rows = int'(cfg_rows);
        if (bad_oracle != 0) mismatch($sformatf("oracle self-check failed %0d times", bad_oracle));

        // The row count is configuration, which changes only while the block is
        // idle, so a new count is given the time of a commit before the clear.
        // A beat that has left must not leave again at the new count. This
        // is reported as a check of its own, apart from the jobs. Without
        // +early_rows_change the old beats have gone past the last stage first.
        if (int'(cfg_rows) != job_rows) begin
            int again = 0;
            if (!early_rows_change) repeat (R + 8) @(posedge clk);
            cfg_rows <= AJK_OSD_ROWS_W'(job_rows);
            repeat (R + 8) begin
                @(posedge clk);
                if (elim_out_valid) again++;
            end
            if (again == 0) begin
                rows_passed++;
                $display("PASS rows change from %0d to %0d before job %0d", prev_rows, job_rows, job);
            end else begin
                rows_failed++;
                $display("FAIL rows change from %0d to %0d before job %0d: %0d beats left the chain again",
                         prev_rows, job_rows, job, again);
            end
        end
        repeat (rnd_range(1, 3)) @(posedge clk);
        got_q.delete();
        synd_left = 1'b0;
        seq_chain_clear <= 1'b1;
        @(posedge clk);
        seq_chain_clear <= 1'b0;
        gap = rnd_range(0, 2);
        repeat (gap) @(posedge clk);

        for (int t = 0; t <= job_cols; t++) begin
            if (t == cut_at) break;
            if (t < job_cols) drive_beat(1'b0, h_nat[order[t]], order[t], cost_nat[order[t]]);
            else drive_beat(1'b1, syndrome, 0, 0);
            @(posedge clk);
            if (t == job_cols) synd_in_at = cycle;
        end
        drive_idle();

        if (cut_at >= 0) begin
            reset_pulse(rnd_range(1, 4));
            repeat (job_rows + LATENCY_SLACK) begin
                if (elim_out_valid) mismatch("a beat left the chain after reset");
                if (elim_rank != 0 || elim_stage_valid != '0) mismatch("stages held after reset");
                @(posedge clk);
            end
            desc = {desc, $sformatf(", cut by reset after %0d beats", cut_at)};
        end else begin
            limit = job_rows + LATENCY_SLACK;
            while (!synd_left && limit > 0) begin
                @(posedge clk);
                limit--;
            end
            if (!synd_left) begin
                mismatch($sformatf("syndrome not out within %0d cycles", job_rows + LATENCY_SLACK));
            end else begin
                int latency = int'(got_q[got_q.size()-1].at - synd_in_at);
                if (latency > max_latency) max_latency = latency;
                check_outputs();
                check_stages("at syndrome exit", snap_valid, snap_col, snap_cost, snap_rank);
                // contents held until the next clear
                repeat (rnd_range(0, 12)) @(posedge clk);
                if (got_q.size() != exp_leave.size() + 1) mismatch("beats left the chain after the syndrome");
                check_stages("before the next clear", elim_stage_valid, elim_stage_col, elim_stage_cost,
                             elim_rank);
            end
        end

        if (job_errors == 0) begin
            jobs_passed++;
            $display("PASS %s", desc);
        end else begin
            jobs_failed++;
            $display("FAIL %s (%0d mismatches)", desc, job_errors);
        end
    endtask

    // TEST
    initial begin
        int unsigned seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        early_rows_change = $test$plusargs("early_rows_change");
        rnd_state = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
        if (rnd_state == 0) rnd_state = 1;
        $display("TEST osd_elim, MAX_ROWS %0d, %0d jobs, seed %0d, rows changed %s", MAX_ROWS, JOBS, seed,
                 early_rows_change ? "soon after a job" : "once the chain has drained");

        cfg_rows        = AJK_OSD_ROWS_W'(R);
        seq_chain_clear = 1'b0;
        drive_idle();
        #1 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);

        for (int job = 0; job < JOBS; job++) run_job(job, job == RESET_JOB);

        $display("longest syndrome latency %0d cycles", max_latency);
        $display("%0d passed, %0d failed", jobs_passed + rows_passed, jobs_failed + rows_failed);
        if (jobs_failed + rows_failed != 0) $error("TEST FAILED osd_elim");
        $finish;
    end

    // CYCLE WATCHDOG
    always @(posedge clk) begin
        if (cycle > WATCHDOG) begin
            $error("cycle watchdog at %0d cycles", WATCHDOG);
            $display("%0d passed, %0d failed", jobs_passed, jobs_failed + 1);
            $finish;
        end
    end

endmodule
