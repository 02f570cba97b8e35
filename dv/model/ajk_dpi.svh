// DPI-C imports of the reference model.

`ifndef AJK_DPI_SVH
`define AJK_DPI_SVH

// MODES AND KINDS
localparam int AJK_MODE_FIXED = 0;
localparam int AJK_MODE_DOUBLE = 1;
localparam int AJK_PASS_PLAIN = 0;
localparam int AJK_PASS_CLUSTER = 1;
localparam int AJK_CLU_L1 = 0;
localparam int AJK_CLU_L2 = 1;
localparam int AJK_CLU_P = 2;
localparam int AJK_CLU_X = 3;
localparam int AJK_CLU_V = 4;
localparam int AJK_DER_FOLD2 = 0;
localparam int AJK_DER_LANE_COUNT = 1;
localparam int AJK_DER_COLUMNS = 2;
localparam int AJK_DER_CHECKS = 3;
localparam int AJK_DER_PLAIN_COUNT = 4;
localparam int AJK_DER_ROW_PLAIN = 5;
localparam int AJK_DER_SLOT_WORD_OFF = 6;
localparam int AJK_DER_SLOT_GROUP_ROT = 7;
localparam int AJK_DER_SLOT_LANE_ROT = 8;
localparam int AJK_DER_XCHG_WORD_OFF = 9;
localparam int AJK_DER_XCHG_GROUP_ROT = 10;
localparam int AJK_DER_XCHG_LANE_ROT = 11;
localparam int AJK_DER_LANE_J = 12;
localparam int AJK_DER_PRIOR = 13;
localparam int AJK_DER_WORD_OF = 14;
localparam int AJK_DER_LANE_OF = 15;
localparam int AJK_DER_CPASS_COUNT = 16;
localparam int AJK_DER_CPASS_TYPE = 17;
localparam int AJK_DER_CPASS_ENTRY = 18;
localparam int AJK_DER_CPASS_ROW1 = 19;
localparam int AJK_DER_CPASS_ROW2 = 20;

// BUILD AND REGISTERS
// Build options of the block under test; also clears every register.
// engines is CLU_ENGINES, 1 to 4.
import "DPI-C" function void ajk_dpi_reset(
  input int lanes,
  input int cluster_enable,
  input int soft_enable,
  input int engines
);
// Returns the response (0 OKAY, 2 SLVERR) of a block with the given idle state.
import "DPI-C" function int ajk_dpi_reg_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strb,
  input int idle
);
import "DPI-C" function int unsigned ajk_dpi_reg_read(
  input int unsigned addr,
  input int idle
);
import "DPI-C" function int ajk_dpi_reg_read_resp(input int unsigned addr);
// Commit code of the registers as they stand, 0 on success (sets ENABLE).
import "DPI-C" function int ajk_dpi_commit();
import "DPI-C" function int ajk_dpi_enabled();
import "DPI-C" function int ajk_dpi_columns();
import "DPI-C" function int ajk_dpi_checks();
// Derived configuration of the last commit (AJK_DER_*), -1 out of range. Slot
// values are indexed by row * 8 + slot, exchange values by type, lanes by
// lane, and AJK_DER_WORD_OF and AJK_DER_LANE_OF by position i * m + j.
// AJK_DER_CPASS_TYPE and AJK_DER_CPASS_ENTRY are indexed by pass * 4 + engine
// and give -1 for an idle engine, AJK_DER_CPASS_ROW1 and _ROW2 by pass.
import "DPI-C" function int ajk_dpi_derived(
  input int which,
  input int index
);
import "DPI-C" function int ajk_dpi_pass_count();
import "DPI-C" function int ajk_dpi_pass_kind(input int pass);
import "DPI-C" function int ajk_dpi_pass_index(input int pass);

