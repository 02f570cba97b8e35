#ifndef AJK_OSD_REGS_H
#define AJK_OSD_REGS_H

/* GEOMETRY, ROW and SLOT share their offsets and fields with the decoder (ajk_regs.h), so one
   code image can be written to both blocks. */
#define AJK_OSD_REG_ID            0x000u
#define AJK_OSD_REG_CTRL          0x004u
#define AJK_OSD_REG_STATUS        0x008u
#define AJK_OSD_REG_GEOMETRY      0x00Cu
#define AJK_OSD_REG_CAPACITY      0x018u
#define AJK_OSD_REG_ROW(r)        (0x020u + 4u * (r))
#define AJK_OSD_REG_SLOT(r, k)    (0x100u + 0x20u * (r) + 4u * (k))
#define AJK_OSD_REG_MODE          0x300u
#define AJK_OSD_REG_SEARCH        0x304u
#define AJK_OSD_REG_COST(c)       (0x320u + 4u * (c))
#define AJK_OSD_REG_SYND_COUNT    0x380u
#define AJK_OSD_REG_SOFT_COUNT    0x384u
#define AJK_OSD_REG_RES_COUNT     0x388u
#define AJK_OSD_REG_BYP_COUNT     0x38Cu

/* ID and CAPACITY */
#define AJK_OSD_ID_MAGIC(v)       (((v) >> 16) & 0xFFFFu)
#define AJK_OSD_ID_MAGIC_VALUE    0xA6D5u
#define AJK_OSD_CAP_ROWS(v)       ((v) & 0xFFu)
#define AJK_OSD_CAP_SINGLES(v)    (((v) >> 8) & 0xFFu)
#define AJK_OSD_CAP_COLS(v)       (((v) >> 16) & 0x1FFu)
#define AJK_OSD_CAP_LAMBDA(v)     (((v) >> 25) & 0x1Fu)

/* CTRL and STATUS */
#define AJK_OSD_CTRL_ENABLE       (1u << 0)
#define AJK_OSD_CTRL_FLUSH        (1u << 1)
#define AJK_OSD_STATUS_ENABLED    (1u << 0)
#define AJK_OSD_STATUS_IDLE       (1u << 1)
#define AJK_OSD_STATUS_BUSY       (1u << 2)
#define AJK_OSD_STATUS_COMMITTING (1u << 3)
#define AJK_OSD_STATUS_ERROR(v)   (((v) >> 4) & 0xFu)

/* GEOMETRY, ROW and SLOT */
#define AJK_OSD_GEOMETRY(l, m, rows, cols) \
    (((l) & 0xFu) | (((m) & 0xFu) << 4) | (((rows) & 0x7u) << 8) | (((cols) & 0xFu) << 12))
#define AJK_OSD_ROW(d)            ((d) & 0xFu)
#define AJK_OSD_SLOT(bcol, xexp, yexp) \
    (((bcol) & 0x7u) | (((xexp) & 0xFu) << 4) | (((yexp) & 0xFu) << 8))

/* MODE, SEARCH and COST */
#define AJK_OSD_MODE_FORCE        (1u << 0)
#define AJK_OSD_SEARCH(k, lambda) (((k) & 0xFFu) | (((lambda) & 0x1Fu) << 8))
#define AJK_OSD_COST(c)           ((c) & 0xFFu)

/* Commit error codes */
enum ajk_osd_commit_error {
    AJK_OSD_CERR_NONE = 0,
    AJK_OSD_CERR_LIFT = 1,
    AJK_OSD_CERR_SHAPE = 2,
    AJK_OSD_CERR_SIZE = 3,
    AJK_OSD_CERR_SLOT = 4,
    AJK_OSD_CERR_DUPLICATE = 5,
    AJK_OSD_CERR_BLOCK_MONO = 6,
    AJK_OSD_CERR_COL_WEIGHT = 7,
    AJK_OSD_CERR_SEARCH = 8
};

/* Result status beat (64 bits) */
#define AJK_OSD_RES_TAG(v)        ((unsigned)((v) & 0xFFu))
#define AJK_OSD_RES_SOLVED(v)     ((unsigned)(((v) >> 8) & 1u))
#define AJK_OSD_RES_OSD(v)        ((unsigned)(((v) >> 9) & 1u))
#define AJK_OSD_RES_ERROR(v)      ((unsigned)(((v) >> 10) & 7u))
#define AJK_OSD_RES_RANK(v)       ((unsigned)(((v) >> 16) & 0xFFu))
#define AJK_OSD_RES_RESIDUAL(v)   ((unsigned)(((v) >> 24) & 0x1FFu))
#define AJK_OSD_RES_INDEX(v)      ((unsigned)(((v) >> 40) & 0xFFu))
#define AJK_OSD_RES_COST(v)       ((unsigned)(((v) >> 48) & 0xFFFFu))

/* Result error codes */
enum ajk_osd_job_error {
    AJK_OSD_JOB_OK = 0,
    AJK_OSD_JOB_SYND_SHORT = 1,
    AJK_OSD_JOB_SYND_LONG = 2,
    AJK_OSD_JOB_SOFT_SHORT = 3,
    AJK_OSD_JOB_SOFT_LONG = 4,
    AJK_OSD_JOB_UNPAIRED_SYND = 5,
    AJK_OSD_JOB_UNPAIRED_SOFT = 6
};

#endif
