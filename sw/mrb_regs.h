#ifndef MRB_REGS_H
#define MRB_REGS_H

#include <stdint.h>

/* global registers */
#define MRB_ID                 0x0000u
#define MRB_HW_CONFIG          0x0004u
#define MRB_IRQ_STATUS         0x0010u
#define MRB_IRQ_MASK           0x0014u
#define MRB_EVENT_STATUS       0x0018u
#define MRB_DONE_STATUS        0x001Cu
#define MRB_ERR_SUMMARY        0x0020u

#define MRB_ID_VALUE           0x4D524231u

#define MRB_HW_CONFIG_TRAIN    (1u << 0)
#define MRB_HW_CONFIG_TABLES(v) (((uint32_t)(v) >> 8) & 0xFFu)
#define MRB_HW_CONFIG_QUEUES(v) (((uint32_t)(v) >> 16) & 0xFFu)
#define MRB_HW_CONFIG_PORTS(v)  (((uint32_t)(v) >> 24) & 0xFFu)

#define MRB_IRQ_DONE           (1u << 0)
#define MRB_IRQ_ERROR          (1u << 1)
#define MRB_IRQ_EVENT          (1u << 2)

#define MRB_EVENT_RETIRE       (1u << 0)
#define MRB_EVENT_COMMIT       (1u << 1)
#define MRB_EVENT_LOCK         (1u << 2)
#define MRB_EVENT_RELEASE      (1u << 3)

/* table staging and commit */
#define MRB_STAGE_BASE_LO      0x0100u
#define MRB_STAGE_BASE_HI      0x0104u
#define MRB_STAGE_ROWS         0x0108u
#define MRB_STAGE_SHAPE        0x010Cu
#define MRB_STAGE_STRIDE       0x0110u
#define MRB_STAGE_WRITE        0x0114u
#define MRB_COMMIT             0x0118u
#define MRB_COMMIT_STATUS      0x011Cu
#define MRB_COMMIT_VERSION     0x0120u

#define MRB_SHAPE(dim, fmt)    (((uint32_t)(dim) & 0x3FFu) | (((uint32_t)(fmt) & 0x7u) << 16))
#define MRB_COMMIT_DONE        (1u << 0)
#define MRB_COMMIT_TABLE(s)    (((s) >> 8) & 0x3Fu)

/* row locks */
#define MRB_LOCK_ROW           0x0140u
#define MRB_LOCK_CMD           0x0144u
#define MRB_LOCK_STATUS        0x0148u

#define MRB_LOCK_OP_LOCK       1u
#define MRB_LOCK_OP_RELEASE    2u
#define MRB_LOCK_CMD_VALUE(table, op) (((uint32_t)(table) & 0x3Fu) | (((uint32_t)(op) & 0x3u) << 8))
#define MRB_LOCK_ACK           (1u << 0)
#define MRB_RELEASE_ACK        (1u << 1)
#define MRB_LOCK_BUSY          (1u << 2)
#define MRB_LOCK_FULL          (1u << 3)

/* counters */
#define MRB_COUNTER(i)         (0x0200u + 4u * (uint32_t)(i))
enum mrb_counter {
  MRB_CNT_BAGS = 0,
  MRB_CNT_ROWS = 1,
  MRB_CNT_JOBS = 2,
  MRB_CNT_PORT0_BEATS = 3,
  MRB_CNT_PORT1_BEATS = 4,
  MRB_CNT_CACHE_HITS = 5,
  MRB_CNT_CACHE_MISSES = 6,
  MRB_CNT_DEDUP_MERGES = 7,
  MRB_CNT_LOCK_HOLDS = 8,
  MRB_CNT_COMMITS = 9,
  MRB_CNT_STREAM_BEATS = 10,
  MRB_CNT_CYCLES = 11
};

/* queue registers */
#define MRB_QUEUES             16u
#define MRB_QUEUE(q)           (0x0400u + 0x40u * (uint32_t)(q))
#define MRB_Q_RING_BASE_LO     0x00u
#define MRB_Q_RING_BASE_HI     0x04u
#define MRB_Q_RING_SIZE        0x08u
#define MRB_Q_DOORBELL         0x0Cu
#define MRB_Q_CONSUMER         0x10u
#define MRB_Q_CONFIG           0x14u
#define MRB_Q_CPL_COUNT        0x18u
#define MRB_Q_ERR_STATUS       0x1Cu
#define MRB_Q_ERR_BAG          0x20u
#define MRB_Q_ERR_TAG          0x24u
#define MRB_Q_CPL_BASE_LO      0x28u
#define MRB_Q_CPL_BASE_HI      0x2Cu
/* completion ring indices, mrb_train only (read as 0 in mrb_infer) */
#define MRB_Q_CPL_PRODUCER     0x30u
#define MRB_Q_CPL_CONSUMER     0x34u
#define MRB_Q_STRIDE           0x40u

