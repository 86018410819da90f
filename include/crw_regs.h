/* =============================================================================
 * crw_regs.h : Crewel-HN APB register map
 * ============================================================================= */

#ifndef CRW_REGS_H
#define CRW_REGS_H

/* Sizes of the full build */
#define CRW_NUM_CORES                      16u
#define CRW_NUM_IO                         2u
#define CRW_NUM_SLICES                     8u
#define CRW_NUM_PARTS                      8u
#define CRW_NUM_ERR_SRC                    6u

/* Access types, one per register or field (..._ACCESS) */
#define CRW_ACCESS_RO                      0u
#define CRW_ACCESS_RW                      1u
#define CRW_ACCESS_W1C                     2u
#define CRW_ACCESS_W1S                     3u

/* =============================================================================
 * Identification
 * ============================================================================= */

#define CRW_HN_ID_OFFSET                   0x0000u
#define CRW_HN_ID_RESET                    0x484E0100u
#define CRW_HN_ID_ACCESS                   CRW_ACCESS_RO
#define CRW_HN_ID_BLOCK_SHIFT              16u
#define CRW_HN_ID_BLOCK_MASK               0xFFFF0000u
#define CRW_HN_ID_MAJOR_SHIFT              8u
#define CRW_HN_ID_MAJOR_MASK               0x0000FF00u
#define CRW_HN_ID_MINOR_SHIFT              0u
#define CRW_HN_ID_MINOR_MASK               0x000000FFu
#define CRW_HN_ID_BLOCK_VALUE              0x484Eu

#define CRW_HN_CFG_OFFSET                  0x0004u
#define CRW_HN_CFG_RESET                   0x4CB82810u
#define CRW_HN_CFG_ACCESS                  CRW_ACCESS_RO
#define CRW_HN_CFG_LLC_WAYS_LOG2_SHIFT     28u
#define CRW_HN_CFG_LLC_WAYS_LOG2_MASK      0xF0000000u
#define CRW_HN_CFG_SF_SETS_LOG2_SHIFT      24u
#define CRW_HN_CFG_SF_SETS_LOG2_MASK       0x0F000000u
#define CRW_HN_CFG_LLC_SETS_LOG2_SHIFT     20u
#define CRW_HN_CFG_LLC_SETS_LOG2_MASK      0x00F00000u
#define CRW_HN_CFG_PARTS_SHIFT             16u
#define CRW_HN_CFG_PARTS_MASK              0x000F0000u
#define CRW_HN_CFG_IO_PORTS_SHIFT          12u
#define CRW_HN_CFG_IO_PORTS_MASK           0x0000F000u
#define CRW_HN_CFG_SLICES_SHIFT            8u
#define CRW_HN_CFG_SLICES_MASK             0x00000F00u
#define CRW_HN_CFG_CORES_SHIFT             0u
#define CRW_HN_CFG_CORES_MASK              0x000000FFu

/* =============================================================================
 * Interrupt and snoop-disabled cores
 * ============================================================================= */

#define CRW_IRQ_STATUS_OFFSET              0x0010u
#define CRW_IRQ_STATUS_RESET               0x00000000u
#define CRW_IRQ_STATUS_ACCESS              CRW_ACCESS_W1C
#define CRW_IRQ_ENABLE_OFFSET              0x0014u
#define CRW_IRQ_ENABLE_RESET               0x00FFFF00u
#define CRW_IRQ_ENABLE_ACCESS              CRW_ACCESS_RW

/* Fields shared by IRQ_STATUS and IRQ_ENABLE */
#define CRW_IRQ_MNT_DONE_SHIFT             24u
#define CRW_IRQ_MNT_DONE_MASK              0x01000000u
#define CRW_IRQ_UNCONT_SHIFT               16u
#define CRW_IRQ_UNCONT_MASK                0x00FF0000u
#define CRW_IRQ_UNCORR_SHIFT               8u
#define CRW_IRQ_UNCORR_MASK                0x0000FF00u
#define CRW_IRQ_CE_SHIFT                   0u
#define CRW_IRQ_CE_MASK                    0x000000FFu
#define CRW_IRQ_UNCONT_BIT(n)              (1u << (CRW_IRQ_UNCONT_SHIFT + (n)))
#define CRW_IRQ_UNCORR_BIT(n)              (1u << (CRW_IRQ_UNCORR_SHIFT + (n)))
#define CRW_IRQ_CE_BIT(n)                  (1u << (CRW_IRQ_CE_SHIFT + (n)))

