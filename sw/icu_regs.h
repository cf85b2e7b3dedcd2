#ifndef ICU_REGS_H
#define ICU_REGS_H

#include <stdint.h>

/* register offsets */
#define ICU_REG_ID             0x000u
#define ICU_REG_VERSION        0x004u
#define ICU_REG_BUILD          0x008u
#define ICU_REG_CTRL           0x010u
#define ICU_REG_STATUS         0x014u
#define ICU_REG_INT_STATUS     0x018u
#define ICU_REG_INT_ENABLE     0x01Cu
#define ICU_REG_DQ_BASE        0x020u
#define ICU_REG_DQ_SIZE        0x024u
#define ICU_REG_DQ_HEAD        0x028u
#define ICU_REG_DQ_TAIL        0x02Cu
#define ICU_REG_CQ_BASE        0x030u
#define ICU_REG_CQ_SIZE        0x034u
#define ICU_REG_CQ_HEAD        0x038u
#define ICU_REG_CQ_TAIL        0x03Cu
#define ICU_REG_OUT_BASE       0x040u
#define ICU_REG_OUT_SIZE       0x044u
#define ICU_REG_OUT_WPTR       0x048u
#define ICU_REG_OUT_RPTR       0x04Cu
#define ICU_REG_CNT_ECC_CORR   0x050u
#define ICU_REG_CNT_ECC_UNCORR 0x054u
#define ICU_REG_CNT_RD_ERR     0x058u
#define ICU_REG_CNT_WR_ERR     0x05Cu
#define ICU_REG_CNT_LOSSLESS   0x060u
#define ICU_REG_CNT_DONE       0x064u
#define ICU_REG_CNT_FAILED     0x068u

/* identity */
#define ICU_ID_VALUE      0x49435531u
#define ICU_VERSION_VALUE 0x00010000u

/* BUILD */
#define ICU_BUILD_LANES(v)       ((v) & 0xFu)
#define ICU_BUILD_SPC(v)         (((v) >> 4) & 0xFu)
#define ICU_BUILD_SAMPLE_BITS(v) (((v) >> 8) & 0x1Fu)
#define ICU_BUILD_MAX_COLUMNS(v) (((v) >> 16) & 0xFFFu)

/* CTRL */
#define ICU_CTRL_ENABLE (1u << 0)
#define ICU_CTRL_ABORT  (1u << 1)

/* STATUS */
#define ICU_STATUS_BUSY        (1u << 0)
#define ICU_STATUS_HALTED      (1u << 1)
#define ICU_STATUS_ABORTING    (1u << 2)
#define ICU_STATUS_HALT_CODE(v) (((v) >> 8) & 0xFu)

/* halt codes */
#define ICU_HALT_NONE         0u
#define ICU_HALT_FETCH_ERROR  1u
#define ICU_HALT_RECORD_ERROR 2u
#define ICU_HALT_ABORTED      3u

/* ring registers */
#define ICU_RING_INDEX_MASK 0x0000FFFFu
#define ICU_RING_ADDR_MASK  0xFFFFFFF0u

/* a DQ_TAIL write is ignored unless its whole word is below DQ_SIZE */
#define ICU_DQ_TAIL_TAKEN(data, size) ((uint32_t)(data) < (uint32_t)(size))

/* consumed descriptors whose record write has not started */
#define ICU_OPEN_JOBS_MAX 8u

/* INT_STATUS and INT_ENABLE */
#define ICU_INT_DONE       (1u << 0)
#define ICU_INT_HALT       (1u << 1)
#define ICU_INT_SEG_FAIL   (1u << 2)
#define ICU_INT_LOSSLESS   (1u << 3)
#define ICU_INT_ECC_UNCORR (1u << 4)
#define ICU_INT_ECC_CORR   (1u << 5)

