/* Elgon-INA host transport registers: byte offsets, fields and codes */
#ifndef INA_RDMA_REGS_H
#define INA_RDMA_REGS_H

/* Register offsets */
#define INA_RDMA_REG_ID                  0x000u
#define INA_RDMA_REG_VERSION             0x004u
#define INA_RDMA_REG_PARAMS              0x008u
#define INA_RDMA_REG_CFG_REMOTE_QPN      0x010u
#define INA_RDMA_REG_CFG_SEND_PSN        0x014u
#define INA_RDMA_REG_CFG_RECV_PSN        0x018u
#define INA_RDMA_REG_CFG_LOG2_WINDOW     0x01Cu
#define INA_RDMA_REG_CFG_REGION_BASE_LO  0x020u
#define INA_RDMA_REG_CFG_REGION_BASE_HI  0x024u
#define INA_RDMA_REG_CFG_REGION_LIMIT_LO 0x028u
#define INA_RDMA_REG_CFG_REGION_LIMIT_HI 0x02Cu
#define INA_RDMA_REG_CFG_TIMEOUT         0x030u
#define INA_RDMA_REG_CFG_RETRY_LIMIT     0x034u
#define INA_RDMA_REG_CMD                 0x040u
#define INA_RDMA_REG_CMD_STATUS          0x044u
#define INA_RDMA_REG_QP_READY_LO         0x050u
#define INA_RDMA_REG_QP_READY_HI         0x054u
#define INA_RDMA_REG_SEND_ERROR_LO       0x058u
#define INA_RDMA_REG_SEND_ERROR_HI       0x05Cu
#define INA_RDMA_REG_RECV_ERROR_LO       0x060u
#define INA_RDMA_REG_RECV_ERROR_HI       0x064u
#define INA_RDMA_REG_REORDER_THRESHOLD   0x070u
#define INA_RDMA_REG_ACK_COALESCE        0x074u
#define INA_RDMA_REG_ACK_TIMEOUT         0x078u
#define INA_RDMA_REG_TICK_CYCLES         0x07Cu
#define INA_RDMA_REG_INT_STATUS          0x080u
#define INA_RDMA_REG_INT_ENABLE          0x084u
#define INA_RDMA_REG_CNT_CLEAR           0x088u
#define INA_RDMA_REG_CNT_BASE            0x100u
#define INA_RDMA_REG_CNT(n)              (INA_RDMA_REG_CNT_BASE + 4u * (unsigned)(n))

/* Identification */
#define INA_RDMA_ID_VALUE               0x52444D41u
#define INA_RDMA_VERSION_MAJOR_SHIFT    16u
#define INA_RDMA_VERSION_MAJOR_MASK     0xFFFF0000u
#define INA_RDMA_VERSION_MINOR_SHIFT    0u
#define INA_RDMA_VERSION_MINOR_MASK     0x0000FFFFu
#define INA_RDMA_VERSION_VALUE          0x00010000u
#define INA_RDMA_PARAMS_QPS_SHIFT       0u
#define INA_RDMA_PARAMS_QPS_MASK        0x000000FFu
#define INA_RDMA_PARAMS_WINDOW_SHIFT    8u
#define INA_RDMA_PARAMS_WINDOW_MASK     0x0000FF00u
#define INA_RDMA_PARAMS_SQ_DEPTH_SHIFT  16u
#define INA_RDMA_PARAMS_SQ_DEPTH_MASK   0x00FF0000u
#define INA_RDMA_PARAMS_CQ_DEPTH_SHIFT  24u
#define INA_RDMA_PARAMS_CQ_DEPTH_MASK   0xFF000000u
#define INA_RDMA_PARAMS_VALUE           0x10084040u

/* QP staging */
#define INA_RDMA_CFG_REMOTE_QPN_MASK    0x00FFFFFFu
#define INA_RDMA_CFG_PSN_MASK           0x00FFFFFFu
#define INA_RDMA_CFG_LOG2_WINDOW_MASK   0x00000007u
#define INA_RDMA_CFG_LOG2_WINDOW_MIN    1u
#define INA_RDMA_CFG_LOG2_WINDOW_MAX    6u
#define INA_RDMA_CFG_TIMEOUT_MASK       0x0000FFFFu
#define INA_RDMA_CFG_RETRY_LIMIT_MASK   0x00000007u