/* Set by a snoop timeout or by writing 1, cleared only by reset */
#define CRW_SNP_DISABLE_OFFSET             0x0020u
#define CRW_SNP_DISABLE_RESET              0x00000000u
#define CRW_SNP_DISABLE_ACCESS             CRW_ACCESS_W1S
#define CRW_SNP_DISABLE_CORE_SHIFT         0u
#define CRW_SNP_DISABLE_CORE_MASK          0x0000FFFFu
#define CRW_SNP_DISABLE_CORE_BIT(c)        (1u << (c))

/* =============================================================================
 * Partitions and I/O
 * ============================================================================= */

#define CRW_PART_CFG_OFFSET(p)             (0x0100u + 4u * (p))
#define CRW_PART_CFG_RESET                 0x0003FFFFu
#define CRW_PART_CFG_ACCESS                CRW_ACCESS_RW
#define CRW_PART_CFG_ALLOC_SHIFT           16u
#define CRW_PART_CFG_ALLOC_MASK            0x00030000u
#define CRW_PART_CFG_WAY_MASK_SHIFT        0u
#define CRW_PART_CFG_WAY_MASK_MASK         0x0000FFFFu

/* PART_CFG.ALLOC values */
#define CRW_ALLOC_NONE                     0u
#define CRW_ALLOC_FILL                     1u
#define CRW_ALLOC_EVICT                    2u
#define CRW_ALLOC_BOTH                     3u

#define CRW_IO_PART_OFFSET                 0x0120u
#define CRW_IO_PART_RESET                  0x00000000u
#define CRW_IO_PART_ACCESS                 CRW_ACCESS_RW
#define CRW_IO_PART_IO1_SHIFT              8u
#define CRW_IO_PART_IO1_MASK               0x00000700u
#define CRW_IO_PART_IO0_SHIFT              0u
#define CRW_IO_PART_IO0_MASK               0x00000007u
#define CRW_IO_PART_SHIFT(io)              (8u * (io))
#define CRW_IO_PART_MASK(io)               (0x7u << CRW_IO_PART_SHIFT(io))

/* =============================================================================
 * Patrol scrubber
 * ============================================================================= */

#define CRW_SCRUB_CTRL_OFFSET              0x0140u
#define CRW_SCRUB_CTRL_RESET               0x00000000u
#define CRW_SCRUB_CTRL_ACCESS              CRW_ACCESS_RW
#define CRW_SCRUB_CTRL_ENABLE_SHIFT        0u
#define CRW_SCRUB_CTRL_ENABLE_MASK         0x00000001u

#define CRW_SCRUB_INTERVAL_OFFSET          0x0144u
#define CRW_SCRUB_INTERVAL_RESET           0x00004000u
#define CRW_SCRUB_INTERVAL_ACCESS          CRW_ACCESS_RW
#define CRW_SCRUB_INTERVAL_CYCLES_SHIFT    0u
#define CRW_SCRUB_INTERVAL_CYCLES_MASK     0x00FFFFFFu
#define CRW_SCRUB_INTERVAL_MIN             16u

/* =============================================================================
 * Maintenance
 * ============================================================================= */

#define CRW_MNT_START_LO_OFFSET            0x0200u
#define CRW_MNT_START_HI_OFFSET            0x0204u
#define CRW_MNT_END_LO_OFFSET              0x0208u
#define CRW_MNT_END_HI_OFFSET              0x020Cu
#define CRW_MNT_ADDR_RESET                 0x00000000u
#define CRW_MNT_ADDR_ACCESS                CRW_ACCESS_RW
#define CRW_MNT_ADDR_LO_SHIFT              6u
#define CRW_MNT_ADDR_LO_MASK               0xFFFFFFC0u
#define CRW_MNT_ADDR_HI_SHIFT              0u
#define CRW_MNT_ADDR_HI_MASK               0x0000FFFFu

#define CRW_MNT_SETWAY_OFFSET              0x0210u
#define CRW_MNT_SETWAY_RESET               0x00000000u
#define CRW_MNT_SETWAY_ACCESS              CRW_ACCESS_RW
#define CRW_MNT_SETWAY_SLICE_SHIFT         24u
#define CRW_MNT_SETWAY_SLICE_MASK          0x07000000u
#define CRW_MNT_SETWAY_WAY_SHIFT           16u
#define CRW_MNT_SETWAY_WAY_MASK            0x000F0000u
#define CRW_MNT_SETWAY_SET_SHIFT           0u
#define CRW_MNT_SETWAY_SET_MASK            0x000007FFu

