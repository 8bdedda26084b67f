/* Slope-HN APB register offsets and fields */
#ifndef SLH_REGS_H
#define SLH_REGS_H

/* Offsets of the fixed registers */
#define SLH_ID              0x000u
#define SLH_BUILD           0x004u
#define SLH_STATUS          0x008u
#define SLH_SWAP            0x00Cu
#define SLH_LOCKED_WAYS     0x010u
#define SLH_SNOOP_TIMEOUT   0x014u
#define SLH_COMPACK_TIMEOUT 0x018u
#define SLH_IRQ_STATUS      0x01Cu
#define SLH_IRQ_ENABLE      0x020u
#define SLH_TC_ENTRIES      0x030u
#define SLH_REGION_BUSY     0x034u

/* Schedule tables */
#define SLH_NUM_SLOTS        32u
#define SLH_SHADOW_SLOT(s)   (0x100u + 0x4u * (unsigned)(s))
#define SLH_ACTIVE_SLOT(s)   (0x200u + 0x4u * (unsigned)(s))

/* Region table */
#define SLH_NUM_REGIONS         16u
#define SLH_REGION_STRIDE       0x20u
#define SLH_REGION_CTRL(r)      (0x400u + SLH_REGION_STRIDE * (unsigned)(r))
#define SLH_REGION_BASE_LO(r)   (0x404u + SLH_REGION_STRIDE * (unsigned)(r))
#define SLH_REGION_BASE_HI(r)   (0x408u + SLH_REGION_STRIDE * (unsigned)(r))
#define SLH_REGION_LIMIT_LO(r)  (0x40Cu + SLH_REGION_STRIDE * (unsigned)(r))
#define SLH_REGION_LIMIT_HI(r)  (0x410u + SLH_REGION_STRIDE * (unsigned)(r))

/* ID */
#define SLH_ID_VALUE 0x534C4801u

/* BUILD */
#define SLH_BUILD_POOL_MASK          0x00000001u
#define SLH_BUILD_POOL_SHIFT         0
#define SLH_BUILD_SLC_KIB_DIV4_MASK  0x0000FF00u
#define SLH_BUILD_SLC_KIB_DIV4_SHIFT 8
#define SLH_BUILD_FILTER_DIV64_MASK  0xFFFF0000u
#define SLH_BUILD_FILTER_DIV64_SHIFT 16

/* STATUS */
#define SLH_STATUS_INIT_DONE_MASK     0x00000001u
#define SLH_STATUS_INIT_DONE_SHIFT    0
#define SLH_STATUS_SWAP_PENDING_MASK  0x00000002u
#define SLH_STATUS_SWAP_PENDING_SHIFT 1
#define SLH_STATUS_SLOT_MASK          0x00001F00u
#define SLH_STATUS_SLOT_SHIFT         8
#define SLH_STATUS_FRAME_PARITY_MASK  0x00010000u
#define SLH_STATUS_FRAME_PARITY_SHIFT 16

/* SWAP (write 1 to request, reads 1 while pending) */
#define SLH_SWAP_REQUEST_MASK  0x00000001u
#define SLH_SWAP_REQUEST_SHIFT 0

/* LOCKED_WAYS, SNOOP_TIMEOUT and COMPACK_TIMEOUT */
#define SLH_LOCKED_WAYS_MASK           0x000000FFu
#define SLH_LOCKED_WAYS_SHIFT          0
#define SLH_SNOOP_TIMEOUT_CYCLES_MASK  0x000000FFu
#define SLH_SNOOP_TIMEOUT_CYCLES_SHIFT 0
#define SLH_SNOOP_TIMEOUT_RESET        24u
#define SLH_COMPACK_TIMEOUT_CYCLES_MASK  0x000000FFu
#define SLH_COMPACK_TIMEOUT_CYCLES_SHIFT 0
#define SLH_COMPACK_TIMEOUT_RESET        2u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define SLH_IRQ_SNOOP_TIMEOUT    0x00000001u
#define SLH_IRQ_COMPACK_TIMEOUT  0x00000002u
#define SLH_IRQ_DRAM_WRITE_ERROR 0x00000004u
#define SLH_IRQ_DRAM_READ_ERROR  0x00000008u
#define SLH_IRQ_BOUND_VIOLATION  0x00000010u
#define SLH_IRQ_MAINT_DONE       0x00000020u
#define SLH_IRQ_MAINT_ERROR      0x00000040u
#define SLH_IRQ_ALL              0x0000007Fu

/* TC_ENTRIES: reserved entries of cluster c that may hold time-critical
 * transactions at once, 1 or 2. A write of 0 or 3 leaves a field as it was. */
#define SLH_TC_ENTRIES_MASK(c)  (0x3u << (2u * (unsigned)(c)))
#define SLH_TC_ENTRIES_SHIFT(c) (2u * (unsigned)(c))
#define SLH_TC_ENTRIES_RESET    0x00000055u

