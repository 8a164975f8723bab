/* ============================================================================
 * sau_dispatch_regs.h
 * Job dispatcher register map, opcodes and status codes
 * ============================================================================
 */
#ifndef SAU_DISPATCH_REGS_H
#define SAU_DISPATCH_REGS_H

/* ============================================================================
 * Register offsets (bytes from the APB base)
 * ============================================================================
 * Registers of an accelerator at or above NUM_ACC and symbol entries at or
 * above SYM_ENTRIES (both in CONFIG) are unmapped and answer with an error.
 */
#define SAU_DISPATCH_ID_OFFSET              0x000u
#define SAU_DISPATCH_CONFIG_OFFSET          0x004u
#define SAU_DISPATCH_ACC_ENABLE_OFFSET      0x008u
#define SAU_DISPATCH_HSF_CYCLES_OFFSET      0x00cu
#define SAU_DISPATCH_HSF_COUNT_OFFSET       0x010u
#define SAU_DISPATCH_SYM_COUNT_OFFSET       0x014u
#define SAU_DISPATCH_IRQ_ENABLE_OFFSET      0x020u
#define SAU_DISPATCH_IRQ_STATUS_OFFSET      0x024u
#define SAU_DISPATCH_FAULT_STATUS_OFFSET    0x028u
#define SAU_DISPATCH_EVENT_LEVEL_OFFSET     0x030u
#define SAU_DISPATCH_EVENT_INFO_OFFSET      0x034u
#define SAU_DISPATCH_EVENT_DATA_OFFSET      0x038u
#define SAU_DISPATCH_LOST_OFFSET            0x03cu
#define SAU_DISPATCH_GRACE_OFFSET(a)        (0x040u + 4u * (unsigned)(a))
#define SAU_DISPATCH_LATE_LIMIT_OFFSET(a)   (0x050u + 4u * (unsigned)(a))
#define SAU_DISPATCH_QUEUE_LEVEL_OFFSET(a)  (0x060u + 4u * (unsigned)(a))
#define SAU_DISPATCH_SUBMITTED_OFFSET(a)    (0x100u + 0x20u * (unsigned)(a))
#define SAU_DISPATCH_STARTED_OFFSET(a)      (0x104u + 0x20u * (unsigned)(a))
#define SAU_DISPATCH_LATE_OFFSET(a)         (0x108u + 0x20u * (unsigned)(a))
#define SAU_DISPATCH_DROPPED_OFFSET(a)      (0x10cu + 0x20u * (unsigned)(a))
#define SAU_DISPATCH_RESET_OFFSET(a)        (0x110u + 0x20u * (unsigned)(a))
#define SAU_DISPATCH_SYM_START_OFFSET(s)    (0x200u + 4u * (unsigned)(s))

#define SAU_DISPATCH_MAX_ACC                4u
#define SAU_DISPATCH_MAX_SYM_ENTRIES        32u

/* ============================================================================
 * ID and CONFIG
 * ============================================================================
 */
#define SAU_DISPATCH_ID_VALUE               0x53440100u

#define SAU_DISPATCH_CONFIG_NUM_SRC_SHIFT   0u
#define SAU_DISPATCH_CONFIG_NUM_SRC_MASK    0x000000ffu
#define SAU_DISPATCH_CONFIG_NUM_ACC_SHIFT   8u
#define SAU_DISPATCH_CONFIG_NUM_ACC_MASK    0x00000f00u
#define SAU_DISPATCH_CONFIG_JOBS_SHIFT      16u
#define SAU_DISPATCH_CONFIG_JOBS_MASK       0x00ff0000u
#define SAU_DISPATCH_CONFIG_SYM_SHIFT       24u
#define SAU_DISPATCH_CONFIG_SYM_MASK        0xff000000u

/* ============================================================================
 * Symbol conversion
 * ============================================================================
 * A symbol start is converted to the cycle
 * h * HSF_CYCLES + SYM_START[s] + offset. The reset values are those of a
 * 450 MHz clock with 20 half-subframes of 14 symbols.
 */
