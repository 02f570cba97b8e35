// Output unit: maps the chosen candidate to natural column order, checks it and packs the result.

module ajk_osd_out #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    // Every unit takes the block's four size parameters, and this one sizes
    // nothing by the search limits.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [7:0] cfg_rows,

    // COMMANDS
    input  wire [MAX_ROWS-1:0] seq_syndrome,
    input  wire                seq_out_valid,
    input  wire [         1:0] seq_out_kind,
    input  wire [         7:0] seq_out_tag,
    input  wire [         2:0] seq_out_error,
    output wire                out_cmd_ready,
    output wire                out_done,
    input  wire [MAX_COLS-1:0] order_rec_hard,

    // SWEEP CHOICE
    input  wire                  sweep_valid,
    input  wire [  MAX_ROWS-1:0] sweep_bits,
    input  wire                  sweep_n1_valid,
    input  wire [           8:0] sweep_n1_col,
    input  wire                  sweep_n2_valid,
    input  wire [           8:0] sweep_n2_col,
    input  wire [           7:0] sweep_index,
    input  wire [          15:0] sweep_cost,
    output wire                  out_sweep_take,
    input  wire [MAX_ROWS*9-1:0] elim_stage_col,
    input  wire [           7:0] elim_rank,

    // H.E CHECK
    output wire                out_he_clear,
    output wire                out_he_valid,
    output wire [         8:0] out_he_col,
    input  wire [MAX_ROWS-1:0] colgen_he,
    input  wire                colgen_he_busy,

    // RESULT
    output wire                out_res_valid,
    output wire [        63:0] out_res_status,
    output wire [MAX_COLS-1:0] out_res_corr,
    input  wire                host_res_ready
);

    `include "ajk_osd_defs.vh"

    localparam integer R = MAX_ROWS;
    localparam integer C = MAX_COLS;
    localparam integer COL_W = AJK_OSD_COLS_W;
    localparam integer TAG_W = AJK_OSD_TAG_W;
    localparam integer ERR_W = AJK_OSD_ERR_W;
    localparam integer RANK_W = AJK_OSD_RANK_W;
    localparam integer INDEX_W = AJK_OSD_INDEX_W;
    localparam integer SUM_W = AJK_OSD_SUM_W;
    localparam integer RESID_W = AJK_OSD_RESID_W;
    localparam integer PREFIX_LEVELS = (R > 1) ? $clog2(R) : 1;
    localparam integer GROUPS = (R + 7) / 8;  // residual popcount, eight bits a group
    localparam integer PARTS = (GROUPS + 5) / 6;  // six groups a partial sum

    localparam [2:0] STATE_IDLE = 3'd0;
    localparam [2:0] STATE_SWEEP = 3'd1;  // waiting for the sweep's choice
    localparam [2:0] STATE_MAP = 3'd2;  // set columns to the correction and H.e
    localparam [2:0] STATE_DRAIN = 3'd3;  // H.e settling
    localparam [2:0] STATE_COUNT = 3'd4;  // residual popcount
    localparam [2:0] STATE_RESULT = 3'd5;  // result offered to the host

    // COMMAND
    reg [2:0] out_state_q;
    reg out_done_q;
    reg [TAG_W-1:0] out_tag_q;
    reg out_osd_q;
    reg out_solved_q;
    reg [ERR_W-1:0] out_error_q;
    reg [RANK_W-1:0] out_rank_q;
    reg [RESID_W-1:0] out_resid_q;
    reg [INDEX_W-1:0] out_index_q;
    reg [SUM_W-1:0] out_cost_q;
    reg [C-1:0] out_corr_q;

    wire out_idle = (out_state_q == STATE_IDLE);
    wire out_cmd_take = out_idle && seq_out_valid;
    wire out_cmd_decode = (seq_out_kind == AJK_OSD_CMD_DECODE);
    wire out_cmd_bypass = (seq_out_kind == AJK_OSD_CMD_BYPASS);
    wire out_take = (out_state_q == STATE_SWEEP) && sweep_valid;
    wire out_res_take = (out_state_q == STATE_RESULT) && host_res_ready;

    // MAPPING WALK
    // The chosen pivots are walked lowest first, one a cycle, clearing each
    // as it goes. The two non-pivot columns follow.
    reg [R-1:0] out_walk_bits_q;
    reg out_walk_n1_valid_q;
    reg [COL_W-1:0] out_walk_n1_col_q;
    reg out_walk_n2_valid_q;
    reg [COL_W-1:0] out_walk_n2_col_q;
    wire out_walk_any = |out_walk_bits_q;
    wire               out_walk_issue = (out_state_q == STATE_MAP) &&
        (out_walk_any || out_walk_n1_valid_q || out_walk_n2_valid_q);
    wire out_walk_end = (out_state_q == STATE_MAP) && !out_walk_issue;

    // lowest set bit by a parallel prefix OR of the bits out_below each position
    wire [R-1:0] out_walk_lowest;

    genvar level;
    generate
        for (level = 0; level <= PREFIX_LEVELS; level = level + 1) begin : g_prefix
            wire [R-1:0] out_below;

            if (level == 0) begin : g_shift
                if (R > 1) begin : g_wide
                    assign out_below = {out_walk_bits_q[R-2:0], 1'b0};
                end else begin : g_one
                    assign out_below = 1'b0;
                end
            end else begin : g_or
                localparam integer SPAN = 1 << (level - 1);

                if (SPAN < R) begin : g_reach
                    assign out_below = g_prefix[level-1].out_below |
                        {g_prefix[level-1].out_below[R-SPAN-1:0], {SPAN{1'b0}}};
                end else begin : g_pass
                    assign out_below = g_prefix[level-1].out_below;
                end
            end
        end
    endgenerate

    assign out_walk_lowest = out_walk_bits_q & ~g_prefix[PREFIX_LEVELS].out_below;

    // PICK AND COLUMN STAGES
    reg                 out_pick_valid_q;
    reg                 out_pick_direct_q;  // a non-pivot column, no stage lookup
    reg     [    R-1:0] out_pick_onehot_q;
    reg     [COL_W-1:0] out_pick_col_q;
    reg                 out_map_valid_q;
    reg     [COL_W-1:0] out_map_col_q;
    reg     [COL_W-1:0] out_pick_stage_col;
    integer             stage;

    always @(*) begin
        out_pick_stage_col = {COL_W{1'b0}};
        for (stage = 0; stage < R; stage = stage + 1) begin
            out_pick_stage_col = out_pick_stage_col |
                (elim_stage_col[stage*COL_W+:COL_W] & {COL_W{out_pick_onehot_q[stage]}});
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_pick_valid_q <= 1'b0;
            out_map_valid_q  <= 1'b0;
        end else begin
            out_pick_valid_q <= out_walk_issue;
            out_map_valid_q  <= out_pick_valid_q;
        end
    end

    always @(posedge clk) begin
        if (out_take) begin
            out_walk_bits_q     <= sweep_bits;
            out_walk_n1_valid_q <= sweep_n1_valid;
            out_walk_n1_col_q   <= sweep_n1_col;
            out_walk_n2_valid_q <= sweep_n2_valid;
            out_walk_n2_col_q   <= sweep_n2_col;
        end else if (out_walk_issue) begin
            if (out_walk_any) begin
                out_walk_bits_q <= out_walk_bits_q & ~out_walk_lowest;
            end else if (out_walk_n1_valid_q) begin
                out_walk_n1_valid_q <= 1'b0;
            end else begin
                out_walk_n2_valid_q <= 1'b0;
            end
        end

        if (out_walk_issue) begin
            out_pick_direct_q <= !out_walk_any;
            out_pick_onehot_q <= out_walk_lowest;
            out_pick_col_q    <= out_walk_n1_valid_q ? out_walk_n1_col_q : out_walk_n2_col_q;
        end

        if (out_pick_valid_q) begin
            out_map_col_q <= out_pick_direct_q ? out_pick_col_q : out_pick_stage_col;
        end
    end

    // RESIDUAL POPCOUNT
    reg [GROUPS*8-1:0] out_count_diff_q;
    reg [GROUPS*4-1:0] out_count_group_q;
    reg [PARTS*RESID_W-1:0] out_count_part_q;
    reg [3:0] out_count_valid_q;
    wire [GROUPS*8-1:0] out_count_diff;
    reg [GROUPS*4-1:0] out_count_group;
    reg [PARTS*RESID_W-1:0] out_count_part;
    reg [RESID_W-1:0] out_count_total;
    wire                     out_count_start = (out_state_q == STATE_DRAIN) && !out_pick_valid_q &&
        !out_map_valid_q && !colgen_he_busy;
    integer bit_index;
    integer group;
    integer part;

    // checks past the configured rows are left out
    genvar row;
    generate
        for (row = 0; row < GROUPS * 8; row = row + 1) begin : g_diff
            localparam [AJK_OSD_ROWS_W-1:0] ROW_AT = row;

            if (row < R) begin : g_row
                assign out_count_diff[row] = (colgen_he[row] ^ seq_syndrome[row]) && (ROW_AT < cfg_rows);
            end else begin : g_pad
                assign out_count_diff[row] = 1'b0;
            end
        end
    endgenerate

    always @(*) begin
        out_count_group = {(GROUPS * 4) {1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
            for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
                out_count_group[group*4+:4] = out_count_group[group*4+:4] +
                    {3'd0, out_count_diff_q[group*8+bit_index]};
            end
        end

        out_count_part = {(PARTS * RESID_W) {1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
            out_count_part[(group/6)*RESID_W+:RESID_W] = out_count_part[(group/6)*RESID_W+:RESID_W] +
                {{(RESID_W - 4) {1'b0}}, out_count_group_q[group*4+:4]};
        end

        out_count_total = {RESID_W{1'b0}};
        for (part = 0; part < PARTS; part = part + 1) begin
            out_count_total = out_count_total + out_count_part_q[part*RESID_W+:RESID_W];
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_count_valid_q <= 4'd0;
        end else begin
            out_count_valid_q <= {out_count_valid_q[2:0], out_count_start};
        end
    end

    always @(posedge clk) begin
        if (out_count_valid_q[0]) out_count_diff_q <= out_count_diff;
        if (out_count_valid_q[1]) out_count_group_q <= out_count_group;
        if (out_count_valid_q[2]) out_count_part_q <= out_count_part;
    end

    // JOB CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_state_q  <= STATE_IDLE;
            out_done_q   <= 1'b0;
            out_tag_q    <= {TAG_W{1'b0}};
            out_osd_q    <= 1'b0;
            out_solved_q <= 1'b0;
            out_error_q  <= AJK_OSD_JOB_OK;
            out_rank_q   <= {RANK_W{1'b0}};
            out_resid_q  <= {RESID_W{1'b0}};
            out_index_q  <= {INDEX_W{1'b0}};
            out_cost_q   <= {SUM_W{1'b0}};
        end else begin
            out_done_q <= 1'b0;

            case (out_state_q)
                STATE_IDLE: begin
                    if (out_cmd_take) begin
                        out_tag_q <= seq_out_tag;
                        out_osd_q <= out_cmd_decode;
                        out_solved_q <= out_cmd_bypass;
                        out_error_q  <= (out_cmd_decode || out_cmd_bypass) ? AJK_OSD_JOB_OK :
                                                                             seq_out_error;
                        out_rank_q <= {RANK_W{1'b0}};
                        out_resid_q <= {RESID_W{1'b0}};
                        out_index_q <= {INDEX_W{1'b0}};
                        out_cost_q <= {SUM_W{1'b0}};
                        if (out_cmd_decode) begin
                            out_state_q <= STATE_SWEEP;
                        end else begin
                            out_state_q <= STATE_RESULT;
                            out_done_q  <= 1'b1;
                        end
                    end
                end
                STATE_SWEEP: begin
                    if (out_take) begin
                        out_state_q <= STATE_MAP;
                        out_rank_q  <= elim_rank;
                        out_index_q <= sweep_index;
                        out_cost_q  <= sweep_cost;
                    end
                end
                STATE_MAP: begin
                    if (out_walk_end) out_state_q <= STATE_DRAIN;
                end
                STATE_DRAIN: begin
                    if (out_count_start) out_state_q <= STATE_COUNT;
                end
                STATE_COUNT: begin
                    if (out_count_valid_q[3]) begin
                        out_state_q  <= STATE_RESULT;
                        out_done_q   <= 1'b1;
                        out_resid_q  <= out_count_total;
                        out_solved_q <= (out_count_total == {RESID_W{1'b0}});
                    end
                end
                STATE_RESULT: begin
                    if (out_res_take) out_state_q <= STATE_IDLE;
                end
                default: out_state_q <= STATE_IDLE;
            endcase
        end
    end

    // CORRECTION
    genvar column;
    generate
        for (column = 0; column < C; column = column + 1) begin : g_corr
            localparam [COL_W-1:0] COL_AT = column;

            always @(posedge clk) begin
                if (out_cmd_take) begin
                    out_corr_q[column] <= out_cmd_bypass && order_rec_hard[column];
                end else if (out_map_valid_q && (out_map_col_q == COL_AT)) begin
                    out_corr_q[column] <= 1'b1;
                end
            end
        end
    endgenerate

    // STATUS BEAT
    reg [AJK_OSD_BEAT_W-1:0] out_status;

    always @(*) begin
        out_status                                 = {AJK_OSD_BEAT_W{1'b0}};
        out_status[AJK_OSD_RES_TAG_LSB+:TAG_W]     = out_tag_q;
        out_status[AJK_OSD_RES_SOLVED]             = out_solved_q;
        out_status[AJK_OSD_RES_OSD]                = out_osd_q;
        out_status[AJK_OSD_RES_ERR_LSB+:ERR_W]     = out_error_q;
        out_status[AJK_OSD_RES_RANK_LSB+:RANK_W]   = out_rank_q;
        out_status[AJK_OSD_RES_RESID_LSB+:RESID_W] = out_resid_q;
        out_status[AJK_OSD_RES_INDEX_LSB+:INDEX_W] = out_index_q;
        out_status[AJK_OSD_RES_COST_LSB+:SUM_W]    = out_cost_q;
    end

    // OUTPUTS
    assign out_cmd_ready  = out_idle;
    assign out_done       = out_done_q;
    assign out_sweep_take = out_take;
    assign out_he_clear   = out_take;
    assign out_he_valid   = out_map_valid_q;
    assign out_he_col     = out_map_col_q;
    assign out_res_valid  = (out_state_q == STATE_RESULT);
    assign out_res_status = out_status;
    assign out_res_corr   = out_corr_q;

endmodule
