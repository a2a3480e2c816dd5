#ifndef BBK_REGS_H
#define BBK_REGS_H

/* GLOBAL REGISTERS */
#define BBK_ID                  0x0000u
#define BBK_PARAMS              0x0004u
#define BBK_CTRL                0x0008u
#define BBK_UDP_PORT            0x000Cu
#define BBK_MAC_LO              0x0010u
#define BBK_MAC_HI              0x0014u
#define BBK_IPV4                0x0018u
#define BBK_IPV6_0              0x0020u
#define BBK_IPV6_1              0x0024u
#define BBK_IPV6_2              0x0028u
#define BBK_IPV6_3              0x002Cu
#define BBK_INT_STATUS          0x0030u
#define BBK_INT_ENABLE          0x0034u
#define BBK_CMD                 0x0040u
#define BBK_CMD_STATUS          0x0044u
#define BBK_JOB_LIVE_LO         0x0048u
#define BBK_JOB_LIVE_HI         0x004Cu
#define BBK_JOB_DOWN_LO         0x0050u
#define BBK_JOB_DOWN_HI         0x0054u
#define BBK_ECC_CORRECTED       0x0060u
#define BBK_ECC_UNCORRECTABLE   0x0064u
#define BBK_REPLY_DROPS         0x0068u
#define BBK_TIMEOUT_EVENT       0x006Cu
#define BBK_TIMEOUT_POP         0x0070u
#define BBK_TIMEOUT_LOST        0x0074u

#define BBK_ID_VALUE            0x42424B31u

/* SHADOW JOB ENTRY */
#define BBK_SH_MEMBERS_LO       0x0080u
#define BBK_SH_MEMBERS_HI       0x0084u
#define BBK_SH_SLOTS            0x0088u
#define BBK_SH_FORMAT           0x008Cu
#define BBK_SH_EPOCH            0x0090u
#define BBK_SH_TIMING           0x0094u
#define BBK_SH_PARENT           0x0098u
#define BBK_SH_GROUP            0x009Cu
#define BBK_SH_ENCAP            0x00A0u
#define BBK_SH_GRP_MAC_LO       0x00A4u
#define BBK_SH_GRP_MAC_HI       0x00A8u
#define BBK_SH_GRP_IP_0         0x00ACu
#define BBK_SH_GRP_IP_1         0x00B0u
#define BBK_SH_GRP_IP_2         0x00B4u
#define BBK_SH_GRP_IP_3         0x00B8u
#define BBK_SH_GRP_UDP          0x00BCu
#define BBK_SH_PAR_MAC_LO       0x00C0u
#define BBK_SH_PAR_MAC_HI       0x00C4u
#define BBK_SH_PAR_IP_0         0x00C8u
#define BBK_SH_PAR_IP_1         0x00CCu
#define BBK_SH_PAR_IP_2         0x00D0u
#define BBK_SH_PAR_IP_3         0x00D4u
#define BBK_SH_PAR_UDP          0x00D8u

/* COUNTER BLOCKS */
#define BBK_PORT_BASE           0x0400u
#define BBK_PORT_STRIDE         0x40u
#define BBK_JOB_BASE            0x1000u
#define BBK_JOB_STRIDE          0x40u
#define BBK_PAYLOAD_PEAK_OFFSET 0x3Cu
#define BBK_DROP_COUNT(port, reason) \
  (BBK_PORT_BASE + BBK_PORT_STRIDE * (unsigned)(port) + 4u * (unsigned)(reason))
#define BBK_PAYLOAD_PEAK(port) \
  (BBK_PORT_BASE + BBK_PORT_STRIDE * (unsigned)(port) + BBK_PAYLOAD_PEAK_OFFSET)
#define BBK_JOB_COUNT(job, kind) \
  (BBK_JOB_BASE + BBK_JOB_STRIDE * (unsigned)(job) + 4u * (unsigned)(kind))

/* FIELDS */
#define BBK_FIELD(value, shift, mask) (((unsigned)(value) & (mask)) << (shift))
#define BBK_GET(reg, shift, mask)     (((unsigned)(reg) >> (shift)) & (mask))

