#ifndef PD_REGS_H
#define PD_REGS_H

#define PD_ID_VALUE 0x50440001u

/* global registers */
#define PD_ID            0x0000u
#define PD_INSTANCE      0x0004u
#define PD_STATUS        0x0008u
#define PD_CTRL          0x000Cu
#define PD_FM_IRQ_STATUS 0x0010u
#define PD_FM_IRQ_ENABLE 0x0014u
#define PD_FM_IRQ_MASK   0x0018u
#define PD_PERR_LOG      0x001Cu
#define PD_PORT_ERR      0x0020u
#define PD_EPOCH_CNT0    0x0024u
#define PD_EPOCH_CNT1    0x0028u

/* reconfiguration registers */
#define PD_MAP_CMD     0x0100u
#define PD_COMMIT      0x0104u
#define PD_RCFG_STATUS 0x0108u
#define PD_TBL_ADDR    0x0110u
#define PD_TBL_DATA0   0x0114u
#define PD_TBL_DATA1   0x0118u

/* snoop filter registers, host h in 0..3 */
#define PD_SF_CTRL       0x0200u
#define PD_SF_STATUS     0x0204u
#define PD_SF_TO_CNT(h)  (0x0210u + 0x4u * (h))

/* regions answered by the background unit and by telemetry (wait states allowed) */
#define PD_BG_REGION_BASE  0x0300u
#define PD_BG_REGION_SIZE  0x0100u
#define PD_TEL_REGION_BASE 0x0400u
#define PD_TEL_REGION_SIZE 0x0400u

/* sanitize registers */
#define PD_SAN_STATUS 0x0300u
#define PD_SAN_SENT   0x0304u
#define PD_SAN_ACKED  0x0308u
#define PD_SAN_ERR    0x030Cu

/* patrol scrub registers */
#define PD_SCRUB_CTRL   0x0320u
#define PD_SCRUB_POS    0x0324u
#define PD_SCRUB_STATUS 0x0328u
#define PD_SCRUB_READS  0x032Cu
#define PD_SCRUB_CORR   0x0330u
#define PD_SCRUB_UNCORR 0x0334u

/* error logs, host h in 0..3, and the fabric manager's */
#define PD_ERRLOG_BASE(h)    (0x0340u + 0x10u * (h))
#define PD_ERRLOG_FM_BASE    0x0380u
#define PD_ERRLOG_HEAD(b)    ((b) + 0x0u)
#define PD_ERRLOG_ADDR_LO(b) ((b) + 0x4u)
#define PD_ERRLOG_ADDR_HI(b) ((b) + 0x8u)
#define PD_ERRLOG_CTRL(b)    ((b) + 0xCu)

/* telemetry registers, host h in 0..3, channel c in 0..1, entry i in 0..3 */
#define PD_TEL_CMD           0x0400u
#define PD_TEL_STATUS        0x0404u
#define PD_CM_THRESH         0x0408u
#define PD_CM_DECAY_INT      0x040Cu
#define PD_CM_QUERY          0x0410u
#define PD_CM_EST            0x0414u
#define PD_TEL_HOST_BASE(h)  (0x0500u + 0x40u * (h))
#define PD_TEL_RD_CNT(h)     (PD_TEL_HOST_BASE(h) + 0x00u)
#define PD_TEL_WR_CNT(h)     (PD_TEL_HOST_BASE(h) + 0x04u)
#define PD_TEL_PWR_CNT(h)    (PD_TEL_HOST_BASE(h) + 0x08u)
#define PD_TEL_ERR_CNT(h)    (PD_TEL_HOST_BASE(h) + 0x0Cu)
#define PD_TEL_POISON_CNT(h) (PD_TEL_HOST_BASE(h) + 0x10u)
#define PD_TEL_RD_LINES(h)   (PD_TEL_HOST_BASE(h) + 0x14u)
#define PD_TEL_PEAK_HELD(h)  (PD_TEL_HOST_BASE(h) + 0x18u)
#define PD_TEL_SUST_HELD(h)  (PD_TEL_HOST_BASE(h) + 0x1Cu)
#define PD_TEL_LAT_SUM_LO(h) (PD_TEL_HOST_BASE(h) + 0x20u)
#define PD_TEL_LAT_SUM_HI(h) (PD_TEL_HOST_BASE(h) + 0x24u)
#define PD_TEL_LAT_MAX(h)    (PD_TEL_HOST_BASE(h) + 0x28u)
#define PD_HOT_PAGE(c, i)    (0x0600u + 0x20u * (c) + 0x8u * (i))
#define PD_HOT_EST(c, i)     (0x0604u + 0x20u * (c) + 0x8u * (i))

