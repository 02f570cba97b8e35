// Port rules, result order and result contents of the post-processor, bound into its top level.

module ajk_osd_top_checker #(
    parameter integer MAX_ROWS = 144,
    parameter integer MAX_COLS = 288
) (
    input logic clk,
    input logic rst_n,

    // REGISTER SLAVE
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // STREAMS
    input logic        s_axis_synd_tvalid,
    input logic        s_axis_synd_tready,
    input logic [63:0] s_axis_synd_tdata,
    input logic [ 7:0] s_axis_synd_tuser,
    input logic        s_axis_synd_tlast,
    input logic        s_axis_soft_tvalid,
    input logic        s_axis_soft_tready,
    input logic [63:0] s_axis_soft_tdata,
    input logic [ 7:0] s_axis_soft_tuser,
    input logic        s_axis_soft_tlast,
    input logic        m_axis_res_tvalid,
    input logic        m_axis_res_tready,
    input logic [63:0] m_axis_res_tdata,
    input logic [ 7:0] m_axis_res_tuser,
    input logic        m_axis_res_tlast,

    // BETWEEN THE UNITS
    input logic [         8:0] cfg_cols,
    input logic [         2:0] cfg_corr_beats,
    input logic [         2:0] host_fifo_count,
    input logic                seq_fifo_pop,
    input logic                cfg_enable,
    input logic                host_flush,
    input logic                elim_out_valid,
    input logic                elim_out_synd,
    input logic [MAX_ROWS-1:0] elim_out_vec,
    input logic [MAX_ROWS-1:0] elim_stage_valid,
    input logic [         7:0] elim_rank
);

    `include "ajk_osd_defs.vh"

    localparam integer QUEUE_DEPTH = 8;  // jobs between the inputs and the result port
    localparam integer QUEUE_W = 3;
    localparam integer COUNT_W = 4;
    localparam integer CHAIN_DEPTH = 4;  // chain results not yet at the port
    localparam integer CHAIN_W = 2;
    localparam integer CHAIN_COUNT_W = 3;

    // RESET
    // The logic leaves reset on the second rising edge after rst_n rises.
    logic [1:0] release_sync;
    logic       live;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) release_sync <= 2'b00;
        else release_sync <= {release_sync[0], 1'b1};
    end

    assign live = release_sync[1];

    // HANDSHAKES
    wire aw_fire = s_axil_awvalid && s_axil_awready;
    wire w_fire = s_axil_wvalid && s_axil_wready;
    wire b_fire = s_axil_bvalid && s_axil_bready;
    wire ar_fire = s_axil_arvalid && s_axil_arready;
    wire r_fire = s_axil_rvalid && s_axil_rready;
    wire synd_fire = s_axis_synd_tvalid && s_axis_synd_tready;
    wire soft_fire = s_axis_soft_tvalid && s_axis_soft_tready;
    wire res_fire = m_axis_res_tvalid && m_axis_res_tready;

    // A flush ends a packet or record in progress without its last beat.
    logic synd_open;
    logic soft_open;
    wire synd_close = host_flush && synd_open;
    wire soft_close = host_flush && soft_open;

    // Accesses in flight on each register channel, and packets partly received
    logic write_open;
    logic read_open;
    logic res_open;
    logic [2:0] res_beat;  // beats of the result sent so far

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            write_open <= 1'b0;
            read_open  <= 1'b0;
            synd_open  <= 1'b0;
            soft_open  <= 1'b0;
            res_open   <= 1'b0;
            res_beat   <= 3'd0;
        end else if (!live) begin
            write_open <= 1'b0;
            read_open  <= 1'b0;
            synd_open  <= 1'b0;
            soft_open  <= 1'b0;
            res_open   <= 1'b0;
            res_beat   <= 3'd0;
        end else begin
            if (aw_fire) write_open <= 1'b1;
            else if (b_fire) write_open <= 1'b0;
            if (ar_fire) read_open <= 1'b1;
            else if (r_fire) read_open <= 1'b0;
            if (synd_fire) synd_open <= !s_axis_synd_tlast;
            if (soft_fire) soft_open <= !s_axis_soft_tlast;
            if (synd_close) synd_open <= 1'b0;
            if (soft_close) soft_open <= 1'b0;
            if (res_fire) begin
                res_open <= !m_axis_res_tlast;
                res_beat <= m_axis_res_tlast ? 3'd0 : res_beat + 3'd1;
            end
        end
    end

    // STATUS BEAT
    wire                       res_status = res_fire && !res_open;
    wire [  AJK_OSD_TAG_W-1:0] res_tag = m_axis_res_tdata[AJK_OSD_RES_TAG_LSB+:AJK_OSD_TAG_W];
    wire                       res_solved = m_axis_res_tdata[AJK_OSD_RES_SOLVED];
    wire                       res_osd = m_axis_res_tdata[AJK_OSD_RES_OSD];
    wire [  AJK_OSD_ERR_W-1:0] res_error = m_axis_res_tdata[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W];
    wire [ AJK_OSD_RANK_W-1:0] res_rank = m_axis_res_tdata[AJK_OSD_RES_RANK_LSB+:AJK_OSD_RANK_W];
    wire [AJK_OSD_RESID_W-1:0] res_resid = m_axis_res_tdata[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W];
    wire [AJK_OSD_INDEX_W-1:0] res_index = m_axis_res_tdata[AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W];
    wire [  AJK_OSD_SUM_W-1:0] res_cost = m_axis_res_tdata[AJK_OSD_RES_COST_LSB+:AJK_OSD_SUM_W];
    wire                       res_decoded = res_osd && res_error == AJK_OSD_JOB_OK;
    wire                       res_takes_synd = res_error != AJK_OSD_JOB_UNPAIRED_SOFT;
    wire                       res_takes_soft = res_error != AJK_OSD_JOB_UNPAIRED_SYND;

    // Bits of a correction beat past the last column
    function automatic [63:0] past_columns(input [2:0] beat, input [8:0] cols);
        integer b;
        begin
            for (b = 0; b < 64; b = b + 1) begin
                past_columns[b] = (64 * (integer'(beat) - 1) + b) >= integer'(cols);
            end
        end
    endfunction

    // TAG QUEUES
    // Tags of the syndrome packets and soft records taken since reset whose
    // result has not begun. Every result takes the oldest of the queues that
    // its error code names, and must carry their tag.
    logic [AJK_OSD_TAG_W-1:0] synd_first_tag;
    logic [AJK_OSD_TAG_W-1:0] soft_first_tag;
    logic [AJK_OSD_TAG_W-1:0] synd_tags                                                     [QUEUE_DEPTH];
    logic [AJK_OSD_TAG_W-1:0] soft_tags                                                     [QUEUE_DEPTH];
    // A result has the length of the configuration that its packet, or its
    // record for an unpaired record, arrived under. A commit can run while
    // results wait, so the present configuration may differ.
    logic [              2:0] synd_len                                                      [QUEUE_DEPTH];
    logic [              8:0] synd_cols                                                     [QUEUE_DEPTH];
    logic [              2:0] soft_len                                                      [QUEUE_DEPTH];
    logic [              8:0] soft_cols                                                     [QUEUE_DEPTH];
    logic [      QUEUE_W-1:0] synd_head;
    logic [      QUEUE_W-1:0] soft_head;
    logic [      COUNT_W-1:0] synd_count;
    logic [      COUNT_W-1:0] soft_count;
    logic [      COUNT_W-1:0] fifo_held;  // complete packets taken and not popped

    wire  [AJK_OSD_TAG_W-1:0] synd_tag_now = synd_open ? synd_first_tag : s_axis_synd_tuser;
    wire  [AJK_OSD_TAG_W-1:0] soft_tag_now = soft_open ? soft_first_tag : s_axis_soft_tuser;
    wire                      synd_end = (synd_fire && s_axis_synd_tlast) || synd_close;
    wire                      soft_end = (soft_fire && s_axis_soft_tlast) || soft_close;
    wire                      synd_take = res_status && res_takes_synd;
    wire                      soft_take = res_status && res_takes_soft;

    always_ff @(posedge clk) begin
        if (synd_fire && !synd_open) synd_first_tag <= s_axis_synd_tuser;
        if (soft_fire && !soft_open) soft_first_tag <= s_axis_soft_tuser;
        if (synd_end) begin
            synd_tags[synd_head+QUEUE_W'(synd_count)] <= synd_tag_now;
            synd_len[synd_head+QUEUE_W'(synd_count)]  <= cfg_corr_beats;
            synd_cols[synd_head+QUEUE_W'(synd_count)] <= cfg_cols;
        end
        if (soft_end) begin
            soft_tags[soft_head+QUEUE_W'(soft_count)] <= soft_tag_now;
            soft_len[soft_head+QUEUE_W'(soft_count)]  <= cfg_corr_beats;
            soft_cols[soft_head+QUEUE_W'(soft_count)] <= cfg_cols;
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            synd_head  <= '0;
            soft_head  <= '0;
            synd_count <= '0;
            soft_count <= '0;
            fifo_held  <= '0;
        end else if (!live) begin
            synd_head  <= '0;
            soft_head  <= '0;
            synd_count <= '0;
            soft_count <= '0;
            fifo_held  <= '0;
        end else begin
            if (synd_take) synd_head <= synd_head + 1'b1;
            if (soft_take) soft_head <= soft_head + 1'b1;
            synd_count <= synd_count + COUNT_W'(synd_end) - COUNT_W'(synd_take);
            soft_count <= soft_count + COUNT_W'(soft_end) - COUNT_W'(soft_take);
            fifo_held  <= fifo_held + COUNT_W'(synd_end) - COUNT_W'(seq_fifo_pop);
        end
    end

    // Tag, error code and shape of the result being sent
    logic [AJK_OSD_TAG_W-1:0] res_tag_q;
    logic [AJK_OSD_ERR_W-1:0] res_error_q;
    logic [              2:0] res_len_q;
    logic [              8:0] res_cols_q;
    logic                     res_shape_known_q;

    always_ff @(posedge clk) begin
        if (res_status) begin
            res_tag_q         <= res_tag;
            res_error_q       <= res_error;
            res_len_q         <= res_takes_synd ? synd_len[synd_head] : soft_len[soft_head];
            res_cols_q        <= res_takes_synd ? synd_cols[synd_head] : soft_cols[soft_head];
            res_shape_known_q <= res_takes_synd ? (synd_count != '0) : (soft_count != '0);
        end
    end

    // CHAIN RESIDUALS
    // Weight and rank of every chain pass, in job order, until its result
    // leaves. Every candidate has the syndrome of e0, so the reported
    // residual is the weight of the chain's residual.
    logic [AJK_OSD_RESID_W-1:0] chain_weight                                [CHAIN_DEPTH];
    logic [ AJK_OSD_RANK_W-1:0] chain_rank                                  [CHAIN_DEPTH];
    logic [        CHAIN_W-1:0] chain_head;
    logic [  CHAIN_COUNT_W-1:0] chain_count;

    wire                        chain_end = elim_out_valid && elim_out_synd;
    wire                        chain_take = res_status && res_decoded;

    function automatic [AJK_OSD_RESID_W-1:0] weight_of(input [MAX_ROWS-1:0] v);
        integer b;
        begin
            weight_of = '0;
            for (b = 0; b < MAX_ROWS; b = b + 1) weight_of = weight_of + AJK_OSD_RESID_W'(v[b]);
        end
    endfunction

    always_ff @(posedge clk) begin
        if (chain_end) begin
            chain_weight[chain_head+CHAIN_W'(chain_count)] <= weight_of(elim_out_vec);
            chain_rank[chain_head+CHAIN_W'(chain_count)]   <= elim_rank;
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chain_head  <= '0;
            chain_count <= '0;
        end else if (!live) begin
            chain_head  <= '0;
            chain_count <= '0;
        end else begin
            if (chain_take) chain_head <= chain_head + 1'b1;
            chain_count <= chain_count + CHAIN_COUNT_W'(chain_end) - CHAIN_COUNT_W'(chain_take);
        end
    end

    // NO READY OR VALID IN RESET
    a_quiet_in_reset :
    assert property (@(posedge clk) !live |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid ||
                                              s_axil_arready || s_axil_rvalid || s_axis_synd_tready ||
                                              s_axis_soft_tready || m_axis_res_tvalid))
    else $error("osd: a ready or valid output is high while the logic is in reset");

    a_outputs_known :
    assert property (@(posedge clk) disable iff (!live) !$isunknown(
        {
            s_axil_awready,
            s_axil_wready,
            s_axil_bvalid,
            s_axil_arready,
            s_axil_rvalid,
            s_axis_synd_tready,
            s_axis_soft_tready,
            m_axis_res_tvalid
        }
    ))
    else $error("osd: a handshake output is unknown");

    // AXI4-LITE, SLAVE SIDE
    a_write_together :
    assert property (@(posedge clk) disable iff (!live) s_axil_awready == s_axil_wready)
    else $error("osd: awready and wready apart");

    a_write_when_both :
    assert property (@(posedge clk) disable iff (!live) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
    else $error("osd: write taken without both address and data");

    a_bvalid_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ))
    else $error("osd: bvalid dropped or bresp changed before bready");

    a_rvalid_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axil_rvalid && !s_axil_rready |=>
                     s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    ))
    else $error("osd: rvalid dropped or read data changed before rready");

    a_bresp_code :
    assert property (@(posedge clk) disable iff (!live) s_axil_bvalid |-> s_axil_bresp == 2'd0 || s_axil_bresp == 2'd2)
    else $error("osd: bresp %0d is neither OKAY nor SLVERR", s_axil_bresp);

    a_rresp_code :
    assert property (@(posedge clk) disable iff (!live) s_axil_rvalid |-> s_axil_rresp == 2'd0 || s_axil_rresp == 2'd2)
    else $error("osd: rresp %0d is neither OKAY nor SLVERR", s_axil_rresp);

    a_rdata_on_error :
    assert property (@(posedge clk) disable iff (!live) s_axil_rvalid && s_axil_rresp == 2'd2 |-> s_axil_rdata == 32'd0)
    else $error("osd: a read answered SLVERR with data 0x%08x", s_axil_rdata);

    a_write_response_once :
    assert property (@(posedge clk) disable iff (!live) s_axil_bvalid |-> write_open)
    else $error("osd: write response without a write");

    a_write_one_at_a_time :
    assert property (@(posedge clk) disable iff (!live) write_open |-> !(aw_fire || w_fire))
    else $error("osd: a second write taken before the first was answered");

    a_read_response_once :
    assert property (@(posedge clk) disable iff (!live) s_axil_rvalid |-> read_open)
    else $error("osd: read response without a read");

    a_read_one_at_a_time :
    assert property (@(posedge clk) disable iff (!live) read_open |-> !ar_fire)
    else $error("osd: a second read taken before the first was answered");

    // AXI4-LITE, MASTER SIDE
    // Rules of the testbench's master, assumed by a proof.
    env_awvalid_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
        s_axil_awaddr
    ))
    else $error("osd: awvalid dropped or awaddr changed before awready");

    env_wvalid_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axil_wvalid && !s_axil_wready |=>
                     s_axil_wvalid && $stable(
        s_axil_wdata
    ) && $stable(
        s_axil_wstrb
    ))
    else $error("osd: wvalid dropped or write data changed before wready");

    env_arvalid_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
        s_axil_araddr
    ))
    else $error("osd: arvalid dropped or araddr changed before arready");

    // AXI4-STREAM
    a_res_held :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && !m_axis_res_tready |=>
                     m_axis_res_tvalid && $stable(
        m_axis_res_tdata
    ) && $stable(
        m_axis_res_tuser
    ) && $stable(
        m_axis_res_tlast
    ))
    else $error("osd: result beat changed or dropped before tready");

    env_synd_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axis_synd_tvalid && !s_axis_synd_tready |=>
                     s_axis_synd_tvalid && $stable(
        s_axis_synd_tdata
    ) && $stable(
        s_axis_synd_tuser
    ) && $stable(
        s_axis_synd_tlast
    ))
    else $error("osd: syndrome beat changed or dropped before tready");

    env_soft_held :
    assert property (@(posedge clk) disable iff (!live)
                     s_axis_soft_tvalid && !s_axis_soft_tready |=>
                     s_axis_soft_tvalid && $stable(
        s_axis_soft_tdata
    ) && $stable(
        s_axis_soft_tuser
    ) && $stable(
        s_axis_soft_tlast
    ))
    else $error("osd: soft beat changed or dropped before tready");

    // RESULT FRAMING
    a_res_tuser :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && res_open |-> m_axis_res_tuser == res_tag_q)
    else $error("osd: result tuser 0x%02x changed within the result", m_axis_res_tuser);

    a_res_status_tuser :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && !res_open |-> m_axis_res_tuser == res_tag)
    else $error("osd: status beat tuser 0x%02x, tag 0x%02x", m_axis_res_tuser, res_tag);

    // A record retired before the first commit has no correction beats.
    wire [2:0] res_head_len = res_takes_synd ? synd_len[synd_head] : soft_len[soft_head];
    wire res_head_known = res_takes_synd ? (synd_count != '0) : (soft_count != '0);

    a_res_status_not_last :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && !res_open && res_head_known |-> m_axis_res_tlast == (res_head_len == 3'd0))
    else $error("osd: status beat tlast %0b with %0d correction beats", m_axis_res_tlast, res_head_len);

    a_res_length :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && res_open && res_shape_known_q |->
                     m_axis_res_tlast == (res_beat == res_len_q))
    else $error("osd: tlast %0b on result beat %0d of %0d", m_axis_res_tlast, res_beat, res_len_q + 1);

    a_cols_in_build :
    assert property (@(posedge clk) disable iff (!live) cfg_cols <= 9'(MAX_COLS))
    else $error("osd: %0d columns configured in a build of %0d", cfg_cols, MAX_COLS);

    a_res_past_columns :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && res_open && res_shape_known_q |->
                     (m_axis_res_tdata & past_columns(
        res_beat, res_cols_q
    )) == 64'd0)
    else $error("osd: correction bits past the last column on beat %0d", res_beat);

    // RESULT CONTENTS
    a_status_unused :
    assert property (@(posedge clk) disable iff (!live)
                     res_status |-> m_axis_res_tdata[15:13] == 3'd0 && m_axis_res_tdata[39:33] == 7'd0)
    else $error("osd: unused status bits set");

    a_error_code :
    assert property (@(posedge clk) disable iff (!live) res_status |-> res_error <= AJK_OSD_JOB_UNPAIRED_SOFT)
    else $error("osd: result error code %0d", res_error);

    a_error_result :
    assert property (@(posedge clk) disable iff (!live)
                     res_status && res_error != AJK_OSD_JOB_OK |->
                     m_axis_res_tdata[63:13] == '0 && m_axis_res_tdata[9:8] == 2'd0)
    else $error("osd: error result 0x%016x with fields besides the tag and code", m_axis_res_tdata);

    a_error_correction :
    assert property (@(posedge clk) disable iff (!live)
                     m_axis_res_tvalid && res_open && res_error_q != AJK_OSD_JOB_OK |-> m_axis_res_tdata == 64'd0)
    else $error("osd: error result with a nonzero correction");

    a_bypass_result :
    assert property (@(posedge clk) disable iff (!live)
                     res_status && !res_osd && res_error == AJK_OSD_JOB_OK |->
                     res_solved && res_rank == '0 && res_resid == '0 && res_index == '0 && res_cost == '0)
    else
        $error(
            "osd: bypassed result with solved %0b, rank %0d, residual %0d, index %0d, cost %0d",
            res_solved,
            res_rank,
            res_resid,
            res_index,
            res_cost
        );

    a_solved_exact :
    assert property (@(posedge clk) disable iff (!live) res_status && res_decoded |-> res_solved == (res_resid == '0))
    else $error("osd: solved %0b with residual %0d", res_solved, res_resid);

    // A result of elimination agrees with its chain pass.
    a_chain_before_result :
    assert property (@(posedge clk) disable iff (!live) res_status && res_decoded |-> chain_count != '0)
    else $error("osd: elimination result with no chain pass behind it");

    a_solved_chain :
    assert property (@(posedge clk) disable iff (!live)
                     res_status && res_decoded && chain_count != '0 |->
                     res_solved == (chain_weight[chain_head] == '0))
    else $error("osd: solved %0b, chain residual weight %0d", res_solved, chain_weight[chain_head]);

    a_residual_chain :
    assert property (@(posedge clk) disable iff (!live)
                     res_status && res_decoded && chain_count != '0 |->
                     res_resid == chain_weight[chain_head] && res_rank == chain_rank[chain_head])
    else
        $error(
            "osd: residual %0d rank %0d, chain residual weight %0d rank %0d",
            res_resid,
            res_rank,
            chain_weight[chain_head],
            chain_rank[chain_head]
        );

    a_chain_queue :
    assert property (@(posedge clk) disable iff (!live) !(chain_end && chain_count == CHAIN_COUNT_W'(CHAIN_DEPTH)))
    else $error("osd: more than %0d chain passes without their results", CHAIN_DEPTH);

    // ONE RESULT PER PACKET, IN ORDER, WITH ITS TAG
    a_result_has_packet :
    assert property (@(posedge clk) disable iff (!live) synd_take |-> synd_count != '0)
    else $error("osd: result 0x%02x with no syndrome packet waiting", res_tag);

    a_result_in_order :
    assert property (@(posedge clk) disable iff (!live)
                     synd_take && synd_count != '0 |-> res_tag == synd_tags[synd_head])
    else $error("osd: result tag 0x%02x, oldest packet 0x%02x", res_tag, synd_tags[synd_head]);

    a_result_has_record :
    assert property (@(posedge clk) disable iff (!live) soft_take |-> soft_count != '0)
    else $error("osd: result 0x%02x (error %0d) with no soft record waiting", res_tag, res_error);

    a_record_in_order :
    assert property (@(posedge clk) disable iff (!live)
                     soft_take && soft_count != '0 |-> res_tag == soft_tags[soft_head])
    else $error("osd: result tag 0x%02x, oldest record 0x%02x", res_tag, soft_tags[soft_head]);

    a_queues_bounded :
    assert property (@(posedge clk) disable iff (!live)
                     synd_count < COUNT_W'(QUEUE_DEPTH) && soft_count < COUNT_W'(QUEUE_DEPTH))
    else $error("osd: %0d packets and %0d records without results", synd_count, soft_count);

    // SYNDROME FIFO
    a_fifo_count :
    assert property (@(posedge clk) disable iff (!live) host_fifo_count <= 3'(AJK_OSD_FIFO_DEPTH))
    else $error("osd: syndrome FIFO count %0d", host_fifo_count);

    a_fifo_held :
    assert property (@(posedge clk) disable iff (!live) fifo_held <= COUNT_W'(AJK_OSD_FIFO_DEPTH))
    else $error("osd: %0d complete packets taken and not popped", fifo_held);

    a_first_beat_room :
    assert property (@(posedge clk) disable iff (!live)
                     synd_fire && !synd_open |-> fifo_held < COUNT_W'(AJK_OSD_FIFO_DEPTH))
    else $error("osd: first syndrome beat taken with four packets held");

    a_pop_held :
    assert property (@(posedge clk) disable iff (!live) seq_fifo_pop |-> host_fifo_count != 3'd0 && fifo_held != '0)
    else $error("osd: FIFO popped while empty");

    c_fifo_full :
    cover property (@(posedge clk) disable iff (!live) host_fifo_count == 3'(AJK_OSD_FIFO_DEPTH));

    c_unpaired_soft :
    cover property (@(posedge clk) disable iff (!live) res_status && res_error == AJK_OSD_JOB_UNPAIRED_SOFT);

    c_unpaired_synd :
    cover property (@(posedge clk) disable iff (!live) res_status && res_error == AJK_OSD_JOB_UNPAIRED_SYND);

    c_outside_image :
    cover property (@(posedge clk) disable iff (!live) res_status && res_decoded && !res_solved);

    // FLUSH
    a_flush_no_beat :
    assert property (@(posedge clk) disable iff (!live) host_flush |-> !synd_fire && !soft_fire)
    else $error("osd: input beat taken while a flush runs");

    a_flush_not_enabled :
    assert property (@(posedge clk) disable iff (!live) host_flush |-> !cfg_enable)
    else $error("osd: flush running with ENABLE set");

    a_flush_ends_empty :
    assert property (@(posedge clk) disable iff (!live)
                     $fell(host_flush) |-> fifo_held == '0 && !synd_open && !soft_open)
    else $error("osd: flush ended with %0d packets held or an input open", fifo_held);

    c_flush_with_packets :
    cover property (@(posedge clk) disable iff (!live) $rose(host_flush) ##1 fifo_held != '0);

    // CHAIN AT ITS PORTS
    a_chain_zero_exit :
    assert property (@(posedge clk) disable iff (!live) elim_out_valid && !elim_out_synd |-> elim_out_vec == '0)
    else $error("osd: a column left the chain with a nonzero vector");

    a_chain_stages_in_order :
    assert property (@(posedge clk) disable iff (!live)
                     ((elim_stage_valid + 1'b1) & elim_stage_valid) == '0 &&
                     weight_of(
        elim_stage_valid
    ) == AJK_OSD_RESID_W'(elim_rank))
    else $error("osd: chain stages %h do not fill in order to rank %0d", elim_stage_valid, elim_rank);

endmodule

bind ajk_osd_top ajk_osd_top_checker #(
    .MAX_ROWS(MAX_ROWS),
    .MAX_COLS(MAX_COLS)
) u_ajk_osd_top_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axis_synd_tvalid(s_axis_synd_tvalid),
    .s_axis_synd_tready(s_axis_synd_tready),
    .s_axis_synd_tdata (s_axis_synd_tdata),
    .s_axis_synd_tuser (s_axis_synd_tuser),
    .s_axis_synd_tlast (s_axis_synd_tlast),
    .s_axis_soft_tvalid(s_axis_soft_tvalid),
    .s_axis_soft_tready(s_axis_soft_tready),
    .s_axis_soft_tdata (s_axis_soft_tdata),
    .s_axis_soft_tuser (s_axis_soft_tuser),
    .s_axis_soft_tlast (s_axis_soft_tlast),
    .m_axis_res_tvalid (m_axis_res_tvalid),
    .m_axis_res_tready (m_axis_res_tready),
    .m_axis_res_tdata  (m_axis_res_tdata),
    .m_axis_res_tuser  (m_axis_res_tuser),
    .m_axis_res_tlast  (m_axis_res_tlast),
    .cfg_cols          (cfg_cols),
    .cfg_corr_beats    (cfg_corr_beats),
    .host_fifo_count   (host_fifo_count),
    .seq_fifo_pop      (seq_fifo_pop),
    .cfg_enable        (cfg_enable),
    .host_flush        (host_flush),
    .elim_out_valid    (elim_out_valid),
    .elim_out_synd     (elim_out_synd),
    .elim_out_vec      (elim_out_vec),
    .elim_stage_valid  (elim_stage_valid),
    .elim_rank         (elim_rank)
);
