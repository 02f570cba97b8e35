// Failures of the decoder's fixed-point model alone and followed by the post-processor, on the
// decoder's accuracy error stream.

// The decoder's model and its error stream are linked only into the accuracy run, so the test
// is built only when AJK_OSD_ACCURACY is defined. Other runs would fail on the unresolved
// imports.
`ifdef AJK_OSD_ACCURACY

import "DPI-C" function int osd_accuracy_open(
  input string path,
  input string seed_name,
  input string case_name,
  input int ppm
);
import "DPI-C" function int osd_accuracy_prior();
import "DPI-C" function int osd_accuracy_columns();
import "DPI-C" function int osd_accuracy_rows();
import "DPI-C" function int osd_accuracy_trial();
import "DPI-C" function int osd_accuracy_error(input int column);
import "DPI-C" function int osd_accuracy_syndrome(input int check);
// model 0 is the default build, 1 the build without the cluster engine
import "DPI-C" function int osd_accuracy_decoder_failure(input int model);
import "DPI-C" function int osd_accuracy_soft_beats(input int model);
import "DPI-C" function longint unsigned osd_accuracy_soft_beat(
  input int model,
  input int beat
);
import "DPI-C" function void osd_accuracy_judge_clear();
import "DPI-C" function void osd_accuracy_judge_set(
  input int column,
  input int error,
  input int correction
);
import "DPI-C" function int osd_accuracy_judge();

class ajk_osd_test_accuracy extends ajk_osd_test;
  string case_dir;
  string case_name;
  string seed_name;
  string feed;  // decoder build whose soft records go in: cluster or plain
  int ppm;
  int trials;
  int singles;
  int lambda;
  int batch;

  // results of the RTL in arrival order
  bit [63:0] captured[$][$];

  function new(ajk_osd_env env);
    super.new("accuracy", env);
    case_dir = "dv/tests/cases";
    case_name = "gross_144";
    seed_name = "acceptance";
    feed = "cluster";
    ppm = 4_000;
    trials = 10_000;
    singles = 128;
    lambda = 16;
    batch = 50;
    void'($value$plusargs("ACC_CASE_DIR=%s", case_dir));
    void'($value$plusargs("ACC_CASE=%s", case_name));
    void'($value$plusargs("ACC_SEED=%s", seed_name));
    void'($value$plusargs("ACC_FEED=%s", feed));
    void'($value$plusargs("ACC_RATE_PPM=%d", ppm));
    void'($value$plusargs("ACC_TRIALS=%d", trials));
    void'($value$plusargs("ACC_K=%d", singles));
    void'($value$plusargs("ACC_LAMBDA=%d", lambda));

    // A job of the acceptance size takes under 600 cycles, and every batch drains.
    watchdog_cycles = 1_500 * longint'(trials) + 400_000;
  endfunction

  // RESULT MONITOR
  // Samples the result port as the stream monitor does, so that the RTL's own beats are counted
  // and compared.
  task capture();
    bit [63:0] beats[$];
    forever begin
      @(posedge env.res_mon.vif.clk);
      if (!env.res_mon.vif.rst_n) beats.delete();
      else if (env.res_mon.vif.tvalid && env.res_mon.vif.tready) begin
        beats.push_back(env.res_mon.vif.tdata);
        if (env.res_mon.vif.tlast) begin
          captured.push_back(beats);
          beats.delete();
        end
      end
    end
  endtask

  // One job: the decoder's syndrome packet and, after it, its soft record as the decoder sends
  // it, oscillation counts included.
  function void add_decoder_job(ajk_osd_config cfg, ajk_rows_t s, bit [63:0] record_beats[$],
                                ref ajk_osd_packet synds[$], ref ajk_osd_packet softs[$],
                                output bit [7:0] tag);
    ajk_osd_packet synd;
    ajk_osd_packet record;
    tag = env.new_tag();
    synd = env.synd_packet(cfg, s, tag);
    record = new(cfg, tag, '0);
    record.stream = AJK_OSD_SOFT;
    record.data = record_beats;
    for (int q = 0; q < cfg.columns(); q++)
      record.llr[q] = int'($signed(record_beats[q/4][16*(q%4)+:12]));
    record.after = synd;
    synds.push_back(synd);
    softs.push_back(record);
  endfunction

  virtual task body();
    string path = {case_dir, "/", case_name, ".case"};
    real p = real'(ppm) / 1.0e6;
    int model = (feed == "plain") ? 1 : 0;
    ajk_code code;
    ajk_osd_config cfg;
    int count_decoder = 0;
    int count_plain = 0;
    int count_osd = 0;
    int rescued = 0;  // the decoder fails, the post-processor does not
    int broken = 0;  // the other way round
    int unsolved = 0;
    int differ = 0;
    int sb_errors = env.sb.errors;
    longint unsigned start;

    if (feed != "cluster" && feed != "plain") begin
      fail($sformatf("ACC_FEED=%s names no decoder build", feed));
      return;
    end
    code = ajk_osd_load_case(path, case_name);
    if (code == null || osd_accuracy_open(path, seed_name, case_name, ppm) != 0) begin
      fail($sformatf("%s: case does not load or commit", path));
      return;
    end
    cfg = config_of(code, singles, lambda, 1);
    cfg.name = $sformatf("%s_p%0d_k%0d_l%0d_%s", case_name, ppm, singles, lambda, feed);
    if (osd_accuracy_columns() != cfg.columns() || osd_accuracy_rows() != cfg.rows()) begin
      fail($sformatf("%s: the decoder's model has %0d x %0d, the post-processor %0d x %0d", path,
                     osd_accuracy_rows(), osd_accuracy_columns(), cfg.rows(), cfg.columns()));
      return;
    end
    env.program_ok(cfg);
    env.res_mon.ready_pct = 100;
    fork
      capture();
    join_none
    start = env.cycle();

    for (int first = 0; first < trials; first += batch) begin
      int jobs = (trials - first < batch) ? trials - first : batch;
      ajk_osd_packet synds[$];
      ajk_osd_packet softs[$];
      ajk_cols_t errors[$];
      bit decoder_failed[$];
      bit [7:0] tags[$];
      int expected_from = env.sb.finished.size();
      captured.delete();

      // DECODER MODEL
      for (int n = 0; n < jobs; n++) begin
        ajk_cols_t e = '0;
        ajk_rows_t s = '0;
        bit [63:0] record_beats[$];
        bit [7:0] tag;
        if (osd_accuracy_trial() != 0) begin
          fail($sformatf("%s: the decoder's model refused trial %0d", cfg.name, first + n));
          return;
        end
        for (int q = 0; q < cfg.columns(); q++) e[q] = osd_accuracy_error(q);
        for (int c = 0; c < cfg.rows(); c++) s[c] = osd_accuracy_syndrome(c);
        for (int k = 0; k < osd_accuracy_soft_beats(model); k++)
          record_beats.push_back(osd_accuracy_soft_beat(model, k));
        count_decoder += osd_accuracy_decoder_failure(0);
        count_plain += osd_accuracy_decoder_failure(1);
        decoder_failed.push_back(osd_accuracy_decoder_failure(model) != 0);
        errors.push_back(e);
        add_decoder_job(cfg, s, record_beats, synds, softs, tag);
        tags.push_back(tag);
      end

      // POST-PROCESSOR
      env.send_streams(synds, softs, 1);
      env.wait_drained();
      env.wait_cycles(2);

      // FAILURES
      if (captured.size() != jobs || env.sb.finished.size() - expected_from != jobs) begin
        fail($sformatf("%s: trials %0d to %0d gave %0d results, the scoreboard expected %0d",
                       cfg.name, first, first + jobs - 1, captured.size(),
                       env.sb.finished.size() - expected_from));
        differ += jobs;
        continue;
      end
      for (int n = 0; n < jobs; n++) begin
        ajk_osd_expect want = env.sb.finished[expected_from+n];
        bit [63:0] got[$] = captured[n];
        bit same = (got.size() == want.beats.size()) && (want.tag == tags[n]);
        bit osd_failed;
        foreach (got[k]) if (same && got[k] !== want.beats[k]) same = 0;
        if (!same || got[0][AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W] != AJK_OSD_JOB_OK) begin
          differ++;
          fail($sformatf("seed %s, %s at p = %.4f, trial %0d: the RTL's result differs from the model",
                         seed_name, case_name, p, first + n));
          continue;
        end
        osd_accuracy_judge_clear();
        for (int q = 0; q < cfg.columns(); q++)
          osd_accuracy_judge_set(q, int'(errors[n][q]), int'(got[1+q/64][q%64]));
        osd_failed = osd_accuracy_judge() != 0;
        count_osd += osd_failed;
        rescued += decoder_failed[n] && !osd_failed;
        broken += !decoder_failed[n] && osd_failed;
        unsolved += !got[0][AJK_OSD_RES_SOLVED];
      end

      // A run cut short still leaves its counts of the trials done.
      if ((first + jobs) % 1_000 == 0 && first + jobs < trials)
        $display(
            "OSD_ACCURACY_PARTIAL %s p %.4f prior %0d K %0d lambda %0d feed %s trials %0d decoder %0d plain %0d osd %0d rescued %0d broken %0d unsolved %0d differ %0d",
            case_name, p, osd_accuracy_prior(), singles, lambda, feed, first + jobs, count_decoder,
            count_plain, count_osd, rescued, broken, unsolved, differ);
    end

    // RESULT
    $display(
        "OSD_ACCURACY %s p %.4f prior %0d K %0d lambda %0d feed %s trials %0d decoder %0d plain %0d osd %0d rescued %0d broken %0d unsolved %0d differ %0d cycles %0d",
        case_name, p, osd_accuracy_prior(), singles, lambda, feed, trials, count_decoder,
        count_plain, count_osd, rescued, broken, unsolved, differ, longint'(env.cycle() - start));
    if (differ != 0 || env.sb.errors != sb_errors)
      fail($sformatf("%s: %0d results differ from the model, %0d scoreboard errors", cfg.name,
                     differ, env.sb.errors - sb_errors));
  endtask
endclass

`endif
