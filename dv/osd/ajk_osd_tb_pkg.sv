// Classes of the post-processor's top-level testbench.

package ajk_osd_tb_pkg;
  `include "ajk_defs.vh"
  `include "ajk_osd_defs.vh"
  `include "ajk_osd_dpi.svh"

  // the decoder's code class folds lifts onto its lanes, which the post-processor ignores
  localparam integer AJK_TB_LANES = 121;
  localparam bit [1:0] AJK_RESP_LOST = 2'd3;  // access cut short by reset

  // budgets of the acceptance configuration, and the commit limit with the write handshake
  localparam integer AJK_OSD_TB_LATENCY = 600;
  localparam integer AJK_OSD_TB_INTERVAL = 600;
  localparam integer AJK_OSD_TB_BYPASS = 20;
  localparam integer AJK_OSD_TB_COMMIT_CYCLES = 256 + 16;

  `include "ajk_code.svh"
  `include "ajk_codes.svh"
  `include "ajk_job.svh"
  `include "ajk_axil_bfm.svh"
  `include "ajk_osd_config.svh"
  `include "ajk_osd_packet.svh"
  `include "ajk_osd_scoreboard.svh"
  `include "ajk_stream_bfm.svh"
  `include "ajk_osd_env.svh"
  `include "ajk_osd_coverage.svh"
  `include "ajk_osd_test_base.svh"
  `include "ajk_osd_tests_regs.svh"
  `include "ajk_osd_tests_decode.svh"
  `include "ajk_osd_tests_flow.svh"
  `include "ajk_osd_tests_perf.svh"
  `include "ajk_osd_tests_corner.svh"
  `include "ajk_osd_tests_flush.svh"
  `include "ajk_osd_tests_spec_regs.svh"
  `include "ajk_osd_tests_spec_flow.svh"
  `include "ajk_osd_tests_accuracy.svh"

  function automatic ajk_osd_test ajk_osd_make_test(string name, ajk_osd_env env);
    case (name)
      "reg_access": begin
        ajk_osd_test_reg_access test = new(env);
        return test;
      end
      "commit_rules": begin
        ajk_osd_test_commit_rules test = new(env);
        return test;
      end
      "decode_lift_one": begin
        ajk_osd_test_decode_lift_one test = new(env);
        return test;
      end
      "decode_acceptance": begin
        ajk_osd_test_decode_acceptance test = new(env);
        return test;
      end
      "decode_cases": begin
        ajk_osd_test_decode_cases test = new(env);
        return test;
      end
      "decode_random_codes": begin
        ajk_osd_test_decode_random_codes test = new(env);
        return test;
      end
      "decode_max": begin
        ajk_osd_test_decode_max test = new(env);
        return test;
      end
      "order_ties": begin
        ajk_osd_test_order_ties test = new(env);
        return test;
      end
      "syndrome_edges": begin
        ajk_osd_test_syndrome_edges test = new(env);
        return test;
      end
      "search_limits": begin
        ajk_osd_test_search_limits test = new(env);
        return test;
      end
      "bypass_force": begin
        ajk_osd_test_bypass_force test = new(env);
        return test;
      end
      "packet_errors": begin
        ajk_osd_test_packet_errors test = new(env);
        return test;
      end
      "pairing_recovery": begin
        ajk_osd_test_pairing_recovery test = new(env);
        return test;
      end
      "pairing_core_busy": begin
        ajk_osd_test_pairing_core_busy test = new(env);
        return test;
      end
      "fifo_full": begin
        ajk_osd_test_fifo_full test = new(env);
        return test;
      end
      "output_backpressure": begin
        ajk_osd_test_output_backpressure test = new(env);
        return test;
      end
      "enable_between_packets": begin
        ajk_osd_test_enable_between_packets test = new(env);
        return test;
      end
      "enable_orphan_record": begin
        ajk_osd_test_enable_orphan_record test = new(env);
        return test;
      end
      "input_gaps": begin
        ajk_osd_test_input_gaps test = new(env);
        return test;
      end
      "reset_mid_job": begin
        ajk_osd_test_reset_mid_job test = new(env);
        return test;
      end
      "random_traffic": begin
        ajk_osd_test_random_traffic test = new(env);
        return test;
      end
      "latency": begin
        ajk_osd_test_latency test = new(env);
        return test;
      end
      "interval": begin
        ajk_osd_test_interval test = new(env);
        return test;
      end
      "bypass_latency": begin
        ajk_osd_test_bypass_latency test = new(env);
        return test;
      end
      "latency_max": begin
        ajk_osd_test_latency_max test = new(env);
        return test;
      end
      "bypass_next_record": begin
        ajk_osd_test_bypass_next_record test = new(env);
        return test;
      end
      "busy_paired_job": begin
        ajk_osd_test_busy_paired_job test = new(env);
        return test;
      end
      "enable_orphan_packet": begin
        ajk_osd_test_enable_orphan_packet test = new(env);
        return test;
      end
      "flush_lone_packet": begin
        ajk_osd_test_flush_lone_packet test = new(env);
        return test;
      end
      "flush_lone_record": begin
        ajk_osd_test_flush_lone_record test = new(env);
        return test;
      end
      "flush_partial_packet": begin
        ajk_osd_test_flush_partial_packet test = new(env);
        return test;
      end
      "flush_partial_record": begin
        ajk_osd_test_flush_partial_record test = new(env);
        return test;
      end
      "flush_backpressure": begin
        ajk_osd_test_flush_backpressure test = new(env);
        return test;
      end
      "flush_refused": begin
        ajk_osd_test_flush_refused test = new(env);
        return test;
      end
      "flush_reset": begin
        ajk_osd_test_flush_reset test = new(env);
        return test;
      end
      "disabled_record_retired": begin
        ajk_osd_test_disabled_record_retired test = new(env);
        return test;
      end
      "flush_stale_record": begin
        ajk_osd_test_flush_stale_record test = new(env);
        return test;
      end
      "flush_after_pairing": begin
        ajk_osd_test_flush_after_pairing test = new(env);
        return test;
      end
      "random_traffic_flush": begin
        ajk_osd_test_random_traffic test = new(env, "random_traffic_flush", 1);
        return test;
      end
      "spec_reg_map": begin
        ajk_osd_test_spec_reg_map test = new(env);
        return test;
      end
      "spec_ctrl_rules": begin
        ajk_osd_test_spec_ctrl_rules test = new(env);
        return test;
      end
      "spec_reset_access": begin
        ajk_osd_test_spec_reset_access test = new(env);
        return test;
      end
      "spec_same_tag": begin
        ajk_osd_test_spec_same_tag test = new(env);
        return test;
      end
      "spec_record_commit": begin
        ajk_osd_test_spec_record_commit test = new(env);
        return test;
      end
      "spec_disabled_record_busy": begin
        ajk_osd_test_spec_disabled_record_busy test = new(env);
        return test;
      end
      "spec_banks_busy": begin
        ajk_osd_test_spec_banks_busy test = new(env);
        return test;
      end
`ifdef AJK_OSD_ACCURACY
      "accuracy": begin
        ajk_osd_test_accuracy test = new(env);
        return test;
      end
`endif
      default: return null;
    endcase
  endfunction
endpackage
