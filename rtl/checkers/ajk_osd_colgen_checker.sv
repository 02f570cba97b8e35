// Assertions on latency, column weight and the sums of the column generators.

module ajk_osd_colgen_checker #(
    parameter int MAX_ROWS = 144
) (
    input logic                  clk,
    input logic                  rst_n,

    // CONFIGURATION
    input logic [3:0]            cfg_lift_l,
    input logic [3:0]            cfg_lift_m,
    input logic [8:0]            cfg_cols,
    input logic [63:0]           cfg_cost,
    input logic [31:0]           cfg_clist_valid,
    input logic [255:0]          cfg_clist_base,
    input logic [127:0]          cfg_clist_xexp,
    input logic [127:0]          cfg_clist_yexp,

    // PORTS
    input logic                  host_soft_beat,
    input logic                  host_soft_first,
    input logic [47:0]           host_soft_data,
    input logic [8:0]            host_soft_col,
    input logic                  order_fill_bank,
    input logic [2*MAX_ROWS-1:0] colgen_hx,
    input logic                  colgen_hx_busy,
    input logic                  order_issue_valid,
    input logic [8:0]            order_issue_col,
    input logic                  order_issue_synd,
    input logic [MAX_ROWS-1:0]   seq_syndrome,
    input logic                  colgen_col_valid,
    input logic                  colgen_col_synd,
    input logic [MAX_ROWS-1:0]   colgen_col_vec,
    input logic [8:0]            colgen_col_index,
    input logic [7:0]            colgen_col_cost,
    input logic                  out_he_clear,
    input logic                  out_he_valid,
    input logic [8:0]            out_he_col,
    input logic [MAX_ROWS-1:0]   colgen_he,
    input logic                  colgen_he_busy,

    // INTERNALS
    input logic [4*MAX_ROWS-1:0] hx_lane_vec,
    input logic [MAX_ROWS-1:0]   he_vec_vec
);

    // Six stages of the vector pipeline and the output register.
    localparam int LAT = 7;

    // REFERENCE COLUMN
    // Written from the column formula with division, independently of the
    // compare-and-pick of the design.
    function automatic logic [MAX_ROWS-1:0] column_of(int q);
        int lift;
        int block;
        int row;
        int col;
        int check;
        logic [MAX_ROWS-1:0] vec;
        vec   = '0;
        lift  = int'(cfg_lift_l) * int'(cfg_lift_m);
        if (lift == 0) return vec;
        block = q / lift;
        row   = (q % lift) / int'(cfg_lift_m);
        col   = q % int'(cfg_lift_m);
        if (block > 7) return vec;
        for (int e = 0; e < 4; e++) begin
            if (cfg_clist_valid[4*block+e]) begin
                check = int'(cfg_clist_base[8*(4*block+e)+:8]) +
                    ((row - int'(cfg_clist_xexp[4*(4*block+e)+:4]) + int'(cfg_lift_l)) %
                     int'(cfg_lift_l)) * int'(cfg_lift_m) +
                    (col - int'(cfg_clist_yexp[4*(4*block+e)+:4]) + int'(cfg_lift_m)) %
                    int'(cfg_lift_m);
                if (check < MAX_ROWS) vec[check] = 1'b1;
            end
        end
        return vec;
    endfunction

    function automatic logic [7:0] cost_of(int q);
        int lift;
        int block;
        lift = int'(cfg_lift_l) * int'(cfg_lift_m);
        if (lift == 0) return '0;
        block = q / lift;
        if (block > 7) return '0;
        return cfg_cost[8*block+:8];
    endfunction

    // CYCLES SINCE RESET
    int since_reset;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) since_reset <= 0;
        else if (since_reset < LAT) since_reset <= since_reset + 1;
    end

    // CHAIN GENERATOR
    a_chain_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset >= LAT |-> colgen_col_valid == $past(order_issue_valid, LAT))
    else $error("colgen: chain beat not exactly %0d cycles after its issue", LAT);

    a_chain_synd :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset >= LAT |->
            colgen_col_synd == $past(order_issue_valid && order_issue_synd, LAT))
    else $error("colgen: syndrome flag does not follow its issue beat");

    a_chain_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset >= LAT && colgen_col_valid && !colgen_col_synd |->
            colgen_col_index == $past(order_issue_col, LAT))
    else $error("colgen: chain index %0d is not the issued column", colgen_col_index);

    a_synd_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid && colgen_col_synd |->
            colgen_col_vec == seq_syndrome && colgen_col_index == '0 && colgen_col_cost == '0)
    else $error("colgen: syndrome beat is not the held syndrome with index and cost 0");

    a_column_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid && !colgen_col_synd |-> $countones(colgen_col_vec) <= 4)
    else $error("colgen: column %0d has more than four ones", colgen_col_index);

    a_column_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        colgen_col_valid && !colgen_col_synd |->
            colgen_col_vec == column_of(int'(colgen_col_index)) &&
            colgen_col_cost == cost_of(int'(colgen_col_index)))
    else $error("colgen: column %0d vector or cost differs from H", colgen_col_index);

    // LANE WEIGHTS
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
        a_lane_weight :
        assert property (@(posedge clk) disable iff (!rst_n)
            $countones(hx_lane_vec[MAX_ROWS*lane+:MAX_ROWS]) <= 4)
        else $error("colgen: hard-decision lane %0d column has more than four ones", lane);
    end

    a_he_weight :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(he_vec_vec) <= 4)
    else $error("colgen: result check column has more than four ones");

    // HARD DECISION SUM
    logic [MAX_ROWS-1:0] hx_ref[2];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            hx_ref[0] <= '0;
            hx_ref[1] <= '0;
        end else if (host_soft_beat) begin
            logic [MAX_ROWS-1:0] sum;
            sum = host_soft_first ? '0 : hx_ref[order_fill_bank];
            for (int lane = 0; lane < 4; lane++) begin
                if (host_soft_data[12*lane+11] && int'(host_soft_col) + lane < int'(cfg_cols)) begin
                    sum ^= column_of(int'(host_soft_col) + lane);
                end
            end
            hx_ref[order_fill_bank] <= sum;
        end
    end

    // The bank being filled may take beats while not busy, so only the other bank is
    // settled then, and the fill bank too once no beat has been given for LAT cycles.
    for (genvar bank = 0; bank < 2; bank++) begin : g_hx_bank
        a_hx_settled :
        assert property (@(posedge clk) disable iff (!rst_n)
            !colgen_hx_busy && (order_fill_bank != bank) |->
                colgen_hx[MAX_ROWS*bank+:MAX_ROWS] == hx_ref[bank])
        else $error("colgen: H times the hard decision of bank %0d differs once settled", bank);

        a_hx_stable :
        assert property (@(posedge clk) disable iff (!rst_n)
            !colgen_hx_busy && (order_fill_bank != bank) |=>
                $stable(colgen_hx[MAX_ROWS*bank+:MAX_ROWS]))
        else $error("colgen: H times the hard decision of bank %0d moved while not busy", bank);
    end

    a_hx_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !host_soft_beat [* LAT] |-> colgen_hx == {hx_ref[1], hx_ref[0]})
    else $error("colgen: H times the hard decision differs %0d cycles after the last beat", LAT);

    a_hx_drains :
    assert property (@(posedge clk) disable iff (!rst_n)
        !host_soft_beat [* LAT] |-> !colgen_hx_busy)
    else $error("colgen: hard-decision pipeline busy %0d cycles after its last beat", LAT);

    // RESULT CHECK SUM
    logic [MAX_ROWS-1:0] he_ref;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            he_ref <= '0;
        end else if (out_he_clear || out_he_valid) begin
            he_ref <= (out_he_clear ? '0 : he_ref) ^
                (out_he_valid ? column_of(int'(out_he_col)) : '0);
        end
    end

    a_he_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        !colgen_he_busy |-> colgen_he == he_ref)
    else $error("colgen: H times the result differs once settled");

    a_he_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !colgen_he_busy |=> $stable(colgen_he))
    else $error("colgen: H times the result moved while not busy");

    a_he_drains :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!out_he_valid && !out_he_clear) [* LAT] |-> !colgen_he_busy)
    else $error("colgen: result check pipeline busy %0d cycles after its last column", LAT);

