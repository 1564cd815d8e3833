// =============================================================================
// dbl_regs.h
// Register offsets and fields of the slice
// =============================================================================

#ifndef DBL_REGS_H
#define DBL_REGS_H

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------

#define DBL_ID                      0x0000u
#define DBL_CONFIG                  0x0004u
#define DBL_MODE                    0x0008u
#define DBL_CONFLICT_THRESHOLD      0x000Cu
#define DBL_STATUS                  0x0010u
#define DBL_COMMAND                 0x0014u
#define DBL_IRQ_STATUS              0x0018u
#define DBL_IRQ_ENABLE              0x001Cu
#define DBL_ERR_ADDR_LO             0x0020u
#define DBL_ERR_ADDR_HI             0x0024u
#define DBL_KEY_SKEW0_LO            0x0040u
#define DBL_KEY_SKEW0_HI            0x0044u
#define DBL_KEY_SKEW1_LO            0x0048u
#define DBL_KEY_SKEW1_HI            0x004Cu
#define DBL_KEY_GEN_LO              0x0050u
#define DBL_KEY_GEN_HI              0x0054u
#define DBL_KEY_COMMIT              0x0058u

#define DBL_PART_REGIONS(p)         (0x0100u + 16u * (p))
#define DBL_PART_WEIGHT(p)          (0x0104u + 16u * (p))
#define DBL_PART_MIN(p)             (0x0108u + 16u * (p))
#define DBL_PART_MAX(p)             (0x010Cu + 16u * (p))
#define DBL_DOMAIN_PART(d)          (0x0400u + 4u * (d))

#define DBL_CNT_HITS                0x0800u
#define DBL_CNT_MISSES              0x0804u
#define DBL_CNT_INSTALLS            0x0808u
#define DBL_CNT_EVICTIONS           0x080Cu
#define DBL_CNT_WRITEBACKS          0x0810u
#define DBL_CNT_RELOC_ATTEMPTS      0x0814u
#define DBL_CNT_RELOC_SUCCESS       0x0818u
#define DBL_CNT_CONFLICTS           0x081Cu
#define DBL_CNT_UNCACHED            0x0820u
#define DBL_CNT_REFRESHES           0x0824u
#define DBL_CNT_MEM_ERRORS          0x0828u
#define DBL_CNT_STASHES             0x082Cu
#define DBL_CNT_DOMAIN_CONFLICTS(d) (0x0C00u + 4u * (d))

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

#define DBL_ID_VALUE                0x44424C01u
#define DBL_PARTITIONS              16u
#define DBL_DOMAINS                 256u

// -----------------------------------------------------------------------------
// CONFIG
// -----------------------------------------------------------------------------

#define DBL_CONFIG_SETS_LOG2_SHIFT      0u
#define DBL_CONFIG_SETS_LOG2_MASK       0x0000001Fu
#define DBL_CONFIG_WAYS_SHIFT           8u
#define DBL_CONFIG_WAYS_MASK            0x00000F00u
#define DBL_CONFIG_ENTRIES_LOG2_SHIFT   16u
#define DBL_CONFIG_ENTRIES_LOG2_MASK    0x001F0000u
#define DBL_CONFIG_TRACKERS_SHIFT       24u
#define DBL_CONFIG_TRACKERS_MASK        0xFF000000u

// -----------------------------------------------------------------------------
// MODE
// -----------------------------------------------------------------------------

#define DBL_MODE_USABLE_WAYS_SHIFT      0u
#define DBL_MODE_USABLE_WAYS_MASK       0x0000000Fu
#define DBL_MODE_RELOC_ATTEMPTS_SHIFT   4u
#define DBL_MODE_RELOC_ATTEMPTS_MASK    0x00000030u
#define DBL_MODE_TIE_SKEW1_SHIFT        8u
#define DBL_MODE_TIE_SKEW1_MASK         0x00000100u

// -----------------------------------------------------------------------------
// STATUS and COMMAND
// -----------------------------------------------------------------------------

#define DBL_STATUS_CLEAR_DONE_SHIFT         0u
#define DBL_STATUS_CLEAR_DONE_MASK          0x00000001u
#define DBL_STATUS_KEYS_VALID_SHIFT         1u
#define DBL_STATUS_KEYS_VALID_MASK          0x00000002u
#define DBL_STATUS_SHADOW_COMMITTED_SHIFT   2u
#define DBL_STATUS_SHADOW_COMMITTED_MASK    0x00000004u
#define DBL_STATUS_REFRESH_BUSY_SHIFT       3u
#define DBL_STATUS_REFRESH_BUSY_MASK        0x00000008u
#define DBL_STATUS_WALK_BUSY_SHIFT          4u
#define DBL_STATUS_WALK_BUSY_MASK           0x00000010u

#define DBL_COMMAND_REFRESH_SHIFT           0u
#define DBL_COMMAND_REFRESH_MASK            0x00000001u

#define DBL_KEY_COMMIT_COMMIT_SHIFT         0u
#define DBL_KEY_COMMIT_COMMIT_MASK          0x00000001u

// -----------------------------------------------------------------------------
// IRQ_STATUS and IRQ_ENABLE
// -----------------------------------------------------------------------------

#define DBL_IRQ_MEM_READ_ERR_SHIFT      0u
#define DBL_IRQ_MEM_READ_ERR_MASK       0x00000001u
#define DBL_IRQ_MEM_WRITE_ERR_SHIFT     1u
#define DBL_IRQ_MEM_WRITE_ERR_MASK      0x00000002u
#define DBL_IRQ_MALFORMED_SHIFT         2u
#define DBL_IRQ_MALFORMED_MASK          0x00000004u
#define DBL_IRQ_KEY_REQUEST_SHIFT       3u
#define DBL_IRQ_KEY_REQUEST_MASK        0x00000008u

// -----------------------------------------------------------------------------
// ERR_ADDR_HI
// -----------------------------------------------------------------------------

#define DBL_ERR_ADDR_HI_ADDR_SHIFT      0u
#define DBL_ERR_ADDR_HI_ADDR_MASK       0x000003FFu

// -----------------------------------------------------------------------------
// Partition and domain tables
// -----------------------------------------------------------------------------

#define DBL_PART_REGIONS_REGIONS_SHIFT  0u
#define DBL_PART_REGIONS_REGIONS_MASK   0x0000FFFFu
#define DBL_PART_WEIGHT_WEIGHT_SHIFT    0u
#define DBL_PART_WEIGHT_WEIGHT_MASK     0x0000000Fu
// MIN reserves trackers at AR issue and miss entries at admission. MAX bounds
// trackers, and miss entries at MAX plus the miss entries the build has beyond
// its trackers. The minimums sum to at most the trackers less one.
#define DBL_PART_MIN_MIN_SHIFT          0u
#define DBL_PART_MIN_MIN_MASK           0x0000003Fu
#define DBL_PART_MAX_MAX_SHIFT          0u
#define DBL_PART_MAX_MAX_MASK           0x0000003Fu
#define DBL_DOMAIN_PART_PARTITION_SHIFT 0u
#define DBL_DOMAIN_PART_PARTITION_MASK  0x0000000Fu

#endif
