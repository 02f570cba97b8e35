// Pairs every accepted packet with its result and soft record, in order, and checks both.

class ajk_scoreboard;
  ajk_ref_model model;
  bit soft_built;
  ajk_job res_queue[$];
  ajk_job soft_queue[$];
  ajk_job finished[$];
  ajk_job last_expected;
  int errors;
  int results;
  int aborted_results;
  int converged_results;
  int max_reports;

  function new(ajk_ref_model model, bit soft_built);
    this.model = model;
    this.soft_built = soft_built;
    max_reports = 20;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("scoreboard: %s", text);
  endfunction

  function void expect_job(ajk_job job);
    job.previous  = last_expected;
    last_expected = job;
    res_queue.push_back(job);
    if (soft_built) soft_queue.push_back(job);
  endfunction

  // A reset drops every job in the block and any packet partly sent.
  function void flush();
    res_queue.delete();
    soft_queue.delete();
    last_expected = null;
  endfunction

  function bit drained();
    return res_queue.size() == 0 && soft_queue.size() == 0;
  endfunction

  function int pending();
    return res_queue.size() + soft_queue.size();
  endfunction

  function void packet_done(bit is_soft, bit [63:0] beats[$], bit [7:0] users[$],
                            longint unsigned cycle);
    ajk_job job;
    string  stream = is_soft ? "soft" : "result";
    if (is_soft && !soft_built) begin
      fail("soft packet on a build without the soft output");
      return;
    end
    if ((is_soft ? soft_queue.size() : res_queue.size()) == 0) begin
      fail($sformatf("%s packet of tag 0x%02x with no job outstanding", stream, users[0]));
      return;
    end
    job = is_soft ? soft_queue.pop_front() : res_queue.pop_front();
    foreach (users[n]) begin
      if (users[n] != job.tag) begin
        fail($sformatf("%s: %s beat %0d has tuser 0x%02x", job.describe(), stream, n, users[n]));
        break;
      end
    end
    if (is_soft) begin
      job.soft_beats = beats;
      job.got_soft   = 1;
    end else begin
      job.res_beats = beats;
      job.got_result = 1;
      job.result_cycle = cycle;
      results++;
    end
    if (job.got_result && (job.got_soft || !soft_built)) check(job);
  endfunction

  local function void compare_beats(ajk_job job, string stream, bit [63:0] got[$],
                                    bit [63:0] want[$]);
    int shown = 0;
    if (got.size() != want.size()) begin
      fail($sformatf(
           "%s: %s has %0d beats, model %0d", job.describe(), stream, got.size(), want.size()));
      return;
    end
    foreach (got[k]) begin
      if (got[k] !== want[k]) begin
        if (shown == 0)
          fail($sformatf(
               "%s: %s beat %0d is %016x, model %016x", job.describe(), stream, k, got[k], want[k]
               ));
        shown++;
      end
    end
    if (shown > 1) $display("  %0d %s beats differ in all", shown, stream);
  endfunction

  function void check(ajk_job job);
    bit [63:0] status;
    bit [63:0] want_res[$];
    bit [63:0] want_soft[$];
    ajk_cols_t x;
    ajk_code code = job.code;
    string who = job.describe();
    int iterations;
    int residual;
    int abort_at;

    job.checked = 1;
    finished.push_back(job);
    if (job.res_beats.size() != 1 + code.corr_beats()) begin
      fail(
          $sformatf(
          "%s: result has %0d beats, expected %0d", who, job.res_beats.size(), 1 + code.corr_beats()
          ));
      return;
    end
    status = job.res_beats[0];
    iterations = job.status_iterations();
    residual = job.status_residual();
    x = job.correction();

    // FORMAT AND INVARIANTS
    if (status[7:0] != job.tag) fail($sformatf("%s: status TAG 0x%02x", who, status[7:0]));
    if (status[15:12] != 0 || status[63:33] != 0)
      fail($sformatf("%s: reserved status bits set, %016x", who, status));
    if (int'(status[AJK_RES_ERR_LSB+:2]) != job.packet_error)
      fail($sformatf("%s: status ERROR %0d", who, status[AJK_RES_ERR_LSB+:2]));
    for (int c = code.columns(); c < 64 * code.corr_beats(); c++) begin
      if (job.res_beats[1+c/64][c%64]) begin
        fail($sformatf("%s: correction bit past the last column set (%0d)", who, c));
        break;
      end
    end
    if (job.status_aborted() && job.status_converged())
      fail($sformatf("%s: ABORTED and CONVERGED both set", who));
    if (job.packet_error != AJK_JOB_OK) begin
      if (status[AJK_RES_CONVERGED] || status[AJK_RES_ABORTED] || iterations != 0 ||
          residual != 0 || x != '0)
        fail($sformatf("%s: packet error result is not empty, %016x", who, status));
    end else begin
      if (job.status_converged() != (residual == 0))
        fail($sformatf("%s: CONVERGED %0d with RESIDUAL %0d", who, job.status_converged(), residual
             ));
      if (iterations > code.iter_cap)
        fail($sformatf("%s: %0d iterations over the cap %0d", who, iterations, code.iter_cap));
      if (code.weight_rows(code.syndrome_of(x) ^ job.syndrome) != residual)
        fail($sformatf(
             "%s: RESIDUAL %0d, but the correction leaves %0d checks unsatisfied",
             who,
             residual,
             code.weight_rows(
                 code.syndrome_of(x) ^ job.syndrome
             )
             ));
      if (job.status_aborted() && !job.abort_ok)
        fail($sformatf("%s: ABORTED without an abort that could be taken", who));
      if (job.expect_aborted && !job.status_aborted())
        fail($sformatf("%s: abort was not taken", who));
    end
    if (job.status_aborted()) aborted_results++;
    if (job.status_converged()) converged_results++;

    if (soft_built) begin
      if (job.soft_beats.size() != code.soft_beats())
        fail($sformatf(
             "%s: soft record has %0d beats, expected %0d",
             who,
             job.soft_beats.size(),
             code.soft_beats()
             ));
      else begin
        for (int c = 0; c < 4 * code.soft_beats(); c++) begin
          bit [15:0] field = job.soft_beats[c/4][16*(c%4)+:16];
          if (c >= code.columns() && field != 0) begin
            fail($sformatf("%s: soft field past the last column set (%0d)", who, c));
            break;
          end
          if (c < code.columns() && field[11] != x[c]) begin
            fail($sformatf(
                 "%s: soft posterior sign of column %0d disagrees with the correction", who, c));
            break;
          end
        end
      end
    end

    // BIT-EXACT AGAINST THE MODEL
    abort_at = (job.packet_error == AJK_JOB_OK && job.status_aborted()) ? iterations : -1;
    if (model.expect_job(job, abort_at, want_res, want_soft) != 0) begin
      fail($sformatf("%s: the model refused the job (abort at %0d)", who, abort_at));
      return;
    end
    compare_beats(job, "result", job.res_beats, want_res);
    if (soft_built) compare_beats(job, "soft record", job.soft_beats, want_soft);
  endfunction
endclass
