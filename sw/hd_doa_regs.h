#ifndef HD_DOA_REGS_H
#define HD_DOA_REGS_H

#include <stdint.h>

/* global */
#define HD_ID                 0x000u
#define HD_BUILD              0x004u
#define HD_BUILD2             0x008u
#define HD_CTRL               0x010u
#define HD_STATUS             0x014u
#define HD_CREDIT             0x018u
#define HD_RANK_FRAC          0x01Cu
#define HD_RANK_FLOOR         0x020u
#define HD_WATCHDOG           0x024u
#define HD_RETRY              0x028u
#define HD_SKIP_LIMIT         0x02Cu
#define HD_PROG_ERROR         0x030u
#define HD_ADMIT_WINDOW       0x034u
#define HD_BANK_STATUS        0x040u
#define HD_CB_ADDR_LO         0x044u
#define HD_CB_ADDR_HI         0x048u
#define HD_CB_CMD             0x04Cu

/* self-test */
#define HD_ST_CTRL            0x060u
#define HD_ST_INTERVAL        0x064u
#define HD_ST_ADDR_LO         0x068u
#define HD_ST_ADDR_HI         0x06Cu
#define HD_ST_SHAPE           0x070u
#define HD_ST_SHAPE2          0x074u
#define HD_ST_CODEBOOK        0x078u
#define HD_ST_EXP_SIG         0x07Cu
#define HD_ST_LAST_SIG        0x080u
#define HD_ST_STATUS          0x084u
#define HD_ST_PASS            0x088u
#define HD_ST_MISMATCH        0x08Cu
#define HD_ST_SKIP            0x090u
#define HD_ST_OVERRUN         0x094u
#define HD_ST_MVDR            0x098u

#define HD_ID_BLOCK_CODE      0x4844u
#define HD_VERSION_MAJOR      1u
#define HD_VERSION_MINOR      0u
#define HD_ID_VALUE \
  ((HD_ID_BLOCK_CODE << 16) | (HD_VERSION_MAJOR << 8) | HD_VERSION_MINOR)
#define HD_ID_BLOCK(id)       (((id) >> 16) & 0xFFFFu)
#define HD_ID_MAJOR(id)       (((id) >> 8) & 0xFFu)
#define HD_ID_MINOR(id)       ((id) & 0xFFu)

#define HD_BUILD_NMAX(build)  ((build) & 0xFFu)
#define HD_BUILD_KBMAX(build) (((build) >> 8) & 0xFFu)
#define HD_BUILD_KMAX(build)  (((build) >> 16) & 0xFu)
#define HD_BUILD_BANKS(build) (((build) >> 20) & 0xFu)
#define HD_BUILD_SLOTS(build) (((build) >> 24) & 0xFu)
#define HD_BUILD_BUS256       (1u << 28)
#define HD_BUILD2_CODEWORDS(build2) ((build2) & 0xFFFFu)
#define HD_BUILD2_LMAX(build2) (((build2) >> 16) & 0xFFu)
#define HD_BUILD2_VMAX(build2) (((build2) >> 24) & 0xFFu)

#define HD_CTRL_ENABLE        (1u << 0)
#define HD_CTRL_ENG_RESET     (1u << 1)
#define HD_STATUS_IN_SERVICE  (1u << 0)
#define HD_STATUS_SAFE        (1u << 1)
#define HD_STATUS_RESET_BUSY  (1u << 2)
#define HD_STATUS_IDLE        (1u << 3)
#define HD_CREDIT_VALUE(credit, delay) (((credit) & 0xFu) | (((delay) & 0xFFFFu) << 16))
#define HD_CREDIT_RESET_LARGE 4u
#define HD_CREDIT_RESET_SMALL 5u
#define HD_ADMIT_WINDOW_VALUE(window, fill) (((window) & 0xFFFFu) | (((fill) & 0xFFFFu) << 16))
#define HD_ADMIT_WINDOW_RESET_LARGE 0x06E00834u
#define HD_ADMIT_WINDOW_RESET_SMALL 0x03B0FFFFu
#define HD_RANK_FLOOR_MASK    0x07FFFFFFu
#define HD_RANK_FLOOR_RESET   0x40u
#define HD_CB_CMD_BANK(bank)  ((bank) & 3u)
#define HD_CB_CMD_START       (1u << 31)
#define HD_CB_CMD_BUSY        (1u << 30)

