// Edge-message memories with the forward and inverse shifters.

module ajk_msg #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1
) (
    input  wire                clk,
    input  wire                rst_n,

    // CONFIGURATION
    input  wire [3:0]          cfg_lift_m,
    input  wire [6:0]          cfg_lane_count,
    input  wire [LANES*4-1:0]  cfg_lane_j,

    // READ BEATS
    input  wire                seq_rd_valid,
    input  wire [7:0]          seq_rd_entry,
    input  wire [6:0]          seq_rd_group_rot,
    input  wire [3:0]          seq_rd_lane_rot,
    input  wire                seq_rd_first_iter,
    input  wire [35:0]         seq_rd_tag,
    input  wire [LANES-1:0]    seq_rd_syndrome,
    input  wire                seq_bank,
    input  wire [LANES*17-1:0] vnu_rd_post,

    // BEATS TO THE CHECK UNITS
    output reg                 msg_beat_valid,
    output reg  [LANES*17-1:0] msg_beat_post,
    output reg  [LANES*10-1:0] msg_beat_old0,
    output reg  [LANES*10-1:0] msg_beat_old1,
    output reg  [35:0]         msg_beat_tag,
    output reg  [LANES-1:0]    msg_beat_syndrome,

    // EDGE WRITES
    input  wire                vnu_wr_valid,
    input  wire [7:0]          vnu_wr_entry,
    input  wire [1:0]          vnu_wr_plane_en,
    input  wire [LANES*10-1:0] vnu_wr_msg0,
    input  wire [LANES*10-1:0] vnu_wr_msg1,

    // INVERSE SHIFT OF THE PLANE SUM
    input  wire                vnu_sum_valid,
    input  wire [LANES*12-1:0] vnu_sum_delta,
    input  wire [6:0]          vnu_sum_group_rot,
    input  wire [3:0]          vnu_sum_lane_rot,
    output reg                 msg_sh_valid,
    output reg  [LANES*12-1:0] msg_sh_delta,

    output wire                msg_idle
);

`include "ajk_defs.vh"

    localparam integer BANKS   = 2;
    localparam integer PLANES  = 2;
    localparam integer BUILT   = (CLUSTER_ENABLE != 0) ? PLANES : 1;  // planes with a RAM
    localparam integer RAMS    = BANKS * PLANES;
    localparam integer DEPTH   = AJK_EDGE_DEPTH;
    localparam integer GROT_W  = AJK_GROT_W;
    localparam integer ROT_W   = AJK_ROT_W;
    localparam integer TAG_W   = AJK_BEAT_TAG_W;
    localparam integer POST_W  = AJK_POST_W;
    localparam integer LLR_W   = AJK_LLR_W;
    localparam integer DELTA_W = AJK_DELTA_W;
    localparam integer MSG_W   = LANES * LLR_W;
    localparam integer WORD_W  = LANES * POST_W;
    localparam integer SUM_W   = LANES * DELTA_W;

    genvar bank;
    genvar plane;

    // EDGE MEMORIES
    // Every iteration reads bank seq_bank and writes the other one, so each
    // single-port RAM sees either reads or writes for a whole iteration.
    wire [RAMS-1:0]  ram_read;
    wire [RAMS-1:0]  ram_write;
    wire [MSG_W-1:0] ram_rdata [0:RAMS-1];
    wire [MSG_W-1:0] wr_msg    [0:PLANES-1];

    assign wr_msg[0] = vnu_wr_msg0;
    assign wr_msg[1] = vnu_wr_msg1;

    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
                localparam integer RAM     = bank * PLANES + plane;
                localparam [0:0]   BANK_ID = bank;

                wire read_bank = (seq_bank == BANK_ID);

                assign ram_read[RAM]  = seq_rd_valid && read_bank;
                assign ram_write[RAM] = vnu_wr_valid && vnu_wr_plane_en[plane] && !read_bank;

                if (plane < BUILT) begin : g_ram
                    ajk_ram_sp #(
                        .DEPTH(DEPTH),
                        .WIDTH(MSG_W)
                    ) u_ram (
                        .clk       (clk),
                        .ram_enable(ram_read[RAM] || ram_write[RAM]),
                        .ram_write (ram_write[RAM]),
                        .ram_addr  (read_bank ? seq_rd_entry : vnu_wr_entry),
                        .ram_wdata (wr_msg[plane]),
                        .ram_rdata (ram_rdata[RAM])
                    );
                end else begin : g_no_ram
                    assign ram_rdata[RAM] = {MSG_W{1'b0}};
                end
            end
        end
    endgenerate

    // RAM STAGE
    reg               valid_ram;
    reg               bank_ram;
    reg               first_iter_ram;
    reg [GROT_W-1:0]  group_rot_ram;
    reg [ROT_W-1:0]   lane_rot_ram;
    reg [TAG_W-1:0]   tag_ram;
    reg [LANES-1:0]   syndrome_ram;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_ram <= 1'b0;
        end else begin
            valid_ram <= seq_rd_valid;
        end
    end

    always @(posedge clk) begin
        if (seq_rd_valid) begin
            bank_ram       <= seq_bank;
            first_iter_ram <= seq_rd_first_iter;
            group_rot_ram  <= seq_rd_group_rot;
            lane_rot_ram   <= seq_rd_lane_rot;
            tag_ram        <= seq_rd_tag;
            syndrome_ram   <= seq_rd_syndrome;
        end
    end

    // FORWARD SHIFT
    wire [WORD_W-1:0] post_check_ram;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (POST_W),
        .INVERSE(0)
    ) u_shift_read (
        .shift_in      (vnu_rd_post),
        .shift_group   (group_rot_ram),
        .shift_lane    (lane_rot_ram),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (post_check_ram)
    );

    // BEAT STAGE
    // Stored messages of a job's first iteration were never written in that
    // job, so they are replaced by 0 here.
    wire [MSG_W-1:0] old0_ram = bank_ram ? ram_rdata[PLANES] : ram_rdata[0];
    wire [MSG_W-1:0] old1_ram = bank_ram ? ram_rdata[PLANES+1] : ram_rdata[1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            msg_beat_valid <= 1'b0;
        end else begin
            msg_beat_valid <= valid_ram;
        end
    end

    always @(posedge clk) begin
        if (valid_ram) begin
            msg_beat_post     <= post_check_ram;
            msg_beat_old0     <= first_iter_ram ? {MSG_W{1'b0}} : old0_ram;
            msg_beat_old1     <= first_iter_ram ? {MSG_W{1'b0}} : old1_ram;
            msg_beat_tag      <= tag_ram;
            msg_beat_syndrome <= syndrome_ram;
        end
    end

    // INVERSE SHIFT
    wire [SUM_W-1:0] delta_column;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (DELTA_W),
        .INVERSE(1)
    ) u_shift_write (
        .shift_in      (vnu_sum_delta),
        .shift_group   (vnu_sum_group_rot),
        .shift_lane    (vnu_sum_lane_rot),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (delta_column)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            msg_sh_valid <= 1'b0;
        end else begin
            msg_sh_valid <= vnu_sum_valid;
        end
    end

    always @(posedge clk) begin
        if (vnu_sum_valid) begin
            msg_sh_delta <= delta_column;
        end
    end

    assign msg_idle = !(valid_ram || msg_beat_valid || msg_sh_valid);

endmodule