/* REGION_BUSY (RO): bit r while a transaction admitted under region r is
 * live. Disable a region and wait for its bit to clear before rewriting it. */
#define SLH_REGION_BUSY_BIT(r) (1u << (unsigned)(r))

/* SHADOW_SLOT and ACTIVE_SLOT */
#define SLH_SLOT_OWNER_MASK  0x0000000Fu
#define SLH_SLOT_OWNER_SHIFT 0
#define SLH_SLOT_IDLE        15u

/* Requester numbers, as used in slot owners and host masks */
#define SLH_REQUESTER_CLUSTER(c) ((unsigned)(c))
#define SLH_REQUESTER_HN_IO(p)   (4u + (unsigned)(p))
#define SLH_REQUESTER_POOL_IO(p) ((unsigned)(p))
#define SLH_REQUESTER_MAINT      8u
#define SLH_NUM_REQUESTERS       9u

/* REGION_CTRL */
#define SLH_REGION_CTRL_ENABLE_MASK         0x00000001u
#define SLH_REGION_CTRL_ENABLE_SHIFT        0
#define SLH_REGION_CTRL_SHAREABLE_MASK      0x00000002u
#define SLH_REGION_CTRL_SHAREABLE_SHIFT     1
#define SLH_REGION_CTRL_TIME_CRITICAL_MASK  0x00000004u
#define SLH_REGION_CTRL_TIME_CRITICAL_SHIFT 2
#define SLH_REGION_CTRL_WAY_MASK_MASK       0x0000FF00u
#define SLH_REGION_CTRL_WAY_MASK_SHIFT      8
#define SLH_REGION_CTRL_HOST_MASK_MASK      0x01FF0000u
#define SLH_REGION_CTRL_HOST_MASK_SHIFT     16

/* REGION_BASE and REGION_LIMIT hold address bits 39:12. The limit names the
 * last 4 KiB granule of the region, so it is inclusive. */
#define SLH_REGION_ADDR_LO_MASK  0xFFFFF000u
#define SLH_REGION_ADDR_LO_SHIFT 0
#define SLH_REGION_ADDR_HI_MASK  0x000000FFu
#define SLH_REGION_ADDR_HI_SHIFT 0
#define SLH_REGION_GRANULE_BYTES 4096u

/* Maintenance engine */
#define SLH_MAINT_OP       0xC00u
#define SLH_MAINT_START_LO 0xC04u
#define SLH_MAINT_START_HI 0xC08u
#define SLH_MAINT_END_LO   0xC0Cu
#define SLH_MAINT_END_HI   0xC10u
#define SLH_MAINT_CMD      0xC14u
#define SLH_MAINT_STATUS   0xC18u
#define SLH_MAINT_LINES    0xC1Cu
#define SLH_MAINT_ERRORS   0xC20u
#define SLH_MAINT_ERROR_LO 0xC24u
#define SLH_MAINT_ERROR_HI 0xC28u

/* MAINT_OP */
#define SLH_MAINT_OP_OP_MASK        0x00000007u
#define SLH_MAINT_OP_OP_SHIFT       0
#define SLH_MAINT_OP_REGION_MASK    0x00000F00u
#define SLH_MAINT_OP_REGION_SHIFT   8
#define SLH_MAINT_OP_WAY_MASK_MASK  0x00FF0000u
#define SLH_MAINT_OP_WAY_MASK_SHIFT 16

#define SLH_MAINT_CLEAN_POC              0u
#define SLH_MAINT_CLEAN_PHYSICAL         1u
#define SLH_MAINT_CLEAN_INVALID          2u
#define SLH_MAINT_INVALIDATE             3u
#define SLH_MAINT_SLC_CLEAN_REGION       4u
#define SLH_MAINT_SLC_CLEAN_INV_REGION   5u
#define SLH_MAINT_SLC_CLEAN_WAYS         6u
#define SLH_MAINT_SLC_CLEAN_INV_WAYS     7u

/* MAINT_START and MAINT_END hold line address bits 39:6, END inclusive */
#define SLH_MAINT_ADDR_LO_MASK  0xFFFFFFC0u
#define SLH_MAINT_ADDR_LO_SHIFT 0
#define SLH_MAINT_ADDR_HI_MASK  0x000000FFu
#define SLH_MAINT_ADDR_HI_SHIFT 0

/* MAINT_CMD (reads 0) */
#define SLH_MAINT_CMD_START 0x00000001u
#define SLH_MAINT_CMD_ABORT 0x00000002u

