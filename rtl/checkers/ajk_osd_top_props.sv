// Result order, FIFO bound and chain invariants of the post-processor, for proof and simulation.

module ajk_osd_top_props #(
    parameter integer MAX_ROWS = 144,
    parameter integer MAX_COLS = 288,
    parameter integer FORMAL   = 0
) (
    input wire                clk,
    input wire                rst_n,
    input wire                s_axil_awvalid,
    input wire                s_axil_awready,
    input wire [        11:0] s_axil_awaddr,
    input wire                s_axil_wvalid,
    input wire                s_axil_wready,
    input wire [        31:0] s_axil_wdata,
    input wire [         3:0] s_axil_wstrb,
    input wire                s_axil_bvalid,
    input wire                s_axil_bready,
    input wire                s_axil_arvalid,
    input wire                s_axil_arready,
    input wire [        11:0] s_axil_araddr,
    input wire                s_axil_rvalid,
    input wire                s_axil_rready,
    input wire                s_axis_synd_tvalid,
    input wire                s_axis_synd_tready,
    input wire [         7:0] s_axis_synd_tuser,
    input wire                s_axis_synd_tlast,
    input wire                s_axis_soft_tvalid,
    input wire                s_axis_soft_tready,
    input wire [         7:0] s_axis_soft_tuser,
    input wire                s_axis_soft_tlast,
    input wire                m_axis_res_tvalid,
    input wire                m_axis_res_tready,
    input wire [        63:0] m_axis_res_tdata,
    input wire                m_axis_res_tlast,
    input wire [         2:0] host_fifo_count,
    input wire                seq_fifo_pop,
    input wire                host_flush,
    input wire                colgen_hx_busy,
    input wire                colgen_he_busy,
    input wire                seq_chain_clear,
    input wire                out_sweep_take,
    input wire                seq_busy,
    input wire                seq_job_held,
    input wire                seq_out_valid,
    input wire                out_cmd_ready,
    input wire                out_res_valid,
    input wire                host_res_ready,
    input wire                elim_out_valid,
    input wire                elim_out_synd,
    input wire [MAX_ROWS-1:0] elim_out_vec,
    input wire [MAX_ROWS-1:0] elim_stage_valid,
    input wire [         7:0] elim_rank
);

    `include "ajk_osd_defs.vh"

    localparam integer QUEUE_DEPTH = 8;  // jobs between the inputs and the result port
    localparam integer QUEUE_W = 3;
    localparam integer COUNT_W = 4;
    localparam integer CHAIN_DEPTH = 4;  // chain passes whose result has not left
    localparam integer CHAIN_W = 2;
    localparam integer CHAIN_COUNT_W = 3;
    localparam integer WAIT_W = 10;

    // RESET
    // The logic leaves reset on the second rising edge after rst_n rises.
    reg  [1:0] release_q;
    wire       live = release_q[1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) release_q <= 2'b00;
        else release_q <= {release_q[0], 1'b1};
    end

    generate
        if (FORMAL != 0) begin : g_init
            reg init_q = 1'b1;

            always @(posedge clk) init_q <= 1'b0;

            always @(*) begin
                if (init_q) assume (!rst_n);
            end
        end
    endgenerate

    // HANDSHAKES AND OPEN TRANSFERS
    wire aw_fire = s_axil_awvalid && s_axil_awready;
    wire w_fire = s_axil_wvalid && s_axil_wready;
    wire b_fire = s_axil_bvalid && s_axil_bready;
    wire ar_fire = s_axil_arvalid && s_axil_arready;
    wire r_fire = s_axil_rvalid && s_axil_rready;
    wire synd_fire = s_axis_synd_tvalid && s_axis_synd_tready;
    wire soft_fire = s_axis_soft_tvalid && s_axis_soft_tready;
    wire res_fire = m_axis_res_tvalid && m_axis_res_tready;

    reg  write_open_q;
    reg  read_open_q;
    reg  synd_open_q;
    reg  soft_open_q;
    reg  res_open_q;

    // a flush ends a packet or record in progress without its last beat
    wire synd_close = host_flush && synd_open_q;
    wire soft_close = host_flush && soft_open_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            write_open_q <= 1'b0;
            read_open_q  <= 1'b0;
            synd_open_q  <= 1'b0;
            soft_open_q  <= 1'b0;
            res_open_q   <= 1'b0;
        end else if (!live) begin
            write_open_q <= 1'b0;
            read_open_q  <= 1'b0;
            synd_open_q  <= 1'b0;
            soft_open_q  <= 1'b0;
            res_open_q   <= 1'b0;
        end else begin
            if (aw_fire) write_open_q <= 1'b1;
            else if (b_fire) write_open_q <= 1'b0;
            if (ar_fire) read_open_q <= 1'b1;
            else if (r_fire) read_open_q <= 1'b0;
            if (synd_fire) synd_open_q <= !s_axis_synd_tlast;
            if (soft_fire) soft_open_q <= !s_axis_soft_tlast;
            if (synd_close) synd_open_q <= 1'b0;
            if (soft_close) soft_open_q <= 1'b0;
            if (res_fire) res_open_q <= !m_axis_res_tlast;
        end
    end

    // STATUS BEAT
    wire res_status = res_fire && !res_open_q;
    wire [AJK_OSD_TAG_W-1:0] res_tag = m_axis_res_tdata[AJK_OSD_RES_TAG_LSB+:AJK_OSD_TAG_W];
    wire [AJK_OSD_ERR_W-1:0] res_error = m_axis_res_tdata[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W];
    wire res_solved = m_axis_res_tdata[AJK_OSD_RES_SOLVED];
    wire [AJK_OSD_RESID_W-1:0] res_resid = m_axis_res_tdata[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W];
    wire res_decoded = m_axis_res_tdata[AJK_OSD_RES_OSD] && res_error == AJK_OSD_JOB_OK;
    wire synd_take = res_status && res_error != AJK_OSD_JOB_UNPAIRED_SOFT;
    wire soft_take = res_status && res_error != AJK_OSD_JOB_UNPAIRED_SYND;

    // TAG QUEUES
    // Tags of the packets and records taken since reset whose result has not
    // begun. A result takes the oldest entry of each queue its code names.
    reg [AJK_OSD_TAG_W-1:0] synd_first_tag_q;
    reg [AJK_OSD_TAG_W-1:0] soft_first_tag_q;
    reg [AJK_OSD_TAG_W-1:0] synd_tag_q[0:QUEUE_DEPTH-1];
    reg [AJK_OSD_TAG_W-1:0] soft_tag_q[0:QUEUE_DEPTH-1];
    reg [QUEUE_W-1:0] synd_head_q;
    reg [QUEUE_W-1:0] soft_head_q;
    reg [COUNT_W-1:0] synd_count_q;
    reg [COUNT_W-1:0] soft_count_q;
    reg [COUNT_W-1:0] fifo_held_q;  // complete packets taken and not popped

    wire [AJK_OSD_TAG_W-1:0] synd_tag_now = synd_open_q ? synd_first_tag_q : s_axis_synd_tuser;
    wire [AJK_OSD_TAG_W-1:0] soft_tag_now = soft_open_q ? soft_first_tag_q : s_axis_soft_tuser;
    wire synd_end = (synd_fire && s_axis_synd_tlast) || synd_close;
    wire soft_end = (soft_fire && s_axis_soft_tlast) || soft_close;
    wire [QUEUE_W-1:0] synd_tail = synd_head_q + synd_count_q[QUEUE_W-1:0];
    wire [QUEUE_W-1:0] soft_tail = soft_head_q + soft_count_q[QUEUE_W-1:0];

    wire [AJK_OSD_TAG_W-1:0] synd_oldest = synd_tag_q[synd_head_q];
    wire [AJK_OSD_TAG_W-1:0] soft_oldest = soft_tag_q[soft_head_q];

    always @(posedge clk) begin
        if (synd_fire && !synd_open_q) synd_first_tag_q <= s_axis_synd_tuser;
        if (soft_fire && !soft_open_q) soft_first_tag_q <= s_axis_soft_tuser;
        if (synd_end) synd_tag_q[synd_tail] <= synd_tag_now;
        if (soft_end) soft_tag_q[soft_tail] <= soft_tag_now;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            synd_head_q  <= {QUEUE_W{1'b0}};
            soft_head_q  <= {QUEUE_W{1'b0}};
            synd_count_q <= {COUNT_W{1'b0}};
            soft_count_q <= {COUNT_W{1'b0}};
            fifo_held_q  <= {COUNT_W{1'b0}};
        end else if (!live) begin
            synd_head_q  <= {QUEUE_W{1'b0}};
            soft_head_q  <= {QUEUE_W{1'b0}};
            synd_count_q <= {COUNT_W{1'b0}};
            soft_count_q <= {COUNT_W{1'b0}};
            fifo_held_q  <= {COUNT_W{1'b0}};
        end else begin
            if (synd_take) synd_head_q <= synd_head_q + 1'b1;
            if (soft_take) soft_head_q <= soft_head_q + 1'b1;
            synd_count_q <= synd_count_q + {{(COUNT_W - 1) {1'b0}}, synd_end} - {{(COUNT_W - 1) {1'b0}}, synd_take};
            soft_count_q <= soft_count_q + {{(COUNT_W - 1) {1'b0}}, soft_end} - {{(COUNT_W - 1) {1'b0}}, soft_take};
            fifo_held_q  <= fifo_held_q + {{(COUNT_W - 1) {1'b0}}, synd_end} - {{(COUNT_W - 1) {1'b0}}, seq_fifo_pop};
        end
    end

    // CHAIN RESIDUALS
    // Every candidate has the syndrome of e0, so a result of elimination is
    // solved exactly when its chain pass left a zero residual.
    reg                      chain_zero_q                                           [0:CHAIN_DEPTH-1];
    reg  [      CHAIN_W-1:0] chain_head_q;
    reg  [CHAIN_COUNT_W-1:0] chain_count_q;

    wire                     chain_end = elim_out_valid && elim_out_synd;
    wire                     chain_take = res_status && res_decoded;
    wire [      CHAIN_W-1:0] chain_tail = chain_head_q + chain_count_q[CHAIN_W-1:0];

    wire                     chain_oldest_zero = chain_zero_q[chain_head_q];

    always @(posedge clk) begin
        if (chain_end) chain_zero_q[chain_tail] <= (elim_out_vec == {MAX_ROWS{1'b0}});
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            chain_head_q  <= {CHAIN_W{1'b0}};
            chain_count_q <= {CHAIN_COUNT_W{1'b0}};
        end else if (!live) begin
            chain_head_q  <= {CHAIN_W{1'b0}};
            chain_count_q <= {CHAIN_COUNT_W{1'b0}};
        end else begin
            if (chain_take) chain_head_q <= chain_head_q + 1'b1;
            chain_count_q <= chain_count_q + {{(CHAIN_COUNT_W - 1) {1'b0}}, chain_end} -
                {{(CHAIN_COUNT_W - 1) {1'b0}}, chain_take};
        end
    end

    // Stages fill in order: a thermometer code of the rank's length
    reg [MAX_ROWS-1:0] rank_mask;
    integer stage;

    always @(*) begin
        for (stage = 0; stage < MAX_ROWS; stage = stage + 1) begin
            rank_mask[stage] = (stage < elim_rank);
        end
    end

    // NO READY OR VALID IN RESET
    osd_top_reset_quiet :
    assert property (@(posedge clk) live || !(s_axil_awready || s_axil_wready || s_axil_bvalid ||
                                              s_axil_arready || s_axil_rvalid || s_axis_synd_tready ||
                                              s_axis_soft_tready || m_axis_res_tvalid));

    // ONE RESPONSE PER ACCESS
    osd_top_write_response_once :
    assert property (@(posedge clk) disable iff (!live) !s_axil_bvalid || write_open_q);

    osd_top_write_one_at_a_time :
    assert property (@(posedge clk) disable iff (!live) !((aw_fire || w_fire) && write_open_q));

    osd_top_read_response_once :
    assert property (@(posedge clk) disable iff (!live) !s_axil_rvalid || read_open_q);

    osd_top_read_one_at_a_time :
    assert property (@(posedge clk) disable iff (!live) !(ar_fire && read_open_q));

    // ONE RESULT PER PACKET, IN ORDER, WITH ITS TAG
    osd_top_result_has_packet :
    assert property (@(posedge clk) disable iff (!live) !synd_take || synd_count_q != {COUNT_W{1'b0}});

    osd_top_result_in_order :
    assert property (@(posedge clk) disable iff (!live)
                     !(synd_take && synd_count_q != {COUNT_W{1'b0}}) || res_tag == synd_oldest);

    osd_top_result_has_record :
    assert property (@(posedge clk) disable iff (!live) !soft_take || soft_count_q != {COUNT_W{1'b0}});

    osd_top_record_in_order :
    assert property (@(posedge clk) disable iff (!live)
                     !(soft_take && soft_count_q != {COUNT_W{1'b0}}) || res_tag == soft_oldest);

    osd_top_queues_bounded :
    assert property (@(posedge clk) disable iff (!live)
                     synd_count_q < QUEUE_DEPTH[COUNT_W-1:0] && soft_count_q < QUEUE_DEPTH[COUNT_W-1:0]);

    // SOLVED AND THE CHAIN'S RESIDUAL
    osd_top_solved_exact :
    assert property (@(posedge clk) disable iff (!live)
                     !(res_status && res_decoded) || (res_solved == (res_resid == {AJK_OSD_RESID_W{1'b0}})));

    osd_top_chain_before_result :
    assert property (@(posedge clk) disable iff (!live)
                     !(res_status && res_decoded) || chain_count_q != {CHAIN_COUNT_W{1'b0}});

    osd_top_solved_chain :
    assert property (@(posedge clk) disable iff (!live)
                     !(res_status && res_decoded && chain_count_q != {CHAIN_COUNT_W{1'b0}}) ||
                     res_solved == chain_oldest_zero);

    osd_top_chain_bounded :
    assert property (@(posedge clk) disable iff (!live)
                     !(chain_end && chain_count_q == CHAIN_DEPTH[CHAIN_COUNT_W-1:0]));

    // SYNDROME FIFO
    osd_top_fifo_count :
    assert property (@(posedge clk) disable iff (!live) host_fifo_count <= AJK_OSD_FIFO_DEPTH[2:0]);

    osd_top_fifo_held :
    assert property (@(posedge clk) disable iff (!live) fifo_held_q <= AJK_OSD_FIFO_DEPTH[COUNT_W-1:0]);

    osd_top_first_beat_room :
    assert property (@(posedge clk) disable iff (!live)
                     !(synd_fire && !synd_open_q) || fifo_held_q < AJK_OSD_FIFO_DEPTH[COUNT_W-1:0]);

    osd_top_pop_held :
    assert property (@(posedge clk) disable iff (!live)
                     !seq_fifo_pop || (host_fifo_count != 3'd0 && fifo_held_q != {COUNT_W{1'b0}}));

    // FLUSH
    reg flush_last_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) flush_last_q <= 1'b0;
        else flush_last_q <= host_flush;
    end

    osd_top_flush_no_beat :
    assert property (@(posedge clk) disable iff (!live) !host_flush || !(synd_fire || soft_fire));

    osd_top_flush_ends_empty :
    assert property (@(posedge clk) disable iff (!live)
                     !(flush_last_q && !host_flush) || (fifo_held_q == {COUNT_W{1'b0}} && !synd_open_q && !soft_open_q));

    // CHAIN
    osd_top_chain_zero_exit :
    assert property (@(posedge clk) disable iff (!live)
                     !(elim_out_valid && !elim_out_synd) || elim_out_vec == {MAX_ROWS{1'b0}});

    osd_top_chain_stages_in_order :
    assert property (@(posedge clk) disable iff (!live) elim_stage_valid == rank_mask);

    // REQUESTS HELD UNTIL TAKEN
    // The proof assumes these rules of the bus and streams.
    reg        aw_wait_q;
    reg        w_wait_q;
    reg        ar_wait_q;
    reg        synd_wait_q;
    reg        soft_wait_q;
    reg [11:0] awaddr_q;
    reg [31:0] wdata_q;
    reg [ 3:0] wstrb_q;
    reg [11:0] araddr_q;
    reg [ 8:0] synd_side_q;
    reg [ 8:0] soft_side_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_wait_q   <= 1'b0;
            w_wait_q    <= 1'b0;
            ar_wait_q   <= 1'b0;
            synd_wait_q <= 1'b0;
            soft_wait_q <= 1'b0;
        end else begin
            aw_wait_q   <= s_axil_awvalid && !s_axil_awready;
            w_wait_q    <= s_axil_wvalid && !s_axil_wready;
            ar_wait_q   <= s_axil_arvalid && !s_axil_arready;
            synd_wait_q <= s_axis_synd_tvalid && !s_axis_synd_tready;
            soft_wait_q <= s_axis_soft_tvalid && !s_axis_soft_tready;
        end
    end

    always @(posedge clk) begin
        awaddr_q    <= s_axil_awaddr;
        wdata_q     <= s_axil_wdata;
        wstrb_q     <= s_axil_wstrb;
        araddr_q    <= s_axil_araddr;
        synd_side_q <= {s_axis_synd_tlast, s_axis_synd_tuser};
        soft_side_q <= {s_axis_soft_tlast, s_axis_soft_tuser};
    end

    osd_top_env_aw_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !aw_wait_q || (s_axil_awvalid && s_axil_awaddr == awaddr_q));

    osd_top_env_w_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !w_wait_q || (s_axil_wvalid && s_axil_wdata == wdata_q && s_axil_wstrb == wstrb_q));

    osd_top_env_ar_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !ar_wait_q || (s_axil_arvalid && s_axil_araddr == araddr_q));

    osd_top_env_synd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !synd_wait_q || (s_axis_synd_tvalid && {s_axis_synd_tlast, s_axis_synd_tuser} == synd_side_q));

    osd_top_env_soft_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !soft_wait_q || (s_axis_soft_tvalid && {s_axis_soft_tlast, s_axis_soft_tuser} == soft_side_q));

    // PROGRESS
    // Cycles are counted only while the result stream is not stalled and the
    // column generators, chain and sweep are not working, so each bound holds
    // for the host, sequencer, order banks and output unit whatever the core
    // takes. A job holds the core for the issue of its columns and the walk
    // of its pivots, which sets its bound. A flush hands over a result, or
    // ends, within the same bound.
    localparam integer JOB_BOUND = MAX_ROWS + MAX_COLS + 48;
    localparam integer STEP_BOUND = MAX_ROWS + 32;

    reg               sweep_wait_q;  // from the chain's clear to the sweep's choice
    reg  [WAIT_W-1:0] job_wait_q;
    reg  [WAIT_W-1:0] cmd_wait_q;
    reg  [WAIT_W-1:0] res_wait_q;
    reg  [WAIT_W-1:0] flush_wait_q;  // since the flush began or its last result

    wire counted = !(m_axis_res_tvalid && !m_axis_res_tready) && !colgen_hx_busy && !colgen_he_busy &&
                   !sweep_wait_q;
    wire job_held = seq_busy || seq_job_held;
    wire cmd_held = seq_out_valid && !out_cmd_ready;
    wire res_held = out_res_valid && !host_res_ready;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sweep_wait_q <= 1'b0;
            job_wait_q   <= {WAIT_W{1'b0}};
            cmd_wait_q   <= {WAIT_W{1'b0}};
            res_wait_q   <= {WAIT_W{1'b0}};
            flush_wait_q <= {WAIT_W{1'b0}};
        end else if (!live) begin
            sweep_wait_q <= 1'b0;
            job_wait_q   <= {WAIT_W{1'b0}};
            cmd_wait_q   <= {WAIT_W{1'b0}};
            res_wait_q   <= {WAIT_W{1'b0}};
            flush_wait_q <= {WAIT_W{1'b0}};
        end else begin
            if (seq_chain_clear) sweep_wait_q <= 1'b1;
            else if (out_sweep_take) sweep_wait_q <= 1'b0;
            if (!job_held) job_wait_q <= {WAIT_W{1'b0}};
            else if (counted && job_wait_q != {WAIT_W{1'b1}}) job_wait_q <= job_wait_q + 1'b1;
            if (!cmd_held) cmd_wait_q <= {WAIT_W{1'b0}};
            else if (counted && cmd_wait_q != {WAIT_W{1'b1}}) cmd_wait_q <= cmd_wait_q + 1'b1;
            if (!res_held) res_wait_q <= {WAIT_W{1'b0}};
            else if (counted && res_wait_q != {WAIT_W{1'b1}}) res_wait_q <= res_wait_q + 1'b1;
            if (!host_flush || (out_res_valid && host_res_ready)) flush_wait_q <= {WAIT_W{1'b0}};
            else if (counted && flush_wait_q != {WAIT_W{1'b1}}) flush_wait_q <= flush_wait_q + 1'b1;
        end
    end

    osd_top_job_bound :
    assert property (@(posedge clk) disable iff (!live) job_wait_q < JOB_BOUND);

    osd_top_command_bound :
    assert property (@(posedge clk) disable iff (!live) cmd_wait_q < STEP_BOUND);

    osd_top_result_bound :
    assert property (@(posedge clk) disable iff (!live) res_wait_q < STEP_BOUND);

    osd_top_flush_bound :
    assert property (@(posedge clk) disable iff (!live) flush_wait_q < JOB_BOUND);

endmodule

bind ajk_osd_top ajk_osd_top_props #(
    .MAX_ROWS(MAX_ROWS),
    .MAX_COLS(MAX_COLS)
) u_ajk_osd_top_props (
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
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axis_synd_tvalid(s_axis_synd_tvalid),
    .s_axis_synd_tready(s_axis_synd_tready),
    .s_axis_synd_tuser (s_axis_synd_tuser),
    .s_axis_synd_tlast (s_axis_synd_tlast),
    .s_axis_soft_tvalid(s_axis_soft_tvalid),
    .s_axis_soft_tready(s_axis_soft_tready),
    .s_axis_soft_tuser (s_axis_soft_tuser),
    .s_axis_soft_tlast (s_axis_soft_tlast),
    .m_axis_res_tvalid (m_axis_res_tvalid),
    .m_axis_res_tready (m_axis_res_tready),
    .m_axis_res_tdata  (m_axis_res_tdata),
    .m_axis_res_tlast  (m_axis_res_tlast),
    .host_fifo_count   (host_fifo_count),
    .seq_fifo_pop      (seq_fifo_pop),
    .host_flush        (host_flush),
    .colgen_hx_busy    (colgen_hx_busy),
    .colgen_he_busy    (colgen_he_busy),
    .seq_chain_clear   (seq_chain_clear),
    .out_sweep_take    (out_sweep_take),
    .seq_busy          (seq_busy),
    .seq_job_held      (seq_job_held),
    .seq_out_valid     (seq_out_valid),
    .out_cmd_ready     (out_cmd_ready),
    .out_res_valid     (out_res_valid),
    .host_res_ready    (host_res_ready),
    .elim_out_valid    (elim_out_valid),
    .elim_out_synd     (elim_out_synd),
    .elim_out_vec      (elim_out_vec),
    .elim_stage_valid  (elim_stage_valid),
    .elim_rank         (elim_rank)
);
