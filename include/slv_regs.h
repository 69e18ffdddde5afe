/* Silverton-PMC register map */

#ifndef SLV_REGS_H
#define SLV_REGS_H

/* Identification and status */
#define SLV_ID                        0x000u
#define SLV_ID_VALUE                  0x534C5601u
#define SLV_PARAM_PORTS               0x004u
#define SLV_PARAM_PORTS_HOSTS_SHIFT   0u
#define SLV_PARAM_PORTS_HOSTS_MASK    0x000000FFu
#define SLV_PARAM_PORTS_MPORTS_SHIFT  8u
#define SLV_PARAM_PORTS_MPORTS_MASK   0x0000FF00u
#define SLV_PARAM_PORTS_PIPES_SHIFT   16u
#define SLV_PARAM_PORTS_PIPES_MASK    0x00FF0000u
#define SLV_PARAM_PORTS_RANGES_SHIFT  24u
#define SLV_PARAM_PORTS_RANGES_MASK   0xFF000000u
#define SLV_PARAM_POOLS               0x008u
#define SLV_PARAM_POOLS_ENTRIES_SHIFT 0u
#define SLV_PARAM_POOLS_ENTRIES_MASK  0x0000FFFFu
#define SLV_PARAM_POOLS_SLOTS_SHIFT   16u
#define SLV_PARAM_POOLS_SLOTS_MASK    0xFFFF0000u
#define SLV_PARAM_BLOCKS              0x00Cu
#define SLV_PARAM_BLOCKS_COUNT_SHIFT  0u
#define SLV_PARAM_BLOCKS_COUNT_MASK   0x0000FFFFu
#define SLV_PARAM_BLOCKS_SHIFT_SHIFT  16u
#define SLV_PARAM_BLOCKS_SHIFT_MASK   0x00FF0000u
#define SLV_STATUS                    0x010u
#define SLV_STATUS_INIT_DONE          0x00000001u
#define SLV_STATUS_DCM_BUSY           0x00000002u

/* Interrupt */
#define SLV_IRQ_STATUS                0x020u
#define SLV_IRQ_ENABLE                0x024u
#define SLV_IRQ_EVENT                 0x00000001u
#define SLV_IRQ_ERROR                 0x00000002u
#define SLV_IRQ_CMD_DONE              0x00000004u
#define SLV_IRQ_RANGE_REFUSED         0x00000008u
#define SLV_IRQ_QOS_REFUSED           0x00000010u

/* Commands */
#define SLV_CMD                       0x040u
#define SLV_CMD_BLOCK_SHIFT           0u
#define SLV_CMD_BLOCK_MASK            0x000007FFu
#define SLV_CMD_OPCODE_SHIFT          12u
#define SLV_CMD_OPCODE_MASK           0x00007000u
#define SLV_CMD_COHERENT              0x00008000u
#define SLV_CMD_OWNERS_SHIFT          16u
#define SLV_CMD_OWNERS_MASK           0x00FF0000u
#define SLV_CMD_WAYS_SHIFT            24u
#define SLV_CMD_WAYS_MASK             0x03000000u
#define SLV_CMD_GRANULE_SHIFT         28u
#define SLV_CMD_GRANULE_MASK          0x70000000u
#define SLV_CMD_COUNT                 0x044u
#define SLV_CMD_COUNT_MASK            0x00000007u

#define SLV_CMD_ADD                   0u
#define SLV_CMD_RELEASE               1u
#define SLV_CMD_MOVE                  2u
#define SLV_CMD_SET_INTERLEAVE        3u

#define SLV_WAYS_1                    0u
#define SLV_WAYS_2                    1u
#define SLV_WAYS_4                    2u
#define SLV_GRANULE_MAX               4u

#define SLV_CMD_DONE                  0u
#define SLV_CMD_ERR_NOT_FREE          1u
#define SLV_CMD_ERR_NOT_ASSIGNED      2u
#define SLV_CMD_ERR_GROUP_BUSY        3u
#define SLV_CMD_ERR_BAD_WAYS          4u
#define SLV_CMD_ERR_BAD_GRANULE       5u
#define SLV_CMD_ERR_NO_OWNER          6u
#define SLV_CMD_ERR_BAD_OPCODE        7u
#define SLV_CMD_ERR_BAD_BLOCK         8u
#define SLV_CMD_ERR_QUEUE_FULL        15u

/* Event log */
#define SLV_EVENT                     0x048u
#define SLV_EVENT_VALID               0x80000000u
#define SLV_EVENT_CODE_SHIFT          27u
#define SLV_EVENT_CODE_MASK           0x78000000u
#define SLV_EVENT_HOST_SHIFT          24u
#define SLV_EVENT_HOST_MASK           0x07000000u
#define SLV_EVENT_INFO_SHIFT          0u
#define SLV_EVENT_INFO_MASK           0x00FFFFFFu
#define SLV_EVENT_COUNT               0x04Cu
#define SLV_EVENT_COUNT_MASK          0x0000001Fu
#define SLV_EVENT_OVERFLOW            0x050u
#define SLV_EVENT_OVERFLOW_MASK       0x0000FFFFu