#define BBK_PARAMS_PORTS_SHIFT  0
#define BBK_PARAMS_PORTS_MASK   0xFu
#define BBK_PARAMS_BANKS_SHIFT  4
#define BBK_PARAMS_BANKS_MASK   0xFu
#define BBK_PARAMS_LANES_SHIFT  8
#define BBK_PARAMS_LANES_MASK   0xFFu
#define BBK_PARAMS_SLOTS_SHIFT  16
#define BBK_PARAMS_SLOTS_MASK   0xFFFu

#define BBK_CTRL_ENABLE_SHIFT   0
#define BBK_CTRL_ENABLE_MASK    0x1u

#define BBK_UDP_PORT_SHIFT      0
#define BBK_UDP_PORT_MASK       0xFFFFu
#define BBK_MAC_HI_SHIFT        0
#define BBK_MAC_HI_MASK         0xFFFFu

#define BBK_INT_TIMEOUT_SHIFT           0
#define BBK_INT_ECC_CORRECTED_SHIFT     1
#define BBK_INT_ECC_UNCORRECTABLE_SHIFT 2
#define BBK_INT_TEARDOWN_DONE_SHIFT     3
#define BBK_INT_CMD_DONE_SHIFT          4
#define BBK_INT_REPLY_DROP_SHIFT        5
#define BBK_INT_MASK                    0x3Fu

#define BBK_CMD_OP_SHIFT        0
#define BBK_CMD_OP_MASK         0x7u
#define BBK_CMD_JOB_SHIFT       16
#define BBK_CMD_JOB_MASK        0x3Fu

#define BBK_CMD_STATUS_RESULT_SHIFT 0
#define BBK_CMD_STATUS_RESULT_MASK  0x7u
#define BBK_CMD_STATUS_JOB_SHIFT    16
#define BBK_CMD_STATUS_JOB_MASK     0x3Fu
#define BBK_CMD_STATUS_BUSY_SHIFT   31
#define BBK_CMD_STATUS_BUSY_MASK    0x1u

#define BBK_TIMEOUT_EVENT_SLOT_SHIFT  0
#define BBK_TIMEOUT_EVENT_SLOT_MASK   0x7FFu
#define BBK_TIMEOUT_EVENT_JOB_SHIFT   16
#define BBK_TIMEOUT_EVENT_JOB_MASK    0x3Fu
#define BBK_TIMEOUT_EVENT_VALID_SHIFT 31
#define BBK_TIMEOUT_EVENT_VALID_MASK  0x1u
#define BBK_TIMEOUT_QUEUE_DEPTH       16u

#define BBK_SH_SLOTS_BASE_SHIFT  0
#define BBK_SH_SLOTS_BASE_MASK   0x7FFu
#define BBK_SH_SLOTS_RANGE_SHIFT 16
#define BBK_SH_SLOTS_RANGE_MASK  0x7FFu

#define BBK_SH_FORMAT_IN_TYPE_SHIFT  0
#define BBK_SH_FORMAT_IN_TYPE_MASK   0xFu
#define BBK_SH_FORMAT_OP_SHIFT       4
#define BBK_SH_FORMAT_OP_MASK        0xFu
#define BBK_SH_FORMAT_OUT_TYPE_SHIFT 8
#define BBK_SH_FORMAT_OUT_TYPE_MASK  0xFu
#define BBK_SH_FORMAT_COUNT_SHIFT    16
#define BBK_SH_FORMAT_COUNT_MASK     0x3FFu
#define BBK_SH_FORMAT_OUT_PORT_SHIFT 28
#define BBK_SH_FORMAT_OUT_PORT_MASK  0x3u
#define BBK_SH_FORMAT_INNER_SHIFT    31
#define BBK_SH_FORMAT_INNER_MASK     0x1u

#define BBK_SH_EPOCH_EPOCH_SHIFT        0
#define BBK_SH_EPOCH_EPOCH_MASK         0xFFFFu
#define BBK_SH_EPOCH_PARENT_EPOCH_SHIFT 16
#define BBK_SH_EPOCH_PARENT_EPOCH_MASK  0xFFFFu

#define BBK_SH_TIMING_SCALE_SHIFT   0
#define BBK_SH_TIMING_SCALE_MASK    0xFFu
#define BBK_SH_TIMING_TIMEOUT_SHIFT 16
#define BBK_SH_TIMING_TIMEOUT_MASK  0xFFFFu

