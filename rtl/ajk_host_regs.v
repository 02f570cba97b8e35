// AXI4-Lite register file with the access rules and the commit handshake.

module ajk_host_regs #(
    parameter integer LANES              = 121,
    parameter integer CLUSTER_ENABLE     = 1,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CLU_ENGINES        = 3
) (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // BLOCK STATE
    input wire host_idle,
    input wire host_drained,
    input wire seq_busy,

    // COMMIT
    output wire       host_regs_commit_start,
    input  wire       host_commit_done,
    input  wire [3:0] host_commit_error,

    // CONTROL
    output wire       host_regs_enable,
    output wire       host_abort_valid,
    output wire [7:0] host_abort_tag,

    // RAW CONFIGURATION
    output wire [     3:0] host_regs_lift_l,
    output wire [     3:0] host_regs_lift_m,
    output wire [     2:0] host_regs_block_rows,
    output wire [     3:0] host_regs_block_cols,
    output wire [     7:0] host_regs_iter_cap,
    output wire [     3:0] host_regs_damping,
    output wire            host_regs_layered,
    output wire [     4:0] host_regs_type_count,
    output wire [    15:0] host_regs_row_weight,
    output wire [8*10-1:0] host_regs_prior,
    output wire [32*3-1:0] host_regs_slot_bcol,
    output wire [32*4-1:0] host_regs_slot_x_exp,
    output wire [32*4-1:0] host_regs_slot_y_exp,
    output wire [16*2-1:0] host_regs_type_row1,
    output wire [16*2-1:0] host_regs_type_row2,
    output wire [16*3-1:0] host_regs_type_slot1a,
    output wire [16*3-1:0] host_regs_type_slot1b,
    output wire [16*3-1:0] host_regs_type_slot2a,
    output wire [16*3-1:0] host_regs_type_slot2b,
    output wire [16*6-1:0] host_regs_type_w_rem,
    output wire [16*6-1:0] host_regs_type_w_pair
);

    `include "ajk_defs.vh"

    localparam integer SLOTS = AJK_MAX_BLOCK_ROWS * AJK_MAX_SLOTS;
    localparam integer SLOT_FIELD_W = AJK_BCOL_W + 2 * AJK_LIFT_W;
    localparam integer TYPE_FIELD_W = 2 * AJK_ROW_W + 4 * AJK_SLOT_W;
    localparam integer WEIGHT_FIELD_W = 2 * AJK_WEIGHT_W;
    localparam HAS_CLUSTER = (CLUSTER_ENABLE != 0);
    localparam integer ID_ENGINE_COUNT = HAS_CLUSTER ? CLU_ENGINES : 0;
    localparam [AJK_ENGINE_CNT_W-1:0] ID_ENGINES = ID_ENGINE_COUNT[AJK_ENGINE_CNT_W-1:0];

    localparam integer WR_DATA_W = 19;  // highest field bit of any register, plus one

    localparam [1:0] RESP_OKAY = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // register select
    localparam [3:0] SEL_NONE = 4'd0;
    localparam [3:0] SEL_ID = 4'd1;
    localparam [3:0] SEL_CTRL = 4'd2;
    localparam [3:0] SEL_STATUS = 4'd3;
    localparam [3:0] SEL_GEOMETRY = 4'd4;
    localparam [3:0] SEL_DECODE = 4'd5;
    localparam [3:0] SEL_TYPES = 4'd6;
    localparam [3:0] SEL_ROW = 4'd7;
    localparam [3:0] SEL_PRIOR = 4'd8;
    localparam [3:0] SEL_SLOT = 4'd9;
    localparam [3:0] SEL_TYPE = 4'd10;
    localparam [3:0] SEL_WEIGHT = 4'd11;

    // write states
    localparam [1:0] WR_IDLE = 2'd0;
    localparam [1:0] WR_EXEC = 2'd1;
    localparam [1:0] WR_COMMIT = 2'd2;
    localparam [1:0] WR_RESP = 2'd3;

    // read states
    localparam [1:0] RD_IDLE = 2'd0;
    localparam [1:0] RD_EXEC = 2'd1;
    localparam [1:0] RD_RESP = 2'd2;

    function [3:0] decode_select;
        input [11:0] addr;
        begin
            decode_select = SEL_NONE;
            if (addr[1:0] == 2'b00) begin
                if (addr == AJK_REG_ID) decode_select = SEL_ID;
                else if (addr == AJK_REG_CTRL) decode_select = SEL_CTRL;
                else if (addr == AJK_REG_STATUS) decode_select = SEL_STATUS;
                else if (addr == AJK_REG_GEOMETRY) decode_select = SEL_GEOMETRY;
                else if (addr == AJK_REG_DECODE) decode_select = SEL_DECODE;
                else if (addr == AJK_REG_TYPES) decode_select = SEL_TYPES;
                else if (addr[11:4] == AJK_REG_ROW_BASE[11:4]) decode_select = SEL_ROW;
                else if (addr[11:5] == AJK_REG_PRIOR_BASE[11:5]) decode_select = SEL_PRIOR;
                else if (addr[11:7] == AJK_REG_SLOT_BASE[11:7]) decode_select = SEL_SLOT;
                else if (addr[11:7] == AJK_REG_TYPE_BASE[11:7]) begin
                    decode_select = addr[2] ? SEL_WEIGHT : SEL_TYPE;
                end
            end
        end
    endfunction

    // CONFIGURATION STORAGE
    reg host_regs_enable_q;
    reg [7:0] host_regs_abort_tag_q;
    reg host_regs_abort_valid_q;
    reg [3:0] host_regs_error_q;
    reg [3:0] host_regs_lift_l_q;
    reg [3:0] host_regs_lift_m_q;
    reg [2:0] host_regs_block_rows_q;
    reg [3:0] host_regs_block_cols_q;
    reg [7:0] host_regs_iter_cap_q;
    reg [3:0] host_regs_damping_q;
    reg host_regs_layered_q;
    reg [4:0] host_regs_type_count_q;
    reg [3:0] host_regs_row_weight_q[0:AJK_MAX_BLOCK_ROWS-1];
    reg [9:0] host_regs_prior_q[0:AJK_MAX_BLOCK_COLS-1];
    reg [SLOT_FIELD_W-1:0] host_regs_slot_q[0:SLOTS-1];  // y, x, block column
    reg [TYPE_FIELD_W-1:0] host_regs_type_q[0:AJK_MAX_TYPES-1];  // 2b, 2a, 1b, 1a, row 2, row 1
    reg [WEIGHT_FIELD_W-1:0] host_regs_weight_q[0:AJK_MAX_TYPES-1];  // pair, remaining

    // WRITE CHANNEL
    reg [1:0] host_regs_wr_state_q;
    reg host_regs_wr_ready_q;
    reg [4:0] host_regs_wr_word_q;  // register index, address bits 6:2
    reg [WR_DATA_W-1:0] host_regs_wr_data_q;
    reg [3:0] host_regs_wr_select_q;
    reg [3:0] host_regs_wr_strb_q;
    reg host_regs_wr_bvalid_q;
    reg [1:0] host_regs_wr_bresp_q;
    reg host_regs_commit_start_q;

    wire host_regs_wr_accept = host_regs_wr_ready_q;
    wire host_regs_committing = (host_regs_wr_state_q == WR_COMMIT);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_wr_ready_q <= 1'b0;
        end else begin
            host_regs_wr_ready_q <= !host_regs_wr_ready_q && (host_regs_wr_state_q == WR_IDLE) && s_axil_awvalid && s_axil_wvalid;
        end
    end

    // the address is decoded as it is captured, to keep the decode out of the write path
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_wr_select_q <= SEL_NONE;
        end else if (host_regs_wr_accept) begin
            host_regs_wr_select_q <= decode_select(s_axil_awaddr);
        end
    end

    always @(posedge clk) begin
        if (host_regs_wr_accept) begin
            host_regs_wr_word_q <= s_axil_awaddr[6:2];
            host_regs_wr_data_q <= s_axil_wdata[WR_DATA_W-1:0];
            host_regs_wr_strb_q <= s_axil_wstrb;
        end
    end

    // write rules
    wire host_regs_wr_strb_full = (host_regs_wr_strb_q == 4'hF);
    wire       host_regs_wr_sel_cluster  = (host_regs_wr_select_q == SEL_TYPES) || (host_regs_wr_select_q == SEL_TYPE) ||
                                 (host_regs_wr_select_q == SEL_WEIGHT);
    wire       host_regs_wr_sel_cfg      = (host_regs_wr_select_q == SEL_GEOMETRY) || (host_regs_wr_select_q == SEL_DECODE) ||
                                 (host_regs_wr_select_q == SEL_ROW) || (host_regs_wr_select_q == SEL_PRIOR) ||
                                 (host_regs_wr_select_q == SEL_SLOT) || (HAS_CLUSTER && host_regs_wr_sel_cluster);
    wire       host_regs_wr_sel_readonly = (host_regs_wr_select_q == SEL_NONE) || (host_regs_wr_select_q == SEL_ID) ||
                                 (host_regs_wr_select_q == SEL_STATUS);
    wire host_regs_wr_cfg_open = !host_regs_enable_q && host_idle;
    wire       host_regs_wr_enable_rise  = (host_regs_wr_select_q == SEL_CTRL) && host_regs_wr_data_q[AJK_CTRL_ENABLE] && !host_regs_enable_q;
    wire       host_regs_wr_reject       = !host_regs_wr_strb_full || host_regs_wr_sel_readonly ||
                                 (host_regs_wr_sel_cfg && !host_regs_wr_cfg_open) ||
                                 (host_regs_wr_enable_rise && !host_idle);
    wire host_regs_wr_exec = (host_regs_wr_state_q == WR_EXEC);
    wire host_regs_wr_cfg_write = host_regs_wr_exec && !host_regs_wr_reject && host_regs_wr_sel_cfg;
    wire       host_regs_wr_ctrl_write   = host_regs_wr_exec && !host_regs_wr_reject && (host_regs_wr_select_q == SEL_CTRL);
    wire host_regs_wr_commit = host_regs_wr_ctrl_write && host_regs_wr_enable_rise;

    wire [1:0] host_regs_wr_row = host_regs_wr_word_q[1:0];
    wire [2:0] host_regs_wr_col = host_regs_wr_word_q[2:0];
    wire [4:0] host_regs_wr_slot = host_regs_wr_word_q;
    wire [3:0] host_regs_wr_type = host_regs_wr_word_q[4:1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_wr_state_q     <= WR_IDLE;
            host_regs_wr_bvalid_q    <= 1'b0;
            host_regs_wr_bresp_q     <= RESP_OKAY;
            host_regs_commit_start_q <= 1'b0;
        end else begin
            host_regs_commit_start_q <= host_regs_wr_commit;
            case (host_regs_wr_state_q)
                WR_IDLE: begin
                    if (host_regs_wr_accept) host_regs_wr_state_q <= WR_EXEC;
                end
                WR_EXEC: begin
                    if (host_regs_wr_commit) begin
                        host_regs_wr_state_q <= WR_COMMIT;
                    end else begin
                        host_regs_wr_state_q  <= WR_RESP;
                        host_regs_wr_bvalid_q <= 1'b1;
                        host_regs_wr_bresp_q  <= host_regs_wr_reject ? RESP_SLVERR : RESP_OKAY;
                    end
                end
                WR_COMMIT: begin
                    if (host_commit_done) begin
                        host_regs_wr_state_q <= WR_RESP;
                        host_regs_wr_bvalid_q <= 1'b1;
                        host_regs_wr_bresp_q <= (host_commit_error == AJK_ERR_NONE) ? RESP_OKAY : RESP_SLVERR;
                    end
                end
                default: begin
                    if (s_axil_bready) begin
                        host_regs_wr_state_q  <= WR_IDLE;
                        host_regs_wr_bvalid_q <= 1'b0;
                    end
                end
            endcase
        end
    end

    // CONTROL AND STATUS
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_enable_q      <= 1'b0;
            host_regs_abort_tag_q   <= 8'd0;
            host_regs_abort_valid_q <= 1'b0;
            host_regs_error_q       <= AJK_ERR_NONE;
        end else begin
            host_regs_abort_valid_q <= host_regs_wr_ctrl_write && host_regs_wr_data_q[AJK_CTRL_ABORT];
            if (host_regs_wr_ctrl_write) begin
                host_regs_abort_tag_q <= host_regs_wr_data_q[AJK_CTRL_ATAG_LSB+:8];
                if (!host_regs_wr_enable_rise)
                    host_regs_enable_q <= host_regs_wr_data_q[AJK_CTRL_ENABLE];
            end
            if ((host_regs_wr_state_q == WR_COMMIT) && host_commit_done) begin
                host_regs_enable_q <= (host_commit_error == AJK_ERR_NONE);
                host_regs_error_q  <= host_commit_error;
            end
        end
    end

    // CONFIGURATION WRITES
    integer index;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_lift_l_q     <= 4'd0;
            host_regs_lift_m_q     <= 4'd0;
            host_regs_block_rows_q <= 3'd0;
            host_regs_block_cols_q <= 4'd0;
            host_regs_iter_cap_q   <= 8'd0;
            host_regs_damping_q    <= 4'd0;
            host_regs_layered_q    <= 1'b0;
            host_regs_type_count_q <= 5'd0;
            for (index = 0; index < AJK_MAX_BLOCK_ROWS; index = index + 1) begin
                host_regs_row_weight_q[index] <= 4'd0;
            end
            for (index = 0; index < AJK_MAX_BLOCK_COLS; index = index + 1) begin
                host_regs_prior_q[index] <= 10'd0;
            end
            for (index = 0; index < SLOTS; index = index + 1) begin
                host_regs_slot_q[index] <= {SLOT_FIELD_W{1'b0}};
            end
            for (index = 0; index < AJK_MAX_TYPES; index = index + 1) begin
                host_regs_type_q[index]   <= {TYPE_FIELD_W{1'b0}};
                host_regs_weight_q[index] <= {WEIGHT_FIELD_W{1'b0}};
            end
        end else if (host_regs_wr_cfg_write) begin
            case (host_regs_wr_select_q)
                SEL_GEOMETRY: begin
                    host_regs_lift_l_q     <= host_regs_wr_data_q[AJK_GEO_L_LSB+:4];
                    host_regs_lift_m_q     <= host_regs_wr_data_q[AJK_GEO_M_LSB+:4];
                    host_regs_block_rows_q <= host_regs_wr_data_q[AJK_GEO_ROWS_LSB+:3];
                    host_regs_block_cols_q <= host_regs_wr_data_q[AJK_GEO_COLS_LSB+:4];
                end
                SEL_DECODE: begin
                    host_regs_iter_cap_q <= host_regs_wr_data_q[AJK_DEC_CAP_LSB+:8];
                    host_regs_damping_q  <= host_regs_wr_data_q[AJK_DEC_ALPHA_LSB+:4];
                    host_regs_layered_q  <= host_regs_wr_data_q[AJK_DEC_LAYERED];
                end
                SEL_TYPES: begin
                    if (HAS_CLUSTER) host_regs_type_count_q <= host_regs_wr_data_q[4:0];
                end
                SEL_ROW: begin
                    host_regs_row_weight_q[host_regs_wr_row] <= host_regs_wr_data_q[3:0];
                end
                SEL_PRIOR: begin
                    host_regs_prior_q[host_regs_wr_col] <= host_regs_wr_data_q[9:0];
                end
                SEL_SLOT: begin
                    host_regs_slot_q[host_regs_wr_slot] <= {
                        host_regs_wr_data_q[AJK_SLOT_YEXP_LSB+:4],
                        host_regs_wr_data_q[AJK_SLOT_XEXP_LSB+:4],
                        host_regs_wr_data_q[AJK_SLOT_BCOL_LSB+:3]
                    };
                end
                SEL_TYPE: begin
                    if (HAS_CLUSTER) begin
                        host_regs_type_q[host_regs_wr_type] <= {
                            host_regs_wr_data_q[AJK_TYPE_S2B_LSB+:3],
                            host_regs_wr_data_q[AJK_TYPE_S2A_LSB+:3],
                            host_regs_wr_data_q[AJK_TYPE_S1B_LSB+:3],
                            host_regs_wr_data_q[AJK_TYPE_S1A_LSB+:3],
                            host_regs_wr_data_q[AJK_TYPE_ROW2_LSB+:2],
                            host_regs_wr_data_q[AJK_TYPE_ROW1_LSB+:2]
                        };
                    end
                end
                SEL_WEIGHT: begin
                    if (HAS_CLUSTER) begin
                        host_regs_weight_q[host_regs_wr_type] <= {
                            host_regs_wr_data_q[AJK_TYPE_WPAIR_LSB+:6],
                            host_regs_wr_data_q[AJK_TYPE_WREM_LSB+:6]
                        };
                    end
                end
                default: ;
            endcase
        end
    end

    // READ CHANNEL
    reg  [               1:0] host_regs_rd_state_q;
    reg                       host_regs_rd_ready_q;
    reg  [               4:0] host_regs_rd_word_q;
    reg                       host_regs_rd_rvalid_q;
    reg  [              31:0] host_regs_rd_rdata_q;
    reg  [               1:0] host_regs_rd_rresp_q;
    reg  [              31:0] host_regs_rd_data;

    reg  [               3:0] host_regs_rd_select_q;
    wire [               1:0] host_regs_rd_row = host_regs_rd_word_q[1:0];
    wire [               2:0] host_regs_rd_col = host_regs_rd_word_q[2:0];
    wire [               4:0] host_regs_rd_slot = host_regs_rd_word_q;
    wire [               3:0] host_regs_rd_type = host_regs_rd_word_q[4:1];

    wire [  SLOT_FIELD_W-1:0] host_regs_rd_slot_field = host_regs_slot_q[host_regs_rd_slot];
    wire [  TYPE_FIELD_W-1:0] host_regs_rd_type_field = host_regs_type_q[host_regs_rd_type];
    wire [WEIGHT_FIELD_W-1:0] host_regs_rd_weight_field = host_regs_weight_q[host_regs_rd_type];

    always @(*) begin
        host_regs_rd_data = 32'd0;
        case (host_regs_rd_select_q)
            SEL_ID: begin
                host_regs_rd_data[AJK_ID_LANES_LSB+:8]                  = LANES[7:0];
                host_regs_rd_data[AJK_ID_CLUSTER]                       = HAS_CLUSTER;
                host_regs_rd_data[AJK_ID_SOFT]                          = (SOFT_OUTPUT_ENABLE != 0);
                host_regs_rd_data[AJK_ID_ENGINES_LSB+:AJK_ENGINE_CNT_W] = ID_ENGINES;
                host_regs_rd_data[AJK_ID_MAGIC_LSB+:16]                 = AJK_ID_MAGIC;
            end
            SEL_CTRL: begin
                host_regs_rd_data[AJK_CTRL_ENABLE]      = host_regs_enable_q;
                host_regs_rd_data[AJK_CTRL_ATAG_LSB+:8] = host_regs_abort_tag_q;
            end
            SEL_STATUS: begin
                host_regs_rd_data[AJK_STAT_ENABLED]    = host_regs_enable_q;
                host_regs_rd_data[AJK_STAT_IDLE]       = host_idle;
                host_regs_rd_data[AJK_STAT_BUSY]       = seq_busy;
                host_regs_rd_data[AJK_STAT_COMMITTING] = host_regs_committing;
                host_regs_rd_data[AJK_STAT_ERR_LSB+:4] = host_regs_error_q;
                host_regs_rd_data[AJK_STAT_DRAINED]    = host_drained;
            end
            SEL_GEOMETRY: begin
                host_regs_rd_data[AJK_GEO_L_LSB+:4]    = host_regs_lift_l_q;
                host_regs_rd_data[AJK_GEO_M_LSB+:4]    = host_regs_lift_m_q;
                host_regs_rd_data[AJK_GEO_ROWS_LSB+:3] = host_regs_block_rows_q;
                host_regs_rd_data[AJK_GEO_COLS_LSB+:4] = host_regs_block_cols_q;
            end
            SEL_DECODE: begin
                host_regs_rd_data[AJK_DEC_CAP_LSB+:8]   = host_regs_iter_cap_q;
                host_regs_rd_data[AJK_DEC_ALPHA_LSB+:4] = host_regs_damping_q;
                host_regs_rd_data[AJK_DEC_LAYERED]      = host_regs_layered_q;
            end
            SEL_TYPES: begin
                host_regs_rd_data[4:0] = host_regs_type_count_q;
            end
            SEL_ROW: begin
                host_regs_rd_data[3:0] = host_regs_row_weight_q[host_regs_rd_row];
            end
            SEL_PRIOR: begin
                host_regs_rd_data[9:0] = host_regs_prior_q[host_regs_rd_col];
            end
            SEL_SLOT: begin
                host_regs_rd_data[AJK_SLOT_BCOL_LSB+:3] = host_regs_rd_slot_field[2:0];
                host_regs_rd_data[AJK_SLOT_XEXP_LSB+:4] = host_regs_rd_slot_field[6:3];
                host_regs_rd_data[AJK_SLOT_YEXP_LSB+:4] = host_regs_rd_slot_field[10:7];
            end
            SEL_TYPE: begin
                host_regs_rd_data[AJK_TYPE_ROW1_LSB+:2] = host_regs_rd_type_field[1:0];
                host_regs_rd_data[AJK_TYPE_ROW2_LSB+:2] = host_regs_rd_type_field[3:2];
                host_regs_rd_data[AJK_TYPE_S1A_LSB+:3]  = host_regs_rd_type_field[6:4];
                host_regs_rd_data[AJK_TYPE_S1B_LSB+:3]  = host_regs_rd_type_field[9:7];
                host_regs_rd_data[AJK_TYPE_S2A_LSB+:3]  = host_regs_rd_type_field[12:10];
                host_regs_rd_data[AJK_TYPE_S2B_LSB+:3]  = host_regs_rd_type_field[15:13];
            end
            SEL_WEIGHT: begin
                host_regs_rd_data[AJK_TYPE_WREM_LSB+:6]  = host_regs_rd_weight_field[5:0];
                host_regs_rd_data[AJK_TYPE_WPAIR_LSB+:6] = host_regs_rd_weight_field[11:6];
            end
            default: ;
        endcase
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_rd_state_q  <= RD_IDLE;
            host_regs_rd_ready_q  <= 1'b0;
            host_regs_rd_rvalid_q <= 1'b0;
            host_regs_rd_rdata_q  <= 32'd0;
            host_regs_rd_rresp_q  <= RESP_OKAY;
        end else begin
            host_regs_rd_ready_q <= !host_regs_rd_ready_q && (host_regs_rd_state_q == RD_IDLE) && s_axil_arvalid;
            case (host_regs_rd_state_q)
                RD_IDLE: begin
                    if (host_regs_rd_ready_q) host_regs_rd_state_q <= RD_EXEC;
                end
                RD_EXEC: begin
                    host_regs_rd_state_q <= RD_RESP;
                    host_regs_rd_rvalid_q <= 1'b1;
                    host_regs_rd_rdata_q <= host_regs_rd_data;
                    host_regs_rd_rresp_q  <= (host_regs_rd_select_q == SEL_NONE) ? RESP_SLVERR : RESP_OKAY;
                end
                default: begin
                    if (s_axil_rready) begin
                        host_regs_rd_state_q  <= RD_IDLE;
                        host_regs_rd_rvalid_q <= 1'b0;
                    end
                end
            endcase
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_rd_select_q <= SEL_NONE;
        end else if (host_regs_rd_ready_q) begin
            host_regs_rd_select_q <= decode_select(s_axil_araddr);
        end
    end

    always @(posedge clk) begin
        if (host_regs_rd_ready_q) host_regs_rd_word_q <= s_axil_araddr[6:2];
    end

    // OUTPUTS
    assign s_axil_awready         = host_regs_wr_ready_q;
    assign s_axil_wready          = host_regs_wr_ready_q;
    assign s_axil_bvalid          = host_regs_wr_bvalid_q;
    assign s_axil_bresp           = host_regs_wr_bresp_q;
    assign s_axil_arready         = host_regs_rd_ready_q;
    assign s_axil_rvalid          = host_regs_rd_rvalid_q;
    assign s_axil_rdata           = host_regs_rd_rdata_q;
    assign s_axil_rresp           = host_regs_rd_rresp_q;

    assign host_regs_commit_start = host_regs_commit_start_q;
    assign host_regs_enable       = host_regs_enable_q;
    assign host_abort_valid       = host_regs_abort_valid_q;
    assign host_abort_tag         = host_regs_abort_tag_q;

    assign host_regs_lift_l       = host_regs_lift_l_q;
    assign host_regs_lift_m       = host_regs_lift_m_q;
    assign host_regs_block_rows   = host_regs_block_rows_q;
    assign host_regs_block_cols   = host_regs_block_cols_q;
    assign host_regs_iter_cap     = host_regs_iter_cap_q;
    assign host_regs_damping      = host_regs_damping_q;
    assign host_regs_layered      = host_regs_layered_q;
    assign host_regs_type_count   = host_regs_type_count_q;

    genvar entry;
    generate
        for (entry = 0; entry < AJK_MAX_BLOCK_ROWS; entry = entry + 1) begin : g_row
            assign host_regs_row_weight[entry*4+:4] = host_regs_row_weight_q[entry];
        end
        for (entry = 0; entry < AJK_MAX_BLOCK_COLS; entry = entry + 1) begin : g_prior
            assign host_regs_prior[entry*10+:10] = host_regs_prior_q[entry];
        end
        for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_slot
            assign host_regs_slot_bcol[entry*3+:3]  = host_regs_slot_q[entry][2:0];
            assign host_regs_slot_x_exp[entry*4+:4] = host_regs_slot_q[entry][6:3];
            assign host_regs_slot_y_exp[entry*4+:4] = host_regs_slot_q[entry][10:7];
        end
        for (entry = 0; entry < AJK_MAX_TYPES; entry = entry + 1) begin : g_type
            assign host_regs_type_row1[entry*2+:2]   = host_regs_type_q[entry][1:0];
            assign host_regs_type_row2[entry*2+:2]   = host_regs_type_q[entry][3:2];
            assign host_regs_type_slot1a[entry*3+:3] = host_regs_type_q[entry][6:4];
            assign host_regs_type_slot1b[entry*3+:3] = host_regs_type_q[entry][9:7];
            assign host_regs_type_slot2a[entry*3+:3] = host_regs_type_q[entry][12:10];
            assign host_regs_type_slot2b[entry*3+:3] = host_regs_type_q[entry][15:13];
            assign host_regs_type_w_rem[entry*6+:6]  = host_regs_weight_q[entry][5:0];
            assign host_regs_type_w_pair[entry*6+:6] = host_regs_weight_q[entry][11:6];
        end
    endgenerate

endmodule