#define SLV_EVT_CMD_RESULT            0u
#define SLV_EVT_DUP_TAG               1u
#define SLV_EVT_CREDIT_OVERRUN        2u
#define SLV_EVT_RANGE_REFUSED         3u
#define SLV_EVT_PORT_RESET            4u
#define SLV_EVT_BAD_BIRSP             5u
#define SLV_EVT_QOS_REFUSED           6u

/* Info of SLV_EVT_CMD_RESULT */
#define SLV_EVENT_RESULT_SHIFT        11u
#define SLV_EVENT_RESULT_MASK         0x00007800u
#define SLV_EVENT_BLOCK_SHIFT         0u
#define SLV_EVENT_BLOCK_MASK          0x000007FFu

/* Info of SLV_EVT_RANGE_REFUSED */
#define SLV_EVENT_RANGE_SHIFT         8u
#define SLV_EVENT_RANGE_MASK          0x00000300u
#define SLV_EVENT_REASON_SHIFT        0u
#define SLV_EVENT_REASON_MASK         0x0000000Fu

/* Info of SLV_EVT_QOS_REFUSED */
#define SLV_EVENT_MIN_SHIFT           0u
#define SLV_EVENT_MIN_MASK            0x0000FFFFu
#define SLV_EVENT_ENTRIES_OVER        0x00010000u
#define SLV_EVENT_SLOTS_OVER          0x00020000u

/* Error record queue */
#define SLV_ERROR_LO                  0x054u
#define SLV_ERROR_HI                  0x058u
#define SLV_ERROR_HI_VALID            0x80000000u
#define SLV_ERROR_HI_CODE_SHIFT       28u
#define SLV_ERROR_HI_CODE_MASK        0x70000000u
#define SLV_ERROR_HI_HOST_SHIFT       24u
#define SLV_ERROR_HI_HOST_MASK        0x07000000u
#define SLV_ERROR_HI_TAG_SHIFT        16u
#define SLV_ERROR_HI_TAG_MASK         0x007F0000u
#define SLV_ERROR_HI_MPORT_SHIFT      12u
#define SLV_ERROR_HI_MPORT_MASK       0x00003000u
#define SLV_ERROR_HI_LINE_SHIFT       0u
#define SLV_ERROR_HI_LINE_MASK        0x00000003u
#define SLV_ERROR_COUNT               0x05Cu
#define SLV_ERROR_COUNT_MASK          0x0000001Fu
#define SLV_ERROR_OVERFLOW            0x060u
#define SLV_ERROR_OVERFLOW_MASK       0x0000FFFFu

#define SLV_ERR_POISON_READ           0u
#define SLV_ERR_SCRUB                 1u
#define SLV_ERR_WRITE                 2u
#define SLV_ERR_PROTOCOL              3u

/* Port resets */
#define SLV_PORT_RESET                0x080u
#define SLV_PORT_RESET_ACTIVE         0x084u

/* Patrol scrub */
#define SLV_SCRUB_CTRL                0x0A0u
#define SLV_SCRUB_CTRL_ENABLE         0x00000001u
#define SLV_SCRUB_INTERVAL            0x0A4u
#define SLV_SCRUB_INTERVAL_MASK       0x0000FFFFu
#define SLV_SCRUB_START_LO            0x0A8u
#define SLV_SCRUB_START_HI            0x0ACu
#define SLV_SCRUB_END_LO              0x0B0u
#define SLV_SCRUB_END_HI              0x0B4u
#define SLV_SCRUB_POSITION_LO         0x0B8u
#define SLV_SCRUB_POSITION_HI         0x0BCu
#define SLV_SCRUB_HI_MASK             0x00000001u

/* Load class */
#define SLV_LOAD_THRESHOLD(level)     (0x0C0u + 0x4u * (level))
#define SLV_LOAD_THRESHOLD_MASK       0x000001FFu

