// Shared widths, limits, register map and field positions of Ajka-GBP.

// Every module includes all of these and uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// CAPACITY
localparam integer AJK_MAX_BLOCK_ROWS = 4;
localparam integer AJK_MAX_BLOCK_COLS = 8;
localparam integer AJK_MAX_LIFT       = 12;
localparam integer AJK_MAX_COLUMNS    = 288;
localparam integer AJK_MAX_ROWS       = 144;
localparam integer AJK_MAX_SLOTS      = 8;   // row weight
localparam integer AJK_MAX_COL_WEIGHT = 4;
localparam integer AJK_MAX_BLOCK_MONO = 3;
localparam integer AJK_MAX_TYPES      = 16;
localparam integer AJK_POST_WORDS     = 8;
localparam integer AJK_CHECK_WORDS    = 4;
localparam integer AJK_EDGE_DEPTH     = 256;
localparam integer AJK_PREFIX_DEPTH   = 32;  // two words of eight slots, two sides
localparam integer AJK_MAX_ENGINES    = 4;   // largest supported CLU_ENGINES
localparam integer AJK_PASS_ENTRIES   = 16;  // edge entries of one pass, two words of eight slots
localparam integer AJK_MAX_CPASSES    = 16;  // cluster passes

// INDEX WIDTHS
localparam integer AJK_ROW_W       = 2;
localparam integer AJK_BCOL_W      = 3;
localparam integer AJK_SLOT_W      = 3;
localparam integer AJK_LIFT_W      = 4;
localparam integer AJK_TYPE_W      = 4;
localparam integer AJK_TYPE_CNT_W  = 5;
localparam integer AJK_CPASS_W     = 4;  // cluster pass index
localparam integer AJK_ENGINE_CNT_W = 3;
localparam integer AJK_PWORD_W     = 3;
localparam integer AJK_CWORD_W     = 2;
localparam integer AJK_ENTRY_W     = 8;
localparam integer AJK_ROT_W       = 4;  // lane rotation within a group
localparam integer AJK_GROT_W      = 7;  // group rotation, in lanes (a multiple of m)
localparam integer AJK_LANE_CNT_W  = 7;
localparam integer AJK_COLS_W      = 9;
localparam integer AJK_ROWS_W      = 8;
localparam integer AJK_RESID_W     = 9;

// ARITHMETIC
localparam integer AJK_LLR_W       = 10;
localparam integer AJK_LLR_MAX     = 511;
localparam integer AJK_POST_W      = 17;
localparam integer AJK_DELTA_W     = 13; // sum of up to eight weighted planes, or a layered difference of two
localparam integer AJK_WEIGHT_W    = 6;  // signed, four fraction bits
localparam integer AJK_WEIGHT_FRAC = 4;
localparam integer AJK_WEIGHT_ONE  = 16;
localparam integer AJK_ALPHA_W     = 4;  // unsigned, four fraction bits
localparam integer AJK_ALPHA_FRAC  = 4;
localparam integer AJK_CORR_LEN    = 22; // ln(1 + e^-x) table length
localparam integer AJK_SOFT_POST_W = 12;
localparam integer AJK_OSC_W       = 4;
localparam integer AJK_SOFT_COL_W  = 16;

// JOBS
localparam integer AJK_TAG_W       = 8;
localparam integer AJK_ITER_W      = 8;
localparam integer AJK_BEAT_W      = 64;
localparam integer AJK_SYND_BEATS  = 3;  // 144 rows
localparam integer AJK_CORR_BEATS  = 5;  // 288 columns
localparam integer AJK_SOFT_BEATS  = 72; // 288 columns, four a beat

// RESULT ERROR CODES
localparam [1:0] AJK_JOB_OK         = 2'd0;
localparam [1:0] AJK_JOB_SHORT      = 2'd1;
localparam [1:0] AJK_JOB_LONG       = 2'd2;

// COMMIT ERROR CODES
localparam [3:0] AJK_ERR_NONE       = 4'd0;
localparam [3:0] AJK_ERR_LIFT       = 4'd1;
localparam [3:0] AJK_ERR_SHAPE      = 4'd2;
localparam [3:0] AJK_ERR_SIZE       = 4'd3;
localparam [3:0] AJK_ERR_SLOT       = 4'd4;
localparam [3:0] AJK_ERR_DUPLICATE  = 4'd5;
localparam [3:0] AJK_ERR_BLOCK_MONO = 4'd6;
localparam [3:0] AJK_ERR_COL_WEIGHT = 4'd7;
localparam [3:0] AJK_ERR_STORAGE    = 4'd8;
localparam [3:0] AJK_ERR_TYPE_COUNT = 4'd9;
localparam [3:0] AJK_ERR_TYPE_SLOTS = 4'd10;
localparam [3:0] AJK_ERR_TYPE_SHARE = 4'd11;
localparam [3:0] AJK_ERR_TYPE_REPEAT = 4'd12;

