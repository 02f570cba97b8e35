// Shared widths, limits, register map and field positions of the post-processor.

// Every module includes all of these and uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// CAPACITY (full size, the top-level parameters default to these)
localparam integer AJK_OSD_MAX_ROWS       = 144;
localparam integer AJK_OSD_MAX_COLS       = 288;
localparam integer AJK_OSD_MAX_SINGLES    = 128;  // K
localparam integer AJK_OSD_MAX_LAMBDA     = 16;   // λ
localparam integer AJK_OSD_MAX_BLOCK_ROWS = 4;
localparam integer AJK_OSD_MAX_BLOCK_COLS = 8;
localparam integer AJK_OSD_MAX_LIFT       = 12;
localparam integer AJK_OSD_MAX_SLOTS      = 8;
localparam integer AJK_OSD_MAX_COL_WEIGHT = 4;    // entries of a block column's check list
localparam integer AJK_OSD_MAX_BLOCK_MONO = 3;
localparam integer AJK_OSD_FIFO_DEPTH     = 4;    // syndrome packets
localparam integer AJK_OSD_BANKS          = 2;    // order banks
localparam integer AJK_OSD_SOFT_LANES     = 4;    // soft columns a beat

// INDEX WIDTHS (fixed, also in reduced builds)
localparam integer AJK_OSD_ROW_W        = 2;  // block row
localparam integer AJK_OSD_BCOL_W       = 3;  // block column
localparam integer AJK_OSD_LIFT_W       = 4;
localparam integer AJK_OSD_ROWS_W       = 8;  // check count or check index
localparam integer AJK_OSD_COLS_W       = 9;  // column count or column index
localparam integer AJK_OSD_RANK_W       = 8;
localparam integer AJK_OSD_SINGLES_W    = 8;  // K, 0 to 128
localparam integer AJK_OSD_LAMBDA_W     = 5;  // λ, 0 to 16
localparam integer AJK_OSD_INDEX_W      = 8;  // candidate index, at most 128 + 120
localparam integer AJK_OSD_COST_W       = 8;  // COST register, per column
localparam integer AJK_OSD_SUM_W        = 16; // candidate cost, at most 146 columns of 255
localparam integer AJK_OSD_RESID_W      = 9;
localparam integer AJK_OSD_FIFO_CNT_W   = 3;  // 0 to 4 packets
localparam integer AJK_OSD_SOFT_W       = 12; // soft value, signed
localparam integer AJK_OSD_SOFT_FIELD_W = 16;

// JOBS
localparam integer AJK_OSD_TAG_W        = 8;
localparam integer AJK_OSD_BEAT_W       = 64;
localparam integer AJK_OSD_SYND_BEATS   = 3;   // 144 rows
localparam integer AJK_OSD_CORR_BEATS   = 5;   // 288 columns
localparam integer AJK_OSD_SOFT_BEATS   = 72;  // 288 columns, four a beat
localparam integer AJK_OSD_SBEAT_W      = 2;   // syndrome beat count
localparam integer AJK_OSD_FBEAT_W      = 7;   // soft beat count
localparam integer AJK_OSD_CBEAT_W      = 3;   // correction beat count

// PACKET ERROR CODES (two bits, as the streams report them)
localparam [1:0] AJK_OSD_PKT_OK         = 2'd0;
localparam [1:0] AJK_OSD_PKT_SHORT      = 2'd1;
localparam [1:0] AJK_OSD_PKT_LONG       = 2'd2;

// RESULT ERROR CODES
localparam integer AJK_OSD_ERR_W           = 3;
localparam [2:0] AJK_OSD_JOB_OK            = 3'd0;
localparam [2:0] AJK_OSD_JOB_SYND_SHORT    = 3'd1;
localparam [2:0] AJK_OSD_JOB_SYND_LONG     = 3'd2;
localparam [2:0] AJK_OSD_JOB_SOFT_SHORT    = 3'd3;
localparam [2:0] AJK_OSD_JOB_SOFT_LONG     = 3'd4;
localparam [2:0] AJK_OSD_JOB_UNPAIRED_SYND = 3'd5;
localparam [2:0] AJK_OSD_JOB_UNPAIRED_SOFT = 3'd6;

// COMMIT ERROR CODES
localparam [3:0] AJK_OSD_CERR_NONE       = 4'd0;
localparam [3:0] AJK_OSD_CERR_LIFT       = 4'd1;
localparam [3:0] AJK_OSD_CERR_SHAPE      = 4'd2;
localparam [3:0] AJK_OSD_CERR_SIZE       = 4'd3;
localparam [3:0] AJK_OSD_CERR_SLOT       = 4'd4;
localparam [3:0] AJK_OSD_CERR_DUPLICATE  = 4'd5;
localparam [3:0] AJK_OSD_CERR_BLOCK_MONO = 4'd6;
localparam [3:0] AJK_OSD_CERR_COL_WEIGHT = 4'd7;
localparam [3:0] AJK_OSD_CERR_SEARCH     = 4'd8;

