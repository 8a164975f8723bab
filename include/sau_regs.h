/* ============================================================================
 * sau_regs.h
 * Siwa-SAU register map, opcodes and status codes
 * ============================================================================
 */
#ifndef SAU_REGS_H
#define SAU_REGS_H

/* ============================================================================
 * Register offsets (bytes from the APB base)
 * ============================================================================
 */
#define SAU_ID_OFFSET              0x000u
#define SAU_CONFIG_OFFSET          0x004u
#define SAU_CTRL_OFFSET            0x008u
#define SAU_CMD_OFFSET             0x010u
#define SAU_CMD_STATUS_OFFSET      0x014u
#define SAU_INSPECT0_OFFSET        0x018u
#define SAU_INSPECT1_OFFSET        0x01cu
#define SAU_TIME_LO_OFFSET         0x020u
#define SAU_TIME_HI_OFFSET         0x024u
#define SAU_IRQ_STATUS_OFFSET      0x030u
#define SAU_WAIT_LIMIT_OFFSET(c)   (0x040u + 4u * (unsigned)(c))
#define SAU_HOLD_LIMIT_OFFSET(c)   (0x050u + 4u * (unsigned)(c))
#define SAU_EVENT_LEVEL_OFFSET     0x060u
#define SAU_EVENT_LOCK_OFFSET      0x064u
#define SAU_EVENT_WAIT_OFFSET      0x068u
#define SAU_CLASS_EVENTS_OFFSET(c) (0x070u + 4u * (unsigned)(c))
#define SAU_REFLAGGED_OFFSET       0x080u
#define SAU_CLASS_MAP_OFFSET(n)    (0x100u + 4u * (unsigned)(n))

#define SAU_NUM_CLASSES            4u
#define SAU_NUM_CLASS_MAP_REGS     16u

/* ============================================================================
 * ID and CONFIG
 * ============================================================================
 */
#define SAU_ID_VALUE               0x53410100u

#define SAU_CONFIG_NUM_REQ_SHIFT   0u
#define SAU_CONFIG_NUM_REQ_MASK    0x000000ffu
#define SAU_CONFIG_NUM_CORES_SHIFT 8u
#define SAU_CONFIG_NUM_CORES_MASK  0x0000ff00u
#define SAU_CONFIG_NUM_BANKS_SHIFT 16u
#define SAU_CONFIG_NUM_BANKS_MASK  0x000f0000u
#define SAU_CONFIG_FABRIC_SHIFT    24u
#define SAU_CONFIG_FABRIC_MASK     0x01000000u

/* ============================================================================
 * CTRL and IRQ_STATUS
 * ============================================================================
 * Both registers share the bit layout. IRQ_STATUS is cleared by writing ones.
 */
#define SAU_IRQ_EVENT_SHIFT        0u
#define SAU_IRQ_EVENT_MASK         0x00000001u
#define SAU_IRQ_REFUSED_SHIFT      1u
#define SAU_IRQ_REFUSED_MASK       0x00000002u

/* ============================================================================
 * CMD and CMD_STATUS
 * ============================================================================
 */
#define SAU_CMD_LOCK_SHIFT         0u
#define SAU_CMD_LOCK_MASK          0x000000ffu
#define SAU_CMD_EXPECTED_SHIFT     8u
#define SAU_CMD_EXPECTED_MASK      0x0000ff00u
#define SAU_CMD_FORCE_SHIFT        16u
#define SAU_CMD_FORCE_MASK         0x00010000u

#define SAU_CMD_INSPECT(lock) \
  (((unsigned)(lock) << SAU_CMD_LOCK_SHIFT) & SAU_CMD_LOCK_MASK)
#define SAU_CMD_FORCE_ADVANCE(lock, serving)                         \
  ((((unsigned)(lock) << SAU_CMD_LOCK_SHIFT) & SAU_CMD_LOCK_MASK) |  \
   (((unsigned)(serving) << SAU_CMD_EXPECTED_SHIFT) &                \
    SAU_CMD_EXPECTED_MASK) |                                         \
   SAU_CMD_FORCE_MASK)

#define SAU_CMD_STATUS_SHIFT       0u
#define SAU_CMD_STATUS_MASK        0x0000000fu

/* ============================================================================
 * INSPECT0 and INSPECT1
 * ============================================================================
 * INSPECT1 holds the hold start of the inspected lock as a whole word.
 */
#define SAU_INSPECT0_STATE_SHIFT   0u
#define SAU_INSPECT0_STATE_MASK    0x00000003u
#define SAU_INSPECT0_OWNER_SHIFT   8u
#define SAU_INSPECT0_OWNER_MASK    0x00001f00u
#define SAU_INSPECT0_NEXT_SHIFT    16u
#define SAU_INSPECT0_NEXT_MASK     0x00ff0000u
#define SAU_INSPECT0_SERVING_SHIFT 24u
#define SAU_INSPECT0_SERVING_MASK  0xff000000u