#define HD_PROG_ERROR_RING(r) (1u << (r))
#define HD_PROG_ERROR_CB_CMD  (1u << 4)
#define HD_PROG_ERROR_ST      (1u << 5)
#define HD_PROG_ERROR_CAL     (1u << 6)

#define HD_ST_CTRL_ENABLE     (1u << 0)
#define HD_ST_CTRL_TRIGGER    (1u << 1)
#define HD_ST_CTRL_CANCEL     (1u << 2)
#define HD_ST_INTERVAL_RESET  450000u
#define HD_ST_SHAPE_VALUE(n, kb, k, s) \
  (((n) & 0xFFu) | (((kb) & 0xFFu) << 8) | (((k) & 0xFFu) << 16) | (((s) & 0xFFu) << 24))
#define HD_ST_SHAPE2_VALUE(l, v, bank, flags) \
  (((l) & 0xFFu) | (((v) & 0xFFu) << 8) | (((bank) & 0xFFu) << 16) | (((flags) & 0xFFu) << 24))
#define HD_ST_CODEBOOK_VALUE(cw_count, thr_frac) \
  (((cw_count) & 0xFFFFu) | (((thr_frac) & 0xFFFFu) << 16))
#define HD_ST_STATUS_PENDING  (1u << 0)
#define HD_ST_STATUS_BUSY     (1u << 1)
#define HD_ST_STATUS_OUTCOME(status) (((status) >> 2) & 3u)
#define HD_ST_STATUS_FAULT(status) (((status) >> 8) & 0xFFu)
#define HD_ST_OUTCOME_NONE    0u
#define HD_ST_OUTCOME_PASS    1u
#define HD_ST_OUTCOME_MISMATCH 2u
#define HD_ST_OUTCOME_SKIPPED 3u
#define HD_ST_MVDR_VALUE(load_frac, weights) \
  (((load_frac) & 0xFFFFu) | ((weights) ? (1u << 31) : 0u))

#define HD_BANK_INVALID       0u
#define HD_BANK_LOADING       1u
#define HD_BANK_VALID         2u
#define HD_BANK_STATE(status, bank) (((status) >> (2u * (bank))) & 3u)

/* streams */
#define HD_STREAM(s)          (0x100u + 0x10u * (s))
#define HD_STREAM_DATA_ID(s)  (HD_STREAM(s) + 0x0u)
#define HD_STREAM_CTRL(s)     (HD_STREAM(s) + 0x4u)
#define HD_STREAM_STATUS(s)   (HD_STREAM(s) + 0x8u)
#define HD_STREAM_DESC(r)     (r)
#define HD_STREAM_SNAP(r)     (4u + (r))
#define HD_STREAM_CODEBOOK    8u
#define HD_STREAM_SELF_TEST   9u
#define HD_STREAM_CTRL_WINDOW(window) ((window) & 0xFFu)
#define HD_STREAM_CTRL_CNT_EN (1u << 8)
#define HD_STREAM_CTRL_RESYNC (1u << 31)
#define HD_STREAM_STATUS_REF(status) ((status) & 0xFFFFu)
#define HD_STREAM_STATUS_SKIP(status) (((status) >> 16) & 0xFFu)
#define HD_STREAM_STATUS_REF_VALID (1u << 24)

/* rings */
#define HD_RING(r)            (0x200u + 0x40u * (r))
#define HD_RING_CTRL(r)       (HD_RING(r) + 0x00u)
#define HD_DESC_BASE_LO(r)    (HD_RING(r) + 0x04u)
#define HD_DESC_BASE_HI(r)    (HD_RING(r) + 0x08u)
#define HD_RING_SIZE(r)       (HD_RING(r) + 0x0Cu)
#define HD_DESC_PROD(r)       (HD_RING(r) + 0x10u)
#define HD_DESC_CONS(r)       (HD_RING(r) + 0x14u)
#define HD_CPL_BASE_LO(r)     (HD_RING(r) + 0x18u)
#define HD_CPL_BASE_HI(r)     (HD_RING(r) + 0x1Cu)
#define HD_CPL_HOST_CONS(r)   (HD_RING(r) + 0x20u)
#define HD_CPL_PROD(r)        (HD_RING(r) + 0x24u)
#define HD_REC_DATA_ID(r)     (HD_RING(r) + 0x28u)
#define HD_REC_COUNTER(r)     (HD_RING(r) + 0x2Cu)
#define HD_RING_STATUS(r)     (HD_RING(r) + 0x30u)