/* per-host registers, host h in 0..3 */
#define PD_HOST_BASE(h)        (0x1000u + 0x100u * (h))
#define PD_DEC_BASE(h, d)      (PD_HOST_BASE(h) + 0x00u + 0x10u * (d))
#define PD_DEC_SIZE(h, d)      (PD_HOST_BASE(h) + 0x04u + 0x10u * (d))
#define PD_DEC_CTRL(h, d)      (PD_HOST_BASE(h) + 0x08u + 0x10u * (d))
#define PD_DEC_DPA_BASE(h, d)  (PD_HOST_BASE(h) + 0x0Cu + 0x10u * (d))
#define PD_HOST_IRQ_STATUS(h)  (PD_HOST_BASE(h) + 0xC0u)
#define PD_HOST_IRQ_ENABLE(h)  (PD_HOST_BASE(h) + 0xC4u)
#define PD_HOST_IRQ_MASK(h)    (PD_HOST_BASE(h) + 0xC8u)

/* quality of service registers, requester r in 0..3 (hosts) or PD_REQ_BG */
#define PD_REQ_BG            4u
#define PD_QOS_WEIGHT(r)     (PD_HOST_BASE(r) + 0x80u)
#define PD_QOS_PEAK_INT(r)   (PD_HOST_BASE(r) + 0x84u)
#define PD_QOS_PEAK_TOL(r)   (PD_HOST_BASE(r) + 0x88u)
#define PD_QOS_SUST_INT(r)   (PD_HOST_BASE(r) + 0x8Cu)
#define PD_QOS_SUST_TOL(r)   (PD_HOST_BASE(r) + 0x90u)
#define PD_QOS_GUAR_INT(r)   (PD_HOST_BASE(r) + 0x94u)
#define PD_QOS_GUAR_LIM(r)   (PD_HOST_BASE(r) + 0x98u)
#define PD_QOS_CAP(r)        (PD_HOST_BASE(r) + 0x9Cu)
#define PD_QOS_PARK(r)       (PD_HOST_BASE(r) + 0xA0u)
#define PD_QOS_LOAD_THR(h)   (PD_HOST_BASE(h) + 0xA4u)

#define PD_HOSTS    4u
#define PD_DECS     4u
#define PD_MAP_CMDS 8u
#define PD_BLOCKS   2048u

/* INSTANCE */
#define PD_INSTANCE_ID_SHIFT 0
#define PD_INSTANCE_ID_MASK  0x3u

/* STATUS */
#define PD_STATUS_INIT_DONE_SHIFT     0
#define PD_STATUS_INIT_DONE_MASK      0x1u
#define PD_STATUS_COMMIT_BUSY_SHIFT   1
#define PD_STATUS_COMMIT_BUSY_MASK    0x1u
#define PD_STATUS_RCFG_BUSY_SHIFT     2
#define PD_STATUS_RCFG_BUSY_MASK      0x1u
#define PD_STATUS_EPOCH_SHIFT         3
#define PD_STATUS_EPOCH_MASK          0x1u
#define PD_STATUS_PORT_READY_SHIFT    4
#define PD_STATUS_PORT_READY_MASK     0xFu
#define PD_STATUS_PORT_IN_RESET_SHIFT 8
#define PD_STATUS_PORT_IN_RESET_MASK  0xFu
#define PD_STATUS_PORT_IN_RESET_RESET 0xFu

/* CTRL */
#define PD_CTRL_CHAN_GRAN_SHIFT 0
#define PD_CTRL_CHAN_GRAN_MASK  0x7u
#define PD_CTRL_CHAN_GRAN_MAX   4u

