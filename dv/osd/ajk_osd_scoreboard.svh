// Pairing, result order and flow control of the post-processor as seen at its ports, with every
// result checked against the model and against rules that need no model.

class ajk_osd_scoreboard;
  virtual ajk_clk_if clk_if;
  virtual ajk_axis_if synd_if;
  virtual ajk_axis_if soft_if;

  ajk_osd_config active;  // last committed configuration
  ajk_osd_config history[$];  // every configuration since reset, with the cycle it began
  longint unsigned history_from[$];
  int max_rows;
  int max_cols;

  // pairing state after every decision that the block can have taken
  ajk_osd_packet fifo[$];  // complete syndrome packets
  ajk_osd_packet records[$];  // complete soft records not yet decided
  ajk_osd_packet arrived_synd[$];  // completed in this cycle
  ajk_osd_packet arrived_soft[$];
  ajk_osd_expect expected[$];
  ajk_osd_expect finished[$];

  // counts since reset
  int synd_taken;
  int soft_taken;
  int synd_removed;  // packets taken out of the FIFO by decisions
  int unpaired_soft;
  int unpaired_synd;
  int results;  // since reset, as RES_COUNT
  int bypass_results;  // since reset, as BYP_COUNT
  int decoded_results;  // over the whole test
  int error_results;
  int single_choices;  // decoded results whose candidate is a single
  int pair_choices;  // or a pair
  int unsolved_results;

  // The block compares a record only once the core holds no job. The predictor decides at
  // once, which gives the same outcome while a record's own packet comes before it. A test
  // that sends a packet after its record, while it knows the core to be busy, holds the
  // decisions until that packet is in.
  bit defer_pairing;

  // flow control
  bit enable_off;  // ENABLE is certainly 0
  bit enable_maybe_off;  // or a write that clears it is in flight
  bit synd_in_packet;
  bit soft_in_packet;
  bit [7:0] synd_first_tag;  // tuser of the first beat of the packet in progress
  bit [7:0] soft_first_tag;
  bit synd_first_taken;  // first beats taken at the last edge
  bit soft_first_taken;
  bit synd_was_in;  // a packet was partly received before the last edge
  bit soft_was_in;

  // flush
  bit flush_request;  // applied after the beats of the current cycle
  bit watch_beats;
  longint unsigned beat_cycles[$];  // cycles of the beats taken while watched
  ajk_osd_config unconfigured;  // geometry 0, for results before any commit

  int errors;
  int max_reports;

  function new(virtual ajk_clk_if clk_if, virtual ajk_axis_if synd_if, virtual ajk_axis_if soft_if,
               int max_rows, int max_cols);
    this.clk_if = clk_if;
    this.synd_if = synd_if;
    this.soft_if = soft_if;
    this.max_rows = max_rows;
    this.max_cols = max_cols;
    max_reports = 20;
    enable_off = 1;
    enable_maybe_off = 1;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("scoreboard: %s", text);
  endfunction

  // A packet or record is judged by the configuration committed when its first beat is taken.
  // A commit is entered from the cycle its write is issued, because no packet can start between
  // then and the commit's end, the block being disabled and idle.
  function void set_active(ajk_osd_config cfg);
    active = cfg;
    history.push_back(cfg);
    history_from.push_back(clk_if.cycle);
  endfunction

  function ajk_osd_config judged(ajk_osd_packet p);
    ajk_osd_config cfg = null;
    bit found = 0;
    if (p == null || p.closed_short || p.first_beat_cycle == 0) return configured();
    foreach (history[n]) begin
      if (history_from[n] <= p.first_beat_cycle) begin
        cfg = history[n];
        found = 1;
      end
    end
    if (!found) return configured();
    return (cfg != null) ? cfg : no_configuration();
  endfunction

  // Reset drops every packet, record and result in the block, and the counters.
  function void clear();
    fifo.delete();
    records.delete();
    arrived_synd.delete();
    arrived_soft.delete();
    expected.delete();
    synd_taken = 0;
    soft_taken = 0;
    synd_removed = 0;
    unpaired_soft = 0;
    unpaired_synd = 0;
    results = 0;
    bypass_results = 0;
    synd_in_packet = 0;
    soft_in_packet = 0;
    synd_first_taken = 0;
    soft_first_taken = 0;
    enable_off = 1;
    enable_maybe_off = 1;
    flush_request = 0;
    watch_beats = 0;
    beat_cycles.delete();
    history.delete();
    history_from.delete();
  endfunction

  function bit drained();
    return expected.size() == 0 && arrived_synd.size() == 0 && arrived_soft.size() == 0;
  endfunction

  // Nothing held in the FIFO or the banks and no result outstanding.
  function bit empty();
    return drained() && fifo.size() == 0 && records.size() == 0 && !synd_in_packet &&
        !soft_in_packet;
  endfunction

  function int pending();
    return expected.size() + fifo.size() + records.size();
  endfunction

  // INPUTS
  function void packet_in(ajk_osd_stream_e stream, ajk_job job);
    ajk_osd_packet packet;
    if (!$cast(packet, job)) begin
      fail("a driver sent an object that is not a post-processor packet");
      return;
    end
    packet.taken = 1;
    if (stream == AJK_OSD_SYND) begin
      arrived_synd.push_back(packet);
      synd_taken++;
    end else begin
      arrived_soft.push_back(packet);
      soft_taken++;
    end
  endfunction

  // Samples the first beats of both inputs on every edge and applies the cycle's events at the
  // falling edge: first-beat rules on the state before the cycle, then the completed syndrome
  // packets, then the completed records, then pairing.
  task run();
    forever begin
      @(posedge clk_if.clk);
      if (!synd_if.rst_n) begin
        synd_in_packet = 0;
        soft_in_packet = 0;
        continue;
      end
      synd_was_in = synd_in_packet;
      soft_was_in = soft_in_packet;
      synd_first_taken = synd_if.tvalid && synd_if.tready && !synd_in_packet;
      soft_first_taken = soft_if.tvalid && soft_if.tready && !soft_in_packet;
      if (synd_first_taken) synd_first_tag = synd_if.tuser;
      if (soft_first_taken) soft_first_tag = soft_if.tuser;
      if (watch_beats && synd_if.tvalid && synd_if.tready) beat_cycles.push_back(clk_if.cycle);
      if (watch_beats && soft_if.tvalid && soft_if.tready) beat_cycles.push_back(clk_if.cycle);
      if (synd_if.tvalid && synd_if.tready) synd_in_packet = !synd_if.tlast;
      if (soft_if.tvalid && soft_if.tready) soft_in_packet = !soft_if.tlast;
      @(negedge clk_if.clk);
      if (!synd_if.rst_n) continue;
      first_beat_rules();
      while (arrived_synd.size() != 0) fifo.push_back(arrived_synd.pop_front());
      while (arrived_soft.size() != 0) records.push_back(arrived_soft.pop_front());
      if (flush_request) apply_flush();
      decide();
    end
  endtask

  // FLOW CONTROL
  // Bounds on the block's state that hold whatever its internal delays: the predictor takes
  // every decision no later than the block and with the same outcome.
  // Counts exclude the packets that ended in this cycle, which a one-beat packet started. A
  // packet partly received on the other input may count for the block, so it is counted too.
  local function void first_beat_rules();
    int synd_before = synd_taken - arrived_synd.size();
    int soft_before = soft_taken - arrived_soft.size();
    if (synd_first_taken) begin
      if (enable_off && soft_before + int'(soft_was_in) - synd_before + unpaired_synd <= 0)
        fail("a syndrome packet that opens a new job was started while ENABLE was 0");
      if (synd_before - synd_removed >= AJK_OSD_FIFO_DEPTH)
        fail($sformatf(
             "a syndrome packet was started with %0d packets certainly in the FIFO",
             synd_before - synd_removed
             ));
    end
    if (soft_first_taken) begin
      if (records.size() >= AJK_OSD_BANKS)
        fail($sformatf(
             "a soft record was started with %0d undecided records in the banks", records.size()));
    end
  endfunction

  // FLUSH
  // A packet or record partly received is closed as short with the tag of its first beat and
  // counted. Pairing then runs as usual, and what is left is retired: packets oldest first, then
  // records in arrival order.
  local function ajk_osd_packet closed_packet(ajk_osd_stream_e stream, bit [7:0] tag);
    ajk_osd_packet p = new(configured(), tag, '0);
    p.stream = stream;
    p.closed_short = 1;
    p.taken = 1;
    p.last_beat_cycle = clk_if.cycle;
    return p;
  endfunction

  local function void apply_flush();
    int closed = int'(synd_in_packet) + int'(soft_in_packet);
    int packets;
    int lone_records;
    flush_request = 0;
    if (synd_in_packet) begin
      fifo.push_back(closed_packet(AJK_OSD_SYND, synd_first_tag));
      synd_taken++;
      synd_in_packet = 0;
    end
    if (soft_in_packet) begin
      records.push_back(closed_packet(AJK_OSD_SOFT, soft_first_tag));
      soft_taken++;
      soft_in_packet = 0;
    end
    pair();
    packets = fifo.size();
    lone_records = records.size();
    while (fifo.size() != 0) begin
      ajk_osd_packet packet = fifo.pop_front();
      synd_removed++;
      unpaired_synd++;
      add_error(packet.tag, AJK_OSD_JOB_UNPAIRED_SYND, packet, null);
    end
    retire_records();
    $display("[%0d] flush retires %0d packets and %0d records, %0d closed short", clk_if.cycle,
             packets, lone_records, closed);
  endfunction

  function ajk_osd_config configured();
    return (active != null) ? active : no_configuration();
  endfunction

  // Built only when needed, because every new object draws from the random state of the test.
  function ajk_osd_config no_configuration();
    if (unconfigured == null) begin
      ajk_code none = new("no configuration");
      none.set_geometry(0, 0, 0, 0);
      unconfigured = new(none, 0, 0, 1);
    end
    return unconfigured;
  endfunction

  // PAIRING
  // While ENABLE is 0 a complete record also meets an empty FIFO, unless a syndrome packet is
  // partly received, and is retired at once. The block may clear ENABLE as soon as it takes the
  // write, so this rule starts when the write is issued.
  local function void decide();
    if (defer_pairing) return;
    pair();
    if (enable_maybe_off && fifo.size() == 0 && !synd_in_packet) retire_records();
  endfunction

  local function void retire_records();
    while (records.size() != 0) begin
      ajk_osd_packet record = records.pop_front();
      unpaired_soft++;
      add_error(record.tag, AJK_OSD_JOB_UNPAIRED_SOFT, null, record);
    end
  endfunction

  local function void pair();
    while (records.size() != 0 && fifo.size() != 0) begin
      ajk_osd_packet record = records[0];
      int match = -1;
      foreach (fifo[n]) begin
        if (fifo[n].tag == record.tag) begin
          match = n;
          break;
        end
      end
      if (match < 0) begin
        void'(records.pop_front());
        unpaired_soft++;
        add_error(record.tag, AJK_OSD_JOB_UNPAIRED_SOFT, null, record);
        continue;
      end
      for (int n = 0; n < match; n++) begin
        ajk_osd_packet packet = fifo.pop_front();
        synd_removed++;
        unpaired_synd++;
        add_error(packet.tag, AJK_OSD_JOB_UNPAIRED_SYND, packet, null);
      end
      begin
        ajk_osd_packet packet = fifo.pop_front();
        synd_removed++;
        void'(records.pop_front());
        add_job(packet, record);
      end
    end
  endfunction

  local function void add_error(bit [7:0] tag, int error, ajk_osd_packet synd,
                                ajk_osd_packet record);
    ajk_osd_expect e = new(judged((synd != null) ? synd : record), tag, error);
    e.synd   = synd;
    e.record = record;
    e.beats.push_back(64'(tag) | (64'(error) << AJK_OSD_RES_ERR_LSB));
    for (int b = 0; b < e.cfg.corr_beats(); b++) e.beats.push_back('0);
    if (synd != null) e.inputs_cycle = synd.last_beat_cycle;
    if (record != null && record.last_beat_cycle > e.inputs_cycle)
      e.inputs_cycle = record.last_beat_cycle;
    expected.push_back(e);
  endfunction

  local function void add_job(ajk_osd_packet synd, ajk_osd_packet record);
    int synd_error = synd.length_error(judged(synd));
    int soft_error = record.length_error(judged(record));
    ajk_osd_expect e;
    if (synd_error != AJK_OSD_PKT_OK) begin
      add_error(synd.tag,
                (synd_error == AJK_OSD_PKT_SHORT) ? AJK_OSD_JOB_SYND_SHORT : AJK_OSD_JOB_SYND_LONG,
                synd, record);
      return;
    end
    if (soft_error != AJK_OSD_PKT_OK) begin
      add_error(synd.tag,
                (soft_error == AJK_OSD_PKT_SHORT) ? AJK_OSD_JOB_SOFT_SHORT : AJK_OSD_JOB_SOFT_LONG,
                synd, record);
      return;
    end
    e = new(active, synd.tag, AJK_OSD_JOB_OK);
    e.synd = synd;
    e.record = record;
    e.inputs_cycle = (synd.last_beat_cycle > record.last_beat_cycle) ? synd.last_beat_cycle :
        record.last_beat_cycle;
    model_result(e);
    expected.push_back(e);
  endfunction

  // Syndrome and soft values as the block reads them: from the beats sent, under the geometry
  // committed when pairing decided, whatever the packet was built for.
  function ajk_rows_t syndrome_of(ajk_osd_expect e);
    ajk_rows_t s = '0;
    for (int c = 0; c < e.cfg.rows(); c++) s[c] = e.synd.data[c/64][c%64];
    return s;
  endfunction

  function int soft_of(ajk_osd_expect e, int q);
    return int'($signed(e.record.data[q/4][16*(q%4)+:12]));
  endfunction

  // Expected beats of a decoded job, from the model with the committed configuration.
  local function void model_result(ajk_osd_expect e);
    int beats;
    ajk_rows_t s = syndrome_of(e);
    ajk_osd_dpi_job_clear();
    for (int c = 0; c < e.cfg.rows(); c++) ajk_osd_dpi_set_syndrome(c, int'(s[c]));
    for (int q = 0; q < e.cfg.columns(); q++) ajk_osd_dpi_set_soft(q, soft_of(e, q));
    ajk_osd_dpi_run();
    e.beats.push_back(ajk_osd_dpi_status(int'(e.tag)));
    beats = ajk_osd_dpi_corr_beats();
    if (beats != e.cfg.corr_beats())
      fail($sformatf(
           "%s: the model gives %0d correction beats, the geometry %0d",
           e.text(),
           beats,
           e.cfg.corr_beats()
           ));
    for (int b = 0; b < beats; b++) e.beats.push_back(ajk_osd_dpi_corr_beat(b));
    e.bypassed  = ajk_osd_dpi_bypassed() != 0;
    e.nonpivots = ajk_osd_dpi_nonpivots();
  endfunction

  // RESULTS
  function void packet_done(bit is_soft, bit [63:0] beats[$], bit [7:0] users[$],
                            longint unsigned cycle);
    ajk_osd_expect e;
    if (is_soft) begin
      fail("a soft packet reached the result monitor");
      return;
    end
    if (expected.size() == 0) begin
      fail($sformatf("result of tag 0x%02x (%016x) with no result expected", users[0], beats[0]));
      return;
    end
    e = expected.pop_front();
    e.got = 1;
    e.result_cycle = cycle;
    results++;
    if (e.error == AJK_OSD_JOB_OK) begin
      if (e.bypassed) bypass_results++;
      else begin
        int index = int'(beats[0][AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W]);
        decoded_results++;
        if (index > e.cfg.singles) pair_choices++;
        else if (index > 0) single_choices++;
        if (!beats[0][AJK_OSD_RES_SOLVED]) unsolved_results++;
      end
    end else error_results++;
    finished.push_back(e);
    check(e, beats, users);
  endfunction

  local function void check(ajk_osd_expect e, bit [63:0] beats[$], bit [7:0] users[$]);
    ajk_osd_config cfg = e.cfg;
    ajk_code code = cfg.code;
    string who = e.text();
    bit [63:0] status;
    ajk_cols_t x = '0;
    ajk_rows_t s = '0;
    int residual;
    int shown = 0;

    if (beats.size() != 1 + cfg.corr_beats()) begin
      fail($sformatf("%s: %0d beats, expected %0d", who, beats.size(), 1 + cfg.corr_beats()));
      return;
    end
    foreach (users[n]) begin
      if (users[n] != e.tag) begin
        fail($sformatf("%s: beat %0d has tuser 0x%02x", who, n, users[n]));
        break;
      end
    end

    // RULES WITHOUT THE MODEL
    status = beats[0];
    for (int q = 0; q < cfg.columns(); q++) x[q] = beats[1+q/64][q%64];
    if (e.synd != null && e.error == AJK_OSD_JOB_OK) s = syndrome_of(e);
    residual = code.weight_rows(code.syndrome_of(x) ^ s);
    if (status[AJK_OSD_RES_TAG_LSB+:8] != e.tag)
      fail($sformatf("%s: status TAG 0x%02x", who, status[7:0]));
    if (status[15:13] != 0 || status[39:33] != 0)
      fail($sformatf("%s: reserved status bits set, %016x", who, status));
    if (int'(status[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W]) != e.error)
      fail($sformatf("%s: status ERROR %0d", who, status[AJK_OSD_RES_ERR_LSB+:AJK_OSD_ERR_W]));
    for (int q = cfg.columns(); q < 64 * cfg.corr_beats(); q++) begin
      if (beats[1+q/64][q%64]) begin
        fail($sformatf("%s: correction bit past the last column set (%0d)", who, q));
        break;
      end
    end
    if (e.error != AJK_OSD_JOB_OK) begin
      if (status[63:13] != 0 || status[9:8] != 0 || x != '0)
        fail($sformatf("%s: error result is not empty, %016x", who, status));
    end else if (!status[AJK_OSD_RES_OSD]) begin
      ajk_cols_t hard = '0;
      for (int q = 0; q < cfg.columns(); q++) hard[q] = soft_of(e, q) < 0;
      if (cfg.forced) fail($sformatf("%s: bypassed with FORCE set", who));
      if (!status[AJK_OSD_RES_SOLVED] || status[63:16] != 0)
        fail($sformatf("%s: bypass status %016x", who, status));
      if (x != hard) fail($sformatf("%s: bypass correction is not the hard decision", who));
      if (residual != 0) fail($sformatf("%s: bypassed, but H times x differs from s", who));
    end else begin
      int cost = 0;
      int rank = cfg.rank();
      for (int q = 0; q < cfg.columns(); q++) if (x[q]) cost += cfg.column_cost(q);
      if (status[AJK_OSD_RES_SOLVED] != (status[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W] == 0))
        fail($sformatf(
             "%s: SOLVED %0d with RESIDUAL %0d",
             who,
             status[AJK_OSD_RES_SOLVED],
             status[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W]
             ));
      if (int'(status[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W]) != residual)
        fail($sformatf(
             "%s: RESIDUAL %0d, the correction leaves %0d checks unsatisfied",
             who,
             status[AJK_OSD_RES_RESID_LSB+:AJK_OSD_RESID_W],
             residual
             ));
      if (int'(status[AJK_OSD_RES_COST_LSB+:AJK_OSD_SUM_W]) != cost)
        fail($sformatf(
             "%s: COST %0d, the correction's columns cost %0d",
             who,
             status[AJK_OSD_RES_COST_LSB+:AJK_OSD_SUM_W],
             cost
             ));
      if (int'(status[AJK_OSD_RES_RANK_LSB+:AJK_OSD_RANK_W]) != rank)
        fail($sformatf(
             "%s: RANK %0d, H has rank %0d", who, status[AJK_OSD_RES_RANK_LSB+:AJK_OSD_RANK_W], rank
             ));
      if (int'(status[AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W]) > cfg.max_index())
        fail($sformatf(
             "%s: INDEX %0d past the last candidate %0d",
             who,
             status[AJK_OSD_RES_INDEX_LSB+:AJK_OSD_INDEX_W],
             cfg.max_index()
             ));
      if (residual != 0 && code.in_image(s))
        fail($sformatf(
             "%s: s lies in the image of H, but the correction leaves %0d checks", who, residual));
    end

    // BIT-EXACT AGAINST THE MODEL
    foreach (beats[k]) begin
      if (beats[k] !== e.beats[k]) begin
        if (shown == 0)
          fail($sformatf("%s: beat %0d is %016x, expected %016x", who, k, beats[k], e.beats[k]));
        shown++;
      end
    end
    if (shown > 1) $display("  %0d beats differ in all", shown);
  endfunction
endclass

// The decoder's stream models report to a class of this name: one per stream, each forwarding
// to the post-processor's scoreboard.
class ajk_scoreboard;
  ajk_osd_stream_e   stream;
  ajk_osd_scoreboard osd;
  ajk_job            res_queue[$];  // the decoder's result timing, which stays empty here

  function new(ajk_osd_scoreboard osd, ajk_osd_stream_e stream);
    this.osd = osd;
    this.stream = stream;
  endfunction

  function void expect_job(ajk_job job);
    osd.packet_in(stream, job);
  endfunction

  function void packet_done(bit is_soft, bit [63:0] beats[$], bit [7:0] users[$],
                            longint unsigned cycle);
    osd.packet_done(is_soft, beats, users, cycle);
  endfunction
endclass
