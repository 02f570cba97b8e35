// Two-level cyclic shifter that applies a bivariate monomial to one folded word.

module ajk_shift #(
    parameter integer LANES   = 121,
    parameter integer WIDTH   = 17,
    parameter integer INVERSE = 0
) (
    input wire [LANES*WIDTH-1:0] shift_in,
    input wire [6:0] shift_group,  // group rotation in lanes, a multiple of m below N
    input wire [3:0] shift_lane,  // lane rotation, below m
    input wire [3:0] cfg_lift_m,
    input wire [6:0] cfg_lane_count,  // N = G * m
    input wire [LANES*4-1:0] cfg_lane_j,  // position of each lane within its group
    output wire [LANES*WIDTH-1:0] shift_out
);

    localparam integer GROUP_STAGES = 7;
    localparam integer LANE_STAGES = 4;

    // AMOUNTS
    // Room left before the wrap, negative when the amount passes it. A lane goes
    // down while its position is below the room, which is j + b < m without an
    // adder in every lane. The inverse amount N - g leaves a room of g itself
    // (N for g = 0), so the inverse room takes no subtraction behind it.
    wire [6:0] shift_group_amount;
    wire [3:0] shift_lane_amount;
    wire [7:0] shift_group_room;
    wire [4:0] shift_lane_room;
    wire [6:0] shift_group_wrap;
    wire [3:0] shift_lane_wrap;

    generate
        if (INVERSE != 0) begin : g_inverse_amount
            wire group_zero = (shift_group == 7'd0);
            wire lane_zero = (shift_lane == 4'd0);

            assign shift_group_amount = group_zero ? 7'd0 : cfg_lane_count - shift_group;
            assign shift_lane_amount  = lane_zero ? 4'd0 : cfg_lift_m - shift_lane;
            assign shift_group_room   = {1'b0, group_zero ? cfg_lane_count : shift_group};
            assign shift_lane_room    = {1'b0, lane_zero ? cfg_lift_m : shift_lane};
        end else begin : g_forward_amount
            assign shift_group_amount = shift_group;
            assign shift_lane_amount  = shift_lane;
            assign shift_group_room   = {1'b0, cfg_lane_count} - {1'b0, shift_group_amount};
            assign shift_lane_room    = {1'b0, cfg_lift_m} - {1'b0, shift_lane_amount};
        end
    endgenerate

    assign shift_group_wrap = shift_group_room[6:0];
    assign shift_lane_wrap  = shift_lane_room[3:0];

    // LANE LEVEL
    wire [LANES*WIDTH-1:0] shift_lane_down [0:LANE_STAGES];
    wire [LANES*WIDTH-1:0] shift_lane_up   [0:LANE_STAGES];
    wire [LANES*WIDTH-1:0] shift_lane_rotated;

    assign shift_lane_down[0] = shift_in;
    assign shift_lane_up[0]   = shift_in;

    genvar stage;
    genvar lane;
    generate
        for (stage = 0; stage < LANE_STAGES; stage = stage + 1) begin : g_lane_stage
            assign shift_lane_down[stage+1] = shift_lane_amount[stage] ?
                (shift_lane_down[stage] >> ((1 << stage) * WIDTH)) : shift_lane_down[stage];
            assign shift_lane_up[stage+1] = shift_lane_wrap[stage] ?
                (shift_lane_up[stage] << ((1 << stage) * WIDTH)) : shift_lane_up[stage];
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_select
            wire lane_down_sel = !shift_lane_room[4] && ({1'b0, cfg_lane_j[lane*4+:4]} < shift_lane_room);
            assign shift_lane_rotated[lane*WIDTH +: WIDTH] = lane_down_sel ?
                shift_lane_down[LANE_STAGES][lane*WIDTH +: WIDTH] :
                shift_lane_up[LANE_STAGES][lane*WIDTH +: WIDTH];
        end
    endgenerate

    // GROUP LEVEL
    wire [LANES*WIDTH-1:0] shift_group_down[0:GROUP_STAGES];
    wire [LANES*WIDTH-1:0] shift_group_up  [0:GROUP_STAGES];

    assign shift_group_down[0] = shift_lane_rotated;
    assign shift_group_up[0]   = shift_lane_rotated;

    generate
        for (stage = 0; stage < GROUP_STAGES; stage = stage + 1) begin : g_group_stage
            assign shift_group_down[stage+1] = shift_group_amount[stage] ?
                (shift_group_down[stage] >> ((1 << stage) * WIDTH)) : shift_group_down[stage];
            assign shift_group_up[stage+1] = shift_group_wrap[stage] ?
                (shift_group_up[stage] << ((1 << stage) * WIDTH)) : shift_group_up[stage];
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_group_select
            wire group_down_sel = !shift_group_room[7] && (lane < shift_group_room);
            wire lane_used = (lane < cfg_lane_count);
            assign shift_out[lane*WIDTH +: WIDTH] = !lane_used ? {WIDTH{1'b0}} :
                group_down_sel ?
                shift_group_down[GROUP_STAGES][lane*WIDTH +: WIDTH] :
                shift_group_up[GROUP_STAGES][lane*WIDTH +: WIDTH];
        end
    endgenerate

endmodule