/* descriptor, 32 bytes */
#define ICU_DESC_BYTES 32u
#define ICU_JOB_ENCODE 0u
#define ICU_JOB_DECODE 1u
#define ICU_DESC_TYPE(t)        ((uint32_t)(t) & 0x3u)
#define ICU_DESC_FILTER_97      (1u << 2)
#define ICU_DESC_LEVELS(l)      (((uint32_t)(l) & 0x7u) << 3)
#define ICU_DESC_BITS16         (1u << 6)
#define ICU_DESC_DECODE_BACK    (1u << 7)
#define ICU_DESC_IRQ            (1u << 8)
#define ICU_DESC_COMPLETE       (1u << 9)
#define ICU_DESC_TAG(t)         (((uint32_t)(t) & 0xFFFFu) << 16)
#define ICU_DESC_WIDTH(w)       ((uint32_t)(w) & 0xFFFu)
#define ICU_DESC_BAND(b)        (((uint32_t)(b) & 0xFFFFu) << 16)
#define ICU_DESC_FINAL_PLANE(f) ((uint32_t)(f) & 0x1Fu)

struct icu_encode_desc {
  uint32_t control;     /* type, filter, levels, bits16, decode-back, irq, tag */
  uint32_t geometry;    /* width, band */
  uint32_t src_addr;
  uint32_t src_stride;
  uint32_t budget;      /* bytes, 0 = none */
  uint32_t final_plane;
  uint32_t reserved[2];
};

struct icu_decode_desc {
  uint32_t control;     /* type, irq, complete-stream, tag */
  uint32_t reserved0;
  uint32_t stream_addr;
  uint32_t stream_length;
  uint32_t dst_addr;
  uint32_t dst_stride;
  uint32_t reserved1[2];
};

/* completion record, 32 bytes */
#define ICU_REC_BYTES 32u
#define ICU_REC_TAG(w0)         ((w0) & 0xFFFFu)
#define ICU_REC_STATUS(w0)      (((w0) >> 16) & 0xFFu)
#define ICU_REC_DECODE_JOB      (1u << 24)
#define ICU_REC_CUT             (1u << 25)
#define ICU_REC_LOSSLESS        (1u << 26)
#define ICU_REC_DECODE_BACK     (1u << 27)
#define ICU_REC_N_TOP(w3)       ((w3) & 0x1Fu)
#define ICU_REC_LAST_PLANE(w3)  (((w3) >> 8) & 0x1Fu)
#define ICU_REC_CUT_SUB(w3)     (((w3) >> 16) & 0x7u)
#define ICU_REC_SSE_HIGH(w7)    ((w7) & 0xFFFFu)
#define ICU_REC_CORRECTED(w7)   (((w7) >> 16) & 0xFFFFu)
#define ICU_CUT_IN_FIELDS 4u
#define ICU_CUT_NONE      7u

struct icu_record {
  uint32_t control;     /* tag, status, flags */
  uint32_t stream_offset;
  uint32_t stream_length;
  uint32_t planes;      /* n_top, last plane, cut sub-stream */
  uint32_t crc;
  uint32_t max_error;
  uint32_t sse_low;
  uint32_t sse_high;    /* sse[47:32], corrected-error count */
};

/* record status codes */
#define ICU_ST_OK                 0x00u
#define ICU_ST_TRUNCATED          0x01u
#define ICU_ST_DESC_ERROR         0x10u
#define ICU_ST_READ_ERROR         0x11u
#define ICU_ST_WRITE_ERROR        0x12u
#define ICU_ST_HEADER_ERROR       0x13u
#define ICU_ST_STREAM_ERROR       0x14u
#define ICU_ST_ECC_ERROR          0x15u
#define ICU_ST_ABORTED            0x16u
#define ICU_ST_LOSSLESS_FAULT     0x20u
#define ICU_ST_CHECK_READ_ERROR   0x21u
#define ICU_ST_CHECK_ECC_ERROR    0x22u
#define ICU_ST_CHECK_STREAM_ERROR 0x23u

/* stream header */
#define ICU_HDR_BYTES   16u
#define ICU_HDR_SYNC    0x5A1Cu
#define ICU_HDR_VERSION 2u
#define ICU_CRC_BYTES   4u
#define ICU_MIN_BUDGET  20u

#endif
