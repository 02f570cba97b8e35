// The fixed-point reference model behind its DPI calls.

// The model holds one configuration at a time, so it is reloaded whenever a job of another code
// is checked.
class ajk_ref_model;
  int lanes;
  bit cluster_built;
  bit soft_built;
  int engines;
  ajk_code loaded;

  function new(int lanes, bit cluster_built, bit soft_built, int engines = 1);
    this.lanes = lanes;
    this.cluster_built = cluster_built;
    this.soft_built = soft_built;
    this.engines = engines;
    reset();
  endfunction

  function void reset();
    ajk_dpi_reset(lanes, int'(cluster_built), int'(soft_built), engines);
    loaded = null;
  endfunction

  // REGISTER SHADOW
  function bit [1:0] write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit idle);
    loaded = null;
    return 2'(ajk_dpi_reg_write(32'(addr), data, 32'(strb), int'(idle)));
  endfunction

  function bit [31:0] read(bit [11:0] addr, bit idle);
    return ajk_dpi_reg_read(32'(addr), int'(idle));
  endfunction

  function bit [1:0] read_resp(bit [11:0] addr);
    return 2'(ajk_dpi_reg_read_resp(32'(addr)));
  endfunction

  // Load a code into a cleared model and commit it. Returns the commit code.
  function int load(ajk_code code);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    int err;
    reset();
    code.reg_image(addr, data);
    foreach (addr[n]) void'(ajk_dpi_reg_write(32'(addr[n]), data[n], 32'hF, 1));
    err = ajk_dpi_commit();
    if (err == 0) loaded = code;
    return err;
  endfunction

  function ajk_rows_t syndrome_of(ajk_code code, ajk_cols_t err);
    ajk_rows_t s = '0;
    if (loaded != code) void'(load(code));
    ajk_dpi_clear_error();
    for (int w = 0; w < AJK_CORR_BEATS; w++) ajk_dpi_set_error(w, err[64*w+:64]);
    ajk_dpi_syndrome_of_error();
    for (int w = 0; w < AJK_SYND_BEATS; w++) begin
      bit [63:0] word = ajk_dpi_get_syndrome(w);
      for (int b = 0; b < 64; b++) begin
        if (64 * w + b < AJK_MAX_ROWS) s[64*w+b] = word[b];
      end
    end
    return s;
  endfunction

  // Expected beats of a job. abort_at < 0 decodes to the end, abort_at = t ends at the check of
  // estimate t. Returns 0 on success.
  function int expect_job(ajk_job job, int abort_at, ref bit [63:0] res[$],
                          ref bit [63:0] soft_rec[$]);
    int status;
    res.delete();
    soft_rec.delete();
    if (loaded != job.code) begin
      if (load(job.code) != 0) return -1;
    end
    if (job.packet_error != AJK_JOB_OK) begin
      ajk_dpi_packet_error(int'(job.tag), job.packet_error);
    end else begin
      ajk_dpi_clear_syndrome();
      for (int w = 0; w < AJK_SYND_BEATS; w++) begin
        bit [63:0] word = '0;
        for (int b = 0; b < 64; b++) begin
          if (64 * w + b < AJK_MAX_ROWS) word[b] = job.syndrome[64*w+b];
        end
        ajk_dpi_set_syndrome(w, word);
      end
      status = ajk_dpi_decode(AJK_MODE_FIXED, int'(job.tag), abort_at);
      if (status != 0) return status;
    end
    for (int k = 0; k < ajk_dpi_res_beats(); k++) res.push_back(ajk_dpi_res_beat(k));
    for (int k = 0; k < ajk_dpi_soft_beats(); k++) soft_rec.push_back(ajk_dpi_soft_beat(k));
    return 0;
  endfunction
endclass