/* FM_IRQ_STATUS, FM_IRQ_ENABLE and FM_IRQ_MASK */
#define PD_FM_IRQ_PROTO_ERR   (1u << 0)
#define PD_FM_IRQ_COMMIT_DONE (1u << 1)
#define PD_FM_IRQ_INIT_DONE   (1u << 2)
#define PD_FM_IRQ_PORT_READY  (1u << 3)
#define PD_FM_IRQ_SNP_TIMEOUT (1u << 4)
#define PD_FM_IRQ_SHARE_DONE  (1u << 5)
#define PD_FM_IRQ_RELEASE_DONE (1u << 6)
#define PD_FM_IRQ_UNSHARE_DONE (1u << 7)
#define PD_FM_IRQ_ERRLOG       (1u << 8)
#define PD_FM_IRQ_DIRTY_ADD_DONE (1u << 9)

/* PERR_LOG */
#define PD_PERR_LOG_VALID_SHIFT 0
#define PD_PERR_LOG_VALID_MASK  0x1u
#define PD_PERR_LOG_KIND_SHIFT  1
#define PD_PERR_LOG_KIND_MASK   0x7u
#define PD_PERR_LOG_HOST_SHIFT  4
#define PD_PERR_LOG_HOST_MASK   0x3u
#define PD_PERR_LOG_LOST_SHIFT  6
#define PD_PERR_LOG_LOST_MASK   0x1u
#define PD_PERR_LOG_TAG_SHIFT   16
#define PD_PERR_LOG_TAG_MASK    0xFFFFu
#define PD_PERR_LOG_DEPTH       8u

/* PORT_ERR */
#define PD_PORT_ERR_SHIFT 0
#define PD_PORT_ERR_MASK  0xFu

/* EPOCH_CNT0 and EPOCH_CNT1 */
#define PD_EPOCH_CNT_SHIFT 0
#define PD_EPOCH_CNT_MASK  0xFFFFu

/* MAP_CMD */
#define PD_MAP_CMD_POOL_BLOCK_SHIFT 0
#define PD_MAP_CMD_POOL_BLOCK_MASK  0x7FFu
#define PD_MAP_CMD_HOST_BLOCK_SHIFT 12
#define PD_MAP_CMD_HOST_BLOCK_MASK  0x7FFu
#define PD_MAP_CMD_HOST_SHIFT       24
#define PD_MAP_CMD_HOST_MASK        0x3u
#define PD_MAP_CMD_OP_SHIFT         28
#define PD_MAP_CMD_OP_MASK          0x7u

/* COMMIT */
#define PD_COMMIT_COMMIT  (1u << 0)
#define PD_COMMIT_DISCARD (1u << 1)

/* RCFG_STATUS */
#define PD_RCFG_STATUS_QUEUED_SHIFT         0
#define PD_RCFG_STATUS_QUEUED_MASK          0xFu
#define PD_RCFG_STATUS_COMMIT_BUSY_SHIFT    4
#define PD_RCFG_STATUS_COMMIT_BUSY_MASK     0x1u
#define PD_RCFG_STATUS_INIT_BUSY_SHIFT      5
#define PD_RCFG_STATUS_INIT_BUSY_MASK       0x1u
#define PD_RCFG_STATUS_INIT_BUSY_RESET      1u
#define PD_RCFG_STATUS_LAST_ERR_SHIFT       8
#define PD_RCFG_STATUS_LAST_ERR_MASK        0xFu
#define PD_RCFG_STATUS_LAST_ERR_INDEX_SHIFT 12
#define PD_RCFG_STATUS_LAST_ERR_INDEX_MASK  0xFu

/* TBL_ADDR */
#define PD_TBL_ADDR_INDEX_SHIFT 0
#define PD_TBL_ADDR_INDEX_MASK  0x7FFu
#define PD_TBL_ADDR_HOST_SHIFT  12
#define PD_TBL_ADDR_HOST_MASK   0x3u
#define PD_TBL_ADDR_SEL_SHIFT   16
#define PD_TBL_ADDR_SEL_MASK    0x1u
#define PD_TBL_SEL_FORWARD      0u
#define PD_TBL_SEL_REVERSE      1u

