// Lane positions and the shifts of every slot and cluster type, derived in the commit.

module ajk_host_commit_shifts #(
    parameter integer LANES = 121
) (
    input wire clk,
    input wire rst_n,

    // SEQUENCE
    input wire                       host_commit_step_size,
    input wire                       host_commit_step_lane,
    input wire                       host_commit_step_type_share,
    input wire [$clog2(LANES+1)-1:0] host_commit_lane_index_q,
    input wire [                2:0] host_commit_share_k1_q,

    // CHECKED FIELDS
    input wire       host_commit_slot_check_valid_q,
    input wire [3:0] host_commit_slot_check_x_q,
    input wire [3:0] host_commit_delta_x_q,
    input wire [3:0] host_commit_delta_y_q,

    // CONFIGURATION
    input wire [3:0] host_regs_lift_m,
    input wire       cfg_fold2,
    input wire [6:0] cfg_lane_count,

    // DERIVED SHIFTS
    output reg [LANES*4-1:0] cfg_lane_j,
    output reg [       31:0] cfg_slot_word_off,
    output reg [   32*7-1:0] cfg_slot_group_rot,
    output reg [       15:0] cfg_type_xchg_word_off,
    output reg [   16*7-1:0] cfg_type_xchg_group_rot,
    output reg [   16*4-1:0] cfg_type_xchg_lane_rot
);

    localparam integer LANE_INDEX_W = $clog2(LANES + 1);

    // LANE POSITIONS
    reg [3:0] host_commit_lane_pos_q;

    // Both sides are widened to 32 bits, because the lane index is narrower
    // than the lane count at reduced LANES.
    wire host_commit_lane_in_use =
        ({{(32 - LANE_INDEX_W) {1'b0}}, host_commit_lane_index_q} < {25'd0, cfg_lane_count});

    // SLOT SHIFTS
    wire host_commit_slot_word_off = cfg_fold2 && host_commit_slot_check_x_q[0];
    wire [3:0] host_commit_slot_quotient = cfg_fold2 ? {1'b0, host_commit_slot_check_x_q[3:1]} : host_commit_slot_check_x_q;
    wire [6:0] host_commit_slot_group = {3'd0, host_commit_slot_quotient} * {3'd0, host_regs_lift_m};

    // EXCHANGE SHIFTS
    wire host_commit_xchg_word_off = cfg_fold2 && host_commit_delta_x_q[0];
    wire [3:0] host_commit_xchg_quotient = cfg_fold2 ? {1'b0, host_commit_delta_x_q[3:1]} : host_commit_delta_x_q;
    wire host_commit_xchg_load = host_commit_step_type_share && (host_commit_share_k1_q == 3'd0);
    wire [6:0] host_commit_xchg_group = {3'd0, host_commit_xchg_quotient} * {3'd0, host_regs_lift_m};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_commit_lane_pos_q  <= 4'd0;
            cfg_lane_j              <= {(LANES * 4) {1'b0}};
            cfg_slot_word_off       <= 32'd0;
            cfg_slot_group_rot      <= {(32 * 7) {1'b0}};
            cfg_type_xchg_word_off  <= 16'd0;
            cfg_type_xchg_group_rot <= {(16 * 7) {1'b0}};
            cfg_type_xchg_lane_rot  <= {(16 * 4) {1'b0}};
        end else begin
            if (host_commit_step_size) begin
                host_commit_lane_pos_q <= 4'd0;
            end
            if (host_commit_step_lane) begin
                host_commit_lane_pos_q <= (host_commit_lane_pos_q == host_regs_lift_m - 1'b1) ? 4'd0 : host_commit_lane_pos_q + 1'b1;
            end

            // lane positions, shifted in from the top so that lane 0 ends at the bottom
            if (host_commit_step_lane) begin
                cfg_lane_j <= {
                    (host_commit_lane_in_use ? host_commit_lane_pos_q : 4'd0),
                    cfg_lane_j[LANES*4-1:4]
                };
            end

            // slot shifts, shifted in the same way
            if (host_commit_slot_check_valid_q) begin
                cfg_slot_word_off  <= {host_commit_slot_word_off, cfg_slot_word_off[31:1]};
                cfg_slot_group_rot <= {host_commit_slot_group, cfg_slot_group_rot[32*7-1:7]};
            end

            // exchange shifts, from the offset registered in the check step
            if (host_commit_xchg_load) begin
                cfg_type_xchg_word_off <= {host_commit_xchg_word_off, cfg_type_xchg_word_off[15:1]};
                cfg_type_xchg_group_rot <= {
                    host_commit_xchg_group, cfg_type_xchg_group_rot[16*7-1:7]
                };
                cfg_type_xchg_lane_rot <= {host_commit_delta_y_q, cfg_type_xchg_lane_rot[16*4-1:4]};
            end
        end
    end

endmodule
