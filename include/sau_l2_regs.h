/* ============================================================================
 * sau_l2_regs.h
 * Shared L2 register map, opcodes and status codes
 * ============================================================================
 */
#ifndef SAU_L2_REGS_H
#define SAU_L2_REGS_H

/* ============================================================================
 * Register offsets (bytes from the APB base)
 * ============================================================================
 * Counters of a bank at or above NUM_BANKS (in CONFIG) are unmapped and
 * answer with an error, as does every other offset not listed here.
 */
#define SAU_L2_ID_OFFSET                0x000u
#define SAU_L2_CONFIG_OFFSET            0x004u
#define SAU_L2_GEOMETRY_OFFSET          0x008u
#define SAU_L2_MAINT_CMD_OFFSET         0x010u
#define SAU_L2_MAINT_STATUS_OFFSET      0x014u
#define SAU_L2_IRQ_STATUS_OFFSET        0x020u
#define SAU_L2_IRQ_ENABLE_OFFSET        0x024u
#define SAU_L2_ERR_ADDR_OFFSET          0x030u
#define SAU_L2_ERR_INFO_OFFSET          0x034u
#define SAU_L2_ERR_COUNT_OFFSET         0x038u
#define SAU_L2_HITS_OFFSET(b)           (0x100u + 0x20u * (unsigned)(b))
#define SAU_L2_MISSES_OFFSET(b)         (0x104u + 0x20u * (unsigned)(b))
#define SAU_L2_WRITEBACKS_OFFSET(b)     (0x108u + 0x20u * (unsigned)(b))
#define SAU_L2_INVALIDATES_OFFSET(b)    (0x10cu + 0x20u * (unsigned)(b))
#define SAU_L2_ATOMICS_OFFSET(b)        (0x110u + 0x20u * (unsigned)(b))

#define SAU_L2_MAX_BANKS                8u

/* ============================================================================
 * ID, CONFIG and GEOMETRY
 * ============================================================================
 */
#define SAU_L2_ID_VALUE                 0x4c320100u

#define SAU_L2_CONFIG_PORTS_SHIFT       0u
#define SAU_L2_CONFIG_PORTS_MASK        0x000000ffu
#define SAU_L2_CONFIG_CORES_SHIFT       8u
#define SAU_L2_CONFIG_CORES_MASK        0x0000ff00u
#define SAU_L2_CONFIG_BANKS_SHIFT       16u
#define SAU_L2_CONFIG_BANKS_MASK        0x000f0000u
#define SAU_L2_CONFIG_WAYS_SHIFT        20u
#define SAU_L2_CONFIG_WAYS_MASK         0x00f00000u
#define SAU_L2_CONFIG_TRACKERS_SHIFT    24u
#define SAU_L2_CONFIG_TRACKERS_MASK     0x0f000000u
#define SAU_L2_CONFIG_PARK_SHIFT        28u
#define SAU_L2_CONFIG_PARK_MASK         0xf0000000u

#define SAU_L2_GEOMETRY_SETS_SHIFT      0u
#define SAU_L2_GEOMETRY_SETS_MASK       0x0000ffffu
#define SAU_L2_GEOMETRY_LINE_SHIFT      16u
#define SAU_L2_GEOMETRY_LINE_MASK       0x00ff0000u
#define SAU_L2_GEOMETRY_QUEUE_SHIFT     24u
#define SAU_L2_GEOMETRY_QUEUE_MASK      0xff000000u

/* ============================================================================
 * Maintenance
 * ============================================================================
 * A command other than these two, or one written while MAINT_STATUS shows
 * busy, is refused with an error. MAINT_CMD reads the last command taken.
 */
#define SAU_L2_MAINT_CLEAN_ALL          1u
#define SAU_L2_MAINT_FLUSH_ALL          2u

#define SAU_L2_MAINT_STATUS_BUSY        0x00000001u

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE
 * ============================================================================
 * IRQ_STATUS is cleared by writing ones. A bit set by an event in the cycle
 * of the clearing write stays set.
 */
#define SAU_L2_IRQ_MAINT_DONE           0x00000001u
#define SAU_L2_IRQ_FILL_ERR             0x00000002u
#define SAU_L2_IRQ_WB_ERR               0x00000004u
#define SAU_L2_IRQ_MASK                 0x00000007u

/* ============================================================================
 * Error log
 * ============================================================================
 * ERR_ADDR holds the byte address of the line of the first error logged.
 * Writing ERR_INFO with the valid bit set clears the log. ERR_COUNT goes
 * on counting, one per failed fill or write-back, and wraps.
 */
#define SAU_L2_ERR_INFO_VALID           0x00000001u
#define SAU_L2_ERR_INFO_WRITEBACK       0x00000002u
#define SAU_L2_ERR_INFO_DECERR          0x00000004u

/* ============================================================================
 * Request opcodes
 * ============================================================================
 * The atomics keep the codes of the synchronization unit.
 */
#define SAU_L2_OP_FETCH_ADD             0x00u
#define SAU_L2_OP_FETCH_AND             0x01u
#define SAU_L2_OP_FETCH_OR              0x02u
#define SAU_L2_OP_FETCH_XOR             0x03u
#define SAU_L2_OP_SWAP                  0x04u
#define SAU_L2_OP_CAS                   0x05u
#define SAU_L2_OP_SMIN                  0x06u
#define SAU_L2_OP_SMAX                  0x07u
#define SAU_L2_OP_UMIN                  0x08u
#define SAU_L2_OP_UMAX                  0x09u
#define SAU_L2_OP_READ                  0x10u
#define SAU_L2_OP_READ_LINE             0x11u
#define SAU_L2_OP_WRITE                 0x12u

/* ============================================================================
 * Response kinds and status codes
 * ============================================================================
 */
#define SAU_L2_RSP_DATA                 0u
#define SAU_L2_RSP_ACK                  1u
#define SAU_L2_RSP_ATOMIC               2u
#define SAU_L2_RSP_INV                  3u

#define SAU_L2_ST_OK                    0x0u
#define SAU_L2_ST_BAD_OP                0x1u
#define SAU_L2_ST_MISALIGNED            0x2u
#define SAU_L2_ST_EMPTY_MASK            0x3u
#define SAU_L2_ST_BUS_ERR               0x4u

/* ============================================================================
 * Address fields of the full block
 * ============================================================================
 */
#define SAU_L2_LINE_BYTES               64u
#define SAU_L2_CHUNK_BYTES              16u
#define SAU_L2_BANK_SHIFT               6u
#define SAU_L2_BANK_MASK                0x000000c0u
#define SAU_L2_SET_SHIFT                8u
#define SAU_L2_SET_MASK                 0x00003f00u
#define SAU_L2_TAG_SHIFT                14u
#define SAU_L2_TAG_MASK                 0xffffc000u

#endif /* SAU_L2_REGS_H */