// OUT COMMANDS (seq to out)
localparam [1:0] AJK_OSD_CMD_DECODE     = 2'd0;  // result from the sweep's choice
localparam [1:0] AJK_OSD_CMD_BYPASS     = 2'd1;  // result is the hard decision x̂
localparam [1:0] AJK_OSD_CMD_ERROR      = 2'd2;  // error result, no correction

// REGISTER MAP (byte addresses)
localparam integer AJK_OSD_ADDR_W         = 12;
localparam [11:0] AJK_OSD_REG_ID          = 12'h000;
localparam [11:0] AJK_OSD_REG_CTRL        = 12'h004;
localparam [11:0] AJK_OSD_REG_STATUS      = 12'h008;
localparam [11:0] AJK_OSD_REG_GEOMETRY    = 12'h00C;  // as in the decoder
localparam [11:0] AJK_OSD_REG_CAPACITY    = 12'h018;
localparam [11:0] AJK_OSD_REG_ROW_BASE    = 12'h020;  // four, stride 4, as in the decoder
localparam [11:0] AJK_OSD_REG_SLOT_BASE   = 12'h100;  // row * 0x20 + slot * 4, as in the decoder
localparam [11:0] AJK_OSD_REG_MODE        = 12'h300;
localparam [11:0] AJK_OSD_REG_SEARCH      = 12'h304;
localparam [11:0] AJK_OSD_REG_COST_BASE   = 12'h320;  // eight, stride 4
localparam [11:0] AJK_OSD_REG_SYND_COUNT  = 12'h380;
localparam [11:0] AJK_OSD_REG_SOFT_COUNT  = 12'h384;
localparam [11:0] AJK_OSD_REG_RES_COUNT   = 12'h388;
localparam [11:0] AJK_OSD_REG_BYP_COUNT   = 12'h38C;

localparam [15:0] AJK_OSD_ID_MAGIC        = 16'hA6D5;

// ID fields
localparam integer AJK_OSD_ID_MAGIC_LSB   = 16;

// CAPACITY fields
localparam integer AJK_OSD_CAP_ROWS_LSB    = 0;   // 8 bits
localparam integer AJK_OSD_CAP_SINGLES_LSB = 8;   // 8 bits
localparam integer AJK_OSD_CAP_COLS_LSB    = 16;  // 9 bits
localparam integer AJK_OSD_CAP_LAMBDA_LSB  = 25;  // 5 bits

// CTRL fields
localparam integer AJK_OSD_CTRL_ENABLE     = 0;
localparam integer AJK_OSD_CTRL_FLUSH      = 1;

// STATUS fields
localparam integer AJK_OSD_STAT_ENABLED    = 0;
localparam integer AJK_OSD_STAT_IDLE       = 1;
localparam integer AJK_OSD_STAT_BUSY       = 2;
localparam integer AJK_OSD_STAT_COMMITTING = 3;
localparam integer AJK_OSD_STAT_ERR_LSB    = 4;

// GEOMETRY, ROW and SLOT fields (as in the decoder)
localparam integer AJK_OSD_GEO_L_LSB      = 0;
localparam integer AJK_OSD_GEO_M_LSB      = 4;
localparam integer AJK_OSD_GEO_ROWS_LSB   = 8;
localparam integer AJK_OSD_GEO_COLS_LSB   = 12;
localparam integer AJK_OSD_SLOT_BCOL_LSB  = 0;
localparam integer AJK_OSD_SLOT_XEXP_LSB  = 4;
localparam integer AJK_OSD_SLOT_YEXP_LSB  = 8;

// MODE and SEARCH fields
localparam integer AJK_OSD_MODE_FORCE      = 0;
localparam integer AJK_OSD_SEARCH_K_LSB    = 0;   // 8 bits
localparam integer AJK_OSD_SEARCH_L_LSB    = 8;   // 5 bits

// RESULT STATUS BEAT fields
localparam integer AJK_OSD_RES_TAG_LSB    = 0;   // 8 bits
localparam integer AJK_OSD_RES_SOLVED     = 8;
localparam integer AJK_OSD_RES_OSD        = 9;
localparam integer AJK_OSD_RES_ERR_LSB    = 10;  // 3 bits
localparam integer AJK_OSD_RES_RANK_LSB   = 16;  // 8 bits
localparam integer AJK_OSD_RES_RESID_LSB  = 24;  // 9 bits
localparam integer AJK_OSD_RES_INDEX_LSB  = 40;  // 8 bits
localparam integer AJK_OSD_RES_COST_LSB   = 48;  // 16 bits

/* verilator lint_on UNUSEDPARAM */