/* forward map entry in TBL_DATA0 */
#define PD_FWD_POOL_BLOCK_SHIFT 0
#define PD_FWD_POOL_BLOCK_MASK  0x7FFu
#define PD_FWD_OMH_SHIFT        11
#define PD_FWD_OMH_MASK         0x1u
#define PD_FWD_SHARED_SHIFT     12
#define PD_FWD_SHARED_MASK      0x1u
#define PD_FWD_VALID_SHIFT      13
#define PD_FWD_VALID_MASK       0x1u
#define PD_FWD_OWNER_SHIFT      14
#define PD_FWD_OWNER_MASK       0x3u

/* reverse entry, bits [31:0] in TBL_DATA0 and [52:32] in TBL_DATA1 */
#define PD_REV_STATE_SHIFT      0
#define PD_REV_STATE_MASK       0x7u
#define PD_REV_OWNER_SHIFT      3
#define PD_REV_OWNER_MASK       0x3u
#define PD_REV_HVALID_SHIFT     5
#define PD_REV_HVALID_MASK      0xFu
#define PD_REV_HBLK_SHIFT(h)    (9 + 11 * (h))
#define PD_REV_HBLK_MASK        0x7FFu
#define PD_TBL_DATA1_MASK       0x1FFFFFu

/* SAN_STATUS, SAN_SENT, SAN_ACKED and SAN_ERR */
#define PD_SAN_STATUS_BUSY_SHIFT  0
#define PD_SAN_STATUS_BUSY_MASK   0x1u
#define PD_SAN_STATUS_BLOCK_SHIFT 16
#define PD_SAN_STATUS_BLOCK_MASK  0x7FFu
#define PD_SAN_COUNT_MASK         0x3FFFFFu
#define PD_SAN_LINES              2097152u
#define PD_SAN_ERR_COUNT_SHIFT    0
#define PD_SAN_ERR_COUNT_MASK     0xFFFFu
#define PD_SAN_ERR_BLOCK_SHIFT    16
#define PD_SAN_ERR_BLOCK_MASK     0x7FFu

/* SCRUB_CTRL and SCRUB_STATUS */
#define PD_SCRUB_CTRL_EN             (1u << 0)
#define PD_SCRUB_CTRL_INTERVAL_SHIFT 16
#define PD_SCRUB_CTRL_INTERVAL_MASK  0xFFFFu
#define PD_SCRUB_CTRL_INTERVAL_RESET 64u
#define PD_SCRUB_POS_BLOCK_SHIFT     21
#define PD_SCRUB_POS_BLOCK_MASK      0x7FFu
#define PD_SCRUB_POS_LINE_MASK       0x1FFFFFu
#define PD_SCRUB_STATUS_ACTIVE       (1u << 0)
#define PD_SCRUB_STATUS_IN_FLIGHT_SHIFT 8
#define PD_SCRUB_STATUS_IN_FLIGHT_MASK 0x1Fu
#define PD_SCRUB_STATUS_PASSES_SHIFT 16
#define PD_SCRUB_STATUS_PASSES_MASK  0xFFFFu

/* ERRLOG_HEAD and ERRLOG_CTRL */
#define PD_ERRLOG_HEAD_VALID       (1u << 0)
#define PD_ERRLOG_HEAD_KIND_SHIFT  1
#define PD_ERRLOG_HEAD_KIND_MASK   0x7u
#define PD_ERRLOG_HEAD_INFO_SHIFT  4
#define PD_ERRLOG_HEAD_INFO_MASK   0xFu
#define PD_ERRLOG_HEAD_AVALID      (1u << 8)
#define PD_ERRLOG_HEAD_COUNT_SHIFT 12
#define PD_ERRLOG_HEAD_COUNT_MASK  0xFu
#define PD_ERRLOG_HEAD_OVERFLOW_SHIFT 16
#define PD_ERRLOG_HEAD_OVERFLOW_MASK 0xFFFFu
#define PD_ERRLOG_ADDR_HI_MASK     0xFFFFFu
#define PD_FM_ERRLOG_ADDR_HI_MASK  0x3Fu
#define PD_ERRLOG_CTRL_POP         (1u << 0)
#define PD_ERRLOG_CTRL_CLEAR_OVF   (1u << 1)
#define PD_ERRLOG_DEPTH            8u