/* queue status, idle once the queue is disabled and every job taken from its ring has completed */
#define MRB_Q_STATUS           0x38u
#define MRB_Q_STATUS_IDLE      (1u << 0)

#define MRB_Q_CONFIG_VALUE(enable, pause, prio, weight, cap) \
  (((uint32_t)(enable) & 1u) | (((uint32_t)(pause) & 1u) << 1) | (((uint32_t)(prio) & 3u) << 2) | \
   (((uint32_t)(weight) & 0xFFu) << 8) | (((uint32_t)(cap) & 0xFFu) << 16))

/* table registers */
#define MRB_TABLES             64u
#define MRB_TABLE(t)           (0x1000u + 0x20u * (uint32_t)(t))
#define MRB_T_VERSION          0x00u
#define MRB_T_RETIRED          0x04u
#define MRB_T_BASE_LO          0x08u
#define MRB_T_BASE_HI          0x0Cu
#define MRB_T_ROWS             0x10u
#define MRB_T_SHAPE            0x14u
#define MRB_T_STRIDE           0x18u

/* row formats */
enum mrb_row_format {
  MRB_FMT_FP32 = 0,
  MRB_FMT_BF16 = 1,
  MRB_FMT_FP16 = 2,
  MRB_FMT_INT8_RW = 3,
  MRB_FMT_INT4_RW = 4
};

/* job descriptor */
enum mrb_op { MRB_OP_LOOKUP = 1, MRB_OP_GRAD = 2 };
enum mrb_pool { MRB_POOL_SUM = 0, MRB_POOL_MEAN = 1, MRB_POOL_MAX = 2, MRB_POOL_WSUM = 3 };
enum mrb_order { MRB_ORDER_ARRIVAL = 0, MRB_ORDER_DETERMINISTIC = 1 };
enum mrb_oor { MRB_OOR_ZERO = 0, MRB_OOR_SKIP = 1, MRB_OOR_ABORT = 2 };
enum mrb_out_fmt { MRB_OUT_FP32 = 0, MRB_OUT_BF16 = 1, MRB_OUT_FP16 = 2 };
enum mrb_optimizer { MRB_OPT_SGD = 0, MRB_OPT_ADAGRAD_RW = 1 };

#define MRB_JOB_CTRL(op, pool, order, oor, idx64, off64, out_fmt, opt, table) \
  (((uint32_t)(op) & 0xFu) | (((uint32_t)(pool) & 3u) << 4) | (((uint32_t)(order) & 1u) << 6) | \
   (((uint32_t)(oor) & 3u) << 8) | (((uint32_t)(idx64) & 1u) << 10) | (((uint32_t)(off64) & 1u) << 11) | \
   (((uint32_t)(out_fmt) & 3u) << 12) | (((uint32_t)(opt) & 1u) << 14) | (((uint32_t)(table) & 0x3Fu) << 16))

struct mrb_job_desc {
  uint32_t ctrl;
  uint32_t num_bags;
  uint32_t tag;
  uint32_t reserved0;
  uint64_t offsets;
  uint64_t indices;
  uint64_t weights;
  uint64_t output;
  uint32_t lr;
  uint32_t eps;
  uint32_t seed;
  uint32_t reserved1;
  uint64_t grads;
  uint64_t rows;
  uint64_t state;
  uint8_t reserved2[40];
};

struct mrb_cpl_record {
  uint32_t tag;
  uint8_t error;
  uint8_t queue; /* bits 7:4 */
  uint8_t op;    /* bits 3:0 */
  uint8_t reserved0;
  uint32_t ring_index;
  uint32_t first_bad_bag;
  uint32_t bags_done;
  uint32_t version;
  uint8_t reserved1[40];
};

#define MRB_NO_BAD_BAG         0xFFFFFFFFu

/* error codes */
enum mrb_error {
  MRB_ERR_NONE = 0x00,
  MRB_ERR_DESC_READ = 0x01,
  MRB_ERR_OFFSET_READ = 0x02,
  MRB_ERR_INDEX_READ = 0x03,
  MRB_ERR_WEIGHT_READ = 0x04,
  MRB_ERR_ROW_READ = 0x05,
  MRB_ERR_INDEX_RANGE = 0x06,
  MRB_ERR_BAD_DESC = 0x07,
  MRB_ERR_SHAPE_CHANGE = 0x08,
  MRB_ERR_BAD_OFFSETS = 0x09,
  MRB_ERR_OPTIM_MEM = 0x0A,
  MRB_ERR_OUT_WRITE = 0x0B
};

#endif