#define CRW_MNT_CMD_OFFSET                 0x0214u
#define CRW_MNT_CMD_RESET                  0x00000000u
#define CRW_MNT_CMD_ACCESS                 CRW_ACCESS_RW
#define CRW_MNT_CMD_OP_SHIFT               0u
#define CRW_MNT_CMD_OP_MASK                0x0000000Fu

/* MNT_CMD.OP values */
#define CRW_MNT_OP_NONE                    0u
#define CRW_MNT_OP_CLEAN_RANGE             1u
#define CRW_MNT_OP_INV_RANGE               2u
#define CRW_MNT_OP_CLEAN_INV_RANGE         3u
#define CRW_MNT_OP_CLEAN_SETWAY            4u
#define CRW_MNT_OP_INV_SETWAY              5u
#define CRW_MNT_OP_CLEAN_INV_SETWAY        6u
#define CRW_MNT_OP_FLUSH                   7u
#define CRW_MNT_OP_RESERVED_FIRST          8u

#define CRW_MNT_STATUS_OFFSET              0x0218u
#define CRW_MNT_STATUS_RESET               0x00000000u
#define CRW_MNT_STATUS_ACCESS              CRW_ACCESS_RO
#define CRW_MNT_STATUS_SLICE_BUSY_SHIFT    8u
#define CRW_MNT_STATUS_SLICE_BUSY_MASK     0x0000FF00u
#define CRW_MNT_STATUS_INIT_DONE_SHIFT     2u
#define CRW_MNT_STATUS_INIT_DONE_MASK      0x00000004u
#define CRW_MNT_STATUS_DONE_SHIFT          1u
#define CRW_MNT_STATUS_DONE_MASK           0x00000002u
#define CRW_MNT_STATUS_BUSY_SHIFT          0u
#define CRW_MNT_STATUS_BUSY_MASK           0x00000001u

/* =============================================================================
 * Corrected-error thresholds, one per error source
 * ============================================================================= */

#define CRW_CE_THRESH_OFFSET(e)            (0x0300u + 4u * (e))
#define CRW_CE_THRESH_RESET                0x00000000u
#define CRW_CE_THRESH_ACCESS               CRW_ACCESS_RW
#define CRW_CE_THRESH_THRESHOLD_SHIFT      0u
#define CRW_CE_THRESH_THRESHOLD_MASK       0x0000FFFFu

/* =============================================================================
 * Error records and counters, one block per slice
 * ============================================================================= */

#define CRW_ERR_BLOCK_OFFSET(n)            (0x1000u + 0x100u * (n))

#define CRW_ERR_STATUS_OFFSET(n)           (CRW_ERR_BLOCK_OFFSET(n) + 0x00u)
#define CRW_ERR_STATUS_RESET               0x00000000u
#define CRW_ERR_STATUS_ACCESS              CRW_ACCESS_W1C
#define CRW_ERR_STATUS_ADDR_VALID_SHIFT    7u
#define CRW_ERR_STATUS_ADDR_VALID_MASK     0x00000080u
#define CRW_ERR_STATUS_SRC_SHIFT           4u
#define CRW_ERR_STATUS_SRC_MASK            0x00000070u
#define CRW_ERR_STATUS_SEV_SHIFT           2u
#define CRW_ERR_STATUS_SEV_MASK            0x0000000Cu
#define CRW_ERR_STATUS_OVERFLOW_SHIFT      1u
#define CRW_ERR_STATUS_OVERFLOW_MASK       0x00000002u
#define CRW_ERR_STATUS_VALID_SHIFT         0u
#define CRW_ERR_STATUS_VALID_MASK          0x00000001u
#define CRW_ERR_STATUS_VALID_ACCESS        CRW_ACCESS_W1C

#define CRW_ERR_ADDR_LO_OFFSET(n)          (CRW_ERR_BLOCK_OFFSET(n) + 0x04u)
#define CRW_ERR_ADDR_LO_RESET              0x00000000u
#define CRW_ERR_ADDR_LO_ACCESS             CRW_ACCESS_RO
#define CRW_ERR_ADDR_LO_ADDR_SHIFT         0u
#define CRW_ERR_ADDR_LO_ADDR_MASK          0xFFFFFFFFu