#define SAU_DISPATCH_ACC_ENABLE_MASK        0x0000000fu

#define SAU_DISPATCH_HSF_CYCLES_MASK        0x0003ffffu
#define SAU_DISPATCH_HSF_CYCLES_RESET       225000u
#define SAU_DISPATCH_HSF_COUNT_MASK         0x0000001fu
#define SAU_DISPATCH_HSF_COUNT_RESET        20u
#define SAU_DISPATCH_SYM_COUNT_MASK         0x0000003fu
#define SAU_DISPATCH_SYM_COUNT_RESET        14u
#define SAU_DISPATCH_SYM_START_MASK         0x0003ffffu

/* ============================================================================
 * IRQ_ENABLE and IRQ_STATUS
 * ============================================================================
 * Both registers hold one bit per event kind, at bit kind - 1. IRQ_STATUS is
 * cleared by writing ones. The interrupt is also raised while LOST is not
 * zero.
 */
#define SAU_DISPATCH_IRQ_MASK               0x0000001fu
#define SAU_DISPATCH_IRQ_BIT(kind)          (1u << ((unsigned)(kind) - 1u))

/* ============================================================================
 * FAULT_STATUS
 * ============================================================================
 * Cleared by writing ones.
 */
#define SAU_DISPATCH_FAULT_MASK             0x00000001u
#define SAU_DISPATCH_FAULT_BACKWARD_MASK    0x00000002u
#define SAU_DISPATCH_FAULT_FORWARD_MASK     0x00000004u

/* ============================================================================
 * Event FIFO
 * ============================================================================
 * Reading EVENT_DATA removes the head event. EVENT_INFO and EVENT_DATA read
 * zero while the FIFO is empty. A write to LOST clears it.
 */
#define SAU_DISPATCH_EVENT_LEVEL_MASK       0x0000001fu

#define SAU_DISPATCH_EVENT_KIND_SHIFT       0u
#define SAU_DISPATCH_EVENT_KIND_MASK        0x00000007u
#define SAU_DISPATCH_EVENT_BACKWARD_SHIFT   3u
#define SAU_DISPATCH_EVENT_BACKWARD_MASK    0x00000008u
#define SAU_DISPATCH_EVENT_ACC_SHIFT        4u
#define SAU_DISPATCH_EVENT_ACC_MASK         0x00000030u
#define SAU_DISPATCH_EVENT_SOURCE_SHIFT     8u
#define SAU_DISPATCH_EVENT_SOURCE_MASK      0x00001f00u
#define SAU_DISPATCH_EVENT_HANDLE_SHIFT     16u
#define SAU_DISPATCH_EVENT_HANDLE_MASK      0x7fff0000u

#define SAU_DISPATCH_EVT_LATE_START         1u
#define SAU_DISPATCH_EVT_DROP               2u
#define SAU_DISPATCH_EVT_ACC_RESET          3u
#define SAU_DISPATCH_EVT_STRAY_DONE         4u
#define SAU_DISPATCH_EVT_TIME_FAULT         5u

/* ============================================================================
 * GRACE, LATE_LIMIT and QUEUE_LEVEL
 * ============================================================================
 */
#define SAU_DISPATCH_GRACE_MASK             0x0000ffffu
#define SAU_DISPATCH_LATE_LIMIT_MASK        0x0000ffffu

#define SAU_DISPATCH_QUEUE_JOBS_SHIFT       0u
#define SAU_DISPATCH_QUEUE_JOBS_MASK        0x0000003fu
#define SAU_DISPATCH_QUEUE_LIVE_SHIFT       8u
#define SAU_DISPATCH_QUEUE_LIVE_MASK        0x00003f00u

/* ============================================================================
 * Handle
 * ============================================================================
 */
#define SAU_DISPATCH_HANDLE_GEN_SHIFT       0u
#define SAU_DISPATCH_HANDLE_GEN_MASK        0x00ffu
#define SAU_DISPATCH_HANDLE_SLOT_SHIFT      8u
#define SAU_DISPATCH_HANDLE_SLOT_MASK       0x1f00u
#define SAU_DISPATCH_HANDLE_ACC_SHIFT       13u
#define SAU_DISPATCH_HANDLE_ACC_MASK        0x6000u

