// One syndrome packet and what came back for it.

class ajk_job;
  static int next_id = 0;

  int id;
  bit [7:0] tag;
  ajk_code code;
  ajk_rows_t syndrome;
  int packet_error;  // AJK_JOB_OK, AJK_JOB_SHORT or AJK_JOB_LONG
  bit [63:0] data[$];  // beats as sent
  bit abort_ok;  // an abort of this job may be taken
  bit expect_aborted;  // the test requires ABORTED = 1

  // timing, in cycles
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned result_cycle;  // last result beat
  longint unsigned offered_cycle;  // first result beat first valid
  longint unsigned taken_cycle;  // input buffer seen free after the last beat
  bit take_unmeasured;  // ENABLE was 0 while the job waited in the input buffer
  ajk_job previous;  // job accepted before this one since the last reset
  int stall_cycles;  // beats held by tready low

  // observed
  bit got_result;
  bit got_soft;
  bit [63:0] res_beats[$];
  bit [63:0] soft_beats[$];
  bit checked;

  function new(ajk_code code, bit [7:0] tag, ajk_rows_t syndrome, int packet_error = AJK_JOB_OK,
               int extra_beats = 0);
    int beats;
    this.id = next_id++;
    this.code = code;
    this.tag = tag;
    this.syndrome = syndrome;
    this.packet_error = packet_error;
    beats = code.synd_beats();
    if (packet_error == AJK_JOB_SHORT) beats = beats - ((extra_beats > 0) ? extra_beats : 1);
    if (packet_error == AJK_JOB_LONG) beats = beats + ((extra_beats > 0) ? extra_beats : 1);
    for (int k = 0; k < beats; k++) begin
      bit [63:0] word = {$urandom, $urandom};
      for (int b = 0; b < 64; b++) begin
        if (64 * k + b < code.rows()) word[b] = syndrome[64*k+b];
      end
      data.push_back(word);
    end
  endfunction

  function int status_iterations();
    return int'(res_beats[0][AJK_RES_ITER_LSB+:AJK_ITER_W]);
  endfunction

  function bit status_aborted();
    return res_beats[0][AJK_RES_ABORTED];
  endfunction

  function bit status_converged();
    return res_beats[0][AJK_RES_CONVERGED];
  endfunction

  function int status_residual();
    return int'(res_beats[0][AJK_RES_RESID_LSB+:AJK_RESID_W]);
  endfunction

  function ajk_cols_t correction();
    ajk_cols_t x = '0;
    for (int c = 0; c < code.columns(); c++) begin
      if (1 + c / 64 < res_beats.size()) x[c] = res_beats[1+c/64][c%64];
    end
    return x;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d tag 0x%02x (%s%s)",
        id,
        tag,
        code.name,
        (packet_error == AJK_JOB_SHORT) ? ", short packet" :
                     (packet_error == AJK_JOB_LONG) ? ", long packet" : ""
    );
  endfunction
endclass