// REGISTER MAP (byte addresses)
localparam integer AJK_ADDR_W      = 12;
localparam [11:0] AJK_REG_ID       = 12'h000;
localparam [11:0] AJK_REG_CTRL     = 12'h004;
localparam [11:0] AJK_REG_STATUS   = 12'h008;
localparam [11:0] AJK_REG_GEOMETRY = 12'h00C;
localparam [11:0] AJK_REG_DECODE   = 12'h010;
localparam [11:0] AJK_REG_TYPES    = 12'h014;
localparam [11:0] AJK_REG_ROW_BASE = 12'h020; // four, stride 4
localparam [11:0] AJK_REG_PRIOR_BASE = 12'h040; // eight, stride 4
localparam [11:0] AJK_REG_SLOT_BASE  = 12'h100; // row * 0x20 + slot * 4
localparam [11:0] AJK_REG_TYPE_BASE  = 12'h200; // type * 8: slots, then weights

localparam [15:0] AJK_ID_MAGIC     = 16'hA6B9;

// ID fields
localparam integer AJK_ID_LANES_LSB   = 0;
localparam integer AJK_ID_CLUSTER     = 8;
localparam integer AJK_ID_SOFT        = 9;
localparam integer AJK_ID_ENGINES_LSB = 10;  // 3 bits, 0 without the cluster engine
localparam integer AJK_ID_MAGIC_LSB   = 16;

// CTRL fields
localparam integer AJK_CTRL_ENABLE    = 0;
localparam integer AJK_CTRL_ABORT     = 1;
localparam integer AJK_CTRL_ATAG_LSB  = 8;

// STATUS fields
localparam integer AJK_STAT_ENABLED   = 0;
localparam integer AJK_STAT_IDLE      = 1;
localparam integer AJK_STAT_BUSY      = 2;
localparam integer AJK_STAT_COMMITTING = 3;
localparam integer AJK_STAT_ERR_LSB   = 4;
localparam integer AJK_STAT_DRAINED   = 8;

// GEOMETRY fields
localparam integer AJK_GEO_L_LSB      = 0;
localparam integer AJK_GEO_M_LSB      = 4;
localparam integer AJK_GEO_ROWS_LSB   = 8;
localparam integer AJK_GEO_COLS_LSB   = 12;

// DECODE fields
localparam integer AJK_DEC_CAP_LSB    = 0;
localparam integer AJK_DEC_ALPHA_LSB  = 8;
localparam integer AJK_DEC_LAYERED    = 16;

// SLOT fields
localparam integer AJK_SLOT_BCOL_LSB  = 0;
localparam integer AJK_SLOT_XEXP_LSB  = 4;
localparam integer AJK_SLOT_YEXP_LSB  = 8;

// TYPE fields
localparam integer AJK_TYPE_ROW1_LSB  = 0;
localparam integer AJK_TYPE_ROW2_LSB  = 2;
localparam integer AJK_TYPE_S1A_LSB   = 4;
localparam integer AJK_TYPE_S1B_LSB   = 8;
localparam integer AJK_TYPE_S2A_LSB   = 12;
localparam integer AJK_TYPE_S2B_LSB   = 16;
localparam integer AJK_TYPE_WREM_LSB  = 0;
localparam integer AJK_TYPE_WPAIR_LSB = 8;

// RESULT STATUS BEAT fields
localparam integer AJK_RES_TAG_LSB    = 0;
localparam integer AJK_RES_CONVERGED  = 8;
localparam integer AJK_RES_ABORTED    = 9;
localparam integer AJK_RES_ERR_LSB    = 10;
localparam integer AJK_RES_ITER_LSB   = 16;
localparam integer AJK_RES_RESID_LSB  = 24;

// READ BEAT TAG (seq to msg, delayed by msg, read by cnu and clu)
localparam [1:0] AJK_KIND_PLAIN    = 2'd0;
localparam [1:0] AJK_KIND_COLLECT  = 2'd1;
localparam [1:0] AJK_KIND_EMIT     = 2'd2;

localparam integer AJK_TAG_KIND_LSB  = 0;   // 2 bits
localparam integer AJK_TAG_SIDE      = 2;   // 0 row1 (c1), 1 row2 (c2)
localparam integer AJK_TAG_SLOT_LSB  = 3;   // 3 bits
localparam integer AJK_TAG_WORD      = 6;   // check word within the row
localparam integer AJK_TAG_CPASS_LSB = 7;   // 4 bits, cluster pass (0 on plain beats)
localparam integer AJK_TAG_FIRST     = 11;  // first beat of the word
localparam integer AJK_TAG_LAST      = 12;  // last beat of the word
localparam integer AJK_TAG_PASS_LAST = 13;  // last beat of the pass
localparam integer AJK_TAG_ENTRY_LSB = 14;  // 8 bits
localparam integer AJK_TAG_PWORD_LSB = 22;  // 3 bits
localparam integer AJK_TAG_GROT_LSB  = 25;  // 7 bits
localparam integer AJK_TAG_LROT_LSB  = 32;  // 4 bits
localparam integer AJK_BEAT_TAG_W    = 36;

// FIXED LATENCIES (cycles)
localparam integer AJK_MSG_RD_LAT    = 2;   // read beat to msg beat
localparam integer AJK_CLU_EMIT_GAP  = 4;   // last collect beat to first emit beat of one cluster pass

/* verilator lint_on UNUSEDPARAM */
