// Protocol, FIFO and write-protection assertions for ajk_osd_host, bound into every instance.

module ajk_osd_host_checker #(
    parameter int MAX_ROWS    = 144,
    parameter int MAX_COLS    = 288,
    parameter int MAX_SINGLES = 128,
    parameter int MAX_LAMBDA  = 16
) (
    input logic clk,
    input logic rst_n,

    // REGISTER BUS
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // INPUT STREAMS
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

    // RESULT STREAM
    input logic        m_axis_res_tvalid,
    input logic        m_axis_res_tready,
    input logic [63:0] m_axis_res_tdata,
    input logic [ 7:0] m_axis_res_tuser,
    input logic        m_axis_res_tlast,

    // CONFIGURATION
    input logic             cfg_enable,
    input logic [      3:0] cfg_lift_l,
    input logic [      3:0] cfg_lift_m,
    input logic [      7:0] cfg_rows,
    input logic [      8:0] cfg_cols,
    input logic [      1:0] cfg_synd_beats,
    input logic [      6:0] cfg_soft_beats,
    input logic [      2:0] cfg_corr_beats,
    input logic             cfg_force,
    input logic [      7:0] cfg_singles,
    input logic [      4:0] cfg_lambda,
    input logic [  8*8-1:0] cfg_cost,
    input logic [  8*9-1:0] cfg_col_base,
    input logic [ 12*8-1:0] cfg_row_step,
    input logic [  8*4-1:0] cfg_clist_valid,
    input logic [8*4*8-1:0] cfg_clist_base,
    input logic [8*4*4-1:0] cfg_clist_xexp,
    input logic [8*4*4-1:0] cfg_clist_yexp,

    // SYNDROME FIFO
    input logic [         2:0] host_fifo_count,
    input logic [     4*8-1:0] host_fifo_tag,
    input logic [     4*2-1:0] host_fifo_error,
    input logic [MAX_ROWS-1:0] host_fifo_syndrome,
    input logic                seq_fifo_pop,

    // SOFT BEATS
    input logic        host_soft_beat,
    input logic        host_soft_first,
    input logic [47:0] host_soft_data,
    input logic [ 8:0] host_soft_col,
    input logic        host_soft_done,
    input logic [ 7:0] host_soft_tag,
    input logic [ 1:0] host_soft_error,
    input logic        order_bank_free,
    input logic [ 1:0] order_rec_count,
    input logic [ 1:0] seq_rec_waiting,

    // FLUSH AND COMMIT HOLD
    input logic host_flush,
    input logic host_empty,
    input logic host_regs_ctrl_hold,

    // CORE AND OUTPUT UNIT
    input logic                seq_busy,
    input logic                seq_job_held,
    input logic                out_res_valid,
    input logic [        63:0] out_res_status,
    input logic [MAX_COLS-1:0] out_res_corr,
    input logic                host_res_ready,

    // INTERNAL STATE
    input logic            host_idle,
    input logic            host_synd_receiving,
    input logic            host_soft_receiving,
    input logic            host_regs_commit_start,
    input logic            host_commit_done,
    input logic [     3:0] host_commit_error,
    input logic [     3:0] host_regs_lift_l,
    input logic [     3:0] host_regs_lift_m,
    input logic [     2:0] host_regs_block_rows,
    input logic [     3:0] host_regs_block_cols,
    input logic [    15:0] host_regs_row_weight,
    input logic [32*3-1:0] host_regs_slot_bcol,
    input logic [32*4-1:0] host_regs_slot_x_exp,
    input logic [32*4-1:0] host_regs_slot_y_exp,
    input logic            host_regs_force,
    input logic [     7:0] host_regs_singles,
    input logic [     4:0] host_regs_lambda,
    input logic [    63:0] host_regs_cost
);

    localparam int COMMIT_LIMIT = 256;
    localparam int DEPTH = 4;
    localparam int CORR_BEATS = (MAX_COLS + 63) / 64;
    localparam int CORR_BITS = CORR_BEATS * 64;

    // BUNDLES
    wire [826:0] cfg_bundle = {
        cfg_lift_l,
        cfg_lift_m,
        cfg_rows,
        cfg_cols,
        cfg_synd_beats,
        cfg_soft_beats,
        cfg_corr_beats,
        cfg_force,
        cfg_singles,
        cfg_lambda,
        cfg_cost,
        cfg_col_base,
        cfg_row_step,
        cfg_clist_valid,
        cfg_clist_base,
        cfg_clist_xexp,
        cfg_clist_yexp
    };

    wire [460:0] raw_bundle = {
        host_regs_lift_l,
        host_regs_lift_m,
        host_regs_block_rows,
        host_regs_block_cols,
        host_regs_row_weight,
        host_regs_slot_bcol,
        host_regs_slot_x_exp,
        host_regs_slot_y_exp,
        host_regs_force,
        host_regs_singles,
        host_regs_lambda,
        host_regs_cost
    };

    wire aw_fire = s_axil_awvalid && s_axil_awready;
    wire w_fire = s_axil_wvalid && s_axil_wready;
    wire b_fire = s_axil_bvalid && s_axil_bready;
    wire ar_fire = s_axil_arvalid && s_axil_arready;
    wire r_fire = s_axil_rvalid && s_axil_rready;
    wire synd_fire = s_axis_synd_tvalid && s_axis_synd_tready;
    wire soft_fire = s_axis_soft_tvalid && s_axis_soft_tready;
    wire res_fire = m_axis_res_tvalid && m_axis_res_tready;
    wire res_load = out_res_valid && host_res_ready;
    wire fifo_pop = seq_fifo_pop && host_fifo_count != 3'd0;

    // BUS AND COMMIT TRACKING
    logic [1:0] writes_open;
    logic [1:0] reads_open;
    logic committing;
    int commit_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            writes_open   <= 2'd0;
            reads_open    <= 2'd0;
            committing    <= 1'b0;
            commit_cycles <= 0;
        end else begin
            writes_open <= writes_open + {1'b0, aw_fire} - {1'b0, b_fire};
            reads_open  <= reads_open + {1'b0, ar_fire} - {1'b0, r_fire};
            if (host_regs_commit_start) committing <= 1'b1;
            else if (host_commit_done) committing <= 1'b0;
            commit_cycles <= committing ? commit_cycles + 1 : 0;
        end
    end

    // SYNDROME REFERENCE
    // Packets are rebuilt from the stream and kept in a FIFO of their own, so that the
    // host's FIFO is compared entry by entry.
    logic                in_packet;
    int                  packet_beats;
    logic [         7:0] packet_tag;
    logic [MAX_ROWS-1:0] packet_bits;
    logic [MAX_ROWS-1:0] packet_bits_next;
    logic [         7:0] ref_tag          [DEPTH];
    logic [         1:0] ref_error        [DEPTH];
    logic [MAX_ROWS-1:0] ref_bits         [DEPTH];
    int                  ref_count;
    int                  ref_read;
    int                  ref_write;
    logic [         1:0] packet_error;
    int                  beat_index;

    always_comb begin
        beat_index       = in_packet ? packet_beats : 0;
        packet_bits_next = in_packet ? packet_bits : '0;
        if (beat_index < int'(cfg_synd_beats)) begin
            for (int b = 0; b < 64; b++) begin
                if (64 * beat_index + b < int'(cfg_rows) && 64 * beat_index + b < MAX_ROWS) begin
                    packet_bits_next[64*beat_index+b] = s_axis_synd_tdata[b];
                end
            end
        end
        packet_error = (beat_index + 1 < int'(cfg_synd_beats)) ? 2'd1 :
                       (beat_index + 1 > int'(cfg_synd_beats)) ? 2'd2 : 2'd0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_packet    <= 1'b0;
            packet_beats <= 0;
            packet_tag   <= 8'd0;
            ref_count    <= 0;
            ref_read     <= 0;
            ref_write    <= 0;
        end else begin
            if (synd_fire) begin
                in_packet    <= !s_axis_synd_tlast;
                packet_beats <= beat_index + 1;
                packet_bits  <= packet_bits_next;
                if (!in_packet) packet_tag <= s_axis_synd_tuser;
                if (s_axis_synd_tlast) begin
                    ref_tag[ref_write]   <= in_packet ? packet_tag : s_axis_synd_tuser;
                    ref_error[ref_write] <= packet_error;
                    ref_bits[ref_write]  <= packet_bits_next;
                    ref_write            <= (ref_write + 1) % DEPTH;
                end
            end
            // a flush ends a packet in progress as short
            if (host_flush && in_packet) begin
                in_packet            <= 1'b0;
                ref_tag[ref_write]   <= packet_tag;
                ref_error[ref_write] <= 2'd1;
                ref_bits[ref_write]  <= packet_bits;
                ref_write            <= (ref_write + 1) % DEPTH;
            end
            if (fifo_pop) ref_read <= (ref_read + 1) % DEPTH;
            ref_count <= ref_count + int'(synd_fire && s_axis_synd_tlast) + int'(host_flush && in_packet) -
                int'(fifo_pop);
        end
    end

    logic fifo_match;

    always_comb begin
        fifo_match = (int'(host_fifo_count) == ref_count);
        for (int e = 0; e < DEPTH; e++) begin
            if (e < ref_count) begin
                fifo_match &= (host_fifo_tag[8*e+:8] == ref_tag[(ref_read+e)%DEPTH]);
                fifo_match &= (host_fifo_error[2*e+:2] == ref_error[(ref_read+e)%DEPTH]);
            end
        end
        if (ref_count > 0) fifo_match &= (host_fifo_syndrome == ref_bits[ref_read]);
    end

    // SOFT REFERENCE
    logic        in_record;
    int          record_beats;
    logic [ 7:0] record_tag;
    int          soft_index;
    logic        expect_beat;
    logic        expect_first;
    logic [47:0] expect_data;
    logic [ 8:0] expect_col;
    logic        expect_done;
    logic [ 7:0] expect_tag;
    logic [ 1:0] expect_error;
    logic [47:0] soft_fields;

    always_comb begin
        soft_index = in_record ? record_beats : 0;
        for (int i = 0; i < 4; i++) begin
            soft_fields[12*i+:12] = (4 * soft_index + i < int'(cfg_cols)) ? s_axis_soft_tdata[16*i+:12] : 12'd0;
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_record    <= 1'b0;
            record_beats <= 0;
            record_tag   <= 8'd0;
            expect_beat  <= 1'b0;
            expect_first <= 1'b0;
            expect_done  <= 1'b0;
            expect_data  <= '0;
            expect_col   <= '0;
            expect_tag   <= '0;
            expect_error <= '0;
        end else begin
            expect_beat  <= soft_fire && (soft_index < int'(cfg_soft_beats) || !in_record);
            expect_first <= soft_fire && !in_record;
            expect_done  <= (soft_fire && s_axis_soft_tlast) || (host_flush && in_record);
            if (host_flush && in_record) begin
                in_record    <= 1'b0;
                expect_tag   <= record_tag;
                expect_error <= 2'd1;
            end
            if (soft_fire) begin
                in_record    <= !s_axis_soft_tlast;
                record_beats <= soft_index + 1;
                if (!in_record) record_tag <= s_axis_soft_tuser;
                expect_data <= soft_fields;
                expect_col  <= 9'(4 * soft_index);
                if (s_axis_soft_tlast) begin
                    expect_tag <= in_record ? record_tag : s_axis_soft_tuser;
                    expect_error <= (soft_index + 1 < int'(cfg_soft_beats)) ? 2'd1 :
                                    (soft_index + 1 > int'(cfg_soft_beats)) ? 2'd2 : 2'd0;
                end
            end
        end
    end

    // RESULT REFERENCE
    logic [CORR_BITS+63:0] res_data;
    int                    res_left;
    int                    res_sent;

    // a result is as long as the configuration in force when the output unit offered it
    logic [           2:0] offer_beats;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            res_left    <= 0;
            res_sent    <= 0;
            offer_beats <= 3'd0;
        end else begin
            if (!out_res_valid) offer_beats <= cfg_corr_beats;
            if (res_load) begin
                res_data <= {CORR_BITS'(out_res_corr), out_res_status};
                res_left <= int'(offer_beats) + 1;
                res_sent <= 0;
            end else if (res_fire) begin
                res_left <= res_left - 1;
                res_sent <= res_sent + 1;
            end
        end
    end

    // RESET
    // The reset is sampled here on purpose, to see the outputs while it is asserted.
    /* verilator lint_off SYNCASYNCNET */
    a_quiet_in_reset :
    assert property (@(posedge clk)
        !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                     s_axil_rvalid || s_axis_synd_tready || s_axis_soft_tready ||
                     m_axis_res_tvalid || host_res_ready || host_soft_beat || host_soft_done ||
                     cfg_enable || host_fifo_count != 3'd0))
    else $error("osd host: a ready or valid output is 1 in reset");
    /* verilator lint_on SYNCASYNCNET */

    // REGISTER BUS
    a_aw_with_w :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready)
    else $error("osd host: AWREADY and WREADY differ");

    a_aw_needs_both :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
    else $error("osd host: write taken without both address and data");

    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> writes_open == 2'd0 && w_fire)
    else $error("osd host: second write taken before the response");

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> reads_open == 2'd0)
    else $error("osd host: second read taken before the response");

    a_b_for_request :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open == 2'd1)
    else $error("osd host: write response without a write");

    a_r_for_request :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 2'd1)
    else $error("osd host: read response without a read");

    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ))
    else $error("osd host: write response changed before it was taken");

    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    ))
    else $error("osd host: read response changed before it was taken");

    a_bresp_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)
    else $error("osd host: write response code %0d", s_axil_bresp);

    a_rresp_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid |-> (s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10 && s_axil_rdata == 32'd0))
    else $error("osd host: read response code or SLVERR data wrong");

    // COMMIT AND WRITE PROTECTION
    a_commit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) commit_cycles < COMMIT_LIMIT)
    else $error("osd host: commit longer than %0d cycles", COMMIT_LIMIT);

    a_commit_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_regs_commit_start |-> !cfg_enable && !committing && host_idle)
    else $error("osd host: commit started while enabled, committing or not idle");

    a_commit_code :
    assert property (@(posedge clk) disable iff (!rst_n) host_commit_done |-> host_commit_error <= 4'd8)
    else $error("osd host: commit error code %0d", host_commit_error);

    a_enable_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cfg_enable
    ) |-> $past(
        host_commit_done
    ) && $past(
        host_commit_error
    ) == 4'd0)
    else $error("osd host: ENABLE set without a successful commit");

    a_enable_low_in_commit :
    assert property (@(posedge clk) disable iff (!rst_n) committing |-> !cfg_enable)
    else $error("osd host: ENABLE high during commit");

    a_cfg_only_in_commit :
    assert property (@(posedge clk) disable iff (!rst_n) !committing |=> $stable(cfg_bundle) || committing)
    else $error("osd host: derived configuration changed outside a commit");

    a_raw_written_when_open :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        raw_bundle
    ) |-> $past(
        !cfg_enable && host_idle
    ))
    else $error("osd host: configuration register written while enabled or not idle");

    a_beats_derived :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_enable |-> int'(cfg_synd_beats) == (int'(cfg_rows) + 63) / 64 &&
                       int'(cfg_soft_beats) == (int'(cfg_cols) + 3) / 4 &&
                       int'(cfg_corr_beats) == (int'(cfg_cols) + 63) / 64)
    else $error("osd host: beat counts do not match the sizes");

    a_sizes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_enable |-> int'(cfg_rows) <= MAX_ROWS && int'(cfg_cols) <= MAX_COLS && cfg_rows != 8'd0 &&
                       int'(cfg_singles) <= MAX_SINGLES && int'(cfg_lambda) <= MAX_LAMBDA)
    else $error("osd host: enabled with sizes outside the capacity");

    // IDLE
    a_idle_inputs :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_idle |-> !in_packet && !in_record && !host_soft_receiving && host_fifo_count == 3'd0 &&
                      order_rec_count == 2'd0 && !seq_busy && !host_flush)
    else $error("osd host: idle with a packet, record, job or flush in flight");

    a_busy_job :
    assert property (@(posedge clk) disable iff (!rst_n) seq_job_held |-> order_rec_count != 2'd0)
    else $error("osd host: a paired job with no record held");

    // FLUSH
    a_flush_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) host_flush |-> !cfg_enable)
    else $error("osd host: flush running while ENABLE is 1");

    a_flush_start_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(host_flush) |-> $past(!cfg_enable))
    else $error("osd host: flush started while ENABLE was 1");

    a_flush_inputs_closed :
    assert property (@(posedge clk) disable iff (!rst_n) host_flush |-> !s_axis_synd_tready && !s_axis_soft_tready)
    else $error("osd host: an input ready while a flush runs");

    a_flush_closes_packet :
    assert property (@(posedge clk) disable iff (!rst_n) host_flush |=> !in_packet && !host_synd_receiving)
    else $error("osd host: packet in progress not closed by the flush");

    a_flush_closes_record :
    assert property (@(posedge clk) disable iff (!rst_n) host_flush |=> !in_record)
    else $error("osd host: record in progress not closed by the flush");

    a_flush_ends_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(host_flush) |-> host_idle && $past(host_empty))
    else $error("osd host: flush ended with the block not idle");

    a_flush_holds :
    assert property (@(posedge clk) disable iff (!rst_n) host_flush && !host_empty |=> host_flush)
    else $error("osd host: flush dropped with the block not empty");

    // SYNDROME INPUT AND FIFO
    a_synd_start_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        synd_fire && !host_synd_receiving |->
            (cfg_enable || {1'b0, seq_rec_waiting} > host_fifo_count) && host_fifo_count < 3'd4)
    else $error("osd host: syndrome packet started against the enable rule or with four held");

    a_synd_through_tlast :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_synd_receiving && !host_flush |-> s_axis_synd_tready)
    else $error("osd host: started syndrome packet stalled");

    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_fifo_count <= 3'd4 && !(host_fifo_count == 3'd4 && host_synd_receiving))
    else $error("osd host: more than four packets held");

    a_fifo_pop_held :
    assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_pop |-> host_fifo_count != 3'd0)
    else $error("osd host: FIFO popped while empty");

    a_fifo_order :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_match)
    else $error("osd host: FIFO contents or order differ from the packets received");

    a_fifo_tail_zero :
    assert property (@(posedge clk) disable iff (!rst_n) (host_fifo_syndrome >> cfg_rows) == '0)
    else $error("osd host: syndrome bits past the last check");

    // SOFT INPUT
    a_soft_start_rule :
    assert property (@(posedge clk) disable iff (!rst_n) soft_fire && !in_record |-> order_bank_free)
    else $error("osd host: soft record started while no order bank is free");

    a_soft_not_gated :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && !host_soft_receiving && order_bank_free && !host_flush && !host_regs_ctrl_hold |->
            s_axis_soft_tready)
    else $error("osd host: soft record refused with a bank free, no flush and no commit");

    a_soft_no_start_in_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        soft_fire && !in_record |-> !host_regs_ctrl_hold && !committing)
    else $error("osd host: soft record started during a CTRL write or a commit");

    a_cfg_between_records :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(cfg_bundle) |-> !in_record && !in_packet)
    else $error("osd host: derived configuration changed with a record or packet partly received");

    a_soft_through_tlast :
    assert property (@(posedge clk) disable iff (!rst_n) in_record && !host_flush |-> s_axis_soft_tready)
    else $error("osd host: started soft record stalled");

    a_soft_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_beat == expect_beat && host_soft_first == (expect_first && expect_beat) &&
        host_soft_done == expect_done)
    else $error("osd host: soft beat, first or done differs from the stream");

    a_soft_beat_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_beat |-> host_soft_data == expect_data && host_soft_col == expect_col)
    else $error("osd host: soft beat data or column differs from the stream");

    a_soft_done_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_soft_done |-> host_soft_tag == expect_tag && host_soft_error == expect_error)
    else $error("osd host: soft record tag or length error wrong");

    // RESULT STREAM
    a_res_ready_empty :
    assert property (@(posedge clk) disable iff (!rst_n) host_res_ready |-> !m_axis_res_tvalid)
    else $error("osd host: result buffer ready while it holds a result");

    a_res_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid && $stable(
        m_axis_res_tdata
    ) && $stable(
        m_axis_res_tuser
    ) && $stable(
        m_axis_res_tlast
    ))
    else $error("osd host: result beat changed or dropped before it was taken");

    a_res_beat_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid |-> m_axis_res_tdata == res_data[64*res_sent+:64] &&
                              m_axis_res_tuser == res_data[7:0] &&
                              m_axis_res_tlast == (res_left == 1))
    else $error("osd host: result beat %0d differs from the result taken", res_sent);

    a_res_valid_while_owed :
    assert property (@(posedge clk) disable iff (!rst_n) res_left > 0 |-> m_axis_res_tvalid)
    else $error("osd host: result stream idle with beats owed");

    // COVER
    c_commit_pass :
    cover property (@(posedge clk) disable iff (!rst_n) host_commit_done && host_commit_error == 4'd0);
    c_commit_fail :
    cover property (@(posedge clk) disable iff (!rst_n) host_commit_done && host_commit_error != 4'd0);
    c_fifo_full :
    cover property (@(posedge clk) disable iff (!rst_n) host_fifo_count == 3'd4);
    c_synd_short :
    cover property (@(posedge clk) disable iff (!rst_n) synd_fire && s_axis_synd_tlast && packet_error == 2'd1);
    c_synd_long :
    cover property (@(posedge clk) disable iff (!rst_n) synd_fire && s_axis_synd_tlast && packet_error == 2'd2);
    c_soft_long :
    cover property (@(posedge clk) disable iff (!rst_n) host_soft_done && host_soft_error == 2'd2);
    c_soft_drains :
    cover property (@(posedge clk) disable iff (!rst_n) soft_fire && !in_record && !cfg_enable);
    c_res_backpressure :
    cover property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid && !m_axis_res_tready);
    c_enable_drop_in_packet :
    cover property (@(posedge clk) disable iff (!rst_n) host_synd_receiving && !cfg_enable);
    c_flush_closes_packet :
    cover property (@(posedge clk) disable iff (!rst_n) host_flush && in_packet);
    c_flush_closes_record :
    cover property (@(posedge clk) disable iff (!rst_n) host_flush && in_record);
    c_flush_backpressure :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(host_flush) && m_axis_res_tvalid && !m_axis_res_tready);

endmodule

bind ajk_osd_host ajk_osd_host_checker #(
    .MAX_ROWS   (MAX_ROWS),
    .MAX_COLS   (MAX_COLS),
    .MAX_SINGLES(MAX_SINGLES),
    .MAX_LAMBDA (MAX_LAMBDA)
) u_host_checker (.*);