/* ============================================================================
 * Start time of a submit
 * ============================================================================
 * Both forms carry the low 8 bits of the frame number in bits 33 to 26.
 */
#define SAU_DISPATCH_FORM_ABSOLUTE          0u
#define SAU_DISPATCH_FORM_SYMBOL            1u

#define SAU_DISPATCH_START_FRAME_SHIFT      26u
#define SAU_DISPATCH_START_FRAME_MASK       0x3fc000000ull
#define SAU_DISPATCH_START_CYCLE_MASK       0x0007fffffull
#define SAU_DISPATCH_START_HSF_SHIFT        21u
#define SAU_DISPATCH_START_HSF_MASK         0x003e00000ull
#define SAU_DISPATCH_START_SYM_SHIFT        16u
#define SAU_DISPATCH_START_SYM_MASK         0x0001f0000ull
#define SAU_DISPATCH_START_OFFSET_MASK      0x00000ffffull

#define SAU_DISPATCH_START_ABSOLUTE(frame, cycle)                          \
  (((((unsigned long long)(frame)) << SAU_DISPATCH_START_FRAME_SHIFT) &    \
    SAU_DISPATCH_START_FRAME_MASK) |                                       \
   (((unsigned long long)(cycle)) & SAU_DISPATCH_START_CYCLE_MASK))

#define SAU_DISPATCH_START_SYMBOL(frame, hsf, sym, offset)                 \
  (((((unsigned long long)(frame)) << SAU_DISPATCH_START_FRAME_SHIFT) &    \
    SAU_DISPATCH_START_FRAME_MASK) |                                       \
   ((((unsigned long long)(hsf)) << SAU_DISPATCH_START_HSF_SHIFT) &        \
    SAU_DISPATCH_START_HSF_MASK) |                                         \
   ((((unsigned long long)(sym)) << SAU_DISPATCH_START_SYM_SHIFT) &        \
    SAU_DISPATCH_START_SYM_MASK) |                                         \
   (((unsigned long long)(offset)) & SAU_DISPATCH_START_OFFSET_MASK))

/* ============================================================================
 * End message data
 * ============================================================================
 */
#define SAU_DISPATCH_END_LATENESS_SHIFT     0u
#define SAU_DISPATCH_END_LATENESS_MASK      0x0000ffffull
#define SAU_DISPATCH_END_CODE_SHIFT         16u
#define SAU_DISPATCH_END_CODE_MASK          0x00ff0000ull

/* ============================================================================
 * Request opcodes
 * ============================================================================
 */
#define SAU_DISPATCH_OP_JOB_SUBMIT          0x0u
#define SAU_DISPATCH_OP_JOB_CANCEL          0x1u

/* ============================================================================
 * Response kinds and status codes
 * ============================================================================
 */
#define SAU_DISPATCH_RSP_REQ                0u
#define SAU_DISPATCH_RSP_END                1u

#define SAU_DISPATCH_ST_OK                  0x0u
#define SAU_DISPATCH_ST_BAD_OP              0x1u
#define SAU_DISPATCH_ST_RANGE               0x2u
#define SAU_DISPATCH_ST_DISABLED            0x3u
#define SAU_DISPATCH_ST_LATE                0x4u
#define SAU_DISPATCH_ST_FULL                0x5u
#define SAU_DISPATCH_ST_NOT_QUEUED          0x6u
#define SAU_DISPATCH_ST_BAD_HANDLE          0x7u
#define SAU_DISPATCH_ST_DROPPED             0x8u
#define SAU_DISPATCH_ST_ACCEL_RESET         0x9u
#define SAU_DISPATCH_ST_TIME_FAULT          0xau
#define SAU_DISPATCH_ST_JOB_ERROR           0xbu

#endif /* SAU_DISPATCH_REGS_H */