#define BBK_SH_PARENT_TAG_SHIFT  0
#define BBK_SH_PARENT_TAG_MASK   0xFFFFu
#define BBK_SH_PARENT_RANK_SHIFT 16
#define BBK_SH_PARENT_RANK_MASK  0x3Fu
#define BBK_SH_PARENT_PORT_SHIFT 24
#define BBK_SH_PARENT_PORT_MASK  0xFFu

#define BBK_SH_GROUP_GROUP_SHIFT   0
#define BBK_SH_GROUP_GROUP_MASK    0xFFFFu
#define BBK_SH_GROUP_QUANTUM_SHIFT 16
#define BBK_SH_GROUP_QUANTUM_MASK  0xFFFFu

#define BBK_SH_ENCAP_IPV6_SHIFT 0
#define BBK_SH_ENCAP_IPV6_MASK  0x1u
#define BBK_SH_ENCAP_VLAN_SHIFT 1
#define BBK_SH_ENCAP_VLAN_MASK  0x1u
#define BBK_SH_ENCAP_DSCP_SHIFT 2
#define BBK_SH_ENCAP_DSCP_MASK  0x3Fu
#define BBK_SH_ENCAP_TTL_SHIFT  8
#define BBK_SH_ENCAP_TTL_MASK   0xFFu
#define BBK_SH_ENCAP_TCI_SHIFT  16
#define BBK_SH_ENCAP_TCI_MASK   0xFFFFu

#define BBK_SH_MAC_HI_MASK 0xFFFFu
#define BBK_SH_UDP_MASK    0xFFFFu

/* AXI4-LITE RESPONSES */
#define BBK_RESP_OKAY   0u
#define BBK_RESP_SLVERR 2u

/* COMMAND OPCODES */
#define BBK_CMD_CREATE   1u
#define BBK_CMD_MODIFY   2u
#define BBK_CMD_TEARDOWN 3u
#define BBK_CMD_LOAD     4u

/* COMMAND RESULT CODES */
#define BBK_RESULT_OK      0u
#define BBK_RESULT_EXISTS  1u
#define BBK_RESULT_NO_JOB  2u
#define BBK_RESULT_OVERLAP 3u
#define BBK_RESULT_CONFIG  4u
#define BBK_RESULT_EPOCH   5u
#define BBK_RESULT_PENDING 6u
#define BBK_RESULT_BAD_CMD 7u

/* ELEMENT TYPES AND OPERATIONS */
#define BBK_TYPE_FP32  0u
#define BBK_TYPE_BF16  1u
#define BBK_TYPE_FP16  2u
#define BBK_TYPE_INT32 3u
#define BBK_TYPE_FIX32 4u
#define BBK_OP_SUM     0u
#define BBK_OP_MIN     1u
#define BBK_OP_MAX     2u
#define BBK_OP_EXACT   3u

/* INGRESS DROP REASONS */
#define BBK_DROP_DISABLED 1u
#define BBK_DROP_TKEEP    2u
#define BBK_DROP_OVERSIZE 3u
#define BBK_DROP_ETH      4u
#define BBK_DROP_IP       5u
#define BBK_DROP_IP_CSUM  6u
#define BBK_DROP_UDP_PORT 7u
#define BBK_DROP_LENGTH   8u
#define BBK_DROP_HEADER   9u
#define BBK_DROP_UDP_CSUM 10u
#define BBK_DROP_REASONS  10u

/* PER-JOB COUNTER KINDS */
#define BBK_STAT_FRAMES     0u
#define BBK_STAT_DUPLICATES 1u
#define BBK_STAT_DROPS      2u
#define BBK_STAT_REPLAYS    3u
#define BBK_STAT_NACKS      4u
#define BBK_STAT_TIMEOUTS   5u
#define BBK_STAT_RESULTS    6u
#define BBK_STAT_DISCARDS   7u
#define BBK_STAT_KINDS      8u

/* JOB STATES */
#define BBK_JOB_FREE 0u
#define BBK_JOB_LIVE 1u
#define BBK_JOB_DOWN 2u

/* NACK REASONS */
#define BBK_NACK_STALE_EPOCH 1u
#define BBK_NACK_NO_JOB      2u
#define BBK_NACK_RESULT_LOST 3u

/* TIME */
#define BBK_UNIT_CYCLES 4096u

#endif