/* MAINT_STATUS */
#define SLH_MAINT_STATUS_BUSY    0x00000001u
#define SLH_MAINT_STATUS_DONE    0x00000002u
#define SLH_MAINT_STATUS_ABORTED 0x00000004u
#define SLH_MAINT_STATUS_REFUSED 0x00000008u
#define SLH_MAINT_STATUS_ERROR   0x00000010u

/* MAINT_ERROR_LO: first failing line and its cause (resp_err_e) */
#define SLH_MAINT_ERROR_CAUSE_MASK   0x00000003u
#define SLH_MAINT_ERROR_CAUSE_SHIFT  0
#define SLH_MAINT_ERROR_CAUSE_DRAM   1u
#define SLH_MAINT_ERROR_CAUSE_ACCESS 2u
#define SLH_MAINT_ERROR_CAUSE_DECODE 3u
/* Monitors. MAX_LATENCY, OVER_COUNT and the event counters clear on any
 * write. BOUND of 0 disables the check. Latencies saturate at 0xFFFF, so a
 * BOUND of 0xFFFF is never exceeded. */
#define SLH_MONITOR_STRIDE      0x10u
#define SLH_MAX_LATENCY(r)      (0x800u + SLH_MONITOR_STRIDE * (unsigned)(r))
#define SLH_BOUND(r)            (0x804u + SLH_MONITOR_STRIDE * (unsigned)(r))
#define SLH_OVER_COUNT(r)       (0x808u + SLH_MONITOR_STRIDE * (unsigned)(r))
#define SLH_FILTER_HITS         0x8A0u
#define SLH_SNOOPS_SENT         0x8A4u
#define SLH_BACK_INVALS         0x8A8u
#define SLH_RECLAIMED_SLOTS     0x8ACu
#define SLH_IDLE_SLOTS          0x8B0u

#define SLH_MAX_LATENCY_CYCLES_MASK  0x0000FFFFu
#define SLH_MAX_LATENCY_CYCLES_SHIFT 0
#define SLH_BOUND_CYCLES_MASK        0x0000FFFFu
#define SLH_BOUND_CYCLES_SHIFT       0
#define SLH_OVER_COUNT_MASK          0x0000FFFFu
#define SLH_OVER_COUNT_SHIFT         0
#define SLH_EVENT_COUNT_MASK         0xFFFFFFFFu
#define SLH_EVENT_COUNT_SHIFT        0

/* Logs. Each keeps its first event until 1 is written to its valid bit. */
#define SLH_SNOOP_LOG               0xA00u
#define SLH_SNOOP_LOG_LINE_LO       0xA04u
#define SLH_SNOOP_LOG_LINE_HI       0xA08u
#define SLH_COMPACK_LOG             0xA10u
#define SLH_COMPACK_LOG_LINE_LO     0xA14u
#define SLH_COMPACK_LOG_LINE_HI     0xA18u
#define SLH_DRAM_READ_LOG           0xA20u
#define SLH_DRAM_READ_LOG_LINE_LO   0xA24u
#define SLH_DRAM_READ_LOG_LINE_HI   0xA28u
#define SLH_DRAM_WRITE_LOG          0xA30u
#define SLH_DRAM_WRITE_LOG_LINE_LO  0xA34u
#define SLH_DRAM_WRITE_LOG_LINE_HI  0xA38u

#define SLH_LOG_VALID_MASK     0x00000001u
#define SLH_LOG_VALID_SHIFT    0
#define SLH_LOG_OVERFLOW_MASK  0x00000002u
#define SLH_LOG_OVERFLOW_SHIFT 1

#define SLH_SNOOP_LOG_CLUSTERS_MASK  0x000000F0u
#define SLH_SNOOP_LOG_CLUSTERS_SHIFT 4
#define SLH_SNOOP_LOG_ID_MASK        0x00001F00u
#define SLH_SNOOP_LOG_ID_SHIFT       8
#define SLH_SNOOP_ID_BACK_INVAL      0x1u

#define SLH_COMPACK_LOG_CLUSTER_MASK  0x000000F0u
#define SLH_COMPACK_LOG_CLUSTER_SHIFT 4
#define SLH_COMPACK_LOG_TXN_ID_MASK   0x00003F00u
#define SLH_COMPACK_LOG_TXN_ID_SHIFT  8

#define SLH_DRAM_LOG_RESP_MASK   0x00000030u
#define SLH_DRAM_LOG_RESP_SHIFT  4
#define SLH_DRAM_RESP_SLVERR     2u
#define SLH_DRAM_RESP_DECERR     3u

/* Line registers of every log: LO holds address bits 31:6, HI bits 39:32 */
#define SLH_LOG_LINE_LO_MASK  0xFFFFFFC0u
#define SLH_LOG_LINE_LO_SHIFT 0
#define SLH_LOG_LINE_HI_MASK  0x000000FFu
#define SLH_LOG_LINE_HI_SHIFT 0

#endif /* SLH_REGS_H */