#define HD_RING_CTRL_ENABLE   (1u << 0)
#define HD_RING_CTRL_PRIORITY(p) (((p) & 7u) << 4)
#define HD_RING_CTRL_WEIGHTS  (1u << 8)
#define HD_RING_STATUS_ENABLE (1u << 0)
#define HD_RING_STATUS_STOPPED (1u << 1)
#define HD_RING_STATUS_IDLE   (1u << 2)
#define HD_RING_STATUS_PREFETCHED(status) (((status) >> 4) & 0xFu)

/* safety */
#define HD_FAULT_STATUS       0x400u
#define HD_FAULT_ENABLE       0x404u
#define HD_FAULT_CLASS0       0x408u
#define HD_FAULT_CLASS1       0x40Cu
#define HD_FAULT_FIRST        0x410u
#define HD_IRQ_STATUS         0x414u
#define HD_IRQ_ENABLE         0x418u
#define HD_POISON_RINGS       0x41Cu
#define HD_OWN_ALIVE          0x420u
#define HD_SAFE_STATUS        0x424u
#define HD_ECC_CORR           0x428u
#define HD_ECC_UNCORR         0x42Cu
#define HD_ECC_LAST           0x430u
#define HD_BUS_TIMEOUT        0x434u
#define HD_ALIVE(s)           (0x440u + 0x10u * (s))
#define HD_ALIVE_CTRL(s)      (HD_ALIVE(s) + 0x0u)
#define HD_ALIVE_WIN_MIN(s)   (HD_ALIVE(s) + 0x4u)
#define HD_ALIVE_WIN_MAX(s)   (HD_ALIVE(s) + 0x8u)
#define HD_ALIVE_STATUS(s)    (HD_ALIVE(s) + 0xCu)

#define HD_FAULT_FIRST_SOURCE(first) ((first) & 0x1Fu)
#define HD_FAULT_FIRST_STREAM(first) (((first) >> 8) & 0xFu)
#define HD_FAULT_FIRST_VALID  (1u << 31)
#define HD_IRQ_DONE(r)        (1u << (r))
#define HD_IRQ_ERROR          (1u << 8)
#define HD_POISON_RINGS_VALUE(s, rings) (((rings) & 0xFu) << (4u * (s)))

#define HD_ALIVE_CTRL_ENABLE  (1u << 0)
#define HD_ALIVE_CTRL_INCREMENT(inc) (((inc) & 0xFFu) << 8)
#define HD_ALIVE_STALL        (1u << 0)
#define HD_ALIVE_JUMP         (1u << 1)
#define HD_ALIVE_EARLY        (1u << 2)
#define HD_ALIVE_EXPIRY       (1u << 3)

#define HD_ECC_LAST_ADDR(last) ((last) & 0x1FFu)
#define HD_ECC_LAST_BANK(last) (((last) >> 16) & 3u)
#define HD_ECC_LAST_UNCORR    (1u << 30)
#define HD_ECC_LAST_VALID     (1u << 31)

enum hd_fault_source {
  HD_FS_E2E_CRC = 0,
  HD_FS_E2E_COUNTER = 1,
  HD_FS_E2E_ID = 2,
  HD_FS_E2E_LENGTH = 3,
  HD_FS_E2E_RESYNC = 4,
  HD_FS_AXI_READ = 5,
  HD_FS_AXI_WRITE = 6,
  HD_FS_REC_RETRY = 7,
  HD_FS_AXI_STRAY = 8,
  HD_FS_CB_LOAD = 9,
  HD_FS_ECC_CORR = 10,
  HD_FS_ECC_UNCORR = 11,
  HD_FS_ALIVE_STALL = 12,
  HD_FS_ALIVE_JUMP = 13,
  HD_FS_ALIVE_EARLY = 14,
  HD_FS_ALIVE_EXPIRY = 15,
  HD_FS_WATCHDOG = 16,
  HD_FS_CFG_REJECT = 17,
  HD_FS_ST_MISMATCH = 18,
  HD_FS_ST_SKIP = 19,
  HD_FS_PROG_ERROR = 20,
  HD_FS_BUS_TIMEOUT = 21
};

