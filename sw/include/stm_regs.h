/* Stettler-TM register map */

#ifndef STM_REGS_H
#define STM_REGS_H

/* Direct registers */
#define STM_REG_ID                   0x0000u
#define STM_REG_CTRL                 0x0004u
#define STM_REG_STATUS               0x0008u
#define STM_REG_IRQ_STATUS           0x0010u
#define STM_REG_IRQ_ENABLE           0x0014u
#define STM_REG_TIMEOUT              0x0020u
#define STM_REG_RESYNC_INTERVAL      0x0024u
#define STM_REG_WATCHDOG_INTERVAL    0x0028u
#define STM_REG_SHARED_MAX           0x002Cu
#define STM_REG_ENGINE_LIFETIME      0x0030u
#define STM_REG_TBL_ID               0x0040u
#define STM_REG_TBL_INDEX            0x0044u
#define STM_REG_TBL_DATA0            0x0048u
#define STM_REG_TBL_DATA1            0x004Cu
#define STM_REG_TBL_CMD              0x0050u
#define STM_REG_TBL_STATUS           0x0054u
#define STM_REG_TIMEOUT_LOG          0x0060u
#define STM_REG_TIMEOUT_LOG_LOST     0x0064u
#define STM_REG_LATE_LOG             0x0068u
#define STM_REG_LATE_LOG_LOST        0x006Cu
#define STM_REG_FLUSH                0x0080u
#define STM_REG_FLUSH_COUNT          0x0084u
#define STM_REG_QUARANTINE_LOG       0x0088u
#define STM_REG_AUDIT_STATUS         0x008Cu
#define STM_REG_STUCK_LOG            0x0090u
#define STM_REG_ECC_ADDR_DESC        0x00A0u
#define STM_REG_ECC_ADDR_LINK0       0x00A4u
#define STM_REG_ECC_ADDR_LINK1       0x00A8u
#define STM_REG_ECC_ADDR_ROB         0x00ACu

/* Counters, 32 bits, wrapping */
#define STM_REG_CNT_TICKETS          0x0100u
#define STM_REG_CNT_COMPLETIONS      0x0104u
#define STM_REG_CNT_DUPLICATES       0x0108u
#define STM_REG_CNT_LATE             0x010Cu
#define STM_REG_CNT_OUT_OF_WINDOW    0x0110u
#define STM_REG_CNT_SKIPS            0x0114u
#define STM_REG_CNT_RELEASED         0x0118u
#define STM_REG_CNT_UNORDERED        0x011Cu
#define STM_REG_CNT_TIMEOUTS         0x0120u
#define STM_REG_CNT_ACCEPTED         0x0140u
#define STM_REG_CNT_DEQUEUED         0x0144u
#define STM_REG_CNT_DROP_QUEUE       0x0148u
#define STM_REG_CNT_DROP_GROUP       0x014Cu
#define STM_REG_CNT_DROP_SHARED      0x0150u
#define STM_REG_CNT_DROP_POOL        0x0154u
#define STM_REG_CNT_DROP_ERROR       0x0158u
#define STM_REG_CNT_DROP_FLUSH       0x015Cu
#define STM_REG_CNT_DROP_QUARANTINE  0x0160u
#define STM_REG_FREE_COUNT           0x0164u
#define STM_REG_CNT_ECC_SINGLE       0x0168u
#define STM_REG_CNT_ECC_DOUBLE       0x016Cu
#define STM_REG_CNT_ECC_DROPPED      0x0170u
#define STM_REG_CNT_FLUSHED          0x0174u
#define STM_REG_CNT_SCRUB_FIXED      0x0178u
#define STM_REG_CNT_SENT             0x0180u
#define STM_REG_CNT_RESYNCS          0x0184u
#define STM_REG_CNT_ECC_DESC_SINGLE  0x01A0u
#define STM_REG_CNT_ECC_DESC_DOUBLE  0x01A4u
#define STM_REG_CNT_ECC_LINK_SINGLE  0x01A8u
#define STM_REG_CNT_ECC_LINK_DOUBLE  0x01ACu
#define STM_REG_CNT_ECC_ROB_SINGLE   0x01B0u
#define STM_REG_CNT_ECC_ROB_DOUBLE   0x01B4u

/* Fixed and reset values */
#define STM_ID_VALUE                 0x53544D31u
#define STM_TIMEOUT_RESET            0x00004000u
#define STM_RESYNC_INTERVAL_RESET    0x00000400u
#define STM_WATCHDOG_INTERVAL_RESET  0x00010000u
#define STM_SHARED_MAX_RESET         0x00010000u
#define STM_ENGINE_LIFETIME_RESET    0x00010000u

/* CTRL */
#define STM_CTRL_SOFT_RESET_SHIFT    0u
#define STM_CTRL_SOFT_RESET_MASK     0x00000001u

