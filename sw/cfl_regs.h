/* Curitiba-FTL registers */
#ifndef CFL_REGS_H
#define CFL_REGS_H

/* Register offsets */
#define CFL_ID                  0x000u
#define CFL_GEOMETRY            0x004u
#define CFL_CTRL                0x008u
#define CFL_STATUS              0x00Cu
#define CFL_POOL                0x010u
#define CFL_GC_START            0x014u
#define CFL_GC_STOP             0x018u
#define CFL_GC_RESERVE          0x01Cu
#define CFL_WL_LIMIT            0x020u
#define CFL_WL_INTERVAL         0x024u
#define CFL_AGING_LIMIT         0x028u
#define CFL_HINT_THRESHOLD      0x02Cu
#define CFL_EPOCH               0x030u
#define CFL_GENERATION          0x034u
#define CFL_GC_LOW              0x038u
#define CFL_KEY(n)              (0x040u + 4u * (n))
#define CFL_KEY_WORDS           8u
#define CFL_KEY_NONCE           0x060u
#define CFL_COUNTER_LOW(n)      (0x100u + 8u * (n))
#define CFL_COUNTER_HIGH(n)     (0x104u + 8u * (n))

/* Identifier */
#define CFL_ID_VALUE            0x43464C31u

/* GEOMETRY fields */
#define CFL_GEOMETRY_DIES_SHIFT         0u
#define CFL_GEOMETRY_DIES_MASK          0x0000000Fu
#define CFL_GEOMETRY_PLANES_SHIFT       4u
#define CFL_GEOMETRY_PLANES_MASK        0x000000F0u
#define CFL_GEOMETRY_HOST_MAP_EN        0x00000100u
#define CFL_GEOMETRY_COLD_STREAM_EN     0x00000200u
#define CFL_GEOMETRY_MAP_PAGE_UNITS_4   0x00000400u
#define CFL_GEOMETRY_SUPERBLOCKS_SHIFT  16u
#define CFL_GEOMETRY_SUPERBLOCKS_MASK   0xFFFF0000u

/* CTRL bits */
#define CFL_CTRL_ROTATE                 0x00000001u
#define CFL_CTRL_CLEAR_MAP_LOSS         0x00000002u

/* STATUS fields */
#define CFL_STATUS_SWEEP_DONE           0x00000001u
#define CFL_STATUS_FLASH_LIVE           0x00000002u
#define CFL_STATUS_READ_ONLY            0x00000004u
#define CFL_STATUS_GC_ACTIVE            0x00000008u
#define CFL_STATUS_MAP_LOSS             0x00000010u
#define CFL_STATUS_KEY_STATE_SHIFT      5u
#define CFL_STATUS_KEY_STATE_MASK       0x00000060u
#define CFL_STATUS_GEN_EXHAUSTED        0x00000080u

/* STATUS key states */
#define CFL_KEY_STATE_UNSET             0u
#define CFL_KEY_STATE_LOADED            1u
#define CFL_KEY_STATE_ROTATING          2u

/* POOL fields */
#define CFL_POOL_FREE_SHIFT             0u
#define CFL_POOL_FREE_MASK              0x000007FFu
#define CFL_POOL_RETIRED_SHIFT          16u
#define CFL_POOL_RETIRED_MASK           0x07FF0000u

/* Configuration field masks */
#define CFL_GC_START_MASK               0x000003FFu
#define CFL_GC_STOP_MASK                0x000003FFu
#define CFL_GC_RESERVE_MASK             0x0000000Fu
#define CFL_GC_LOW_MASK                 0x000003FFu
#define CFL_WL_LIMIT_MASK               0x0000FFFFu
#define CFL_WL_INTERVAL_MASK            0x000000FFu
#define CFL_AGING_LIMIT_MASK            0x000000FFu
#define CFL_HINT_THRESHOLD_MASK         0x00001FFFu
#define CFL_EPOCH_MASK                  0x0000FFFFu
#define CFL_GENERATION_MASK             0x0000FFFFu

/* Configuration reset values */
/* The pool thresholds reset from the map page size in units (m) */
#define CFL_GC_RESERVE_RESET(m)         (2u + (m))
#define CFL_GC_LOW_RESET(m)             (CFL_GC_RESERVE_RESET(m) + 1u + (m))
#define CFL_GC_START_RESET(m)           (CFL_GC_LOW_RESET(m) + 1u)
#define CFL_GC_STOP_RESET(m)            (CFL_GC_LOW_RESET(m) + 3u)
#define CFL_WL_LIMIT_RESET              64u
#define CFL_WL_INTERVAL_RESET           8u
#define CFL_AGING_LIMIT_RESET           8u
#define CFL_HINT_THRESHOLD_RESET        1024u

/* Counters, 48 bits each. Read the low word first: it captures the counter,
 * and the high word then returns the captured upper 16 bits. */
#define CFL_COUNTER_HIGH_MASK           0x0000FFFFu
#define CFL_CNT_HOST_WRITE_UNITS        0u
#define CFL_CNT_HOST_READ_UNITS         1u
#define CFL_CNT_PROG_HOST_UNITS         2u
#define CFL_CNT_PROG_GC_UNITS           3u
#define CFL_CNT_PROG_MAP_UNITS          4u
#define CFL_CNT_PROG_SUMMARY_UNITS      5u
#define CFL_CNT_PROG_PAD_UNITS          6u
#define CFL_CNT_ERASES                  7u
#define CFL_CNT_FALLBACK_TAG            8u
#define CFL_CNT_FALLBACK_SUBREGION      9u
#define CFL_CNT_FALLBACK_DIRTY          10u
#define CFL_CNT_FALLBACK_OOB            11u
#define CFL_CNT_FALLBACK_TYPE           12u
#define CFL_CNT_FALLBACK_DISABLED       13u
#define CFL_CNT_GC_VICTIMS              14u
#define CFL_CNT_GC_RELOCATIONS          15u
#define CFL_CNT_GC_CAS_FAILS            16u
#define CFL_CNT_PROGRAM_FAILS           17u
#define CFL_CNT_ERASE_FAILS             18u
#define CFL_CNT_READ_FAILS              19u
#define CFL_CNT_RETIRED                 20u
#define CFL_CNT_UNKNOWN_COMPLETIONS     21u
#define CFL_CNT_STALE_DROPS             22u
#define CFL_CNT_BUSY_TAG_DROPS          23u
#define CFL_CNT_INTEGRITY_ERRORS        24u
#define CFL_CNT_MAP_LOSS_CLEARED        25u
#define CFL_CNT_MAP_READS               26u
#define CFL_CNT_MAP_WRITEBACKS          27u
#define CFL_CNT_INVALID_COMMANDS        28u
#define CFL_COUNTERS                    29u

/* Response status codes */
#define CFL_ST_OK                       0u
#define CFL_ST_INVALID                  1u
#define CFL_ST_MEDIA_ERROR              2u
#define CFL_ST_INTEGRITY                3u
#define CFL_ST_READ_ONLY                4u
#define CFL_ST_NO_SLOT                  5u
#define CFL_ST_ROTATE_KEY               6u
#define CFL_ST_UNSUPPORTED              7u

#endif /* CFL_REGS_H */
