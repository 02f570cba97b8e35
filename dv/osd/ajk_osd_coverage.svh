// Functional cover points of the post-processor, sampled from what the environment sees.

typedef class ajk_osd_env;

class ajk_osd_coverage;
  ajk_osd_env env;

  // decoded result under sample
  int singles;  // SEARCH.K
  int lambda;  // SEARCH.LAMBDA
  int singles_class;  // 0 none, 1 below MAX_SINGLES, 2 at MAX_SINGLES
  int lambda_class;  // 0 none, 1 one, 2 below MAX_LAMBDA, 3 at MAX_LAMBDA
  int nonpivots;
  int rank_class;  // 0 full row rank, 1 rank-deficient, 2 full row rank at MAX_ROWS
  int kind;  // 0 e0, 1 single, 2 pair
  int position;  // see index_position
  int bypass;  // 0 bypassed, 1 decoded with FORCE, 2 decoded after the hard decision failed
  bit solved;

  // RESULTS
  covergroup cg_osd_result;
    cp_singles: coverpoint singles_class iff (bypass != 0) {
      bins none = {0};
      bins some = {1};
      bins max = {2};
    }
    cp_lambda: coverpoint lambda_class iff (bypass != 0) {
      bins none = {0};
      bins one = {1};
      bins some = {2};
      bins max = {3};
    }
    cp_singles_past: coverpoint (singles > nonpivots) iff (bypass != 0) {bins yes = {1};}
    cp_lambda_past: coverpoint (lambda > nonpivots) iff (bypass != 0) {bins yes = {1};}
    cp_rank: coverpoint rank_class iff (bypass != 0) {
      bins full = {0};
      bins deficient = {1};
      bins full_max_rows = {2};
    }
    cp_kind: coverpoint kind iff (bypass != 0) {
      bins e0 = {0};
      bins single = {1};
      bins pair = {2};
    }
    cp_index: coverpoint position iff (bypass != 0) {
      bins e0 = {0};
      bins first_single = {1};
      bins inner_single = {2};
      bins last_single = {3};
      bins first_pair = {4};
      bins inner_pair = {5};
      bins last_pair = {6};
    }
    cp_bypass: coverpoint bypass {
      bins bypassed = {0};
      bins forced = {1};
      bins decoded = {2};
    }
    cp_solved: coverpoint solved iff (bypass != 0) {
      bins solved = {1};
      bins residual = {0};
    }
  endgroup

  // ERROR CODES
  int error;

  covergroup cg_osd_error;
    cp_error: coverpoint error {
      bins none = {AJK_OSD_JOB_OK};
      bins synd_short = {AJK_OSD_JOB_SYND_SHORT};
      bins synd_long = {AJK_OSD_JOB_SYND_LONG};
      bins soft_short = {AJK_OSD_JOB_SOFT_SHORT};
      bins soft_long = {AJK_OSD_JOB_SOFT_LONG};
      bins unpaired_synd = {AJK_OSD_JOB_UNPAIRED_SYND};
      bins unpaired_soft = {AJK_OSD_JOB_UNPAIRED_SOFT};
    }
  endgroup

  // RESYNCHRONIZATION
  int resync_event;

  covergroup cg_osd_resync;
    cp_event: coverpoint resync_event {
      bins packets_before_match = {0};
      bins several_before_match = {1};
      bins record_alone = {2};
      bins record_disabled = {3};
    }
  endgroup

  // FLUSH
  int flush_event;

  covergroup cg_osd_flush;
    cp_event: coverpoint flush_event {
      bins lone_packet = {0};
      bins lone_record = {1};
      bins partial_packet = {2};
      bins partial_record = {3};
      bins backpressure = {4};
      bins nothing_held = {5};
      bins pairs_first = {6};
      bins reset_in_flush = {7};
    }
  endgroup

  // BACKPRESSURE
  int stream_event;

  covergroup cg_osd_stream;
    cp_event: coverpoint stream_event {
      bins result_held_first_beat = {0};
      bins result_held_mid_result = {1};
      bins result_held_next_waiting = {2};
      bins synd_fifo_full = {3};
      bins soft_refused_enabled = {4};
      bins synd_refused_disabled = {5};
      bins result_and_synd_held = {6};
    }
  endgroup

  function new(ajk_osd_env env);
    this.env = env;
    cg_osd_result = new();
    cg_osd_error = new();
    cg_osd_resync = new();
    cg_osd_flush = new();
    cg_osd_stream = new();
  endfunction

  // RESULT SAMPLE
  // Index 0 is e0, 1 to K the singles and the pairs follow, as in the result's INDEX field.
  function int index_position(int index, int k, int last);
    if (index == 0) return 0;
    if (index <= k) return (index == 1) ? 1 : (index == k) ? 3 : 2;
    return (index == k + 1) ? 4 : (index == last) ? 6 : 5;
  endfunction

  function void sample_result(ajk_osd_expect e);
    bit [63:0] status;
    int index;
    int rank;
    error = e.error;
    cg_osd_error.sample();
    if (e.error != AJK_OSD_JOB_OK || e.beats.size() == 0) return;
    status = e.beats[0];
    singles = e.cfg.singles;
    lambda = e.cfg.lambda;
    singles_class = (singles == 0) ? 0 : (singles < env.max_singles) ? 1 : 2;
    if (lambda < 2) lambda_class = lambda;
    else lambda_class = (lambda < env.max_lambda) ? 2 : 3;
    nonpivots = e.nonpivots;
    rank = e.cfg.rank();
    if (rank < e.cfg.rows()) rank_class = 1;
    else rank_class = (e.cfg.rows() == env.max_rows) ? 2 : 0;
    index = int'(status[AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W]);
    kind = (index == 0) ? 0 : (index <= singles) ? 1 : 2;
    position = index_position(index, singles, e.cfg.max_index());
    if (e.bypassed) bypass = 0;
    else bypass = e.cfg.forced ? 1 : 2;
    solved = status[AJK_OSD_RES_SOLVED];
    cg_osd_result.sample();
  endfunction

  function void sample_resync(int kind);
    resync_event = kind;
    cg_osd_resync.sample();
  endfunction

  function void sample_flush(int kind);
    flush_event = kind;
    cg_osd_flush.sample();
  endfunction

  function void sample_stream(int kind);
    stream_event = kind;
    cg_osd_stream.sample();
  endfunction

  // DECISIONS
  // The scoreboard decides at the falling edge, so that a result it expects is classified at the
  // next rising edge, by the id that every expectation takes in order.
  int last_id = -1;
  int results_done;  // finished results sampled

  function void decisions(bit flush_applied, bit result_held);
    ajk_osd_expect fresh[$];
    int lone_packets = 0;
    int lone_records = 0;
    int partial_packets = 0;
    int partial_records = 0;
    int pairs = 0;
    for (int n = results_done; n < env.sb.finished.size(); n++)
      if (env.sb.finished[n].id > last_id) fresh.push_back(env.sb.finished[n]);
    foreach (env.sb.expected[n]) begin
      if (env.sb.expected[n].id > last_id) fresh.push_back(env.sb.expected[n]);
    end
    foreach (fresh[n]) begin
      ajk_osd_expect e = fresh[n];
      if (e.id > last_id) last_id = e.id;
      if (e.synd != null && e.synd.closed_short) partial_packets++;
      if (e.record != null && e.record.closed_short) partial_records++;
      if (e.error == AJK_OSD_JOB_UNPAIRED_SYND) lone_packets++;
      else if (e.error == AJK_OSD_JOB_UNPAIRED_SOFT) lone_records++;
      else pairs++;
    end

    if (flush_applied) begin
      if (lone_packets > 0) sample_flush(0);
      if (lone_records > 0) sample_flush(1);
      if (partial_packets > 0) sample_flush(2);
      if (partial_records > 0) sample_flush(3);
      if (result_held) sample_flush(4);
      if (fresh.size() == 0) sample_flush(5);
      if (pairs > 0 && fresh.size() > pairs) sample_flush(6);
      return;
    end

    // Packets retired ahead of a match come out in the same decision as the matching job.
    if (lone_packets > 0 && pairs > 0) sample_resync(0);
    if (lone_packets > 1 && pairs > 0) sample_resync(1);
    if (lone_records > 0) sample_resync(env.sb.enable_maybe_off ? 3 : 2);
  endfunction

  // MONITOR
  task run();
    bit synd_mid = 0;
    bit soft_mid = 0;
    bit res_mid = 0;
    bit flush_taken = 0;
    bit watching = 0;
    bit [3:0] held = '0;
    bit synd_full = 0;
    bit soft_refused = 0;
    bit synd_disabled = 0;
    bit both_held = 0;

    forever begin
      @(posedge env.clk_if.clk);

      // RESET
      if (!env.clk_if.rst_n) begin
        if (watching) sample_flush(7);
        watching = 0;
        flush_taken = 0;
        synd_mid = 0;
        soft_mid = 0;
        res_mid = 0;
        continue;
      end

      // DECISIONS OF THE LAST FALLING EDGE
      decisions(flush_taken, env.res_mon.vif.tvalid && !env.res_mon.vif.tready);
      while (results_done < env.sb.finished.size()) begin
        sample_result(env.sb.finished[results_done]);
        results_done++;
      end

      // A FLUSH write taken while disabled is applied at the next falling edge.
      flush_taken = env.sb.watch_beats && !env.enabled && env.axil.vif.awvalid &&
          env.axil.vif.awready && env.axil.vif.awaddr == AJK_OSD_REG_CTRL;
      watching = env.sb.watch_beats;

      // RESULT STREAM
      if (env.res_mon.vif.tvalid && !env.res_mon.vif.tready) begin
        if (!held[0]) sample_stream(res_mid ? 1 : 0);
        if (!held[1] && env.sb.expected.size() > 1) sample_stream(2);
        held[0] = 1;
        held[1] = env.sb.expected.size() > 1;
      end else held = '0;
      if (env.res_mon.vif.tvalid && env.res_mon.vif.tready) res_mid = !env.res_mon.vif.tlast;

      // INPUTS
      if (env.synd.vif.tvalid && !env.synd.vif.tready && !synd_mid && env.enabled &&
          env.sb.synd_taken - env.sb.synd_removed >= AJK_OSD_FIFO_DEPTH) begin
        if (!synd_full) sample_stream(3);
        synd_full = 1;
      end else synd_full = 0;
      if (env.soft_in.vif.tvalid && !env.soft_in.vif.tready && !soft_mid && env.enabled) begin
        if (!soft_refused) sample_stream(4);
        soft_refused = 1;
      end else soft_refused = 0;
      if (env.synd.vif.tvalid && !env.synd.vif.tready && !synd_mid && !env.enabled) begin
        if (!synd_disabled) sample_stream(5);
        synd_disabled = 1;
      end else synd_disabled = 0;
      if (env.synd.vif.tvalid && !env.synd.vif.tready && env.res_mon.vif.tvalid &&
          !env.res_mon.vif.tready) begin
        if (!both_held) sample_stream(6);
        both_held = 1;
      end else both_held = 0;
      if (env.synd.vif.tvalid && env.synd.vif.tready) synd_mid = !env.synd.vif.tlast;
      if (env.soft_in.vif.tvalid && env.soft_in.vif.tready) soft_mid = !env.soft_in.vif.tlast;
    end
  endtask
endclass