/* Command */
#define INA_RDMA_CMD_QP_SHIFT           0u
#define INA_RDMA_CMD_QP_MASK            0x0000003Fu
#define INA_RDMA_CMD_OP_SHIFT           8u
#define INA_RDMA_CMD_OP_MASK            0x00000100u
#define INA_RDMA_CMD(op, qp)                                               \
  ((((unsigned)(op) << INA_RDMA_CMD_OP_SHIFT) & INA_RDMA_CMD_OP_MASK) |    \
   (((unsigned)(qp) << INA_RDMA_CMD_QP_SHIFT) & INA_RDMA_CMD_QP_MASK))

#define INA_RDMA_CMD_STATUS_BUSY          0x00000001u
#define INA_RDMA_CMD_STATUS_OP_SHIFT      4u
#define INA_RDMA_CMD_STATUS_OP_MASK       0x00000010u
#define INA_RDMA_CMD_STATUS_QP_SHIFT      8u
#define INA_RDMA_CMD_STATUS_QP_MASK       0x00003F00u
#define INA_RDMA_CMD_STATUS_STATUS_SHIFT  16u
#define INA_RDMA_CMD_STATUS_STATUS_MASK   0x00070000u

/* Operations */
#define INA_RDMA_OP_SETUP 0u
#define INA_RDMA_OP_RESET 1u

/* Command status codes */
#define INA_RDMA_STATUS_OK         0u
#define INA_RDMA_STATUS_ERR_STATE  1u
#define INA_RDMA_STATUS_ERR_WINDOW 2u

/* Settings, with their reset values */
#define INA_RDMA_REORDER_THRESHOLD_MASK  0x0000003Fu
#define INA_RDMA_REORDER_THRESHOLD_RESET 3u
#define INA_RDMA_ACK_COALESCE_MASK       0x0000003Fu
#define INA_RDMA_ACK_COALESCE_RESET      8u
#define INA_RDMA_ACK_TIMEOUT_MASK        0x0000FFFFu
#define INA_RDMA_ACK_TIMEOUT_RESET       4u
#define INA_RDMA_TICK_CYCLES_MASK        0x0000FFFFu
#define INA_RDMA_TICK_CYCLES_RESET       256u

/* Interrupt status and enable */
#define INA_RDMA_INT_CMD_DONE   0x00000001u
#define INA_RDMA_INT_SEND_ERROR 0x00000002u
#define INA_RDMA_INT_RECV_ERROR 0x00000004u
#define INA_RDMA_INT_ALL        0x00000007u

/* Counters, index n at INA_RDMA_REG_CNT(n) and bit n of CNT_CLEAR */
#define INA_RDMA_CNT_DROP_BAD         0u
#define INA_RDMA_CNT_DROP_MALFORMED   1u
#define INA_RDMA_CNT_DROP_UNKNOWN_QP  2u
#define INA_RDMA_CNT_DROP_QP_STATE    3u
#define INA_RDMA_CNT_DROP_DUPLICATE   4u
#define INA_RDMA_CNT_DROP_TOO_NEW     5u
#define INA_RDMA_CNT_DROP_STALE       6u
#define INA_RDMA_CNT_DROP_ERROR_STATE 7u
#define INA_RDMA_CNT_DROP_ACK_INVALID 8u
#define INA_RDMA_CNT_DROP_ACK_STATE   9u
#define INA_RDMA_CNT_DROP_FETCH_LATE  10u
#define INA_RDMA_CNT_DATA_SENT        11u
#define INA_RDMA_CNT_RETRANSMIT       12u
#define INA_RDMA_CNT_ACK_SENT         13u
#define INA_RDMA_CNT_NAK_SENT         14u
#define INA_RDMA_CNT_TIMEOUT          15u
#define INA_RDMA_CNT_PLACED           16u
#define INA_RDMA_CNT_RECV_ERROR       17u
#define INA_RDMA_CNT_SEND_ERROR       18u
#define INA_RDMA_CNT_REFUSED_POST     19u
#define INA_RDMA_NUM_COUNTERS         20u
#define INA_RDMA_CNT_CLEAR_ALL        0x000FFFFFu
#define INA_RDMA_CNT_SATURATED        0xFFFFFFFFu

#endif /* INA_RDMA_REGS_H */
