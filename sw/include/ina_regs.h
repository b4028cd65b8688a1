/* Elgon-INA control registers: byte offsets, fields and codes */
#ifndef INA_REGS_H
#define INA_REGS_H

/* Register offsets */
#define INA_REG_ID               0x000u
#define INA_REG_VERSION          0x004u
#define INA_REG_PARAMS           0x008u
#define INA_REG_CFG_BASE         0x010u
#define INA_REG_CFG_LOG2_WINDOW  0x014u
#define INA_REG_CFG_MASK_LO      0x018u
#define INA_REG_CFG_MASK_HI      0x01Cu
#define INA_REG_CFG_GROUP_TAG    0x020u
#define INA_REG_CFG_START        0x024u
#define INA_REG_CMD              0x030u
#define INA_REG_CMD_STATUS       0x034u
#define INA_REG_FLOW_ACTIVE_LO   0x040u
#define INA_REG_FLOW_ACTIVE_HI   0x044u
#define INA_REG_FLOW_DRAINING_LO 0x048u
#define INA_REG_FLOW_DRAINING_HI 0x04Cu
#define INA_REG_TEARDOWN_FLOW    0x050u
#define INA_REG_INT_STATUS       0x060u
#define INA_REG_INT_ENABLE       0x064u
#define INA_REG_CNT_CLEAR        0x080u
#define INA_REG_CNT_BASE         0x100u
#define INA_REG_CNT(n)           (INA_REG_CNT_BASE + 4u * (unsigned)(n))

/* Identification */
#define INA_ID_VALUE             0x494E4100u
#define INA_VERSION_MAJOR_SHIFT  16u
#define INA_VERSION_MAJOR_MASK   0xFFFF0000u
#define INA_VERSION_MINOR_SHIFT  0u
#define INA_VERSION_MINOR_MASK   0x0000FFFFu
#define INA_VERSION_VALUE        0x00010000u
#define INA_PARAMS_FLOWS_SHIFT   0u
#define INA_PARAMS_FLOWS_MASK    0x000000FFu
#define INA_PARAMS_SLOTS_SHIFT   8u
#define INA_PARAMS_SLOTS_MASK    0x0000FF00u
#define INA_PARAMS_RANKS_SHIFT   16u
#define INA_PARAMS_RANKS_MASK    0x00FF0000u
#define INA_PARAMS_ELEMS_SHIFT   24u
#define INA_PARAMS_ELEMS_MASK    0xFF000000u
#define INA_PARAMS_VALUE         0x40408040u

/* Flow staging */
#define INA_CFG_BASE_SHIFT        0u
#define INA_CFG_BASE_MASK         0x0000007Fu
#define INA_CFG_LOG2_WINDOW_SHIFT 0u
#define INA_CFG_LOG2_WINDOW_MASK  0x00000007u
#define INA_CFG_LOG2_WINDOW_MIN   1u
#define INA_CFG_LOG2_WINDOW_MAX   6u
#define INA_CFG_GROUP_TAG_SHIFT   0u
#define INA_CFG_GROUP_TAG_MASK    0x000000FFu
#define INA_CFG_START_SHIFT       0u
#define INA_CFG_START_MASK        0x00FFFFFFu

/* Command */
#define INA_CMD_FLOW_SHIFT       0u
#define INA_CMD_FLOW_MASK        0x0000003Fu
#define INA_CMD_OP_SHIFT         8u
#define INA_CMD_OP_MASK          0x00000300u
#define INA_CMD(op, flow)                                              \
  ((((unsigned)(op) << INA_CMD_OP_SHIFT) & INA_CMD_OP_MASK) |         \
   (((unsigned)(flow) << INA_CMD_FLOW_SHIFT) & INA_CMD_FLOW_MASK))

#define INA_CMD_STATUS_BUSY         0x00000001u
#define INA_CMD_STATUS_OP_SHIFT     4u
#define INA_CMD_STATUS_OP_MASK      0x00000030u
#define INA_CMD_STATUS_FLOW_SHIFT   8u
#define INA_CMD_STATUS_FLOW_MASK    0x00003F00u
#define INA_CMD_STATUS_STATUS_SHIFT 16u
#define INA_CMD_STATUS_STATUS_MASK  0x00070000u

/* Op codes */
#define INA_OP_SETUP    1u
#define INA_OP_TEARDOWN 2u

/* Status codes */
#define INA_STATUS_OK          0u
#define INA_STATUS_ERR_BUSY    1u
#define INA_STATUS_ERR_WINDOW  2u
#define INA_STATUS_ERR_RANGE   3u
#define INA_STATUS_ERR_OVERLAP 4u
#define INA_STATUS_ERR_MASK    5u
#define INA_STATUS_ERR_STATE   6u

/* Flow state */
#define INA_TEARDOWN_FLOW_SHIFT 0u
#define INA_TEARDOWN_FLOW_MASK  0x0000003Fu

/* Interrupt status and enable */
#define INA_INT_OP_DONE       0x00000001u
#define INA_INT_OP_ERROR      0x00000002u
#define INA_INT_TEARDOWN_DONE 0x00000004u
#define INA_INT_ALL           0x00000007u

/* Counters, index n at INA_REG_CNT(n) and bit n of CNT_CLEAR */
#define INA_CNT_DROP_BAD         0u
#define INA_CNT_DROP_MALFORMED   1u
#define INA_CNT_DROP_INACTIVE    2u
#define INA_CNT_DROP_RANK        3u
#define INA_CNT_DROP_DUPLICATE   4u
#define INA_CNT_DROP_STALE       5u
#define INA_CNT_DROP_TOO_NEW     6u
#define INA_CNT_DROP_RESEND_FULL 7u
#define INA_CNT_RESULT           8u
#define INA_CNT_ABORTED          9u
#define INA_CNT_RESEND           10u
#define INA_CNT_INVALID          11u
#define INA_NUM_COUNTERS         12u
#define INA_CNT_CLEAR_ALL        0x00000FFFu
#define INA_CNT_SATURATED        0xFFFFFFFFu

#endif /* INA_REGS_H */
