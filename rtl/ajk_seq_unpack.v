// Natural-order syndrome to check-word layout.

module ajk_seq_unpack #(
    parameter integer LANES = 121
) (
    input  wire [      143:0] seq_unpack_syndrome,  // natural order
    input  wire               cfg_fold2,
    input  wire [        6:0] cfg_lane_count,
    input  wire [        3:0] cfg_lift_m,
    input  wire [        7:0] cfg_rows,
    output wire [4*LANES-1:0] seq_unpack_words
);

    `include "ajk_defs.vh"

    localparam integer CHECKS = AJK_MAX_ROWS;
    localparam integer WORDS = AJK_CHECK_WORDS;
    localparam integer SHIFT_W = 9;

    // An m can reach the two-word fold only if some even l gives l*m above LANES
    // with l*m/2 within it. Lane k of word w then holds check (2*(k div m) + w)*m + k mod m.
    function integer fold2_reachable;
        input integer lift_m;
        integer lift_l;
        begin
            fold2_reachable = 0;
            for (lift_l = 2; lift_l <= AJK_MAX_LIFT; lift_l = lift_l + 2) begin
                if ((lift_l * lift_m > LANES) && ((lift_l / 2) * lift_m <= LANES)) begin
                    fold2_reachable = 1;
                end
            end
        end
    endfunction

    genvar lane;
    genvar m;
    genvar word;
    genvar row;

    // VALID CHECKS
    wire [CHECKS-1:0] seq_unpack_checks_used;
    wire [CHECKS-1:0] seq_unpack_checks_in;

    generate
        for (lane = 0; lane < CHECKS; lane = lane + 1) begin : g_check_mask
            assign seq_unpack_checks_used[lane] = (lane < cfg_rows);
        end
    endgenerate

    assign seq_unpack_checks_in = seq_unpack_syndrome & seq_unpack_checks_used;

    // LANES IN USE
    wire [LANES-1:0] seq_unpack_lanes_used;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_mask
            assign seq_unpack_lanes_used[lane] = (lane < cfg_lane_count);
        end
    endgenerate

    // ONE-WORD FOLD
    // A block row is N = l*m contiguous checks, so check word R is the syndrome
    // shifted down by R*N.
    wire [SHIFT_W-1:0] seq_unpack_block_size = {2'b00, cfg_lane_count};
    wire [SHIFT_W-1:0] seq_unpack_block_size2 = {1'b0, cfg_lane_count, 1'b0};
    wire [SHIFT_W-1:0] seq_unpack_block_size3 = seq_unpack_block_size + seq_unpack_block_size2;
    wire [SHIFT_W-1:0] seq_unpack_word_shift[0:WORDS-1];
    wire [LANES-1:0] seq_unpack_fold1_words[0:WORDS-1];

    assign seq_unpack_word_shift[0] = {SHIFT_W{1'b0}};
    assign seq_unpack_word_shift[1] = seq_unpack_block_size;
    assign seq_unpack_word_shift[2] = seq_unpack_block_size2;
    assign seq_unpack_word_shift[3] = seq_unpack_block_size3;

    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_fold1
            wire [CHECKS-1:0] shifted = seq_unpack_checks_in >> seq_unpack_word_shift[word];

            if (LANES >= CHECKS) begin : g_wide
                assign seq_unpack_fold1_words[word] = {{(LANES - CHECKS) {1'b0}}, shifted};
            end else begin : g_narrow
                wire unused_tail = ^shifted[CHECKS-1:LANES];

                assign seq_unpack_fold1_words[word] = shifted[LANES-1:0];
            end
        end
    endgenerate

    // TWO-WORD FOLD
    // One wiring pattern for every m that can fold in two, selected by cfg_lift_m.
    // Block row 1 takes the same wiring from the syndrome shifted down by one
    // block row (2N checks), which only reduced LANES can reach.
    localparam integer FOLD2_ROWS = WORDS / 2;

    wire [LANES-1:0] seq_unpack_fold2_words[0:WORDS-1];

    generate
        for (row = 0; row < FOLD2_ROWS; row = row + 1) begin : g_fold2_row
            wire [CHECKS-1:0] row_checks = (row == 0) ? seq_unpack_checks_in : (seq_unpack_checks_in >> seq_unpack_block_size2);
            wire [LANES-1:0] row_pattern[0:2*AJK_MAX_LIFT+1];

            assign row_pattern[0] = {LANES{1'b0}};
            assign row_pattern[1] = {LANES{1'b0}};

            for (m = 1; m <= AJK_MAX_LIFT; m = m + 1) begin : g_fold2_m
                for (word = 0; word < 2; word = word + 1) begin : g_word
                    wire [LANES-1:0] pattern;

                    if (fold2_reachable(m) != 0) begin : g_reachable
                        wire m_selected = (cfg_lift_m == m);

                        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                            localparam integer CHECK = (2 * (lane / m) + word) * m + lane % m;

                            if (CHECK < CHECKS) begin : g_wire
                                assign pattern[lane] = m_selected & row_checks[CHECK];
                            end else begin : g_none
                                assign pattern[lane] = 1'b0;
                            end
                        end
                    end else begin : g_unreachable
                        assign pattern = {LANES{1'b0}};
                    end

                    assign row_pattern[2*m+word] = row_pattern[2*(m-1)+word] | pattern;
                end
            end

            assign seq_unpack_fold2_words[2*row]   = row_pattern[2*AJK_MAX_LIFT];
            assign seq_unpack_fold2_words[2*row+1] = row_pattern[2*AJK_MAX_LIFT+1];
        end
    endgenerate

    // SELECT
    generate
        for (word = 0; word < WORDS; word = word + 1) begin : g_select
            assign seq_unpack_words[word*LANES+:LANES] = seq_unpack_lanes_used &
                (cfg_fold2 ? seq_unpack_fold2_words[word] : seq_unpack_fold1_words[word]);
        end
    endgenerate

endmodule
