// Syndrome packets and soft records as the testbench sends them, and the results it expects.

typedef enum int {
  AJK_OSD_SYND,
  AJK_OSD_SOFT
} ajk_osd_stream_e;

class ajk_osd_packet extends ajk_job;
  ajk_osd_stream_e stream;
  ajk_osd_config cfg;
  int llr[AJK_OSD_MAX_COLS];  // soft values, -2048 to 2047
  bit sent;  // the driver is finished with it, taken or lost to reset
  bit taken;  // its tlast beat was accepted
  bit closed_short;  // partly received when a flush closed it
  ajk_osd_packet after;  // a record starts only once this packet is sent

  // A syndrome packet: packet_error and extra_beats as in the decoder's job.
  function new(ajk_osd_config cfg, bit [7:0] tag, ajk_rows_t syndrome,
               int packet_error = AJK_JOB_OK, int extra_beats = 0);
    super.new(cfg.code, tag, syndrome, packet_error, extra_beats);
    this.cfg = cfg;
    stream   = AJK_OSD_SYND;
    foreach (llr[q]) llr[q] = 0;
  endfunction

  // Turns the packet into a soft record of the given values. Bits [15:12] of every field and
  // the fields past the last column carry noise, which the block must ignore.
  function void make_soft(int values[$], int packet_error = AJK_JOB_OK, int extra_beats = 0);
    int beats = cfg.soft_beats();
    stream = AJK_OSD_SOFT;
    this.packet_error = packet_error;
    syndrome = '0;
    foreach (values[q]) llr[q] = values[q];
    if (packet_error == AJK_JOB_SHORT) beats = beats - ((extra_beats > 0) ? extra_beats : 1);
    if (packet_error == AJK_JOB_LONG) beats = beats + ((extra_beats > 0) ? extra_beats : 1);
    data.delete();
    for (int k = 0; k < beats; k++) begin
      bit [63:0] word = {$urandom, $urandom};
      for (int i = 0; i < AJK_OSD_SOFT_LANES; i++) begin
        int q = 4 * k + i;
        if (q < cfg.columns()) word[16*i+:12] = 12'(llr[q]);
      end
      data.push_back(word);
    end
  endfunction

  // Length error as the block must see it, from the beats sent and the committed geometry.
  function int length_error(ajk_osd_config active);
    int want = (stream == AJK_OSD_SYND) ? active.synd_beats() : active.soft_beats();
    if (closed_short) return AJK_OSD_PKT_SHORT;
    if (data.size() < want) return AJK_OSD_PKT_SHORT;
    if (data.size() > want) return AJK_OSD_PKT_LONG;
    return AJK_OSD_PKT_OK;
  endfunction

  function string text();
    return $sformatf(
        "%s tag 0x%02x (%0d beats%s)",
        (stream == AJK_OSD_SYND) ? "syndrome" : "soft record",
        tag,
        data.size(),
        (packet_error == AJK_JOB_SHORT) ? ", short" : (packet_error == AJK_JOB_LONG) ? ", long" : ""
    );
  endfunction
endclass

// One expected result, in the order in which pairing decides it.
class ajk_osd_expect;
  static int next_id = 0;

  int id;
  bit [7:0] tag;
  int error;  // result error code
  ajk_osd_packet synd;  // null for an unpaired record
  ajk_osd_packet record;  // null for an unpaired packet
  ajk_osd_config cfg;  // committed when pairing decided
  bit [63:0] beats[$];  // expected status and correction
  bit bypassed;
  int nonpivots;

  // timing, in cycles
  longint unsigned inputs_cycle;  // later tlast of the two packets
  longint unsigned result_cycle;  // last result beat
  bit got;

  function new(ajk_osd_config cfg, bit [7:0] tag, int error);
    id = next_id++;
    this.cfg = cfg;
    this.tag = tag;
    this.error = error;
  endfunction

  function int latency();
    return int'(result_cycle - inputs_cycle);
  endfunction

  function string text();
    string what;
    case (error)
      AJK_OSD_JOB_OK: what = bypassed ? "bypass" : "decode";
      AJK_OSD_JOB_SYND_SHORT: what = "SYND_SHORT";
      AJK_OSD_JOB_SYND_LONG: what = "SYND_LONG";
      AJK_OSD_JOB_SOFT_SHORT: what = "SOFT_SHORT";
      AJK_OSD_JOB_SOFT_LONG: what = "SOFT_LONG";
      AJK_OSD_JOB_UNPAIRED_SYND: what = "UNPAIRED_SYND";
      AJK_OSD_JOB_UNPAIRED_SOFT: what = "UNPAIRED_SOFT";
      default: what = "?";
    endcase
    return $sformatf("result %0d tag 0x%02x (%s, %s)", id, tag, what, cfg.name);
  endfunction
endclass
