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
    wire [6:0] group_amount;
    wire [3:0] lane_amount;
    wire [6:0] group_wrap;
    wire [3:0] lane_wrap;

    generate
        if (INVERSE != 0) begin : g_inverse_amount
            assign group_amount = (shift_group == 7'd0) ? 7'd0 : cfg_lane_count - shift_group;
            assign lane_amount  = (shift_lane == 4'd0) ? 4'd0 : cfg_lift_m - shift_lane;
        end else begin : g_forward_amount
            assign group_amount = shift_group;
            assign lane_amount  = shift_lane;
        end
    endgenerate

    // Room left before the wrap, negative when the amount passes it. A lane goes
    // down while its position is below the room, which is j + b < m without an
    // adder in every lane.
    wire [7:0] group_room = {1'b0, cfg_lane_count} - {1'b0, group_amount};
    wire [4:0] lane_room = {1'b0, cfg_lift_m} - {1'b0, lane_amount};

    assign group_wrap = group_room[6:0];
    assign lane_wrap  = lane_room[3:0];

    // LANE LEVEL
    wire [LANES*WIDTH-1:0] lane_down [0:LANE_STAGES];
    wire [LANES*WIDTH-1:0] lane_up   [0:LANE_STAGES];
    wire [LANES*WIDTH-1:0] lane_rotated;

    assign lane_down[0] = shift_in;
    assign lane_up[0]   = shift_in;

    genvar stage;
    genvar lane;
    generate
        for (stage = 0; stage < LANE_STAGES; stage = stage + 1) begin : g_lane_stage
            assign lane_down[stage+1] = lane_amount[stage] ?
                (lane_down[stage] >> ((1 << stage) * WIDTH)) : lane_down[stage];
            assign lane_up[stage+1] = lane_wrap[stage] ?
                (lane_up[stage] << ((1 << stage) * WIDTH)) : lane_up[stage];
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_select
            wire lane_down_sel = !lane_room[4] && ({1'b0, cfg_lane_j[lane*4+:4]} < lane_room);
            assign lane_rotated[lane*WIDTH +: WIDTH] = lane_down_sel ?
                lane_down[LANE_STAGES][lane*WIDTH +: WIDTH] :
                lane_up[LANE_STAGES][lane*WIDTH +: WIDTH];
        end
    endgenerate

    // GROUP LEVEL
    wire [LANES*WIDTH-1:0] group_down[0:GROUP_STAGES];
    wire [LANES*WIDTH-1:0] group_up  [0:GROUP_STAGES];

    assign group_down[0] = lane_rotated;
    assign group_up[0]   = lane_rotated;

    generate
        for (stage = 0; stage < GROUP_STAGES; stage = stage + 1) begin : g_group_stage
            assign group_down[stage+1] = group_amount[stage] ?
                (group_down[stage] >> ((1 << stage) * WIDTH)) : group_down[stage];
            assign group_up[stage+1] = group_wrap[stage] ?
                (group_up[stage] << ((1 << stage) * WIDTH)) : group_up[stage];
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_group_select
            wire group_down_sel = !group_room[7] && (lane < group_room);
            wire lane_used = (lane < cfg_lane_count);
            assign shift_out[lane*WIDTH +: WIDTH] = !lane_used ? {WIDTH{1'b0}} :
                group_down_sel ?
                group_down[GROUP_STAGES][lane*WIDTH +: WIDTH] :
                group_up[GROUP_STAGES][lane*WIDTH +: WIDTH];
        end
    endgenerate

endmodule