endmodule

bind ajk_osd_colgen ajk_osd_colgen_checker #(
    .MAX_ROWS(MAX_ROWS)
) u_ajk_osd_colgen_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_lift_l       (cfg_lift_l),
    .cfg_lift_m       (cfg_lift_m),
    .cfg_cols         (cfg_cols),
    .cfg_cost         (cfg_cost),
    .cfg_clist_valid  (cfg_clist_valid),
    .cfg_clist_base   (cfg_clist_base),
    .cfg_clist_xexp   (cfg_clist_xexp),
    .cfg_clist_yexp   (cfg_clist_yexp),
    .host_soft_beat   (host_soft_beat),
    .host_soft_first  (host_soft_first),
    .host_soft_data   (host_soft_data),
    .host_soft_col    (host_soft_col),
    .order_fill_bank  (order_fill_bank),
    .colgen_hx        (colgen_hx),
    .colgen_hx_busy   (colgen_hx_busy),
    .order_issue_valid(order_issue_valid),
    .order_issue_col  (order_issue_col),
    .order_issue_synd (order_issue_synd),
    .seq_syndrome     (seq_syndrome),
    .colgen_col_valid (colgen_col_valid),
    .colgen_col_synd  (colgen_col_synd),
    .colgen_col_vec   (colgen_col_vec),
    .colgen_col_index (colgen_col_index),
    .colgen_col_cost  (colgen_col_cost),
    .out_he_clear     (out_he_clear),
    .out_he_valid     (out_he_valid),
    .out_he_col       (out_he_col),
    .colgen_he        (colgen_he),
    .colgen_he_busy   (colgen_he_busy),
    .hx_lane_vec      (colgen_hx_lane_vec),
    .he_vec_vec       (colgen_he_vec_vec)
);