#define HD_NUM_FAULT_SRC      22u
#define HD_SAFE_STATUS_SAFE   (1u << 0)
#define HD_SAFE_STATUS_HOLD   (1u << 1)

#define HD_CLASS_STATUS       0u
#define HD_CLASS_PAIR         1u
#define HD_CLASS_SAFE         2u
#define HD_FAULT_CLASS_REG(src) (HD_FAULT_CLASS0 + 4u * ((src) / 16u))
#define HD_FAULT_CLASS_SHIFT(src) (2u * ((src) % 16u))

#define HD_FAULT_PAIR_IDLE    0x1u
#define HD_FAULT_PAIR_FAULT   0x2u

/* calibration */
#define HD_CAL(set, v)        (0x800u + 0x100u * (set) + 4u * (v))
#define HD_CAL_UNITY          0x00004000u

/* fault codes of a record */
enum hd_fault_code {
  HD_FAULT_NONE = 0x00,
  HD_FAULT_DESC_CRC = 0x11,
  HD_FAULT_DESC_COUNTER = 0x12,
  HD_FAULT_DESC_ID = 0x13,
  HD_FAULT_DESC_LENGTH = 0x14,
  HD_FAULT_DESC_AXI = 0x15,
  HD_FAULT_SNAP_CRC = 0x21,
  HD_FAULT_SNAP_COUNTER = 0x22,
  HD_FAULT_SNAP_ID = 0x23,
  HD_FAULT_SNAP_LENGTH = 0x24,
  HD_FAULT_SNAP_AXI = 0x25,
  HD_FAULT_CFG_BASIS = 0x31,
  HD_FAULT_CFG_SLOT = 0x32,
  HD_FAULT_CFG_SMOOTH = 0x33,
  HD_FAULT_CFG_SUBARRAY = 0x34,
  HD_FAULT_CFG_RANGE = 0x35,
  HD_FAULT_CFG_ALIGN = 0x36,
  HD_FAULT_BANK_INVALID = 0x41,
  HD_FAULT_ECC_UNCORR = 0x42,
  HD_FAULT_ALIVE = 0x51
};

/* objects in memory */
struct hd_obj_header {
  uint32_t data_id;
  uint16_t counter;
  uint16_t length;
  uint32_t flags;
  uint32_t crc;
};

struct hd_descriptor {
  struct hd_obj_header header;
  uint32_t snap_addr_lo;
  uint32_t snap_addr_hi;
  uint32_t tag;
  uint8_t num_ch;
  uint8_t num_basis;
  uint8_t num_angles;
  uint8_t num_sub;
  uint8_t num_snap;
  uint8_t num_virt;
  uint8_t bank;
  uint8_t flags;
  uint16_t cw_count;
  uint16_t thr_frac;
  uint16_t load_frac;
  uint8_t reserved[22];
};

#define HD_DESC_FLAG_CAL_SET  (1u << 0)
#define HD_DESC_FLAG_FB_EN    (1u << 1)

struct hd_peak_entry {
  uint16_t index;
  int16_t offset;
  uint32_t score;
};

struct hd_record {
  struct hd_obj_header header;
  uint32_t tag;
  uint16_t ring_index;
  uint8_t fault;
  uint8_t status;
  uint8_t rank;
  uint8_t peak_count;
  int8_t exponent;
  uint8_t edge_mask;
  uint32_t reserved;
  struct hd_peak_entry peaks[4];
};

#define HD_REC_STATUS_LOW_RANK (1u << 0)
#define HD_REC_STATUS_FAULT   (1u << 1)
#define HD_REC_STATUS_WEIGHTS(status) (((status) >> 2) & 3u)
#define HD_WEIGHTS_NONE       0u
#define HD_WEIGHTS_OK         1u
#define HD_WEIGHTS_SINGULAR   2u

/* weights record of a weights ring: the record, then per angle an exponent word and the
   build's Nmax weights (real part in bits 15:0), each weight (re + j im) * 2^exponent */
#define HD_WEIGHTS_REC_BYTES_LARGE 336u
#define HD_WEIGHTS_REC_BYTES_SMALL 172u
#define HD_WEIGHTS_SLOT_LARGE 512u
#define HD_WEIGHTS_SLOT_SMALL 256u

struct hd_weight {
  int16_t re;
  int16_t im;
};

#endif
