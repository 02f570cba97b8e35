#ifndef AJK_REGS_H
#define AJK_REGS_H

#define AJK_REG_ID              0x000u
#define AJK_REG_CTRL            0x004u
#define AJK_REG_STATUS          0x008u
#define AJK_REG_GEOMETRY        0x00Cu
#define AJK_REG_DECODE          0x010u
#define AJK_REG_TYPES           0x014u
#define AJK_REG_ROW(r)          (0x020u + 4u * (r))
#define AJK_REG_PRIOR(c)        (0x040u + 4u * (c))
#define AJK_REG_SLOT(r, k)      (0x100u + 0x20u * (r) + 4u * (k))
#define AJK_REG_TYPE(t)         (0x200u + 8u * (t))
#define AJK_REG_WEIGHT(t)       (0x204u + 8u * (t))

/* ID */
#define AJK_ID_LANES(v)         ((v) & 0xFFu)
#define AJK_ID_CLUSTER          (1u << 8)
#define AJK_ID_SOFT             (1u << 9)
#define AJK_ID_ENGINES(v)       (((v) >> 10) & 0x7u)
#define AJK_ID_MAGIC(v)         (((v) >> 16) & 0xFFFFu)
#define AJK_ID_MAGIC_VALUE      0xA6B9u

/* CTRL */
#define AJK_CTRL_ENABLE         (1u << 0)
#define AJK_CTRL_ABORT          (1u << 1)
#define AJK_CTRL_ABORT_TAG(t)   (((t) & 0xFFu) << 8)

/* STATUS */
#define AJK_STATUS_ENABLED      (1u << 0)
#define AJK_STATUS_IDLE         (1u << 1)
#define AJK_STATUS_BUSY         (1u << 2)
#define AJK_STATUS_COMMITTING   (1u << 3)
#define AJK_STATUS_ERROR(v)     (((v) >> 4) & 0xFu)
#define AJK_STATUS_DRAINED      (1u << 8)

/* GEOMETRY */
#define AJK_GEOMETRY(l, m, rows, cols) \
    (((l) & 0xFu) | (((m) & 0xFu) << 4) | (((rows) & 0x7u) << 8) | (((cols) & 0xFu) << 12))

/* DECODE */
#define AJK_DECODE(cap, alpha, layered) \
    (((cap) & 0xFFu) | (((alpha) & 0xFu) << 8) | ((layered) ? (1u << 16) : 0u))

/* ROW and PRIOR */
#define AJK_ROW(d)              ((d) & 0xFu)
#define AJK_PRIOR(llr)          ((unsigned)(llr) & 0x3FFu)

/* SLOT */
#define AJK_SLOT(bcol, xexp, yexp) \
    (((bcol) & 0x7u) | (((xexp) & 0xFu) << 4) | (((yexp) & 0xFu) << 8))

/* TYPE and WEIGHT */
#define AJK_TYPE(row1, row2, s1a, s1b, s2a, s2b) \
    (((row1) & 0x3u) | (((row2) & 0x3u) << 2) | (((s1a) & 0x7u) << 4) | (((s1b) & 0x7u) << 8) | \
     (((s2a) & 0x7u) << 12) | (((s2b) & 0x7u) << 16))
#define AJK_WEIGHT(w_rem, w_pair) (((unsigned)(w_rem) & 0x3Fu) | (((unsigned)(w_pair) & 0x3Fu) << 8))

/* Commit error codes */
enum ajk_commit_error {
    AJK_ERR_NONE = 0,
    AJK_ERR_LIFT = 1,
    AJK_ERR_SHAPE = 2,
    AJK_ERR_SIZE = 3,
    AJK_ERR_SLOT = 4,
    AJK_ERR_DUPLICATE = 5,
    AJK_ERR_BLOCK_MONO = 6,
    AJK_ERR_COL_WEIGHT = 7,
    AJK_ERR_STORAGE = 8,
    AJK_ERR_TYPE_COUNT = 9,
    AJK_ERR_TYPE_SLOTS = 10,
    AJK_ERR_TYPE_SHARE = 11,
    AJK_ERR_TYPE_REPEAT = 12
};

/* Result status beat */
#define AJK_RES_TAG(v)          ((unsigned)((v) & 0xFFu))
#define AJK_RES_CONVERGED(v)    ((unsigned)(((v) >> 8) & 1u))
#define AJK_RES_ABORTED(v)      ((unsigned)(((v) >> 9) & 1u))
#define AJK_RES_ERROR(v)        ((unsigned)(((v) >> 10) & 3u))
#define AJK_RES_ITERATIONS(v)   ((unsigned)(((v) >> 16) & 0xFFu))
#define AJK_RES_RESIDUAL(v)     ((unsigned)(((v) >> 24) & 0x1FFu))

/* Soft record, one 16-bit field a column, four to a beat */
#define AJK_SOFT_FIELD(beat, i) ((unsigned)(((beat) >> (16u * (i))) & 0xFFFFu))
#define AJK_SOFT_POST(f)        ((int)(((f) & 0xFFFu) ^ 0x800u) - 0x800)
#define AJK_SOFT_OSC(f)         ((unsigned)(((f) >> 12) & 0xFu))

#define AJK_JOB_OK              0u
#define AJK_JOB_SHORT           1u
#define AJK_JOB_LONG            2u

#endif
