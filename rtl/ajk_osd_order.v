// Post-processor order banks: soft values ranked as they arrive and issued in rank order.

module ajk_osd_order #(
    // Every unit takes the block's four size parameters, and this one needs
    // only the column count.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_ROWS    = 144,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MAX_COLS    = 288,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [8:0] cfg_cols,

    // SOFT BEATS
    input wire        host_soft_beat,
    input wire        host_soft_first,
    input wire [47:0] host_soft_data,
    input wire [ 8:0] host_soft_col,
    input wire        host_soft_done,
    input wire [ 7:0] host_soft_tag,
    input wire [ 1:0] host_soft_error,

    // RECORDS
    output wire                order_bank_free,
    output wire                order_fill_bank,
    output wire [         1:0] order_rec_count,
    output wire                order_rec_valid,
    output wire                order_rec_bank,
    output wire [         7:0] order_rec_tag,
    output wire [         1:0] order_rec_error,
    output wire [MAX_COLS-1:0] order_rec_hard,
    input  wire                seq_rec_issue,
    input  wire                seq_rec_release,

    // ISSUE
    output wire       order_issue_valid,
    output wire [8:0] order_issue_col,
    output wire       order_issue_synd
);

    `include "ajk_osd_defs.vh"

    localparam integer COLS = MAX_COLS;
    localparam integer LANES = AJK_OSD_SOFT_LANES;
    localparam integer SOFT_W = AJK_OSD_SOFT_W;
    localparam integer COLS_W = AJK_OSD_COLS_W;
    localparam integer TAG_W = AJK_OSD_TAG_W;
    localparam integer BEAT_W = COLS_W - 2;  // beat index of a column, four columns a beat
    localparam integer DELTA_W = 3;  // new columns ahead of a stored one, 0 to 4
    localparam integer PLACE_W = 2;  // columns of the same beat ahead, 0 to 3
    localparam integer GROUP = 16;  // columns a first-stage count covers
    localparam integer GROUP_W = 5;
    localparam integer GROUPS = (COLS + GROUP - 1) / GROUP;
    localparam integer TREE_LEAVES = 1 << $clog2(GROUPS);

    // BANK STATE
    reg order_fill_bank_q;  // the bank that the current or next record fills
    reg order_oldest_q;  // the bank of the oldest held record
    reg order_filling_q;
    reg [1:0] order_held_q;  // complete and not released
    reg [1:0] order_final_q;  // ranks final
    reg [2*TAG_W-1:0] order_tag_q;
    reg [3:0] order_error_q;

    // BANK CONTENTS
    reg [SOFT_W*COLS-1:0] order_soft_q[0:1];
    reg [COLS_W*COLS-1:0] order_rank_q[0:1];
    reg [COLS-1:0] order_hard_q[0:1];

    // LIVE COLUMNS
    reg [COLS-1:0] order_col_live;  // column below cfg_cols
    reg [COLS-1:0] order_col_stored;  // column written by an earlier beat of the record
    integer col;

    always @(*) begin
        for (col = 0; col < COLS; col = col + 1) begin
            order_col_live[col]   = (col < cfg_cols);
            order_col_stored[col] = (col < host_soft_col);
        end
    end

    // STAGE 1, COMPARE THE BEAT WITH THE STORED COLUMNS
    // A stored column always has a lower index than a new one, so the new
    // column is ahead only on a strictly lower soft value.
    reg [LANES-1:0] order_lane_live;
    reg [LANES*COLS-1:0] order_ahead_s1;  // stored column ahead of lane, at [lane*COLS + col]
    reg [DELTA_W*COLS-1:0] order_delta_s1;  // new columns ahead of the stored column
    reg [PLACE_W*LANES-1:0] order_place_s1;  // lanes of the beat ahead of the lane
    reg [SOFT_W*COLS-1:0] order_fill_soft;
    reg signed [SOFT_W-1:0] order_stored_value;
    reg signed [SOFT_W-1:0] order_lane_value;
    reg signed [SOFT_W-1:0] order_other_value;
    reg [DELTA_W-1:0] order_delta_sum;
    reg [PLACE_W-1:0] order_place_sum;
    reg order_lane_ahead;
    integer lane;
    integer other;

    always @(*) begin
        order_fill_soft = order_fill_bank_q ? order_soft_q[1] : order_soft_q[0];
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            order_lane_live[lane] = host_soft_beat && ({1'b0, host_soft_col} + lane[9:0] < {1'b0, cfg_cols});
        end

        for (col = 0; col < COLS; col = col + 1) begin
            order_stored_value = order_fill_soft[SOFT_W*col+:SOFT_W];
            order_delta_sum    = {DELTA_W{1'b0}};
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                order_lane_value = host_soft_data[SOFT_W*lane+:SOFT_W];
                order_lane_ahead = order_lane_live[lane] && (order_lane_value < order_stored_value);
                order_delta_sum = order_delta_sum + {{(DELTA_W - 1) {1'b0}}, order_lane_ahead};
                order_ahead_s1[COLS*lane+col] = order_lane_live[lane] && order_col_stored[col] &&
                    !(order_lane_value < order_stored_value);
            end
            order_delta_s1[DELTA_W*col+:DELTA_W] = order_col_stored[col] ? order_delta_sum : {DELTA_W{1'b0}};
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin
            order_lane_value = host_soft_data[SOFT_W*lane+:SOFT_W];
            order_place_sum  = {PLACE_W{1'b0}};
            for (other = 0; other < LANES; other = other + 1) begin
                order_other_value = host_soft_data[SOFT_W*other+:SOFT_W];
                if (order_lane_live[other] && (((other < lane) && (order_other_value <= order_lane_value)) ||
                                               ((other > lane) && (order_other_value < order_lane_value)))) begin
                    order_place_sum = order_place_sum + 1'b1;
                end
            end
            order_place_s1[PLACE_W*lane+:PLACE_W] = order_place_sum;
        end
    end

    // STAGE 2, PARTIAL COUNTS
    reg order_beat_s2;
    reg order_bank_s2;
    reg [BEAT_W-1:0] order_beat_index_s2;
    reg [LANES-1:0] order_live_s2;
    reg [PLACE_W*LANES-1:0] order_place_s2;
    reg [LANES*COLS-1:0] order_ahead_s2;
    reg [DELTA_W*COLS-1:0] order_delta_s2;
    reg order_done_s2;
    reg order_done_bank_s2;

    reg [GROUP_W*GROUPS*LANES-1:0] order_group_s2;
    reg [GROUP-1:0] order_group_bits;
    integer group;
    integer bit_index;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            for (group = 0; group < GROUPS; group = group + 1) begin
                for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
                    order_group_bits[bit_index] = (GROUP * group + bit_index < COLS) ?
                        order_ahead_s2[COLS*lane+GROUP*group+bit_index] : 1'b0;
                end
                order_group_s2[GROUP_W*(GROUPS*lane+group)+:GROUP_W] = order_count16(order_group_bits);
            end
        end
    end

    // STAGE 3, RANKS OF THE NEW COLUMNS
    reg order_beat_s3;
    reg order_bank_s3;
    reg [BEAT_W-1:0] order_beat_index_s3;
    reg [LANES-1:0] order_live_s3;
    reg [PLACE_W*LANES-1:0] order_place_s3;
    reg [GROUP_W*GROUPS*LANES-1:0] order_group_s3;
    reg [DELTA_W*COLS-1:0] order_delta_s3;
    reg order_done_s3;
    reg order_done_bank_s3;

    reg [COLS_W-1:0] order_tree[0:2*TREE_LEAVES-1];
    reg [COLS_W*LANES-1:0] order_new_rank_s3;
    integer node;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            for (node = 0; node < TREE_LEAVES; node = node + 1) begin
                order_tree[TREE_LEAVES+node] = (node < GROUPS) ?
                    {{(COLS_W - GROUP_W) {1'b0}}, order_group_s3[GROUP_W*(GROUPS*lane+node)+:GROUP_W]} :
                    {COLS_W{1'b0}};
            end
            for (node = TREE_LEAVES - 1; node > 0; node = node - 1) begin
                order_tree[node] = order_tree[2*node] + order_tree[2*node+1];
            end
            order_tree[0] = {COLS_W{1'b0}};
            order_new_rank_s3[COLS_W*lane+:COLS_W] = order_tree[1] +
                {{(COLS_W - PLACE_W) {1'b0}}, order_place_s3[PLACE_W*lane+:PLACE_W]};
        end
    end

    // RANK PIPELINE REGISTERS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_beat_s2       <= 1'b0;
            order_done_s2       <= 1'b0;
            order_beat_s3       <= 1'b0;
            order_done_s3       <= 1'b0;
            order_bank_s2       <= 1'b0;
            order_done_bank_s2  <= 1'b0;
            order_bank_s3       <= 1'b0;
            order_done_bank_s3  <= 1'b0;
            order_beat_index_s2 <= {BEAT_W{1'b0}};
            order_beat_index_s3 <= {BEAT_W{1'b0}};
            order_live_s2       <= {LANES{1'b0}};
            order_live_s3       <= {LANES{1'b0}};
        end else begin
            order_beat_s2       <= host_soft_beat;
            order_done_s2       <= host_soft_done;
            order_bank_s2       <= order_fill_bank_q;
            order_done_bank_s2  <= order_fill_bank_q;
            order_beat_index_s2 <= host_soft_col[COLS_W-1:2];
            order_live_s2       <= order_lane_live;
            order_beat_s3       <= order_beat_s2;
            order_done_s3       <= order_done_s2;
            order_bank_s3       <= order_bank_s2;
            order_done_bank_s3  <= order_done_bank_s2;
            order_beat_index_s3 <= order_beat_index_s2;
            order_live_s3       <= order_live_s2;
        end
    end

    always @(posedge clk) begin
        if (host_soft_beat) begin
            order_ahead_s2 <= order_ahead_s1;
            order_delta_s2 <= order_delta_s1;
            order_place_s2 <= order_place_s1;
        end
        if (order_beat_s2) begin
            order_group_s3 <= order_group_s2;
            order_delta_s3 <= order_delta_s2;
            order_place_s3 <= order_place_s2;
        end
    end

    // BANK WRITES
    // Soft values and hard decisions are written with the beat, ranks two
    // cycles later. The delta of a stored column is delayed as long, so it
    // always lands after that column's own rank.
    integer bank;

    always @(posedge clk) begin
        for (bank = 0; bank < AJK_OSD_BANKS; bank = bank + 1) begin
            for (col = 0; col < COLS; col = col + 1) begin
                if (host_soft_beat && (order_fill_bank_q == bank[0]) &&
                    (host_soft_col[COLS_W-1:2] == col[COLS_W-1:2]) && order_lane_live[col%LANES]) begin
                    order_soft_q[bank][SOFT_W*col+:SOFT_W] <= host_soft_data[SOFT_W*(col%LANES)+:SOFT_W];
                end

                if (order_beat_s3 && (order_bank_s3 == bank[0])) begin
                    if ((order_beat_index_s3 == col[COLS_W-1:2]) && order_live_s3[col%LANES]) begin
                        order_rank_q[bank][COLS_W*col+:COLS_W] <= order_new_rank_s3[COLS_W*(col%LANES)+:COLS_W];
                    end else if (order_delta_s3[DELTA_W*col+:DELTA_W] != {DELTA_W{1'b0}}) begin
                        order_rank_q[bank][COLS_W*col+:COLS_W] <= order_rank_q[bank][COLS_W*col+:COLS_W] +
                            {{(COLS_W - DELTA_W) {1'b0}}, order_delta_s3[DELTA_W*col+:DELTA_W]};
                    end
                end
            end
        end
    end

    // Hard decisions are cleared on the first beat, so a short record shows
    // no decisions of the record before it.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_hard_q[0] <= {COLS{1'b0}};
            order_hard_q[1] <= {COLS{1'b0}};
        end else begin
            for (bank = 0; bank < AJK_OSD_BANKS; bank = bank + 1) begin
                for (col = 0; col < COLS; col = col + 1) begin
                    if (host_soft_beat && (order_fill_bank_q == bank[0])) begin
                        if ((host_soft_col[COLS_W-1:2] == col[COLS_W-1:2]) && order_lane_live[col%LANES]) begin
                            order_hard_q[bank][col] <= host_soft_data[SOFT_W*(col%LANES)+SOFT_W-1];
                        end else if (host_soft_first) begin
                            order_hard_q[bank][col] <= 1'b0;
                        end
                    end
                end
            end
        end
    end

    // RECORD CONTROL
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_fill_bank_q <= 1'b0;
            order_oldest_q    <= 1'b0;
            order_filling_q   <= 1'b0;
            order_held_q      <= 2'b00;
            order_final_q     <= 2'b00;
            order_tag_q       <= {2 * TAG_W{1'b0}};
            order_error_q     <= 4'd0;
        end else begin
            if (host_soft_beat && host_soft_first) order_filling_q <= 1'b1;

            if (host_soft_done) begin
                order_filling_q                             <= 1'b0;
                order_fill_bank_q                           <= !order_fill_bank_q;
                order_held_q[order_fill_bank_q]             <= 1'b1;
                order_tag_q[TAG_W*order_fill_bank_q+:TAG_W] <= host_soft_tag;
                order_error_q[2*order_fill_bank_q+:2]       <= host_soft_error;
            end

            if (order_done_s3) order_final_q[order_done_bank_s3] <= 1'b1;

            if (seq_rec_release) begin
                order_oldest_q                <= !order_oldest_q;
                order_held_q[order_oldest_q]  <= 1'b0;
                order_final_q[order_oldest_q] <= 1'b0;
            end
        end
    end

    // ISSUE COUNTER
    reg order_issue_active_q;
    reg order_issue_bank_q;
    reg [COLS_W-1:0] order_issue_rank_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_issue_active_q <= 1'b0;
            order_issue_bank_q   <= 1'b0;
            order_issue_rank_q   <= {COLS_W{1'b0}};
        end else if (seq_rec_issue) begin
            order_issue_active_q <= 1'b1;
            order_issue_bank_q   <= order_oldest_q;
            order_issue_rank_q   <= {COLS_W{1'b0}};
        end else if (order_issue_active_q) begin
            order_issue_rank_q <= order_issue_rank_q + 1'b1;
            if (order_issue_rank_q == cfg_cols) order_issue_active_q <= 1'b0;
        end
    end

    // ISSUE STAGE 1, MATCH EVERY RANK WITH THE COUNTER
    reg [COLS_W*COLS-1:0] order_issue_ranks;
    reg [COLS-1:0] order_issue_hit;

    always @(*) begin
        order_issue_ranks = order_issue_bank_q ? order_rank_q[1] : order_rank_q[0];
        for (col = 0; col < COLS; col = col + 1) begin
            order_issue_hit[col] = order_col_live[col] && (order_issue_ranks[COLS_W*col+:COLS_W] == order_issue_rank_q);
        end
    end

    reg order_issue_valid_s2;
    reg order_issue_synd_s2;
    reg [COLS-1:0] order_issue_hit_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_issue_valid_s2 <= 1'b0;
            order_issue_synd_s2  <= 1'b0;
            order_issue_hit_s2   <= {COLS{1'b0}};
        end else begin
            order_issue_valid_s2 <= order_issue_active_q;
            order_issue_synd_s2  <= order_issue_active_q && (order_issue_rank_q == cfg_cols);
            order_issue_hit_s2   <= order_issue_active_q ? order_issue_hit : {COLS{1'b0}};
        end
    end

    // ISSUE STAGE 2, ENCODE THE ONE-HOT MATCH
    reg [COLS_W-1:0] order_issue_encoded;

    always @(*) begin
        order_issue_encoded = {COLS_W{1'b0}};
        for (col = 0; col < COLS; col = col + 1) begin
            if (order_issue_hit_s2[col]) order_issue_encoded = order_issue_encoded | col[COLS_W-1:0];
        end
    end

    reg order_issue_valid_q;
    reg order_issue_synd_q;
    reg [COLS_W-1:0] order_issue_col_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            order_issue_valid_q <= 1'b0;
            order_issue_synd_q  <= 1'b0;
            order_issue_col_q   <= {COLS_W{1'b0}};
        end else begin
            order_issue_valid_q <= order_issue_valid_s2;
            order_issue_synd_q  <= order_issue_synd_s2;
            order_issue_col_q   <= order_issue_encoded;
        end
    end

    // FIRST-STAGE COUNT
    function [GROUP_W-1:0] order_count16;
        input [GROUP-1:0] bits;
        reg [2:0] quarter[0:3];
        integer part;
        begin
            for (part = 0; part < 4; part = part + 1) begin
                quarter[part] = {2'b00, bits[4*part]} + {2'b00, bits[4*part+1]} + {2'b00, bits[4*part+2]} +
                    {2'b00, bits[4*part+3]};
            end
            order_count16 = ({2'b00, quarter[0]} + {2'b00, quarter[1]}) + ({2'b00, quarter[2]} + {2'b00, quarter[3]});
        end
    endfunction

    // OUTPUTS
    assign order_bank_free   = !order_filling_q && !order_held_q[order_fill_bank_q];
    assign order_fill_bank   = order_fill_bank_q;
    assign order_rec_count   = {1'b0, order_held_q[0]} + {1'b0, order_held_q[1]};
    assign order_rec_valid   = order_held_q[order_oldest_q] && order_final_q[order_oldest_q];
    assign order_rec_bank    = order_oldest_q;
    assign order_rec_tag     = order_tag_q[TAG_W*order_oldest_q+:TAG_W];
    assign order_rec_error   = order_error_q[2*order_oldest_q+:2];
    assign order_rec_hard    = order_oldest_q ? order_hard_q[1] : order_hard_q[0];
    assign order_issue_valid = order_issue_valid_q;
    assign order_issue_col   = order_issue_col_q;
    assign order_issue_synd  = order_issue_synd_q;

endmodule
