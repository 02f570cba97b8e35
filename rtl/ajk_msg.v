// Edge-message memories with the forward and inverse shifters.

module ajk_msg #(
    parameter integer LANES          = 121,
    parameter integer CLUSTER_ENABLE = 1,
    parameter integer CLU_ENGINES    = 3,
    // derived from the two above, never set by the parent
    parameter integer ENGINES        = (CLUSTER_ENABLE != 0) ? CLU_ENGINES : 1,
    parameter integer PLANES         = (CLUSTER_ENABLE != 0) ? 2 * CLU_ENGINES : 1
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [        3:0] cfg_lift_m,
    input wire [        6:0] cfg_lane_count,
    input wire [LANES*4-1:0] cfg_lane_j,

    // READ BEATS
    input wire                 seq_rd_valid,
    input wire [ENGINES*8-1:0] seq_rd_entry,
    input wire [  ENGINES-1:0] seq_rd_engine_en,
    input wire [          6:0] seq_rd_group_rot,
    input wire [          3:0] seq_rd_lane_rot,
    input wire                 seq_rd_first_iter,
    input wire [         35:0] seq_rd_tag,
    input wire [    LANES-1:0] seq_rd_syndrome,
    input wire                 seq_bank,
    input wire [ LANES*17-1:0] vnu_rd_post,

    // BEATS TO THE CHECK UNITS
    output reg                       msg_beat_valid,
    output reg [       LANES*17-1:0] msg_beat_post,
    output reg [PLANES*LANES*10-1:0] msg_beat_old,
    output reg [               35:0] msg_beat_tag,
    output reg [          LANES-1:0] msg_beat_syndrome,

    // EDGE WRITES
    input wire                       vnu_wr_valid,
    input wire [      ENGINES*8-1:0] vnu_wr_entry,
    input wire [         PLANES-1:0] vnu_wr_plane_en,
    input wire [PLANES*LANES*10-1:0] vnu_wr_msg,

    // INVERSE SHIFT OF THE PLANE SUM
    input  wire                vnu_sum_valid,
    input  wire [LANES*13-1:0] vnu_sum_delta,
    input  wire [         6:0] vnu_sum_group_rot,
    input  wire [         3:0] vnu_sum_lane_rot,
    output reg                 msg_sh_valid,
    output reg  [LANES*13-1:0] msg_sh_delta,

    output wire msg_idle
);

    `include "ajk_defs.vh"

    localparam integer BANKS = 2;
    localparam integer ROLES = (CLUSTER_ENABLE != 0) ? 2 : 1;  // planes of one engine
    localparam integer RAMS = BANKS * PLANES;
    localparam integer ENTRY_W = AJK_ENTRY_W;
    localparam integer GROT_W = AJK_GROT_W;
    localparam integer ROT_W = AJK_ROT_W;
    localparam integer TAG_W = AJK_BEAT_TAG_W;
    localparam integer POST_W = AJK_POST_W;
    localparam integer LLR_W = AJK_LLR_W;
    localparam integer DELTA_W = AJK_DELTA_W;
    localparam integer MSG_W = LANES * LLR_W;
    localparam integer WORD_W = LANES * POST_W;
    localparam integer SUM_W = LANES * DELTA_W;

    // Engine e >= 1 runs only in passes of at least e + 1 types, so it takes
    // part in at most 16 / (e + 1) passes of 16 entries each.
    function integer engine_depth;
        input integer index;
        begin
            if (index == 0) begin
                engine_depth = AJK_EDGE_DEPTH;
            end else begin
                engine_depth = (AJK_MAX_TYPES / (index + 1)) * AJK_PASS_ENTRIES;
            end
        end
    endfunction

    genvar engine;
    genvar bank;
    genvar role;
    genvar plane;

    // PLANES READ BY THE BEAT
    // Plain rows use plane 0 only, and an R2 word of a cluster pass has only
    // the c2 role, so the other planes are neither read nor sent.
    wire [       1:0] msg_kind_rd = seq_rd_tag[AJK_TAG_KIND_LSB+:2];
    wire              msg_cluster_rd = (msg_kind_rd != AJK_KIND_PLAIN);
    wire              msg_side_rd = seq_rd_tag[AJK_TAG_SIDE];
    wire [PLANES-1:0] msg_plane_rd;

    generate
        for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine_read
            wire msg_engine_rd = seq_rd_valid && seq_rd_engine_en[engine] && !seq_rd_first_iter;

            assign msg_plane_rd[engine*ROLES] = msg_engine_rd && !(msg_cluster_rd && msg_side_rd);

            if (ROLES > 1) begin : g_c2
                assign msg_plane_rd[engine*ROLES+1] = msg_engine_rd && msg_cluster_rd;
            end
        end
    endgenerate

    // EDGE MEMORIES
    // Every iteration reads bank seq_bank and writes the other one, so each
    // single-port RAM sees either reads or writes for a whole iteration.
    wire [      RAMS-1:0] msg_ram_read;
    wire [      RAMS-1:0] msg_ram_write;
    wire [RAMS*MSG_W-1:0] msg_ram_rdata;

    generate
        for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
            localparam integer DEPTH = engine_depth(engine);
            localparam integer ADDR_W = $clog2(DEPTH);

            wire [ADDR_W-1:0] msg_rd_addr = seq_rd_entry[engine*ENTRY_W+:ADDR_W];
            wire [ADDR_W-1:0] msg_wr_addr = vnu_wr_entry[engine*ENTRY_W+:ADDR_W];

            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
                localparam [0:0] BANK_ID = bank;

                wire msg_read_bank = (seq_bank == BANK_ID);

                for (role = 0; role < ROLES; role = role + 1) begin : g_role
                    localparam integer PLANE = engine * ROLES + role;
                    localparam integer RAM = bank * PLANES + PLANE;

                    assign msg_ram_read[RAM] = msg_plane_rd[PLANE] && msg_read_bank;
                    assign msg_ram_write[RAM] = vnu_wr_valid && vnu_wr_plane_en[PLANE] && !msg_read_bank;

                    ajk_ram_sp #(
                        .DEPTH(DEPTH),
                        .WIDTH(MSG_W)
                    ) u_ram (
                        .clk       (clk),
                        .ram_enable(msg_ram_read[RAM] || msg_ram_write[RAM]),
                        .ram_write (msg_ram_write[RAM]),
                        .ram_addr  (msg_read_bank ? msg_rd_addr : msg_wr_addr),
                        .ram_wdata (vnu_wr_msg[PLANE*MSG_W+:MSG_W]),
                        .ram_rdata (msg_ram_rdata[RAM*MSG_W+:MSG_W])
                    );
                end
            end
        end
    endgenerate

    // RAM STAGE
    reg              msg_valid_ram;
    reg [PLANES-1:0] msg_plane_ram;
    reg              msg_bank_ram;
    reg [GROT_W-1:0] msg_group_rot_ram;
    reg [ ROT_W-1:0] msg_lane_rot_ram;
    reg [ TAG_W-1:0] msg_tag_ram;
    reg [ LANES-1:0] msg_syndrome_ram;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            msg_valid_ram <= 1'b0;
            msg_plane_ram <= {PLANES{1'b0}};
        end else begin
            msg_valid_ram <= seq_rd_valid;
            msg_plane_ram <= msg_plane_rd;
        end
    end

    always @(posedge clk) begin
        if (seq_rd_valid) begin
            msg_bank_ram      <= seq_bank;
            msg_group_rot_ram <= seq_rd_group_rot;
            msg_lane_rot_ram  <= seq_rd_lane_rot;
            msg_tag_ram       <= seq_rd_tag;
            msg_syndrome_ram  <= seq_rd_syndrome;
        end
    end

    // FORWARD SHIFT
    wire [WORD_W-1:0] msg_post_check_ram;

    ajk_shift #(
        .LANES  (LANES),
        .WIDTH  (POST_W),
        .INVERSE(0)
    ) u_shift_read (
        .shift_in      (vnu_rd_post),
        .shift_group   (msg_group_rot_ram),
        .shift_lane    (msg_lane_rot_ram),
        .cfg_lift_m    (cfg_lift_m),
        .cfg_lane_count(cfg_lane_count),
        .cfg_lane_j    (cfg_lane_j),
        .shift_out     (msg_post_check_ram)
    );

    // PLANE SELECT
    // A plane that was not read goes out as 0, as in a job's first iteration.
    // Its RAM output is unknown in that cycle, and an idle engine's planes
    // were never written in the job.
    wire [PLANES*MSG_W-1:0] msg_old_ram;

    generate
        for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane_select
            wire [MSG_W-1:0] msg_bank0_ram = msg_ram_rdata[plane*MSG_W+:MSG_W];
            wire [MSG_W-1:0] msg_bank1_ram = msg_ram_rdata[(PLANES+plane)*MSG_W+:MSG_W];

            assign msg_old_ram[plane*MSG_W+:MSG_W] = !msg_plane_ram[plane] ? {MSG_W{1'b0}} :
                                                     msg_bank_ram ? msg_bank1_ram : msg_bank0_ram;
        end
    endgenerate

    // BEAT STAGE
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            msg_beat_valid <= 1'b0;
        end else begin
            msg_beat_valid <= msg_valid_ram;
        end
    end

    always @(posedge clk) begin
        if (msg_valid_ram) begin
            msg_beat_post     <= msg_post_check_ram;
            msg_beat_old      <= msg_old_ram;
            msg_beat_tag      <= msg_tag_ram;
            msg_beat_syndrome <= msg_syndrome_ram;
        end
    end

    // INVERSE SHIFT
    wire [SUM_W-1:0] msg_delta_column_sum;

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
        .shift_out     (msg_delta_column_sum)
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
            msg_sh_delta <= msg_delta_column_sum;
        end
    end

    assign msg_idle = !(msg_valid_ram || msg_beat_valid || msg_sh_valid);

endmodule