/* STATUS */
#define STM_STATUS_INIT_DONE_SHIFT   0u
#define STM_STATUS_INIT_DONE_MASK    0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define STM_IRQ_INIT_DONE_SHIFT      0u
#define STM_IRQ_REJECT_SHIFT         1u
#define STM_IRQ_DROP_SHIFT           2u
#define STM_IRQ_RESYNC_SHIFT         3u
#define STM_IRQ_ECC_SINGLE_SHIFT     4u
#define STM_IRQ_ECC_DOUBLE_SHIFT     5u
#define STM_IRQ_TIMEOUT_SHIFT        6u
#define STM_IRQ_QUARANTINE_SHIFT     7u
#define STM_IRQ_AUDIT_SHIFT          8u
#define STM_IRQ_STUCK_SHIFT          9u
#define STM_IRQ_FLUSH_DONE_SHIFT     10u
#define STM_IRQ_INIT_DONE            (1u << STM_IRQ_INIT_DONE_SHIFT)
#define STM_IRQ_REJECT               (1u << STM_IRQ_REJECT_SHIFT)
#define STM_IRQ_DROP                 (1u << STM_IRQ_DROP_SHIFT)
#define STM_IRQ_RESYNC               (1u << STM_IRQ_RESYNC_SHIFT)
#define STM_IRQ_ECC_SINGLE           (1u << STM_IRQ_ECC_SINGLE_SHIFT)
#define STM_IRQ_ECC_DOUBLE           (1u << STM_IRQ_ECC_DOUBLE_SHIFT)
#define STM_IRQ_TIMEOUT              (1u << STM_IRQ_TIMEOUT_SHIFT)
#define STM_IRQ_QUARANTINE           (1u << STM_IRQ_QUARANTINE_SHIFT)
#define STM_IRQ_AUDIT                (1u << STM_IRQ_AUDIT_SHIFT)
#define STM_IRQ_STUCK                (1u << STM_IRQ_STUCK_SHIFT)
#define STM_IRQ_FLUSH_DONE           (1u << STM_IRQ_FLUSH_DONE_SHIFT)
#define STM_IRQ_ALL                  0x000007FFu

/* SHARED_MAX */
#define STM_SHARED_MAX_MASK          0x0001FFFFu

/* TIMEOUT_LOG and LATE_LOG entries; a read removes the entry */
#define STM_LOG_DEPTH                16u
#define STM_LOG_VALID                0x80000000u
#define STM_LOG_FLOW_SHIFT           16u
#define STM_LOG_FLOW_MASK            0x00000FFFu
#define STM_LOG_TICKET_SHIFT         0u
#define STM_LOG_TICKET_MASK          0x00000FFFu

/* FLUSH: write the queue with START to flush it; reads START while busy */
#define STM_FLUSH_START              0x80000000u
#define STM_FLUSH_QUEUE_MASK         0x00000FFFu

/* QUARANTINE_LOG and STUCK_LOG entries; a read removes the entry */
#define STM_QUEUE_LOG_MASK           0x00000FFFu

/* ECC_ADDR_DESC, ECC_ADDR_LINK0, ECC_ADDR_LINK1 and ECC_ADDR_ROB */
#define STM_ECC_ADDR_DOUBLE          0x80000000u
#define STM_ECC_ADDR_VALID           0x40000000u
#define STM_ECC_ADDR_MASK            0x0000FFFFu

/* AUDIT_STATUS */
#define STM_AUDIT_POOL               0x00000001u
#define STM_AUDIT_COUNT              0x00000002u

/* Table window */
#define STM_TBL_ID_MASK              0x000000FFu
#define STM_TBL_INDEX_MASK           0x0000FFFFu
#define STM_TBL_CMD_READ             0x00000001u
#define STM_TBL_CMD_WRITE            0x00000002u
#define STM_TBL_STATUS_BUSY          0x00000001u
#define STM_TBL_STATUS_ERROR         0x00000002u

/* Table identifiers */
#define STM_TBL_FLOW                 0x01u
#define STM_TBL_QUEUE                0x02u
#define STM_TBL_QUEUE_STAT           0x03u
#define STM_TBL_QUEUE_DROP           0x04u
#define STM_TBL_GROUP_ADM            0x05u
#define STM_TBL_QUEUE_SCHED          0x06u
#define STM_TBL_GROUP_SCHED          0x07u
#define STM_TBL_PORT                 0x08u
#define STM_TBL_CALENDAR             0x09u
#define STM_TBL_PORT_SCHED           0x0Au
#define STM_TBL_QUEUE_SHAPE          0x0Bu
#define STM_TBL_GROUP_SHAPE          0x0Cu
#define STM_TBL_PORT_SHAPE           0x0Du
#define STM_TBL_LAYOUT_CAL           0x0Eu
#define STM_TBL_LAYOUT_PORT          0x0Fu
#define STM_TBL_LAYOUT_GRP           0x10u
#define STM_TBL_LAYOUT               0x11u