/* Range staging and commit */
#define SLV_RANGE_HPA_BASE_LO         0x100u
#define SLV_RANGE_HPA_BASE_HI         0x104u
#define SLV_RANGE_HPA_LIMIT_LO        0x108u
#define SLV_RANGE_HPA_LIMIT_HI        0x10Cu
#define SLV_RANGE_DPA_BASE            0x110u
#define SLV_RANGE_ENABLE              0x114u
#define SLV_RANGE_SELECT              0x118u
#define SLV_RANGE_SELECT_RANGE_SHIFT  0u
#define SLV_RANGE_SELECT_RANGE_MASK   0x00000003u
#define SLV_RANGE_SELECT_HOST_SHIFT   8u
#define SLV_RANGE_SELECT_HOST_MASK    0x00000700u
#define SLV_RANGE_COMMIT              0x11Cu
#define SLV_RANGE_COMMIT_GO           0x00000001u
#define SLV_RANGE_COMMIT_RESULT_MASK  0x0000000Fu
#define SLV_RANGE_HI_MASK             0x0000000Fu
#define SLV_RANGE_DPA_BASE_MASK       0x000007FFu

#define SLV_RANGE_ACCEPTED            0u
#define SLV_RANGE_HPA_OVERLAP         1u
#define SLV_RANGE_DPA_OVERLAP         2u
#define SLV_RANGE_HOST_COHERENT       3u
#define SLV_RANGE_BAD_HOST            4u
#define SLV_RANGE_BAD_BOUNDS          5u

/* Per-host QoS */
#define SLV_QOS_BASE                  0x200u
#define SLV_QOS_HOST_STRIDE           0x10u
#define SLV_QOS_WEIGHT(host)          (SLV_QOS_BASE + SLV_QOS_HOST_STRIDE * (host) + 0x0u)
#define SLV_QOS_RATE(host)            (SLV_QOS_BASE + SLV_QOS_HOST_STRIDE * (host) + 0x4u)
#define SLV_QOS_BURST(host)           (SLV_QOS_BASE + SLV_QOS_HOST_STRIDE * (host) + 0x8u)
#define SLV_QOS_MIN(host)             (SLV_QOS_BASE + SLV_QOS_HOST_STRIDE * (host) + 0xCu)
#define SLV_QOS_WEIGHT_MASK           0x000000FFu
#define SLV_QOS_RATE_MASK             0x0000FFFFu
#define SLV_QOS_BURST_MASK            0x0000FFFFu
#define SLV_QOS_MIN_ENTRIES_SHIFT     0u
#define SLV_QOS_MIN_ENTRIES_MASK      0x000000FFu
#define SLV_QOS_MIN_SLOTS_SHIFT       8u
#define SLV_QOS_MIN_SLOTS_MASK        0x0000FF00u

/* Protocol error counters */
#define SLV_PORT_ERR_BASE             0x300u
#define SLV_PORT_ERR_HOST_STRIDE      0x8u
#define SLV_PORT_ERR_COUNT0(host)     (SLV_PORT_ERR_BASE + SLV_PORT_ERR_HOST_STRIDE * (host) + 0x0u)
#define SLV_PORT_ERR_COUNT1(host)     (SLV_PORT_ERR_BASE + SLV_PORT_ERR_HOST_STRIDE * (host) + 0x4u)
#define SLV_PORT_ERR_REQ_DUP_SHIFT    0u
#define SLV_PORT_ERR_REQ_DUP_MASK     0x000000FFu
#define SLV_PORT_ERR_RWD_DUP_SHIFT    8u
#define SLV_PORT_ERR_RWD_DUP_MASK     0x0000FF00u
#define SLV_PORT_ERR_REQ_OVERRUN_SHIFT 16u
#define SLV_PORT_ERR_REQ_OVERRUN_MASK 0x00FF0000u
#define SLV_PORT_ERR_RWD_OVERRUN_SHIFT 24u
#define SLV_PORT_ERR_RWD_OVERRUN_MASK 0xFF000000u
#define SLV_PORT_ERR_BIRSP_OVERRUN_SHIFT 0u
#define SLV_PORT_ERR_BIRSP_OVERRUN_MASK 0x000000FFu
#define SLV_PORT_ERR_BIRSP_BAD_SHIFT  8u
#define SLV_PORT_ERR_BIRSP_BAD_MASK   0x0000FF00u
#define SLV_PORT_ERR_COUNT_MAX        255u

/* Decoder range views */
#define SLV_RANGE_VIEW_BASE           0x400u
#define SLV_RANGE_HOST_STRIDE         0x80u
#define SLV_RANGE_STRIDE              0x20u
#define SLV_RANGE_VIEW(host, range)   \
  (SLV_RANGE_VIEW_BASE + SLV_RANGE_HOST_STRIDE * (host) + SLV_RANGE_STRIDE * (range))
#define SLV_RANGE_VIEW_HPA_BASE_LO    0x00u
#define SLV_RANGE_VIEW_HPA_BASE_HI    0x04u
#define SLV_RANGE_VIEW_HPA_LIMIT_LO   0x08u
#define SLV_RANGE_VIEW_HPA_LIMIT_HI   0x0Cu
#define SLV_RANGE_VIEW_DPA_BASE       0x10u
#define SLV_RANGE_VIEW_ENABLE         0x14u

#endif