/* error kinds in ERRLOG_HEAD.KIND */
#define PD_ERR_KIND_SCRUB_CORR   1u
#define PD_ERR_KIND_SCRUB_UNCORR 2u
#define PD_ERR_KIND_READ_POISON  3u
#define PD_ERR_KIND_WRITE        4u
#define PD_ERR_KIND_SNP_TIMEOUT  5u
#define PD_ERR_KIND_MEM_PROTO    6u

/* ERRLOG_HEAD.INFO of a MEM_PROTO entry */
#define PD_MEM_PROTO_CHAN        (1u << 0)
#define PD_MEM_PROTO_B           (1u << 1)
#define PD_MEM_PROTO_UNKNOWN_ID  (1u << 2)
#define PD_MEM_PROTO_RLAST_LOW   (1u << 3)

/* telemetry command, status, query and list fields */
#define PD_TEL_CMD_SNAPSHOT   (1u << 0)
#define PD_TEL_CMD_CM_CLEAR   (1u << 1)
#define PD_TEL_CMD_CM_HALVE   (1u << 2)
#define PD_TEL_STATUS_CM_BUSY (1u << 0)
#define PD_CM_THRESH_MASK     0xFFFFu
#define PD_CM_QUERY_PAGE_MASK 0x01FFFFFFu
#define PD_CM_QUERY_CHAN      (1u << 28)
#define PD_CM_EST_MASK        0xFFFFu
#define PD_TEL_LAT_SUM_HI_MASK 0xFFFFu
#define PD_TEL_LAT_MAX_MASK   0xFFFFFFu
#define PD_HOT_PAGE_PAGE_MASK 0x01FFFFFFu
#define PD_HOT_PAGE_VALID     (1u << 31)
#define PD_HOT_EST_MASK       0xFFFFu
#define PD_HOT_ENTRIES        4u

/* SF_CTRL, SF_STATUS and SF_TO_CNT */
#define PD_SF_CTRL_TICK_SHIFT      0
#define PD_SF_CTRL_TICK_MASK       0xFFFFu
#define PD_SF_CTRL_TICK_RESET      0x1000u
#define PD_SF_STATUS_INVAL_SHIFT   0
#define PD_SF_STATUS_INVAL_MASK    0x7Fu
#define PD_SF_TO_CNT_SHIFT         0
#define PD_SF_TO_CNT_MASK          0xFFFFu

/* DEC_BASE, DEC_SIZE, DEC_CTRL, DEC_DPA_BASE */
#define PD_DEC_BASE_SHIFT     0
#define PD_DEC_BASE_MASK      0xFFFFFFu
#define PD_DEC_SIZE_SHIFT     0
#define PD_DEC_SIZE_MASK      0x7FFu
#define PD_DEC_CTRL_EN_SHIFT   0
#define PD_DEC_CTRL_EN_MASK    0x1u
#define PD_DEC_CTRL_WAYS_SHIFT 4
#define PD_DEC_CTRL_WAYS_MASK  0x7u
#define PD_DEC_CTRL_GRAN_SHIFT 8
#define PD_DEC_CTRL_GRAN_MASK  0x7u
#define PD_DEC_CTRL_POS_SHIFT  16
#define PD_DEC_CTRL_POS_MASK   0xFu
#define PD_DEC_DPA_BASE_SHIFT  0
#define PD_DEC_DPA_BASE_MASK   0x3FFu

/* decoder ways codes */
#define PD_WAYS_1  0u
#define PD_WAYS_2  1u
#define PD_WAYS_4  2u
#define PD_WAYS_8  3u
#define PD_WAYS_3  4u
#define PD_WAYS_6  5u
#define PD_WAYS_12 6u

/* decoder granularity codes, 256 bytes shifted left by the code */
#define PD_GRAN_256B 0u
#define PD_GRAN_512B 1u
#define PD_GRAN_1KB  2u
#define PD_GRAN_2KB  3u
#define PD_GRAN_4KB  4u
#define PD_GRAN_8KB  5u
#define PD_GRAN_16KB 6u

