// Post-processor register file with its access rules, the commit handshake and the counters.

module ajk_osd_host_regs #(
    parameter integer MAX_ROWS    = 144,
    parameter integer MAX_COLS    = 288,
    parameter integer MAX_SINGLES = 128,
    parameter integer MAX_LAMBDA  = 16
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
    input wire host_empty,
    input wire host_core_busy,

    // COMMIT
    output wire       host_regs_commit_start,
    input  wire       host_commit_done,
    input  wire [3:0] host_commit_error,

    // COUNTED EVENTS
    input wire host_synd_packet_done,
    input wire host_soft_record_done,
    input wire host_result_sent,
    input wire host_result_bypass,

    // CONTROL
    output wire host_regs_enable,
    output wire host_regs_flush,
    output wire host_regs_ctrl_hold,

    // RAW CONFIGURATION
    output wire [     3:0] host_regs_lift_l,
    output wire [     3:0] host_regs_lift_m,
    output wire [     2:0] host_regs_block_rows,
    output wire [     3:0] host_regs_block_cols,
    output wire [    15:0] host_regs_row_weight,
    output wire [32*3-1:0] host_regs_slot_bcol,
    output wire [32*4-1:0] host_regs_slot_x_exp,
    output wire [32*4-1:0] host_regs_slot_y_exp,
    output wire            host_regs_force,
    output wire [     7:0] host_regs_singles,
    output wire [     4:0] host_regs_lambda,
    output wire [    63:0] host_regs_cost
);

    `include "ajk_osd_defs.vh"

    localparam integer SLOTS = AJK_OSD_MAX_BLOCK_ROWS * AJK_OSD_MAX_SLOTS;
    localparam integer SLOT_FIELD_W = AJK_OSD_BCOL_W + 2 * AJK_OSD_LIFT_W;
    localparam integer WR_DATA_W = 16;  // highest field bit of any register, plus one
    localparam integer COUNT_W = 32;

    localparam [7:0] CAP_ROWS = MAX_ROWS[7:0];
    localparam [7:0] CAP_SINGLES = MAX_SINGLES[7:0];
    localparam [8:0] CAP_COLS = MAX_COLS[8:0];
    localparam [4:0] CAP_LAMBDA = MAX_LAMBDA[4:0];

    localparam [1:0] RESP_OKAY = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // register select
    localparam [3:0] SEL_NONE = 4'd0;
    localparam [3:0] SEL_ID = 4'd1;
    localparam [3:0] SEL_CTRL = 4'd2;
    localparam [3:0] SEL_STATUS = 4'd3;
    localparam [3:0] SEL_GEOMETRY = 4'd4;
    localparam [3:0] SEL_CAPACITY = 4'd5;
    localparam [3:0] SEL_ROW = 4'd6;
    localparam [3:0] SEL_SLOT = 4'd7;
    localparam [3:0] SEL_MODE = 4'd8;
    localparam [3:0] SEL_SEARCH = 4'd9;
    localparam [3:0] SEL_COST = 4'd10;
    localparam [3:0] SEL_SYND_COUNT = 4'd11;
    localparam [3:0] SEL_SOFT_COUNT = 4'd12;
    localparam [3:0] SEL_RES_COUNT = 4'd13;
    localparam [3:0] SEL_BYP_COUNT = 4'd14;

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
                if (addr == AJK_OSD_REG_ID) decode_select = SEL_ID;
                else if (addr == AJK_OSD_REG_CTRL) decode_select = SEL_CTRL;
                else if (addr == AJK_OSD_REG_STATUS) decode_select = SEL_STATUS;
                else if (addr == AJK_OSD_REG_GEOMETRY) decode_select = SEL_GEOMETRY;
                else if (addr == AJK_OSD_REG_CAPACITY) decode_select = SEL_CAPACITY;
                else if (addr[11:4] == AJK_OSD_REG_ROW_BASE[11:4]) decode_select = SEL_ROW;
                else if (addr[11:7] == AJK_OSD_REG_SLOT_BASE[11:7]) decode_select = SEL_SLOT;
                else if (addr == AJK_OSD_REG_MODE) decode_select = SEL_MODE;
                else if (addr == AJK_OSD_REG_SEARCH) decode_select = SEL_SEARCH;
                else if (addr[11:5] == AJK_OSD_REG_COST_BASE[11:5]) decode_select = SEL_COST;
                else if (addr == AJK_OSD_REG_SYND_COUNT) decode_select = SEL_SYND_COUNT;
                else if (addr == AJK_OSD_REG_SOFT_COUNT) decode_select = SEL_SOFT_COUNT;
                else if (addr == AJK_OSD_REG_RES_COUNT) decode_select = SEL_RES_COUNT;
                else if (addr == AJK_OSD_REG_BYP_COUNT) decode_select = SEL_BYP_COUNT;
            end
        end
    endfunction

    // CONFIGURATION STORAGE
    reg host_regs_enable_q;
    reg host_regs_flush_q;
    reg [3:0] host_regs_error_q;
    reg [3:0] host_regs_lift_l_q;
    reg [3:0] host_regs_lift_m_q;
    reg [2:0] host_regs_block_rows_q;
    reg [3:0] host_regs_block_cols_q;
    reg [3:0] host_regs_row_weight_q[0:AJK_OSD_MAX_BLOCK_ROWS-1];
    reg [SLOT_FIELD_W-1:0] host_regs_slot_q[0:SLOTS-1];  // y, x, block column
    reg host_regs_force_q;
    reg [AJK_OSD_SINGLES_W-1:0] host_regs_singles_q;
    reg [AJK_OSD_LAMBDA_W-1:0] host_regs_lambda_q;
    reg [AJK_OSD_COST_W-1:0] host_regs_cost_q[0:AJK_OSD_MAX_BLOCK_COLS-1];

    // COUNTERS
    reg [COUNT_W-1:0] host_regs_synd_count_q;
    reg [COUNT_W-1:0] host_regs_soft_count_q;
    reg [COUNT_W-1:0] host_regs_res_count_q;
    reg [COUNT_W-1:0] host_regs_byp_count_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_synd_count_q <= {COUNT_W{1'b0}};
            host_regs_soft_count_q <= {COUNT_W{1'b0}};
            host_regs_res_count_q  <= {COUNT_W{1'b0}};
            host_regs_byp_count_q  <= {COUNT_W{1'b0}};
        end else begin
            if (host_synd_packet_done) host_regs_synd_count_q <= host_regs_synd_count_q + 1'b1;
            if (host_soft_record_done) host_regs_soft_count_q <= host_regs_soft_count_q + 1'b1;
            if (host_result_sent) host_regs_res_count_q <= host_regs_res_count_q + 1'b1;
            if (host_result_sent && host_result_bypass) begin
                host_regs_byp_count_q <= host_regs_byp_count_q + 1'b1;
            end
        end
    end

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
    wire unused_wdata = ^s_axil_wdata[31:WR_DATA_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_wr_ready_q <= 1'b0;
        end else begin
            host_regs_wr_ready_q <= !host_regs_wr_ready_q && (host_regs_wr_state_q == WR_IDLE) &&
                s_axil_awvalid && s_axil_wvalid;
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
    wire host_regs_wr_sel_cfg = (host_regs_wr_select_q == SEL_GEOMETRY) ||
        (host_regs_wr_select_q == SEL_ROW) || (host_regs_wr_select_q == SEL_SLOT) ||
        (host_regs_wr_select_q == SEL_MODE) || (host_regs_wr_select_q == SEL_SEARCH) ||
        (host_regs_wr_select_q == SEL_COST);
    wire host_regs_wr_sel_ctrl = (host_regs_wr_select_q == SEL_CTRL);
    wire host_regs_wr_cfg_open = !host_regs_enable_q && host_idle;
    wire host_regs_wr_enable_rise = host_regs_wr_sel_ctrl &&
        host_regs_wr_data_q[AJK_OSD_CTRL_ENABLE] && !host_regs_enable_q;
    wire host_regs_wr_flush = host_regs_wr_sel_ctrl && host_regs_wr_data_q[AJK_OSD_CTRL_FLUSH];
    wire host_regs_wr_flush_bad = host_regs_wr_flush &&
        (host_regs_wr_data_q[AJK_OSD_CTRL_ENABLE] || host_regs_enable_q);
    wire host_regs_wr_reject = !host_regs_wr_strb_full ||
        !(host_regs_wr_sel_cfg || host_regs_wr_sel_ctrl) ||
        (host_regs_wr_sel_cfg && !host_regs_wr_cfg_open) || (host_regs_wr_enable_rise && !host_idle) ||
        host_regs_wr_flush_bad;
    wire host_regs_wr_exec = (host_regs_wr_state_q == WR_EXEC);
    wire host_regs_wr_cfg_write = host_regs_wr_exec && !host_regs_wr_reject && host_regs_wr_sel_cfg;
    wire host_regs_wr_ctrl_write = host_regs_wr_exec && !host_regs_wr_reject && host_regs_wr_sel_ctrl;
    wire host_regs_wr_commit = host_regs_wr_ctrl_write && host_regs_wr_enable_rise;
    wire host_regs_flush_start = host_regs_wr_ctrl_write && host_regs_wr_flush;

    // A commit rewrites the beat counts and sizes that a record in progress is read with,
    // and it starts on an idle block. The soft input therefore starts no record while a
    // CTRL write is decided or a commit runs. The syndrome input is closed then anyway.
    wire host_regs_ctrl_busy = host_regs_committing || (host_regs_wr_exec && host_regs_wr_sel_ctrl);
    wire host_regs_commit_end = (host_regs_wr_state_q == WR_COMMIT) && host_commit_done;
    wire host_regs_commit_pass = (host_commit_error == AJK_OSD_CERR_NONE);

    wire [1:0] host_regs_wr_row = host_regs_wr_word_q[1:0];
    wire [2:0] host_regs_wr_col = host_regs_wr_word_q[2:0];
    wire [4:0] host_regs_wr_slot = host_regs_wr_word_q;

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
                        host_regs_wr_state_q  <= WR_RESP;
                        host_regs_wr_bvalid_q <= 1'b1;
                        host_regs_wr_bresp_q  <= host_regs_commit_pass ? RESP_OKAY : RESP_SLVERR;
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
            host_regs_enable_q <= 1'b0;
            host_regs_error_q  <= AJK_OSD_CERR_NONE;
        end else begin
            if (host_regs_wr_ctrl_write && !host_regs_wr_enable_rise) begin
                host_regs_enable_q <= host_regs_wr_data_q[AJK_OSD_CTRL_ENABLE];
            end
            if (host_regs_commit_end) begin
                host_regs_enable_q <= host_regs_commit_pass;
                host_regs_error_q  <= host_commit_error;
            end
        end
    end

    // FLUSH
    // A flush ends after the first cycle that finds the block empty, so one started
    // on an empty block lasts one cycle.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            host_regs_flush_q <= 1'b0;
        end else if (host_regs_flush_start) begin
            host_regs_flush_q <= 1'b1;
        end else if (host_empty) begin
            host_regs_flush_q <= 1'b0;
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
            host_regs_force_q      <= 1'b0;
            host_regs_singles_q    <= {AJK_OSD_SINGLES_W{1'b0}};
            host_regs_lambda_q     <= {AJK_OSD_LAMBDA_W{1'b0}};
            for (index = 0; index < AJK_OSD_MAX_BLOCK_ROWS; index = index + 1) begin
                host_regs_row_weight_q[index] <= 4'd0;
            end
            for (index = 0; index < SLOTS; index = index + 1) begin
                host_regs_slot_q[index] <= {SLOT_FIELD_W{1'b0}};
            end
            for (index = 0; index < AJK_OSD_MAX_BLOCK_COLS; index = index + 1) begin
                host_regs_cost_q[index] <= {AJK_OSD_COST_W{1'b0}};
            end
        end else if (host_regs_wr_cfg_write) begin
            case (host_regs_wr_select_q)
                SEL_GEOMETRY: begin
                    host_regs_lift_l_q     <= host_regs_wr_data_q[AJK_OSD_GEO_L_LSB+:4];
                    host_regs_lift_m_q     <= host_regs_wr_data_q[AJK_OSD_GEO_M_LSB+:4];
                    host_regs_block_rows_q <= host_regs_wr_data_q[AJK_OSD_GEO_ROWS_LSB+:3];
                    host_regs_block_cols_q <= host_regs_wr_data_q[AJK_OSD_GEO_COLS_LSB+:4];
                end
                SEL_ROW: begin
                    host_regs_row_weight_q[host_regs_wr_row] <= host_regs_wr_data_q[3:0];
                end
                SEL_SLOT: begin
                    host_regs_slot_q[host_regs_wr_slot] <= {
                        host_regs_wr_data_q[AJK_OSD_SLOT_YEXP_LSB+:4],
                        host_regs_wr_data_q[AJK_OSD_SLOT_XEXP_LSB+:4],
                        host_regs_wr_data_q[AJK_OSD_SLOT_BCOL_LSB+:3]
                    };
                end
                SEL_MODE: begin
                    host_regs_force_q <= host_regs_wr_data_q[AJK_OSD_MODE_FORCE];
                end
                SEL_SEARCH: begin
                    host_regs_singles_q <= host_regs_wr_data_q[AJK_OSD_SEARCH_K_LSB+:AJK_OSD_SINGLES_W];
                    host_regs_lambda_q  <= host_regs_wr_data_q[AJK_OSD_SEARCH_L_LSB+:AJK_OSD_LAMBDA_W];
                end
                SEL_COST: begin
                    host_regs_cost_q[host_regs_wr_col] <= host_regs_wr_data_q[AJK_OSD_COST_W-1:0];
                end
                default: ;
            endcase
        end
    end

    // READ CHANNEL
    reg  [             1:0] host_regs_rd_state_q;
    reg                     host_regs_rd_ready_q;
    reg  [             4:0] host_regs_rd_word_q;
    reg  [             3:0] host_regs_rd_select_q;
    reg                     host_regs_rd_rvalid_q;
    reg  [            31:0] host_regs_rd_rdata_q;
    reg  [             1:0] host_regs_rd_rresp_q;
    reg  [            31:0] host_regs_rd_data;

    wire [             1:0] host_regs_rd_row = host_regs_rd_word_q[1:0];
    wire [             2:0] host_regs_rd_col = host_regs_rd_word_q[2:0];
    wire [SLOT_FIELD_W-1:0] host_regs_rd_slot_field = host_regs_slot_q[host_regs_rd_word_q];

    always @(*) begin
        host_regs_rd_data = 32'd0;
        case (host_regs_rd_select_q)
            SEL_ID: begin
                host_regs_rd_data[AJK_OSD_ID_MAGIC_LSB+:16] = AJK_OSD_ID_MAGIC;
            end
            SEL_CTRL: begin
                host_regs_rd_data[AJK_OSD_CTRL_ENABLE] = host_regs_enable_q;
                host_regs_rd_data[AJK_OSD_CTRL_FLUSH]  = host_regs_flush_q;
            end
            SEL_STATUS: begin
                host_regs_rd_data[AJK_OSD_STAT_ENABLED]    = host_regs_enable_q;
                host_regs_rd_data[AJK_OSD_STAT_IDLE]       = host_idle;
                host_regs_rd_data[AJK_OSD_STAT_BUSY]       = host_core_busy;
                host_regs_rd_data[AJK_OSD_STAT_COMMITTING] = host_regs_committing;
                host_regs_rd_data[AJK_OSD_STAT_ERR_LSB+:4] = host_regs_error_q;
            end
            SEL_GEOMETRY: begin
                host_regs_rd_data[AJK_OSD_GEO_L_LSB+:4]    = host_regs_lift_l_q;
                host_regs_rd_data[AJK_OSD_GEO_M_LSB+:4]    = host_regs_lift_m_q;
                host_regs_rd_data[AJK_OSD_GEO_ROWS_LSB+:3] = host_regs_block_rows_q;
                host_regs_rd_data[AJK_OSD_GEO_COLS_LSB+:4] = host_regs_block_cols_q;
            end
            SEL_CAPACITY: begin
                host_regs_rd_data[AJK_OSD_CAP_ROWS_LSB+:8]    = CAP_ROWS;
                host_regs_rd_data[AJK_OSD_CAP_SINGLES_LSB+:8] = CAP_SINGLES;
                host_regs_rd_data[AJK_OSD_CAP_COLS_LSB+:9]    = CAP_COLS;
                host_regs_rd_data[AJK_OSD_CAP_LAMBDA_LSB+:5]  = CAP_LAMBDA;
            end
            SEL_ROW: begin
                host_regs_rd_data[3:0] = host_regs_row_weight_q[host_regs_rd_row];
            end
            SEL_SLOT: begin
                host_regs_rd_data[AJK_OSD_SLOT_BCOL_LSB+:3] = host_regs_rd_slot_field[2:0];
                host_regs_rd_data[AJK_OSD_SLOT_XEXP_LSB+:4] = host_regs_rd_slot_field[6:3];
                host_regs_rd_data[AJK_OSD_SLOT_YEXP_LSB+:4] = host_regs_rd_slot_field[10:7];
            end
            SEL_MODE: begin
                host_regs_rd_data[AJK_OSD_MODE_FORCE] = host_regs_force_q;
            end
            SEL_SEARCH: begin
                host_regs_rd_data[AJK_OSD_SEARCH_K_LSB+:AJK_OSD_SINGLES_W] = host_regs_singles_q;
                host_regs_rd_data[AJK_OSD_SEARCH_L_LSB+:AJK_OSD_LAMBDA_W]  = host_regs_lambda_q;
            end
            SEL_COST: begin
                host_regs_rd_data[AJK_OSD_COST_W-1:0] = host_regs_cost_q[host_regs_rd_col];
            end
            SEL_SYND_COUNT: host_regs_rd_data = host_regs_synd_count_q;
            SEL_SOFT_COUNT: host_regs_rd_data = host_regs_soft_count_q;
            SEL_RES_COUNT: host_regs_rd_data = host_regs_res_count_q;
            SEL_BYP_COUNT: host_regs_rd_data = host_regs_byp_count_q;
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
                    host_regs_rd_state_q  <= RD_RESP;
                    host_regs_rd_rvalid_q <= 1'b1;
                    host_regs_rd_rdata_q  <= host_regs_rd_data;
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
    assign host_regs_flush        = host_regs_flush_q;
    assign host_regs_ctrl_hold    = host_regs_ctrl_busy;

    assign host_regs_lift_l       = host_regs_lift_l_q;
    assign host_regs_lift_m       = host_regs_lift_m_q;
    assign host_regs_block_rows   = host_regs_block_rows_q;
    assign host_regs_block_cols   = host_regs_block_cols_q;
    assign host_regs_force        = host_regs_force_q;
    assign host_regs_singles      = host_regs_singles_q;
    assign host_regs_lambda       = host_regs_lambda_q;

    genvar entry;
    generate
        for (entry = 0; entry < AJK_OSD_MAX_BLOCK_ROWS; entry = entry + 1) begin : g_row
            assign host_regs_row_weight[entry*4+:4] = host_regs_row_weight_q[entry];
        end
        for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_slot
            assign host_regs_slot_bcol[entry*3+:3]  = host_regs_slot_q[entry][2:0];
            assign host_regs_slot_x_exp[entry*4+:4] = host_regs_slot_q[entry][6:3];
            assign host_regs_slot_y_exp[entry*4+:4] = host_regs_slot_q[entry][10:7];
        end
        for (entry = 0; entry < AJK_OSD_MAX_BLOCK_COLS; entry = entry + 1) begin : g_cost
            assign host_regs_cost[entry*AJK_OSD_COST_W+:AJK_OSD_COST_W] = host_regs_cost_q[entry];
        end
    endgenerate

endmodule
