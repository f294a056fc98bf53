#ifndef RO_TM_REGS_H
#define RO_TM_REGS_H

/* byte offsets from the block base, values of the full-size build */
/* registers take 32-bit writes only, a write with any byte strobe low gets an error response */

#define RO_TM_ID_OFFSET             0x0000u
#define RO_TM_CTRL_OFFSET           0x0004u
#define RO_TM_STATUS_OFFSET         0x0008u
#define RO_TM_IRQ_STATUS_OFFSET     0x0010u
#define RO_TM_IRQ_ENABLE_OFFSET     0x0014u
#define RO_TM_MAX_PKT_LEN_OFFSET    0x0024u
#define RO_TM_STALL_LIMIT_OFFSET    0x0028u
#define RO_TM_REPLAY_TIMEOUT_OFFSET 0x002Cu
#define RO_TM_SCRUB_INTERVAL_OFFSET 0x0030u
#define RO_TM_NAK_LIMIT_OFFSET      0x0034u
#define RO_TM_ERRLOG_ENTRY_OFFSET   0x0040u
#define RO_TM_ERRLOG_POP_OFFSET     0x0044u
#define RO_TM_ERRLOG_CTRL_OFFSET    0x0048u
#define RO_TM_QUARANTINE_FLOW_OFFSET    0x0050u
#define RO_TM_QUARANTINE_RELEASE_OFFSET 0x0054u
#define RO_TM_COUNTER_BASE_OFFSET   0x0100u
#define RO_TM_QUANTUM_BASE_OFFSET   0x1000u
#define RO_TM_CAP_BASE_OFFSET       0x2000u

#define RO_TM_COUNTER_OFFSET(index) (RO_TM_COUNTER_BASE_OFFSET + 4u * (unsigned)(index))
#define RO_TM_QUANTUM_OFFSET(flow)  (RO_TM_QUANTUM_BASE_OFFSET + 4u * (unsigned)(flow))
#define RO_TM_CAP_OFFSET(flow)      (RO_TM_CAP_BASE_OFFSET + 4u * (unsigned)(flow))

/* sizes */
#define RO_TM_NUM_FLOWS    512u
#define RO_TM_NUM_COUNTERS 20u
#define RO_TM_BUF_FLITS    1024u
#define RO_TM_ERRLOG_DEPTH 16u

/* reset values */
#define RO_TM_ID_VALUE              0x524F0100u
#define RO_TM_CTRL_RESET            0x00000000u
#define RO_TM_IRQ_ENABLE_RESET      0x00000000u
#define RO_TM_MAX_PKT_LEN_RESET     128u
#define RO_TM_STALL_LIMIT_RESET     4096u
#define RO_TM_REPLAY_TIMEOUT_RESET  96u
#define RO_TM_SCRUB_INTERVAL_RESET  64u
#define RO_TM_NAK_LIMIT_RESET       8u
#define RO_TM_QUANTUM_RESET         128u
#define RO_TM_CAP_RESET             1024u

/* accepted write ranges, anything else gets an error response and is not stored */
#define RO_TM_MAX_PKT_LEN_MIN       1u
#define RO_TM_MAX_PKT_LEN_MAX       128u
#define RO_TM_LIMIT16_MAX           0xFFFFu
#define RO_TM_REPLAY_TIMEOUT_OFF    0u
#define RO_TM_REPLAY_TIMEOUT_MIN    64u
#define RO_TM_NAK_LIMIT_MAX         0xFFu
#define RO_TM_QUANTUM_MIN           19u
#define RO_TM_QUANTUM_MAX           4095u
#define RO_TM_CAP_MAX               1024u

/* CTRL */
#define RO_TM_CTRL_QUARANTINE_HOLD_SHIFT 0u
#define RO_TM_CTRL_QUARANTINE_HOLD_MASK  0x00000001u

/* STATUS */
#define RO_TM_STATUS_FATAL_ACCOUNTING_SHIFT 0u
#define RO_TM_STATUS_FATAL_ACCOUNTING_MASK  0x00000001u
#define RO_TM_STATUS_FATAL_LINK_SHIFT       1u
#define RO_TM_STATUS_FATAL_LINK_MASK        0x00000002u
#define RO_TM_STATUS_ERRLOG_COUNT_SHIFT     8u
#define RO_TM_STATUS_ERRLOG_COUNT_MASK      0x00001F00u
#define RO_TM_STATUS_ERRLOG_OVERFLOW_SHIFT  16u
#define RO_TM_STATUS_ERRLOG_OVERFLOW_MASK   0x00010000u

/* IRQ_STATUS and IRQ_ENABLE */
#define RO_TM_IRQ_ECC_CORRECTED_SHIFT     0u
#define RO_TM_IRQ_ECC_UNCORRECTABLE_SHIFT 1u
#define RO_TM_IRQ_INGRESS_SHIFT           2u
#define RO_TM_IRQ_STALL_SHIFT             3u
#define RO_TM_IRQ_LINK_SHIFT              4u
#define RO_TM_IRQ_FATAL_SHIFT             5u
#define RO_TM_IRQ_FLOWTAB_SHIFT           6u
#define RO_TM_IRQ_ERRLOG_OVERFLOW_SHIFT   7u

