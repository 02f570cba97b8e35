// Classes of the top-level testbench.

package ajk_tb_pkg;
  `include "ajk_defs.vh"
  `include "ajk_dpi.svh"

  localparam integer AJK_TB_LANES = 121;
  localparam integer AJK_TB_COMMIT_CYCLES = 2_010;  // commit limit and the write handshake
  localparam integer AJK_TB_LATENCY_TARGET = 575;
  localparam integer AJK_TB_JOB_INTERVAL = 600;
  localparam integer AJK_TB_NEXT_JOB_CYCLES = 4;  // previous result offered to input buffer free
  localparam integer AJK_TB_ABORT_CYCLES = 40;  // abort response to aborted result, past one iteration
  localparam bit [1:0] AJK_RESP_LOST = 2'd3;  // access cut short by reset

  `include "ajk_code.svh"
  `include "ajk_codes.svh"
  `include "ajk_job.svh"
  `include "ajk_model.svh"
  `include "ajk_axil_bfm.svh"
  `include "ajk_scoreboard.svh"
  `include "ajk_stream_bfm.svh"
  `include "ajk_coverage.svh"
  `include "ajk_env.svh"
  `include "ajk_test_base.svh"
  `include "ajk_tests_regs.svh"
  `include "ajk_tests_decode.svh"
  `include "ajk_tests_control.svh"
  `include "ajk_tests_accuracy.svh"
  `include "ajk_tests_review.svh"
  `include "ajk_tests_spec.svh"
  `include "ajk_tests_soak.svh"
  `include "ajk_tests_reset.svh"
  `include "ajk_tests_drain.svh"

  function automatic ajk_test ajk_make_test(string name, ajk_env env);
    ajk_code code;
    ajk_test_reg_access reg_access;
    ajk_test_commit_rules commit_rules;
    ajk_test_decode_gross decode_gross;
    ajk_test_decode_random_codes decode_random_codes;
    ajk_test_zero_syndrome zero_syndrome;
    ajk_test_random_cluster_codes random_cluster_codes;
    ajk_test_rank_deficient rank_deficient;
    ajk_test_saturating_priors saturating_priors;
    ajk_test_lift_one lift_one;
    ajk_test_lift_max lift_max;
    ajk_test_output_backpressure output_backpressure;
    ajk_test_packet_errors packet_errors;
    ajk_test_latency latency;
    ajk_test_latency_types latency_types;
    ajk_test_cluster_idle_engine cluster_idle_engine;
    ajk_test_layered_three_types layered_three_types;
    ajk_test_layered_plain_rows_types layered_plain_rows_types;
    ajk_test_throughput throughput;
    ajk_test_cluster cluster;
    ajk_test_abort abort;
    ajk_test_enable_mid_packet enable_mid_packet;
    ajk_test_reconfig_soft_waiting reconfig_soft_waiting;
    ajk_test_reset_traffic reset_traffic;
    ajk_test_review_fold2_engines review_fold2_engines;
    ajk_test_review_row_pairs review_row_pairs;
    ajk_test_review_abort_fold2 review_abort_fold2;
    ajk_test_review_commit_then_job review_commit_then_job;
    ajk_test_reg_rules_edges reg_rules_edges;
    ajk_test_reset_aimed reset_aimed;
    ajk_test_reset_first_cycle reset_first_cycle;
    ajk_test_abort_ignored abort_ignored;
    ajk_test_packet_lengths packet_lengths;
    ajk_test_commit_order commit_order;
    ajk_test_soak soak;
    ajk_test_reset_in_commit reset_in_commit;
    ajk_test_reset_in_write reset_in_write;
    case (name)
      "reg_access": begin
        reg_access = new(env);
        return reg_access;
      end
      "commit_rules": begin
        commit_rules = new(env);
        return commit_rules;
      end
      "decode_gross": begin
        decode_gross = new(env);
        return decode_gross;
      end
      "decode_random_codes": begin
        decode_random_codes = new(env);
        return decode_random_codes;
      end
      "random_cluster_codes": begin
        random_cluster_codes = new(env);
        return random_cluster_codes;
      end
      "zero_syndrome": begin
        zero_syndrome = new(env);
        return zero_syndrome;
      end
      "rank_deficient": begin
        rank_deficient = new(env);
        return rank_deficient;
      end
      "saturating_priors": begin
        saturating_priors = new(env);
        return saturating_priors;
      end
      "lift_one": begin
        lift_one = new(env);
        return lift_one;
      end
      "lift_max": begin
        lift_max = new(env);
        return lift_max;
      end
      "output_backpressure": begin
        output_backpressure = new(env);
        return output_backpressure;
      end
      "packet_errors": begin
        packet_errors = new(env);
        return packet_errors;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "latency_two_types": begin
        latency_types = new(name, env, ajk_codes::cluster_two(20));
        return latency_types;
      end
      "latency_three_types": begin
        latency_types = new(name, env, ajk_codes::three_type(20));
        return latency_types;
      end
      "latency_four_types": begin
        latency_types = new(name, env, ajk_codes::four_type(20), 6);
        return latency_types;
      end
      "throughput": begin
        throughput = new(env);
        return throughput;
      end
      "cluster_one_type": begin
        cluster = new(name, env, ajk_codes::cluster_one());
        return cluster;
      end
      "cluster_overlapping": begin
        cluster = new(name, env, ajk_codes::overlapping());
        return cluster;
      end
      "cluster_twelve_types": begin
        cluster = new(name, env, ajk_codes::twelve_type(), 8);
        return cluster;
      end
      "cluster_cross_row": begin
        cluster = new(name, env, ajk_codes::cross_row());
        return cluster;
      end
      "cluster_self_mirror": begin
        cluster = new(name, env, ajk_codes::self_mirror());
        return cluster;
      end
      "cluster_sixteen_saturating": begin
        code = ajk_codes::sixteen_type();
        code.name = "sixteen_type_saturating";
        code.set_priors(511);
        code.prior[3] = -512;
        code.prior[6] = 400;
        cluster = new(name, env, code, 6, 20_000, 80_000);
        return cluster;
      end
      "cluster_two_types": begin
        cluster = new(name, env, ajk_codes::cluster_two());
        return cluster;
      end
      "cluster_three_types": begin
        cluster = new(name, env, ajk_codes::three_type());
        return cluster;
      end
      "cluster_mirror_pass": begin
        cluster = new(name, env, ajk_codes::four_type());
        return cluster;
      end
      "cluster_cross_row_passes": begin
        cluster = new(name, env, ajk_codes::cross_row_passes());
        return cluster;
      end
      "cluster_pass_break": begin
        cluster = new(name, env, ajk_codes::pass_break());
        return cluster;
      end
      "cluster_sixteen_types": begin
        cluster = new(name, env, ajk_codes::sixteen_type(), 8);
        return cluster;
      end
      "cluster_idle_engine": begin
        cluster_idle_engine = new(env);
        return cluster_idle_engine;
      end
      "layered_three_types": begin
        layered_three_types = new(env);
        return layered_three_types;
      end
      "layered_plain_rows_types": begin
        layered_plain_rows_types = new(env);
        return layered_plain_rows_types;
      end
      "cluster_weights": begin
        code = ajk_codes::overlapping();
        code.name = "overlapping_extreme_weights";
        code.type_w_rem[0] = 31;
        code.type_w_pair[0] = -32;
        code.type_w_rem[1] = -32;
        code.type_w_pair[1] = 31;
        code.type_w_rem[2] = -1;
        code.type_w_pair[2] = 0;
        code.type_w_rem[3] = 1;
        code.type_w_pair[3] = -16;
        code.damping = 15;
        cluster = new(name, env, code);
        return cluster;
      end
      "cluster_weights_pass": begin
        code = ajk_codes::three_type();
        code.name = "three_type_extreme_weights";
        code.type_w_rem[0] = 31;
        code.type_w_pair[0] = -32;
        code.type_w_rem[1] = -32;
        code.type_w_pair[1] = 31;
        code.type_w_rem[2] = -1;
        code.type_w_pair[2] = 0;
        code.damping = 7;
        cluster = new(name, env, code);
        return cluster;
      end
      "layered_cross_row": begin
        code = ajk_codes::cross_row();
        code.name = "cross_row_layered";
        code.layered = 1;
        cluster = new(name, env, code);
        return cluster;
      end
      "layered_lift_max": begin
        code = ajk_codes::lift_max(20, 1);
        code.name = "lift_max_cluster_layered";
        code.layered = 1;
        cluster = new(name, env, code, 8);
        return cluster;
      end
      "layered_plain_9x9": begin
        code = ajk_codes::plain_9x9();
        code.name = "plain_9x9_layered";
        code.layered = 1;
        cluster = new(name, env, code);
        return cluster;
      end
      "abort_before_first", "abort_mid_iteration", "abort_in_check", "abort_layered",
          "abort_result_waiting", "abort_next_buffered", "abort_wrong_tag",
          "abort_after_final", "abort_cluster_pass": begin
        abort = new(name, env, name.substr(6, name.len() - 1));
        return abort;
      end
      "enable_mid_packet": begin
        enable_mid_packet = new(env);
        return enable_mid_packet;
      end
      "reconfig_soft_waiting": begin
        reconfig_soft_waiting = new(env);
        return reconfig_soft_waiting;
      end
      "reset_traffic": begin
        reset_traffic = new(name, env, 0);
        return reset_traffic;
      end
      "stress": begin
        reset_traffic = new(name, env, 1);
        return reset_traffic;
      end
      "accuracy", "accuracy_reduced": begin
        ajk_test_accuracy accuracy = new(name, env);
        return accuracy;
      end
      "review_fold2_engines": begin
        review_fold2_engines = new(env);
        return review_fold2_engines;
      end
      "review_row_pairs": begin
        review_row_pairs = new(env);
        return review_row_pairs;
      end
      "review_abort_fold2": begin
        review_abort_fold2 = new(env);
        return review_abort_fold2;
      end
      "review_commit_then_job": begin
        review_commit_then_job = new(env);
        return review_commit_then_job;
      end
      "reg_rules_edges": begin
        reg_rules_edges = new(env);
        return reg_rules_edges;
      end
      "reset_aimed": begin
        reset_aimed = new(env);
        return reset_aimed;
      end
      "reset_first_cycle": begin
        reset_first_cycle = new(env);
        return reset_first_cycle;
      end
      "abort_ignored": begin
        abort_ignored = new(env);
        return abort_ignored;
      end
      "packet_lengths": begin
        packet_lengths = new(env);
        return packet_lengths;
      end
      "commit_order": begin
        commit_order = new(env);
        return commit_order;
      end
      "reset_in_commit": begin
        reset_in_commit = new(env);
        return reset_in_commit;
      end
      "reset_in_write": begin
        reset_in_write = new(env);
        return reset_in_write;
      end
      "drained_status": begin
        ajk_test_drained_status drained_status = new(env);
        return drained_status;
      end
      "soak", "soak_reset": begin
        soak = new(name, env, name == "soak_reset");
        return soak;
      end
      default: return null;
    endcase
  endfunction
endpackage