#define SAU_LOCK_FREE              0x0u
#define SAU_LOCK_HELD              0x1u
#define SAU_LOCK_RELEASING         0x2u

/* ============================================================================
 * Event FIFO
 * ============================================================================
 * EVENT_WAIT holds the length of the head event in cycles, and reading it
 * removes the head.
 */
#define SAU_EVENT_LOCK_SHIFT       0u
#define SAU_EVENT_LOCK_MASK        0x000000ffu
#define SAU_EVENT_TICKET_SHIFT     8u
#define SAU_EVENT_TICKET_MASK      0x0000ff00u
#define SAU_EVENT_REQ_SHIFT        16u
#define SAU_EVENT_REQ_MASK         0x001f0000u
#define SAU_EVENT_HOLD_SHIFT       24u
#define SAU_EVENT_HOLD_MASK        0x01000000u

/* ============================================================================
 * CLASS_MAP
 * ============================================================================
 * Lock l has a 2-bit class in register l / 16 at bit 2 * (l % 16).
 */
#define SAU_CLASS_MAP_REG(lock)    ((unsigned)(lock) >> 4)
#define SAU_CLASS_MAP_SHIFT(lock)  (2u * ((unsigned)(lock) & 0xfu))
#define SAU_CLASS_MAP_MASK(lock)   (0x3u << SAU_CLASS_MAP_SHIFT(lock))

/* ============================================================================
 * Time base
 * ============================================================================
 * A 64-bit time is a 41-bit frame number over a 23-bit cycle count.
 */
#define SAU_TIME_CYCLE_BITS        23u
#define SAU_TIME_CYCLE_MASK        0x00000000007fffffull
#define SAU_TIME_FRAME_SHIFT       23u
#define SAU_TIME_FRAME_MASK        0xffffffffff800000ull

#define SAU_TIME(frame, cycle)                                          \
  ((((unsigned long long)(frame)) << SAU_TIME_FRAME_SHIFT) |            \
   (((unsigned long long)(cycle)) & SAU_TIME_CYCLE_MASK))

/* ============================================================================
 * Request opcodes
 * ============================================================================
 */
#define SAU_OP_FETCH_ADD           0x00u
#define SAU_OP_FETCH_AND           0x01u
#define SAU_OP_FETCH_OR            0x02u
#define SAU_OP_FETCH_XOR           0x03u
#define SAU_OP_SWAP                0x04u
#define SAU_OP_CAS                 0x05u
#define SAU_OP_SMIN                0x06u
#define SAU_OP_SMAX                0x07u
#define SAU_OP_UMIN                0x08u
#define SAU_OP_UMAX                0x09u
#define SAU_OP_TAKE                0x10u
#define SAU_OP_RELEASE             0x11u
#define SAU_OP_CANCEL              0x12u
#define SAU_OP_DB_RING             0x18u
#define SAU_OP_DB_ARM              0x19u
#define SAU_OP_DB_DISARM           0x1au
#define SAU_OP_DB_CLAIM            0x1bu
#define SAU_OP_DB_ENABLE           0x1cu
#define SAU_OP_TIME_READ           0x1du

/* ============================================================================
 * Response status codes
 * ============================================================================
 */
#define SAU_ST_OK                  0x0u
#define SAU_ST_BAD_OP              0x1u
#define SAU_ST_MISALIGNED          0x2u
#define SAU_ST_RANGE               0x3u
#define SAU_ST_WAIT_BUSY           0x4u
#define SAU_ST_OWN_LOCK            0x5u
#define SAU_ST_CANCEL_PENDING      0x6u
#define SAU_ST_NOT_OWNER           0x7u
#define SAU_ST_NOT_HELD            0x8u
#define SAU_ST_NO_WAIT             0x9u
#define SAU_ST_IN_RESET            0xau
#define SAU_ST_STALE               0xbu

/* ============================================================================
 * Request address fields
 * ============================================================================
 */
#define SAU_MEM_ADDR_MASK          0x7fffu
#define SAU_LOCK_ADDR_MASK         0x00ffu

#define SAU_DB_INDEX_SHIFT         0u
#define SAU_DB_INDEX_MASK          0x001fu
#define SAU_DB_CORE_SHIFT          5u
#define SAU_DB_CORE_MASK           0x01e0u
#define SAU_DB_ADDR(core, index)                                        \
  ((((unsigned)(core) << SAU_DB_CORE_SHIFT) & SAU_DB_CORE_MASK) |       \
   (((unsigned)(index) << SAU_DB_INDEX_SHIFT) & SAU_DB_INDEX_MASK))

/* ============================================================================
 * Take response data
 * ============================================================================
 */
#define SAU_TAKE_TICKET_SHIFT      0u
#define SAU_TAKE_TICKET_MASK       0x0ffu
#define SAU_TAKE_GRANTED_SHIFT     8u
#define SAU_TAKE_GRANTED_MASK      0x100u

#endif /* SAU_REGS_H */