#define RO_TM_IRQ_ECC_CORRECTED_MASK     (1u << RO_TM_IRQ_ECC_CORRECTED_SHIFT)
#define RO_TM_IRQ_ECC_UNCORRECTABLE_MASK (1u << RO_TM_IRQ_ECC_UNCORRECTABLE_SHIFT)
#define RO_TM_IRQ_INGRESS_MASK           (1u << RO_TM_IRQ_INGRESS_SHIFT)
#define RO_TM_IRQ_STALL_MASK             (1u << RO_TM_IRQ_STALL_SHIFT)
#define RO_TM_IRQ_LINK_MASK              (1u << RO_TM_IRQ_LINK_SHIFT)
#define RO_TM_IRQ_FATAL_MASK             (1u << RO_TM_IRQ_FATAL_SHIFT)
#define RO_TM_IRQ_FLOWTAB_MASK           (1u << RO_TM_IRQ_FLOWTAB_SHIFT)
#define RO_TM_IRQ_ERRLOG_OVERFLOW_MASK   (1u << RO_TM_IRQ_ERRLOG_OVERFLOW_SHIFT)
#define RO_TM_IRQ_ALL_MASK               0x000000FFu

/* limit registers */
#define RO_TM_MAX_PKT_LEN_MASK    0x000000FFu
#define RO_TM_STALL_LIMIT_MASK    0x0000FFFFu
#define RO_TM_REPLAY_TIMEOUT_MASK 0x0000FFFFu
#define RO_TM_SCRUB_INTERVAL_MASK 0x0000FFFFu
#define RO_TM_NAK_LIMIT_MASK      0x000000FFu
#define RO_TM_QUANTUM_MASK        0x00000FFFu
#define RO_TM_CAP_MASK            0x000007FFu

/* ERRLOG_ENTRY, all zero while the log is empty */
#define RO_TM_ERRLOG_ENTRY_TYPE_SHIFT 0u
#define RO_TM_ERRLOG_ENTRY_TYPE_MASK  0x0000000Fu
#define RO_TM_ERRLOG_ENTRY_FLOW_SHIFT 4u
#define RO_TM_ERRLOG_ENTRY_FLOW_MASK  0x00001FF0u
#define RO_TM_ERRLOG_ENTRY_INFO_SHIFT 16u
#define RO_TM_ERRLOG_ENTRY_INFO_MASK  0xFFFF0000u

/* QUARANTINE_FLOW; QUARANTINE_RELEASE takes a flow number below RO_TM_NUM_FLOWS */
#define RO_TM_QUARANTINE_FLOW_VALID_SHIFT 31u
#define RO_TM_QUARANTINE_FLOW_VALID_MASK  0x80000000u
#define RO_TM_QUARANTINE_FLOW_FLOW_SHIFT  0u
#define RO_TM_QUARANTINE_FLOW_FLOW_MASK   0x000001FFu

/* ERRLOG_CTRL */
#define RO_TM_ERRLOG_CTRL_CLEAR_OVERFLOW_SHIFT 0u
#define RO_TM_ERRLOG_CTRL_CLEAR_OVERFLOW_MASK  0x00000001u

/* error log entry types */
#define RO_TM_ERR_NONE              0u
#define RO_TM_ERR_PARITY            1u
#define RO_TM_ERR_OVERLENGTH        2u
#define RO_TM_ERR_MISSING_TAIL      3u
#define RO_TM_ERR_HEADLESS          4u
#define RO_TM_ERR_ECC_CORRECTED     5u
#define RO_TM_ERR_ECC_UNCORRECTABLE 6u
#define RO_TM_ERR_FLOWTAB_PARITY    8u
#define RO_TM_ERR_STALL             9u
#define RO_TM_ERR_ACK_DAMAGED       10u
#define RO_TM_ERR_NAK               11u
#define RO_TM_ERR_REPLAY_TIMEOUT    12u
#define RO_TM_ERR_NAK_LIMIT         13u
#define RO_TM_ERR_ACCOUNTING        14u
#define RO_TM_ERR_XOFF_DISCARD      15u

/* counter indices */
#define RO_TM_COUNTER_FLIT_IN            0u
#define RO_TM_COUNTER_PKT_IN             1u
#define RO_TM_COUNTER_FLIT_SENT          2u
#define RO_TM_COUNTER_PKT_SENT           3u
#define RO_TM_COUNTER_STOMP_SENT         4u
#define RO_TM_COUNTER_DISCARD_XOFF       5u
#define RO_TM_COUNTER_DISCARD_HEADLESS   6u
#define RO_TM_COUNTER_DISCARD_QUARANTINE 7u
#define RO_TM_COUNTER_DISCARD_NOSPACE    8u
#define RO_TM_COUNTER_PARITY_ERROR       9u
#define RO_TM_COUNTER_OVERLENGTH         10u
#define RO_TM_COUNTER_MISSING_TAIL       11u
#define RO_TM_COUNTER_ECC_CORRECTED      12u
#define RO_TM_COUNTER_ECC_UNCORRECTABLE  13u
#define RO_TM_COUNTER_FLOWTAB_PARITY     14u
#define RO_TM_COUNTER_STALL_TIMEOUT      15u
#define RO_TM_COUNTER_REPLAY             16u
#define RO_TM_COUNTER_NAK                17u
#define RO_TM_COUNTER_ACK_DAMAGED        18u
#define RO_TM_COUNTER_REPLAY_TIMEOUT     19u

#endif
