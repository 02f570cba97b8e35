// Protocol and invariant assertions for ajk_host, bound into every instance.

module ajk_host_checker #(
    parameter integer LANES              = 121,
    parameter integer CLUSTER_ENABLE     = 1,
    parameter integer SOFT_OUTPUT_ENABLE = 1,
    parameter integer CLU_ENGINES        = 3
) (
    input logic                 clk,
    input logic                 rst_n,

    // REGISTER BUS
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [1:0]           s_axil_bresp,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [31:0]          s_axil_rdata,
    input logic [1:0]           s_axil_rresp,

    // STREAMS
    input logic                 s_axis_synd_tvalid,
    input logic                 s_axis_synd_tready,
    input logic                 m_axis_res_tvalid,
    input logic                 m_axis_res_tready,
    input logic [63:0]          m_axis_res_tdata,
    input logic [7:0]           m_axis_res_tuser,
    input logic                 m_axis_res_tlast,
    input logic                 m_axis_soft_tvalid,
    input logic                 m_axis_soft_tready,
    input logic [63:0]          m_axis_soft_tdata,
    input logic [7:0]           m_axis_soft_tuser,
    input logic                 m_axis_soft_tlast,

    // INTERNAL STATE
    input logic                 host_input_receiving,
    input logic                 host_idle,
    input logic                 host_drained,
    input logic                 host_regs_commit_start,
    input logic                 host_commit_done,
    input logic [3:0]           host_commit_error,

    // SEQUENCER AND OUTPUT UNIT
    input logic                 host_job_valid,
    input logic [7:0]           host_job_tag,
    input logic [1:0]           host_job_error,
    input logic [143:0]         host_job_syndrome,
    input logic                 seq_job_take,
    input logic                 seq_busy,
    input logic                 host_abort_valid,
    input logic                 out_res_valid,
    input logic [63:0]          out_res_status,
    input logic [287:0]         out_res_correction,
    input logic                 host_res_ready,
    input logic                 out_soft_valid,
    input logic                 host_soft_ready,

    // CONFIGURATION
    input logic                 cfg_enable,
    input logic [3:0]           cfg_lift_l,
    input logic [3:0]           cfg_lift_m,
    input logic                 cfg_fold2,
    input logic [6:0]           cfg_lane_count,
    input logic [LANES*4-1:0]   cfg_lane_j,
    input logic [2:0]           cfg_block_rows,
    input logic [3:0]           cfg_block_cols,
    input logic [8:0]           cfg_columns,
    input logic [7:0]           cfg_rows,
    input logic [7:0]           cfg_iter_cap,
    input logic [3:0]           cfg_damping,
    input logic                 cfg_layered,
    input logic [15:0]          cfg_row_weight,
    input logic [3:0]           cfg_row_plain,
    input logic [2:0]           cfg_plain_count,
    input logic [32*3-1:0]      cfg_slot_bcol,
    input logic [31:0]          cfg_slot_word_off,
    input logic [32*7-1:0]      cfg_slot_group_rot,
    input logic [32*4-1:0]      cfg_slot_lane_rot,
    input logic [8*10-1:0]      cfg_prior,
    input logic [4:0]           cfg_type_count,
    input logic [16*2-1:0]      cfg_type_row1,
    input logic [16*2-1:0]      cfg_type_row2,
    input logic [16*3-1:0]      cfg_type_slot1a,
    input logic [16*3-1:0]      cfg_type_slot1b,
    input logic [16*3-1:0]      cfg_type_slot2a,
    input logic [16*3-1:0]      cfg_type_slot2b,
    input logic [16*6-1:0]      cfg_type_w_rem,
    input logic [16*6-1:0]      cfg_type_w_pair,
    input logic [15:0]          cfg_type_xchg_word_off,
    input logic [16*7-1:0]      cfg_type_xchg_group_rot,
    input logic [16*4-1:0]      cfg_type_xchg_lane_rot,
    input logic [4:0]           cfg_cpass_count,
    input logic [16*2-1:0]      cfg_cpass_row1,
    input logic [16*2-1:0]      cfg_cpass_row2,
    input logic [16*CLU_ENGINES-1:0]   cfg_cpass_engine_en,
    input logic [16*CLU_ENGINES*4-1:0] cfg_cpass_type,
    input logic [16*CLU_ENGINES*8-1:0] cfg_cpass_entry,

    // RAW CONFIGURATION
    input logic [3:0]           host_regs_lift_l,
    input logic [3:0]           host_regs_lift_m,
    input logic [2:0]           host_regs_block_rows,
    input logic [3:0]           host_regs_block_cols,
    input logic [7:0]           host_regs_iter_cap,
    input logic [3:0]           host_regs_damping,
    input logic                 host_regs_layered,
    input logic [4:0]           host_regs_type_count,
    input logic [15:0]          host_regs_row_weight,
    input logic [8*10-1:0]      host_regs_prior,
    input logic [32*3-1:0]      host_regs_slot_bcol,
    input logic [32*4-1:0]      host_regs_slot_x_exp,
    input logic [32*4-1:0]      host_regs_slot_y_exp,
    input logic [16*2-1:0]      host_regs_type_row1,
    input logic [16*2-1:0]      host_regs_type_row2,
    input logic [16*3-1:0]      host_regs_type_slot1a,
    input logic [16*3-1:0]      host_regs_type_slot1b,
    input logic [16*3-1:0]      host_regs_type_slot2a,
    input logic [16*3-1:0]      host_regs_type_slot2b,
    input logic [16*6-1:0]      host_regs_type_w_rem,
    input logic [16*6-1:0]      host_regs_type_w_pair
);

    localparam int COMMIT_LIMIT = 2000;
    localparam int CFG_BITS     = LANES * 4 + 1281 + 69 + 16 * CLU_ENGINES * 13;
    localparam int RAW_BITS     = 929;

    // BUNDLES
    wire [CFG_BITS-1:0] cfg_bundle = {
        cfg_lift_l, cfg_lift_m, cfg_fold2, cfg_lane_count, cfg_lane_j, cfg_block_rows,
        cfg_block_cols, cfg_columns, cfg_rows, cfg_iter_cap, cfg_damping, cfg_layered,
        cfg_row_weight, cfg_row_plain, cfg_plain_count, cfg_slot_bcol, cfg_slot_word_off,
        cfg_slot_group_rot, cfg_slot_lane_rot, cfg_prior, cfg_type_count, cfg_type_row1,
        cfg_type_row2, cfg_type_slot1a, cfg_type_slot1b, cfg_type_slot2a, cfg_type_slot2b,
        cfg_type_w_rem, cfg_type_w_pair, cfg_type_xchg_word_off, cfg_type_xchg_group_rot,
        cfg_type_xchg_lane_rot, cfg_cpass_count, cfg_cpass_row1, cfg_cpass_row2, cfg_cpass_engine_en,
        cfg_cpass_type, cfg_cpass_entry
    };

    wire [RAW_BITS-1:0] raw_bundle = {
        host_regs_lift_l, host_regs_lift_m, host_regs_block_rows, host_regs_block_cols, host_regs_iter_cap, host_regs_damping,
        host_regs_layered, host_regs_type_count, host_regs_row_weight, host_regs_prior, host_regs_slot_bcol,
        host_regs_slot_x_exp, host_regs_slot_y_exp, host_regs_type_row1, host_regs_type_row2, host_regs_type_slot1a,
        host_regs_type_slot1b, host_regs_type_slot2a, host_regs_type_slot2b, host_regs_type_w_rem, host_regs_type_w_pair
    };

    // TRACKING
    logic [1:0]  writes_open;
    logic [1:0]  reads_open;
    logic        committing;
    int          commit_cycles;
    logic [2:0]  res_expect;
    logic [2:0]  res_count;
    logic        res_first;
    logic [6:0]  soft_expect;
    logic [6:0]  soft_count;
    logic [7:0]  res_tag;
    logic [7:0]  soft_tag;

    wire aw_fire   = s_axil_awvalid && s_axil_awready;
    wire w_fire    = s_axil_wvalid && s_axil_wready;
    wire b_fire    = s_axil_bvalid && s_axil_bready;
    wire ar_fire   = s_axil_arvalid && s_axil_arready;
    wire r_fire    = s_axil_rvalid && s_axil_rready;
    wire res_fire  = m_axis_res_tvalid && m_axis_res_tready;
    wire soft_fire = m_axis_soft_tvalid && m_axis_soft_tready;

    wire [2:0] res_beats  = 3'd1 + cfg_columns[8:6] + {2'd0, (cfg_columns[5:0] != 6'd0)};
    wire [6:0] soft_beats = cfg_columns[8:2] + {6'd0, (cfg_columns[1:0] != 2'd0)};

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            writes_open   <= 2'd0;
            reads_open    <= 2'd0;
            committing    <= 1'b0;
            commit_cycles <= 0;
            res_expect    <= 3'd0;
            res_count     <= 3'd0;
            res_first     <= 1'b1;
            soft_expect   <= 7'd0;
            soft_count    <= 7'd0;
            res_tag       <= 8'd0;
            soft_tag      <= 8'd0;
        end else begin
            writes_open <= writes_open + {1'b0, aw_fire} - {1'b0, b_fire};
            reads_open  <= reads_open + {1'b0, ar_fire} - {1'b0, r_fire};
            if (host_regs_commit_start) committing <= 1'b1;
            else if (host_commit_done) committing <= 1'b0;
            commit_cycles <= committing ? commit_cycles + 1 : 0;
            if (out_res_valid) begin
                res_expect <= res_beats;
                res_tag    <= out_res_status[7:0];
            end
            if (out_soft_valid) begin
                soft_expect <= soft_beats;
                soft_tag    <= out_res_status[7:0];
            end
            if (res_fire) begin
                res_count <= m_axis_res_tlast ? 3'd0 : res_count + 3'd1;
                res_first <= m_axis_res_tlast;
            end
            if (soft_fire) soft_count <= m_axis_soft_tlast ? 7'd0 : soft_count + 7'd1;
        end
    end

    // RESET
    // The reset is sampled here on purpose, to see the outputs while it is asserted.
    /* verilator lint_off SYNCASYNCNET */
    a_quiet_in_reset: assert property (@(posedge clk)
        !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                     s_axil_rvalid || s_axis_synd_tready || m_axis_res_tvalid ||
                     m_axis_soft_tvalid || host_job_valid || host_abort_valid ||
                     host_res_ready || host_soft_ready || cfg_enable));
    a_drained_after_reset: assert property (@(posedge clk)
        $rose(rst_n) |-> host_drained);
    /* verilator lint_on SYNCASYNCNET */

    // REGISTER BUS
    a_aw_with_w: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_awready == s_axil_wready);
    a_aw_needs_both: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);
    a_one_write: assert property (@(posedge clk) disable iff (!rst_n)
        aw_fire |-> writes_open == 2'd0 && w_fire);
    a_one_read: assert property (@(posedge clk) disable iff (!rst_n)
        ar_fire |-> reads_open == 2'd0);
    a_b_for_request: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid |-> writes_open == 2'd1);
    a_r_for_request: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid |-> reads_open == 2'd1);
    a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
    a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
                                             $stable(s_axil_rresp));
    a_bresp_code: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
    a_rresp_code: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid |-> (s_axil_rresp == 2'b00) ||
                          (s_axil_rresp == 2'b10 && s_axil_rdata == 32'd0));

    // COMMIT
    a_commit_bound: assert property (@(posedge clk) disable iff (!rst_n)
        commit_cycles < COMMIT_LIMIT);
    a_commit_when_idle: assert property (@(posedge clk) disable iff (!rst_n)
        host_regs_commit_start |-> !cfg_enable && !committing);
    a_enable_after_commit: assert property (@(posedge clk) disable iff (!rst_n)
        $rose(cfg_enable) |-> $past(host_commit_done) && $past(host_commit_error) == 4'd0);
    a_enable_low_in_commit: assert property (@(posedge clk) disable iff (!rst_n)
        committing |-> !cfg_enable);
    a_cfg_only_in_commit: assert property (@(posedge clk) disable iff (!rst_n)
        !committing |=> $stable(cfg_bundle) || committing);
    a_cfg_static_busy: assert property (@(posedge clk) disable iff (!rst_n)
        seq_busy ##1 seq_busy |-> $stable(cfg_bundle));
    a_raw_written_when_open: assert property (@(posedge clk) disable iff (!rst_n)
        $changed(raw_bundle) |-> $past(!cfg_enable && host_idle));

    // PASS TABLE
    generate
        if (CLUSTER_ENABLE == 0) begin : g_no_cluster
            a_cpass_empty: assert property (@(posedge clk) disable iff (!rst_n)
                cfg_cpass_count == 5'd0 && cfg_cpass_engine_en == '0 && cfg_cpass_entry == '0 &&
                cfg_cpass_type == '0);
        end
    endgenerate
    a_cpass_count_bound: assert property (@(posedge clk) disable iff (!rst_n)
        cfg_enable |-> cfg_cpass_count <= cfg_type_count);

    // SYNDROME INPUT
    a_start_needs_enable: assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_synd_tvalid && s_axis_synd_tready && !host_input_receiving |-> cfg_enable);
    a_ready_needs_room: assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_synd_tready |-> !host_job_valid);
    a_job_hold: assert property (@(posedge clk) disable iff (!rst_n)
        host_job_valid && !seq_job_take |=> host_job_valid && $stable(host_job_tag) &&
                                             $stable(host_job_error) &&
                                             $stable(host_job_syndrome));
    a_job_error_code: assert property (@(posedge clk) disable iff (!rst_n)
        host_job_valid |-> host_job_error != 2'd3);
    a_job_tail_zero: assert property (@(posedge clk) disable iff (!rst_n)
        host_job_valid |-> (host_job_syndrome >> cfg_rows) == 144'd0);
    a_take_needs_job: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take |-> host_job_valid);
    a_take_then_busy: assert property (@(posedge clk) disable iff (!rst_n)
        seq_job_take |=> seq_busy);
    a_abort_pulse: assert property (@(posedge clk) disable iff (!rst_n)
        host_abort_valid |=> !host_abort_valid);

    // RESULT STREAM
    a_res_load_free: assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> host_res_ready);
    a_res_tail_zero: assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> (out_res_correction >> cfg_columns) == 288'd0);
    a_res_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid &&
            $stable(m_axis_res_tdata) && $stable(m_axis_res_tuser) && $stable(m_axis_res_tlast));
    a_res_tag_steady: assert property (@(posedge clk) disable iff (!rst_n)
        res_fire && !m_axis_res_tlast |=> $stable(m_axis_res_tuser));
    a_res_status_tag: assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid && res_first |-> m_axis_res_tdata[7:0] == m_axis_res_tuser);
    a_res_length: assert property (@(posedge clk) disable iff (!rst_n)
        res_fire |-> m_axis_res_tlast == (res_count + 3'd1 == res_expect));
    a_status_reserved: assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid |-> out_res_status[63:33] == 31'd0 && out_res_status[15:12] == 4'd0 &&
                          out_res_status[11:10] != 2'd3);
    a_status_converged: assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && out_res_status[11:10] == 2'd0 |->
            out_res_status[8] == (out_res_status[32:24] == 9'd0) &&
            !(out_res_status[8] && out_res_status[9]));
    a_status_packet_error: assert property (@(posedge clk) disable iff (!rst_n)
        out_res_valid && out_res_status[11:10] != 2'd0 |->
            out_res_status[32:16] == 17'd0 && out_res_status[9:8] == 2'd0 &&
            out_res_correction == 288'd0);
    a_res_tag: assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid |-> m_axis_res_tuser == res_tag);
    a_res_not_ready_full: assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid |-> !host_res_ready);

    // SOFT STREAM
    generate
        if (SOFT_OUTPUT_ENABLE != 0) begin : g_soft
            a_records_together: assert property (@(posedge clk) disable iff (!rst_n)
                out_res_valid == out_soft_valid);
            a_soft_load_free: assert property (@(posedge clk) disable iff (!rst_n)
                out_soft_valid |-> host_soft_ready);
            a_soft_hold: assert property (@(posedge clk) disable iff (!rst_n)
                m_axis_soft_tvalid && !m_axis_soft_tready |=> m_axis_soft_tvalid &&
                    $stable(m_axis_soft_tdata) && $stable(m_axis_soft_tuser) &&
                    $stable(m_axis_soft_tlast));
            a_soft_tag_steady: assert property (@(posedge clk) disable iff (!rst_n)
                soft_fire && !m_axis_soft_tlast |=> $stable(m_axis_soft_tuser));
            a_soft_tag: assert property (@(posedge clk) disable iff (!rst_n)
                m_axis_soft_tvalid |-> m_axis_soft_tuser == soft_tag);
            a_soft_length: assert property (@(posedge clk) disable iff (!rst_n)
                soft_fire |-> m_axis_soft_tlast == (soft_count + 7'd1 == soft_expect));
        end else begin : g_no_soft
            wire unused_soft = ^{m_axis_soft_tdata, m_axis_soft_tuser, soft_expect, soft_tag};

            a_soft_silent: assert property (@(posedge clk) disable iff (!rst_n)
                !m_axis_soft_tvalid);
        end
    endgenerate

    // DRAINED
    a_drained: assert property (@(posedge clk) disable iff (!rst_n)
        host_drained == (host_idle && !m_axis_res_tvalid &&
                         (SOFT_OUTPUT_ENABLE == 0 || !m_axis_soft_tvalid)));

    // COVER
    c_commit_pass: cover property (@(posedge clk) disable iff (!rst_n)
        host_commit_done && host_commit_error == 4'd0);
    c_commit_fail: cover property (@(posedge clk) disable iff (!rst_n)
        host_commit_done && host_commit_error != 4'd0);
    c_short_job: cover property (@(posedge clk) disable iff (!rst_n)
        host_job_valid && host_job_error == 2'd1);
    c_long_job: cover property (@(posedge clk) disable iff (!rst_n)
        host_job_valid && host_job_error == 2'd2);
    c_res_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_axis_res_tvalid && !m_axis_res_tready);
    c_enable_drop_in_packet: cover property (@(posedge clk) disable iff (!rst_n)
        host_input_receiving && !cfg_enable);
    c_idle_not_drained: cover property (@(posedge clk) disable iff (!rst_n)
        host_idle && !host_drained);

endmodule

bind ajk_host ajk_host_checker #(
    .LANES             (LANES),
    .CLUSTER_ENABLE    (CLUSTER_ENABLE),
    .SOFT_OUTPUT_ENABLE(SOFT_OUTPUT_ENABLE),
    .CLU_ENGINES       (CLU_ENGINES)
) u_host_checker (.*);