// SYNDROME AND ERROR
import "DPI-C" function void ajk_dpi_clear_syndrome();
import "DPI-C" function void ajk_dpi_set_syndrome(
  input int word_index,
  input longint unsigned word
);
import "DPI-C" function longint unsigned ajk_dpi_get_syndrome(input int word_index);
// An error pattern in natural column order, 64 columns a word.
import "DPI-C" function void ajk_dpi_clear_error();
import "DPI-C" function void ajk_dpi_set_error(
  input int word_index,
  input longint unsigned word
);
// Draws an error on fixed seed with each column flipped with probability ppm / 1e6.
import "DPI-C" function void ajk_dpi_random_error(
  input int unsigned seed,
  input int unsigned ppm
);
// Replaces the syndrome with H times the error.
import "DPI-C" function void ajk_dpi_syndrome_of_error();

// DECODE
// abort_at < 0 decodes to convergence or the cap. abort_at = t gives the result
// of an abort taken to end at the check of estimate t. Returns 0, or -1 when
// nothing is committed or t is past the cap.
import "DPI-C" function int ajk_dpi_decode(
  input int mode,
  input int tag,
  input int abort_at
);
// Result of a short (1) or long (2) packet.
import "DPI-C" function void ajk_dpi_packet_error(
  input int tag,
  input int error
);
// Beats of the last result, beat 0 is the status beat.
import "DPI-C" function int ajk_dpi_res_beats();
import "DPI-C" function longint unsigned ajk_dpi_res_beat(input int beat);
import "DPI-C" function int ajk_dpi_soft_beats();
import "DPI-C" function longint unsigned ajk_dpi_soft_beat(input int beat);
// Full posterior and oscillation count of a column in the last result.
import "DPI-C" function int ajk_dpi_posterior(input int column);
import "DPI-C" function int ajk_dpi_osc_count(input int column);
// 1 when the last correction plus the error anticommutes with a logical operator of the case.
import "DPI-C" function int ajk_dpi_logical_failure();

// CASE FILES
// Reads a case file, replays its register writes into the model and commits.
// Returns the commit code, or -1 when the file does not parse. The writes do
// not include CTRL, so a testbench replays them and then sets ENABLE.
import "DPI-C" function int ajk_dpi_load_case(input string path);
import "DPI-C" function int ajk_dpi_case_writes();
import "DPI-C" function int unsigned ajk_dpi_case_write_addr(input int index);
import "DPI-C" function int unsigned ajk_dpi_case_write_data(input int index);
import "DPI-C" function int ajk_dpi_case_expect_error();
import "DPI-C" function int ajk_dpi_case_logicals();
import "DPI-C" function longint unsigned ajk_dpi_case_logical_word(
  input int op,
  input int word_index
);
import "DPI-C" function int ajk_dpi_case_qubits();

// ONE PASS OF THE CHECK UNITS
// Positions are those of the check that owns the edge within its block row
// (i * m + j). Role 0 is a plain check or the c1 role, role 1 the c2 role.
// The syndrome comes from ajk_dpi_set_syndrome.
import "DPI-C" function void ajk_dpi_pass_clear();
import "DPI-C" function void ajk_dpi_pass_set_post(
  input int column,
  input int value
);
import "DPI-C" function void ajk_dpi_pass_set_old(
  input int role,
  input int position,
  input int slot,
  input int value
);
// Returns 0, or -1 for a bad pass index or no committed configuration.
import "DPI-C" function int ajk_dpi_pass_run(input int pass);
import "DPI-C" function int ajk_dpi_pass_edge(
  input int role,
  input int position,
  input int slot
);
import "DPI-C" function int ajk_dpi_pass_input(
  input int role,
  input int position,
  input int slot
);
import "DPI-C" function int ajk_dpi_pass_new(
  input int role,
  input int position,
  input int slot
);
import "DPI-C" function int ajk_dpi_pass_damped(
  input int role,
  input int position,
  input int slot
);
import "DPI-C" function int ajk_dpi_pass_contrib(
  input int role,
  input int position,
  input int slot
);
import "DPI-C" function int ajk_dpi_pass_cluster(
  input int position,
  input int which
);
// Column reached by check (row, position) through a slot, natural order.
import "DPI-C" function int ajk_dpi_edge_column(
  input int row,
  input int position,
  input int slot
);

`endif