/* Table fields as bit offsets and masks in the 64-bit word {TBL_DATA1, TBL_DATA0} */
#define STM_FLOW_MODE_SHIFT          0u
#define STM_FLOW_MODE_MASK           0x1ull
#define STM_FLOW_PENDING_SHIFT       1u
#define STM_FLOW_PENDING_MASK        0x1ull
#define STM_FLOW_NEXT_TICKET_SHIFT   16u
#define STM_FLOW_NEXT_TICKET_MASK    0xFFFull
#define STM_FLOW_NOW_SERVING_SHIFT   32u
#define STM_FLOW_NOW_SERVING_MASK    0xFFFull
#define STM_FLOW_BOUNDARY_SHIFT      48u
#define STM_FLOW_BOUNDARY_MASK       0xFFFull

#define STM_QUEUE_ENABLE_SHIFT       0u
#define STM_QUEUE_ENABLE_MASK        0x1ull
#define STM_QUEUE_GROUP_SHIFT        8u
#define STM_QUEUE_GROUP_MASK         0xFFull
#define STM_QUEUE_MAXIMUM_SHIFT      16u
#define STM_QUEUE_MAXIMUM_MASK       0x1FFFFull
#define STM_QUEUE_RESERVED_SHIFT     40u
#define STM_QUEUE_RESERVED_MASK      0x1FFFFull

#define STM_QUEUE_STAT_LENGTH_SHIFT  0u
#define STM_QUEUE_STAT_LENGTH_MASK   0x1FFFFull

#define STM_QUEUE_DROP_COUNT_SHIFT   0u
#define STM_QUEUE_DROP_COUNT_MASK    0xFFFFFFFFull

#define STM_GROUP_ADM_MAXIMUM_SHIFT  0u
#define STM_GROUP_ADM_MAXIMUM_MASK   0x1FFFFull
#define STM_GROUP_ADM_OCCUPANCY_SHIFT 32u
#define STM_GROUP_ADM_OCCUPANCY_MASK 0x1FFFFull

#define STM_QUEUE_SCHED_PRIORITY_SHIFT 0u
#define STM_QUEUE_SCHED_PRIORITY_MASK  0x7ull
#define STM_QUEUE_SCHED_QUANTUM_SHIFT  16u
#define STM_QUEUE_SCHED_QUANTUM_MASK   0xFFFFFull

#define STM_GROUP_SCHED_MODE_SHIFT   0u
#define STM_GROUP_SCHED_MODE_MASK    0x3ull
#define STM_GROUP_SCHED_PORT_SHIFT   8u
#define STM_GROUP_SCHED_PORT_MASK    0xFull
#define STM_GROUP_SCHED_PRIORITY_SHIFT 16u
#define STM_GROUP_SCHED_PRIORITY_MASK  0x7ull
#define STM_GROUP_SCHED_QUANTUM_SHIFT  32u
#define STM_GROUP_SCHED_QUANTUM_MASK   0xFFFFFull
#define STM_GROUP_MODE_SP            0u
#define STM_GROUP_MODE_DWRR          1u
#define STM_GROUP_MODE_SHAPED        2u
#define STM_QUANTUM_MIN              9216u

/* PORT_SCHED; the modes are those of GROUP_SCHED */
#define STM_PORT_SCHED_MODE_SHIFT    0u
#define STM_PORT_SCHED_MODE_MASK     0x3ull

/* QUEUE_SHAPE, GROUP_SHAPE and PORT_SHAPE: entry 2n + bucket of node n */
#define STM_SHAPE_COMMITTED          0u
#define STM_SHAPE_PEAK               1u
#define STM_SHAPE_RATE_SHIFT         0u
#define STM_SHAPE_RATE_MASK          0x1FFFFFFFFull
#define STM_SHAPE_RATE_FRACTION_BITS 26u
#define STM_SHAPE_RATE_MIN           18641u
#define STM_SHAPE_BURST_SHIFT        40u
#define STM_SHAPE_BURST_MASK         0xFFFFFFull
#define STM_SHAPE_BURST_MIN          9216u

#define STM_PORT_LIMIT_SHIFT         0u
#define STM_PORT_LIMIT_MASK          0xFFFFull
#define STM_PORT_SENT_SHIFT          16u
#define STM_PORT_SENT_MASK           0xFFFFull
#define STM_PORT_CONSUMED_SHIFT      32u
#define STM_PORT_CONSUMED_MASK       0xFFFFull
#define STM_PORT_LIMIT_RESET         32u

#define STM_CALENDAR_PORT_SHIFT      0u
#define STM_CALENDAR_PORT_MASK       0xFull
#define STM_CALENDAR_SLOTS           16u

#define STM_LAYOUT_CAL_PORT_SHIFT    0u
#define STM_LAYOUT_CAL_PORT_MASK     0xFull
#define STM_LAYOUT_PORT_LIMIT_SHIFT  0u
#define STM_LAYOUT_PORT_LIMIT_MASK   0xFFFFull
#define STM_LAYOUT_GRP_PORT_SHIFT    0u
#define STM_LAYOUT_GRP_PORT_MASK     0xFull
#define STM_LAYOUT_START             0x1ull
#define STM_LAYOUT_BUSY              0x1ull
#define STM_LAYOUT_SWITCHES_SHIFT    32u
#define STM_LAYOUT_SWITCHES_MASK     0xFFFFFFFFull

#endif
