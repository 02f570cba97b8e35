// DPI-C imports of the post-processor's reference model.

`ifndef AJK_OSD_DPI_SVH
`define AJK_OSD_DPI_SVH

// BUILD AND REGISTERS
// A block just out of reset with the given parameters: every register 0.
import "DPI-C" function void ajk_osd_dpi_reset(
  input int max_rows,
  input int max_cols,
  input int max_singles,
  input int max_lambda
);
// Response (0 OKAY, 2 SLVERR) of a write to a block that is idle (1) or not (0). The model's
// registers change as the block's do. A CTRL write that sets ENABLE from 0 to 1 while idle
// commits, and its response is that of the commit.
import "DPI-C" function int ajk_osd_dpi_reg_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strb,
  input int idle
);
// Read data of every register but the counters and STATUS.IDLE and STATUS.BUSY, which the
// testbench predicts itself; 0 where the offset maps no register.
import "DPI-C" function int unsigned ajk_osd_dpi_reg_read(
  input int unsigned addr,
  input int idle
);
import "DPI-C" function int ajk_osd_dpi_reg_read_resp(input int unsigned addr);
import "DPI-C" function int ajk_osd_dpi_enabled();
// Counts and H of the committed configuration
import "DPI-C" function int ajk_osd_dpi_rows();
import "DPI-C" function int ajk_osd_dpi_cols();
import "DPI-C" function int ajk_osd_dpi_h(
  input int check,
  input int column
);

// JOB
// Syndrome and soft values to zero
import "DPI-C" function void ajk_osd_dpi_job_clear();
import "DPI-C" function void ajk_osd_dpi_set_syndrome(
  input int check,
  input int value
);
// value is the 12-bit signed soft value, -2048 to 2047
import "DPI-C" function void ajk_osd_dpi_set_soft(
  input int column,
  input int value
);
// Decodes the job with the committed configuration, bypass included
import "DPI-C" function void ajk_osd_dpi_run();
// Result of the last run: the status beat with the given tag (error code 0), its correction
// beats, and facts for the tests
import "DPI-C" function longint unsigned ajk_osd_dpi_status(input int tag);
import "DPI-C" function int ajk_osd_dpi_corr_beats();
import "DPI-C" function longint unsigned ajk_osd_dpi_corr_beat(input int beat);
import "DPI-C" function int ajk_osd_dpi_bypassed();
import "DPI-C" function int ajk_osd_dpi_rank();
import "DPI-C" function int ajk_osd_dpi_nonpivots();
// Column of the order position, and whether it is a pivot
import "DPI-C" function int ajk_osd_dpi_order(input int position);
import "DPI-C" function int ajk_osd_dpi_is_pivot(input int column);

`endif