#define CRW_ERR_ADDR_HI_OFFSET(n)          (CRW_ERR_BLOCK_OFFSET(n) + 0x08u)
#define CRW_ERR_ADDR_HI_RESET              0x00000000u
#define CRW_ERR_ADDR_HI_ACCESS             CRW_ACCESS_RO
#define CRW_ERR_ADDR_HI_ADDR_SHIFT         0u
#define CRW_ERR_ADDR_HI_ADDR_MASK          0x0000FFFFu

#define CRW_ERR_LOC_OFFSET(n)              (CRW_ERR_BLOCK_OFFSET(n) + 0x0Cu)
#define CRW_ERR_LOC_RESET                  0x00000000u
#define CRW_ERR_LOC_ACCESS                 CRW_ACCESS_RO
#define CRW_ERR_LOC_WAY_SHIFT              16u
#define CRW_ERR_LOC_WAY_MASK               0x000F0000u
#define CRW_ERR_LOC_SET_SHIFT              0u
#define CRW_ERR_LOC_SET_MASK               0x00000FFFu

#define CRW_ERR_SYND_OFFSET(n)             (CRW_ERR_BLOCK_OFFSET(n) + 0x10u)
#define CRW_ERR_SYND_RESET                 0x00000000u
#define CRW_ERR_SYND_ACCESS                CRW_ACCESS_RO
#define CRW_ERR_SYND_SYND_SHIFT            0u
#define CRW_ERR_SYND_SYND_MASK             0x000000FFu

#define CRW_ERR_COUNT_OFFSET(n, e)         (CRW_ERR_BLOCK_OFFSET(n) + 0x20u + 4u * (e))
#define CRW_ERR_COUNT_RESET                0x00000000u
#define CRW_ERR_COUNT_ACCESS               CRW_ACCESS_RW
#define CRW_ERR_COUNT_MAX                  0xFFFFu
#define CRW_ERR_COUNT_UE_SHIFT             16u
#define CRW_ERR_COUNT_UE_MASK              0xFFFF0000u
#define CRW_ERR_COUNT_CE_SHIFT             0u
#define CRW_ERR_COUNT_CE_MASK              0x0000FFFFu

/* ERR_STATUS.SRC values, also the index e of CE_THRESH and ERR_COUNT */
#define CRW_ERR_SRC_TAG                    0u
#define CRW_ERR_SRC_SF                     1u
#define CRW_ERR_SRC_DAT                    2u
#define CRW_ERR_SRC_MEM                    3u
#define CRW_ERR_SRC_SNP                    4u
#define CRW_ERR_SRC_PROT                   5u

/* ERR_STATUS.SEV values */
#define CRW_ERR_SEV_CORRECTED              0u
#define CRW_ERR_SEV_CONTAINED              1u
#define CRW_ERR_SEV_UNCONTAINED            2u

/* ERR_SYND of a data buffer error, whose buffer line or row is ERR_LOC.SET */
#define CRW_ERR_SYND_DAT_INGRESS_BUFFER    0x00000000u
#define CRW_ERR_SYND_DAT_EGRESS_BUFFER     0x00000040u
#define CRW_ERR_SYND_DAT_MERGE_BUFFER      0x000000C0u

/* ERR_SYND of a lost-error event of the tag, filter, data or memory slot table error queue */
#define CRW_ERR_SYND_LOST                  0x00000080u

/* ERR_SYND of a memory error */
#define CRW_ERR_SYND_MEM_WRITE_MASK        0x00000080u
#define CRW_ERR_SYND_MEM_BUFFER_MASK       0x00000040u
#define CRW_ERR_SYND_MEM_RESP_MASK         0x00000003u
#define CRW_ERR_SYND_MEM_READ_BUFFER       0x00000040u
#define CRW_ERR_SYND_MEM_WRITE_BUFFER      0x000000C0u
#define CRW_ERR_SYND_MEM_SLOT_TABLE        0x00000048u

/* ERR_SYND of a protocol error */
#define CRW_ERR_SYND_PROT_OPCODE           1u
#define CRW_ERR_SYND_PROT_MISALIGNED       2u
#define CRW_ERR_SYND_PROT_UNEXPECTED       3u
#define CRW_ERR_SYND_PROT_DISABLED_CORE    4u
#define CRW_ERR_SYND_PROT_NO_RESERVATION   5u
#define CRW_ERR_SYND_PROT_TXN_REUSE        6u

#endif /* CRW_REGS_H */
