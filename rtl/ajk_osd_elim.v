// Elimination chain over GF(2): one stage a pivot, the stream leaving after the code's last check.

module ajk_osd_elim #(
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

    // CONFIGURATION
    input wire [7:0] cfg_rows,

    input wire seq_chain_clear,

    // STREAM IN
    input wire                colgen_col_valid,
    input wire                colgen_col_synd,
    input wire [MAX_ROWS-1:0] colgen_col_vec,
    input wire [         8:0] colgen_col_index,
    input wire [         7:0] colgen_col_cost,

    // STREAM OUT
    output wire                elim_out_valid,
    output wire                elim_out_synd,
    output wire [MAX_ROWS-1:0] elim_out_vec,
    output wire [MAX_ROWS-1:0] elim_out_tag,
    output wire [         8:0] elim_out_index,
    output wire [         7:0] elim_out_cost,

    // PIVOTS
    output wire [  MAX_ROWS-1:0] elim_stage_valid,
    output wire [MAX_ROWS*9-1:0] elim_stage_col,
    output wire [MAX_ROWS*8-1:0] elim_stage_cost,
    output reg  [           7:0] elim_rank
);

    `include "ajk_osd_defs.vh"

    localparam integer ROWS = MAX_ROWS;
    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer COST_W = AJK_OSD_COST_W;
    localparam integer RANK_W = AJK_OSD_RANK_W;
    localparam integer TAGS_W = ROWS * (ROWS + 1) / 2;  // triangular tag storage
    localparam integer GROUP = 12;  // stages of a first-level exit pick
    localparam integer GROUPS = (ROWS + GROUP - 1) / GROUP;

    // stage k's tag has k + 1 bits and starts at this offset
    function integer tag_base;
        input integer stage_number;
        begin
            tag_base = stage_number * (stage_number + 1) / 2;
        end
    endfunction

    // CHAIN
    wire    [       ROWS-1:0] elim_stage_in_valid;
    wire    [       ROWS-1:0] elim_stage_in_synd;
    wire    [       ROWS-1:0] elim_capture;
    wire    [       ROWS-1:0] elim_chain_valid;
    wire    [       ROWS-1:0] elim_chain_synd;
    wire    [  ROWS*ROWS-1:0] elim_chain_vec;
    wire    [     TAGS_W-1:0] elim_chain_tag;
    wire    [ROWS*COLS_W-1:0] elim_chain_index;
    wire    [ROWS*COST_W-1:0] elim_chain_cost;
    wire    [  ROWS*ROWS-1:0] elim_pivot_vec;
    wire    [     ROWS*8-1:0] elim_pivot_check;
    wire    [     TAGS_W-1:0] elim_pivot_tag;

    // STAGES INSIDE THE CODE
    // A beat is dropped after stage cfg_rows - 1, where it has left, so that
    // a larger row count of a later configuration never lets it leave again.
    reg     [       ROWS-1:0] elim_chain_live_q;
    integer                   live_index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_chain_live_q <= {ROWS{1'b0}};
        end else begin
            for (live_index = 0; live_index < ROWS; live_index = live_index + 1) begin
                elim_chain_live_q[live_index] <= ({24'd0, cfg_rows} > live_index);
            end
        end
    end

    genvar stage;
    generate
        for (stage = 0; stage < ROWS; stage = stage + 1) begin : g_stage
            localparam integer TAG_IN_W = (stage > 0) ? stage : 1;

            wire                elim_in_valid;
            wire                elim_in_synd;
            wire [    ROWS-1:0] elim_in_vec;
            wire [TAG_IN_W-1:0] elim_in_tag;
            wire [  COLS_W-1:0] elim_in_index;
            wire [  COST_W-1:0] elim_in_cost;

            if (stage == 0) begin : g_head
                assign elim_in_valid = colgen_col_valid && elim_chain_live_q[0];
                assign elim_in_synd  = colgen_col_synd;
                assign elim_in_vec   = colgen_col_vec;
                assign elim_in_tag   = 1'b0;
                assign elim_in_index = colgen_col_index;
                assign elim_in_cost  = colgen_col_cost;
            end else begin : g_link
                assign elim_in_valid = elim_chain_valid[stage-1] && elim_chain_live_q[stage];
                assign elim_in_synd  = elim_chain_synd[stage-1];
                assign elim_in_vec   = elim_chain_vec[ROWS*(stage-1)+:ROWS];
                assign elim_in_tag   = elim_chain_tag[tag_base(stage-1)+:stage];
                assign elim_in_index = elim_chain_index[COLS_W*(stage-1)+:COLS_W];
                assign elim_in_cost  = elim_chain_cost[COST_W*(stage-1)+:COST_W];
            end

            assign elim_stage_in_valid[stage] = elim_in_valid;
            assign elim_stage_in_synd[stage]  = elim_in_synd;

            ajk_osd_elim_stage #(
                .MAX_ROWS(ROWS),
                .STAGE   (stage),
                .TAG_IN_W(TAG_IN_W)
            ) u_stage (
                .clk              (clk),
                .rst_n            (rst_n),
                .elim_clear       (seq_chain_clear),
                .stage_in_valid   (elim_in_valid),
                .stage_in_synd    (elim_in_synd),
                .stage_in_vec     (elim_in_vec),
                .stage_in_tag     (elim_in_tag),
                .stage_in_index   (elim_in_index),
                .stage_in_cost    (elim_in_cost),
                .stage_out_valid  (elim_chain_valid[stage]),
                .stage_out_synd   (elim_chain_synd[stage]),
                .stage_out_vec    (elim_chain_vec[ROWS*stage+:ROWS]),
                .stage_out_tag    (elim_chain_tag[tag_base(stage)+:stage+1]),
                .stage_out_index  (elim_chain_index[COLS_W*stage+:COLS_W]),
                .stage_out_cost   (elim_chain_cost[COST_W*stage+:COST_W]),
                .stage_capture    (elim_capture[stage]),
                .stage_pivot_valid(elim_stage_valid[stage]),
                .stage_pivot_vec  (elim_pivot_vec[ROWS*stage+:ROWS]),
                .stage_pivot_check(elim_pivot_check[8*stage+:8]),
                .stage_pivot_tag  (elim_pivot_tag[tag_base(stage)+:stage+1]),
                .stage_pivot_col  (elim_stage_col[COLS_W*stage+:COLS_W]),
                .stage_pivot_cost (elim_stage_cost[COST_W*stage+:COST_W])
            );
        end
    endgenerate

    // The pivot contents reach the checker only.
    wire elim_unused_pivot_contents = ^{elim_pivot_vec, elim_pivot_check, elim_pivot_tag,
                                   elim_stage_in_valid, elim_stage_in_synd, elim_capture};

    // EXIT SELECT
    // The stream leaves after stage cfg_rows - 1 through a pick of two
    // registered levels, twelve stages to a group and then the groups.
    reg [ROWS-1:0] elim_exit_sel_q;
    integer sel_index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_exit_sel_q <= {ROWS{1'b0}};
        end else begin
            for (sel_index = 0; sel_index < ROWS; sel_index = sel_index + 1) begin
                elim_exit_sel_q[sel_index] <= ({24'd0, cfg_rows} == sel_index + 1);
            end
        end
    end

    wire    [         ROWS-1:0] elim_exit_take = elim_exit_sel_q & elim_chain_valid;

    // FIRST PICK LEVEL
    reg     [       GROUPS-1:0] elim_pick_valid_q;
    reg     [       GROUPS-1:0] elim_pick_synd_q;
    reg     [  GROUPS*ROWS-1:0] elim_pick_vec_q;
    reg     [  GROUPS*ROWS-1:0] elim_pick_tag_q;
    reg     [GROUPS*COLS_W-1:0] elim_pick_index_q;
    reg     [GROUPS*COST_W-1:0] elim_pick_cost_q;

    reg     [       GROUPS-1:0] elim_pick_valid_next;
    reg     [       GROUPS-1:0] elim_pick_synd_next;
    reg     [  GROUPS*ROWS-1:0] elim_pick_vec_next;
    reg     [  GROUPS*ROWS-1:0] elim_pick_tag_next;
    reg     [GROUPS*COLS_W-1:0] elim_pick_index_next;
    reg     [GROUPS*COST_W-1:0] elim_pick_cost_next;
    reg     [         ROWS-1:0] elim_pick_stage_tag;
    integer                     pick_stage;
    integer                     pick_group;
    integer                     tag_bit;

    always @(*) begin
        elim_pick_valid_next = {GROUPS{1'b0}};
        elim_pick_synd_next  = {GROUPS{1'b0}};
        elim_pick_vec_next   = {(GROUPS * ROWS) {1'b0}};
        elim_pick_tag_next   = {(GROUPS * ROWS) {1'b0}};
        elim_pick_index_next = {(GROUPS * COLS_W) {1'b0}};
        elim_pick_cost_next  = {(GROUPS * COST_W) {1'b0}};
        for (pick_stage = 0; pick_stage < ROWS; pick_stage = pick_stage + 1) begin
            pick_group = pick_stage / GROUP;
            elim_pick_stage_tag = {ROWS{1'b0}};
            for (tag_bit = 0; tag_bit <= pick_stage; tag_bit = tag_bit + 1) begin
                elim_pick_stage_tag[tag_bit] = elim_chain_tag[tag_base(pick_stage)+tag_bit];
            end
            elim_pick_valid_next[pick_group] = elim_pick_valid_next[pick_group] | elim_exit_take[pick_stage];
            elim_pick_synd_next[pick_group] = elim_pick_synd_next[pick_group] |
                (elim_exit_take[pick_stage] & elim_chain_synd[pick_stage]);
            elim_pick_vec_next[ROWS*pick_group+:ROWS] = elim_pick_vec_next[ROWS*pick_group+:ROWS] |
                ({ROWS{elim_exit_take[pick_stage]}} & elim_chain_vec[ROWS*pick_stage+:ROWS]);
            elim_pick_tag_next[ROWS*pick_group+:ROWS] = elim_pick_tag_next[ROWS*pick_group+:ROWS] |
                ({ROWS{elim_exit_take[pick_stage]}} & elim_pick_stage_tag);
            elim_pick_index_next[COLS_W*pick_group+:COLS_W] =
                elim_pick_index_next[COLS_W*pick_group+:COLS_W] |
                ({COLS_W{elim_exit_take[pick_stage]}} & elim_chain_index[COLS_W*pick_stage+:COLS_W]);
            elim_pick_cost_next[COST_W*pick_group+:COST_W] = elim_pick_cost_next[COST_W*pick_group+:COST_W] |
                ({COST_W{elim_exit_take[pick_stage]}} & elim_chain_cost[COST_W*pick_stage+:COST_W]);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_pick_valid_q <= {GROUPS{1'b0}};
            elim_pick_synd_q  <= {GROUPS{1'b0}};
        end else if (seq_chain_clear) begin
            elim_pick_valid_q <= {GROUPS{1'b0}};
            elim_pick_synd_q  <= {GROUPS{1'b0}};
        end else begin
            elim_pick_valid_q <= elim_pick_valid_next;
            elim_pick_synd_q  <= elim_pick_synd_next;
        end
    end

    always @(posedge clk) begin
        elim_pick_vec_q   <= elim_pick_vec_next;
        elim_pick_tag_q   <= elim_pick_tag_next;
        elim_pick_index_q <= elim_pick_index_next;
        elim_pick_cost_q  <= elim_pick_cost_next;
    end

    // SECOND PICK LEVEL
    // Only the selected group is nonzero, so the groups are ORed.
    reg                  elim_out_valid_q;
    reg                  elim_out_synd_q;
    reg     [  ROWS-1:0] elim_out_vec_q;
    reg     [  ROWS-1:0] elim_out_tag_q;
    reg     [COLS_W-1:0] elim_out_index_q;
    reg     [COST_W-1:0] elim_out_cost_q;

    reg     [  ROWS-1:0] elim_out_vec_next;
    reg     [  ROWS-1:0] elim_out_tag_next;
    reg     [COLS_W-1:0] elim_out_index_next;
    reg     [COST_W-1:0] elim_out_cost_next;
    integer              out_group;

    always @(*) begin
        elim_out_vec_next   = {ROWS{1'b0}};
        elim_out_tag_next   = {ROWS{1'b0}};
        elim_out_index_next = {COLS_W{1'b0}};
        elim_out_cost_next  = {COST_W{1'b0}};
        for (out_group = 0; out_group < GROUPS; out_group = out_group + 1) begin
            elim_out_vec_next = elim_out_vec_next | elim_pick_vec_q[ROWS*out_group+:ROWS];
            elim_out_tag_next = elim_out_tag_next | elim_pick_tag_q[ROWS*out_group+:ROWS];
            elim_out_index_next = elim_out_index_next | elim_pick_index_q[COLS_W*out_group+:COLS_W];
            elim_out_cost_next = elim_out_cost_next | elim_pick_cost_q[COST_W*out_group+:COST_W];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            elim_out_valid_q <= 1'b0;
            elim_out_synd_q  <= 1'b0;
        end else if (seq_chain_clear) begin
            elim_out_valid_q <= 1'b0;
            elim_out_synd_q  <= 1'b0;
        end else begin
            elim_out_valid_q <= |elim_pick_valid_q;
            elim_out_synd_q  <= |elim_pick_synd_q;
        end
    end

    always @(posedge clk) begin
        elim_out_vec_q   <= elim_out_vec_next;
        elim_out_tag_q   <= elim_out_tag_next;
        elim_out_index_q <= elim_out_index_next;
        elim_out_cost_q  <= elim_out_cost_next;
    end

    assign elim_out_valid = elim_out_valid_q;
    assign elim_out_synd  = elim_out_synd_q;
    assign elim_out_vec   = elim_out_vec_q;
    assign elim_out_tag   = elim_out_tag_q;
    assign elim_out_index = elim_out_index_q;
    assign elim_out_cost  = elim_out_cost_q;

    // RANK
    // Stages fill in order, so the valid bits are a thermometer and the rank
    // is the position of its top bit plus one.
    wire    [    ROWS:0] elim_rank_thermometer = {1'b0, elim_stage_valid};
    integer              rank_stage;
    reg     [RANK_W-1:0] elim_rank_value;

    always @(*) begin
        elim_rank = {RANK_W{1'b0}};
        for (rank_stage = 0; rank_stage < ROWS; rank_stage = rank_stage + 1) begin
            elim_rank_value = rank_stage[RANK_W-1:0] + 1'b1;
            if (elim_rank_thermometer[rank_stage] && !elim_rank_thermometer[rank_stage+1]) begin
                elim_rank = elim_rank | elim_rank_value;
            end
        end
    end

endmodule