/* quality of service fields */
#define PD_QOS_WEIGHT_MASK       0xFFu
#define PD_QOS_INT_MASK          0xFFFFu
#define PD_QOS_TOL_MASK          0xFFFFFFu
#define PD_QOS_CAP_CH0_SHIFT     0
#define PD_QOS_CAP_CH1_SHIFT     16
#define PD_QOS_CAP_MASK          0x1FFu
#define PD_QOS_CAP_SUM_MAX       256u
#define PD_QOS_PARK_CH0_SHIFT    0
#define PD_QOS_PARK_CH1_SHIFT    16
#define PD_QOS_PARK_MASK         0x7Fu
#define PD_QOS_PARK_SUM_MAX      64u
#define PD_QOS_LOAD_THR_T1_SHIFT 0
#define PD_QOS_LOAD_THR_T2_SHIFT 10
#define PD_QOS_LOAD_THR_T3_SHIFT 20
#define PD_QOS_LOAD_THR_MASK     0x1FFu

/* quality of service reset values, the same on both channels */
#define PD_QOS_WEIGHT_RESET       1u
#define PD_QOS_CAP_HOST_RESET     48u
#define PD_QOS_CAP_BG_RESET       64u
#define PD_QOS_PARK_HOST_RESET    14u
#define PD_QOS_PARK_BG_RESET      8u
#define PD_QOS_LOAD_THR_T1_RESET  24u
#define PD_QOS_LOAD_THR_T2_RESET  48u
#define PD_QOS_LOAD_THR_T3_RESET  72u

/* cycles within which a sanitize, a release or an add of a dirty block ends while every
   QoS register holds its reset value, whatever the hosts send */
#define PD_BG_RESET_BOUND_CYCLES  11000000u

/* HOST_IRQ_STATUS, HOST_IRQ_ENABLE and HOST_IRQ_MASK */
#define PD_HOST_IRQ_ERRLOG (1u << 0)

/* block states */
#define PD_BLK_FREE       0u
#define PD_BLK_OWNED      1u
#define PD_BLK_SHARED     2u
#define PD_BLK_RELEASING  3u
#define PD_BLK_SANITIZING 4u
#define PD_BLK_DIRTY      5u

/* map commands */
#define PD_CMD_ADD_OWNED     1u
#define PD_CMD_ADD_SHARER    2u
#define PD_CMD_REMOVE_SHARER 3u
#define PD_CMD_CLEAR_OMH     4u
#define PD_CMD_RELEASE       5u

/* RCFG_STATUS.LAST_ERR codes */
#define PD_ERR_NONE          0u
#define PD_ERR_INIT          1u
#define PD_ERR_COMMIT        2u
#define PD_ERR_QUEUE_FULL    3u
/* an unsupported map command, or a commit that moves a decoder range holding mapped blocks */
#define PD_ERR_UNSUPPORTED   4u
#define PD_ERR_NOT_FREE      5u
#define PD_ERR_MAPPED        6u
#define PD_ERR_CONFLICT      7u
#define PD_ERR_DEC_FIELD     8u
#define PD_ERR_DEC_OVERLAP   9u
#define PD_ERR_DEC_BEYOND    10u
#define PD_ERR_CHAN_GRAN     11u
#define PD_ERR_CAP_SUM       12u
#define PD_ERR_PARK_SUM      13u
#define PD_ERR_WEIGHT        14u
#define PD_ERR_SHARE         15u

/* protocol error kinds in PERR_LOG.KIND */
#define PD_PERR_NO_HDR_CDT 1u
#define PD_PERR_NO_WD_CDT  2u
#define PD_PERR_BAD_OP     3u
#define PD_PERR_SNP_RSP    4u
#define PD_PERR_CDT_OVF    5u

#define PD_MAP_CMD_WORD(op, host, host_block, pool_block)                   \
  ((((op) & PD_MAP_CMD_OP_MASK) << PD_MAP_CMD_OP_SHIFT) |                  \
   (((host) & PD_MAP_CMD_HOST_MASK) << PD_MAP_CMD_HOST_SHIFT) |            \
   (((host_block) & PD_MAP_CMD_HOST_BLOCK_MASK) << PD_MAP_CMD_HOST_BLOCK_SHIFT) | \
   (((pool_block) & PD_MAP_CMD_POOL_BLOCK_MASK) << PD_MAP_CMD_POOL_BLOCK_SHIFT))

#endif
