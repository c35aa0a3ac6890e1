/* ========================================================================== */
/* dmsn_regs.h : Damson-DPI registers and command descriptors                 */
/* ========================================================================== */

#ifndef DMSN_REGS_H
#define DMSN_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */

#define DMSN_ID                    0x000u
#define DMSN_BUILD                 0x004u
#define DMSN_CTRL                  0x008u
#define DMSN_STATUS                0x00Cu
#define DMSN_INT_STATUS            0x010u
#define DMSN_INT_ENABLE            0x014u
#define DMSN_TABLE_BASE_LO         0x018u
#define DMSN_TABLE_BASE_HI         0x01Cu
#define DMSN_RING_BASE_LO          0x020u
#define DMSN_RING_BASE_HI          0x024u
#define DMSN_RING_SIZE             0x028u
#define DMSN_RING_PRODUCER         0x02Cu
#define DMSN_RING_CONSUMER         0x030u
#define DMSN_CHAIN_LIMIT           0x034u
#define DMSN_DRAIN_GEN_LO          0x038u
#define DMSN_DRAIN_GEN_HI          0x03Cu
#define DMSN_CUR_GEN_LO            0x040u
#define DMSN_CUR_GEN_HI            0x044u
#define DMSN_OLDEST_GEN_LO         0x048u
#define DMSN_OLDEST_GEN_HI         0x04Cu
#define DMSN_FILTER_MAP            0x050u
#define DMSN_SNAPSHOT              0x054u
#define DMSN_VERSION               0x058u
#define DMSN_KEY_STATUS            0x05Cu
#define DMSN_HOLD_WINDOW           0x060u
#define DMSN_HOLD_LIMIT            0x064u
#define DMSN_REASSEMBLY_STATUS     0x068u
#define DMSN_PARITY_LOG            0x06Cu
#define DMSN_TABLE_BASE1_LO        0x070u
#define DMSN_TABLE_BASE1_HI        0x074u
#define DMSN_CACHE_RETIRED         0x078u
#define DMSN_POLICE_ENABLE         0x07Cu
#define DMSN_COUNTERS              0x100u
#define DMSN_KEY_A                 0x200u
#define DMSN_KEY_B                 0x280u
#define DMSN_COUNTERS_HIGH         0x300u
#define DMSN_POLICE_GROUPS_BASE    0x400u

/* Counter n, low word then high word: 0 to 31 from DMSN_COUNTERS, the rest
   from DMSN_COUNTERS_HIGH */
#define DMSN_COUNTER_LO(n)         ((n) < 32u ? DMSN_COUNTERS + 8u * (n) \
                                              : DMSN_COUNTERS_HIGH + 8u * ((n) - 32u))
#define DMSN_COUNTER_HI(n)         (DMSN_COUNTER_LO(n) + 4u)

/* Key word of distance d in a bank (DMSN_KEY_A or DMSN_KEY_B), L then U */
#define DMSN_KEY_LO(bank, d)       ((bank) + 8u * (d))
#define DMSN_KEY_HI(bank, d)       ((bank) + 8u * (d) + 4u)

/* POLICE_GROUP of rule group g (0 to 15) */
#define DMSN_POLICE_GROUP(g)       (DMSN_POLICE_GROUPS_BASE + 4u * (g))

#define DMSN_ID_VALUE              0x444D534Eu
#define DMSN_VERSION_VALUE         0x00000106u

/* ========================================================================== */
/* Register fields                                                            */
/* ========================================================================== */

/* BUILD */
#define DMSN_BUILD_BEAT_BYTES_SHIFT      0u
#define DMSN_BUILD_BEAT_BYTES_MASK       0x000000FFu
#define DMSN_BUILD_CLASSES_SHIFT         8u
#define DMSN_BUILD_CLASSES_MASK          0x00000F00u
#define DMSN_BUILD_TRACKER_ENTRIES_SHIFT 16u
#define DMSN_BUILD_TRACKER_ENTRIES_MASK  0xFFFF0000u

/* CTRL */
#define DMSN_CTRL_SCAN_ENABLE            0x00000001u
#define DMSN_CTRL_FIRST_MATCH            0x00000002u
#define DMSN_CTRL_ENGINE_ENABLE          0x00000004u
#define DMSN_CTRL_ENGINE_RESTART         0x00000008u
#define DMSN_CTRL_REASSEMBLY             0x00000010u
#define DMSN_CTRL_SCRUB_ENABLE           0x00000020u
#define DMSN_CTRL_RESET                  0x00000021u

/* STATUS */
#define DMSN_STATUS_INIT_DONE            0x00000001u
#define DMSN_STATUS_ENGINE_SHIFT         2u
#define DMSN_STATUS_ENGINE_MASK          0x0000000Cu
#define DMSN_STATUS_ERROR_SHIFT          4u
#define DMSN_STATUS_ERROR_MASK           0x000000F0u

/* STATUS engine state */
#define DMSN_ENGINE_IDLE                 0u
#define DMSN_ENGINE_RUNNING              1u
#define DMSN_ENGINE_WAITING              2u
#define DMSN_ENGINE_STOPPED              3u

/* RING_SIZE, RING_PRODUCER, RING_CONSUMER, CHAIN_LIMIT */
#define DMSN_RING_SIZE_MASK              0x0000001Fu
#define DMSN_RING_INDEX_MASK             0x0000FFFFu
#define DMSN_CHAIN_LIMIT_MASK            0x000000FFu
#define DMSN_CHAIN_LIMIT_RESET           4u

/* FILTER_MAP, physical filter of class c */
#define DMSN_FILTER_MAP_SHIFT(c)         (4u * (c))
#define DMSN_FILTER_MAP_MASK(c)          (0xFu << DMSN_FILTER_MAP_SHIFT(c))

/* SNAPSHOT */
#define DMSN_SNAPSHOT_COPY               0x00000001u

/* VERSION */
#define DMSN_VERSION_MINOR_SHIFT         0u
#define DMSN_VERSION_MINOR_MASK          0x000000FFu
#define DMSN_VERSION_MAJOR_SHIFT         8u
#define DMSN_VERSION_MAJOR_MASK          0x0000FF00u

/* KEY_STATUS: banks in use, family and holds-bits flag of filter f */
#define DMSN_KEY_STATUS_IN_USE_A         0x00000001u
#define DMSN_KEY_STATUS_IN_USE_B         0x00000002u
#define DMSN_KEY_STATUS_FAMILY_SHIFT     4u
#define DMSN_KEY_STATUS_HOLDS_SHIFT      16u
#define DMSN_KEY_STATUS_FAMILY(f)        (1u << (DMSN_KEY_STATUS_FAMILY_SHIFT + (f)))
#define DMSN_KEY_STATUS_HOLDS(f)         (1u << (DMSN_KEY_STATUS_HOLDS_SHIFT + (f)))

/* Key words: bit of L[r][c] (r > c) in the low word, U[r][c] (r < c) in the high */
#define DMSN_KEY_DISTANCES               16u
#define DMSN_KEY_WORD_MASK               0x0FFFFFFFu
#define DMSN_KEY_LOWER_BIT(r, c)         ((r) * ((r) - 1u) / 2u + (c))
#define DMSN_KEY_UPPER_BIT(r, c)         ((c) * ((c) - 1u) / 2u + (r))

/* HOLD_WINDOW in sequence numbers, HOLD_LIMIT in cycles */
#define DMSN_HOLD_WINDOW_MASK            0x7FFFFFFFu
#define DMSN_HOLD_WINDOW_RESET           0x0000FFFFu
#define DMSN_HOLD_LIMIT_RESET            4096u

/* REASSEMBLY_STATUS: held lines, descriptors and hole entries in use */
#define DMSN_REASSEMBLY_LINES_SHIFT        0u
#define DMSN_REASSEMBLY_LINES_MASK         0x0000FFFFu
#define DMSN_REASSEMBLY_DESCRIPTORS_SHIFT  16u
#define DMSN_REASSEMBLY_DESCRIPTORS_MASK   0x01FF0000u
#define DMSN_REASSEMBLY_ENTRIES_SHIFT      25u
#define DMSN_REASSEMBLY_ENTRIES_MASK       0xFE000000u

/* PARITY_LOG: latest parity event, bit 31 written 1 clears VALID and OVERFLOW */
#define DMSN_PARITY_LOG_LOCATION_SHIFT   0u
#define DMSN_PARITY_LOG_LOCATION_MASK    0x0000FFFFu
#define DMSN_PARITY_LOG_KIND_SHIFT       16u
#define DMSN_PARITY_LOG_KIND_MASK        0x00030000u
#define DMSN_PARITY_LOG_ARRAY_SHIFT      18u
#define DMSN_PARITY_LOG_ARRAY_MASK       0x000C0000u
#define DMSN_PARITY_LOG_OVERFLOW         0x40000000u
#define DMSN_PARITY_LOG_VALID            0x80000000u

/* PARITY_LOG kind */
#define DMSN_PARITY_ON_USE               0u
#define DMSN_PARITY_BY_SCRUB             1u
#define DMSN_PARITY_HARD                 2u
#define DMSN_PARITY_ON_SET               3u

/* PARITY_LOG array */
#define DMSN_PARITY_FILTER               0u
#define DMSN_PARITY_SHADOW               1u
#define DMSN_PARITY_CACHE_TAG            2u
#define DMSN_PARITY_CACHE_DATA           3u

/* PARITY_LOG location of a filter or shadow word */
#define DMSN_PARITY_FILTER_WORD_SHIFT    0u
#define DMSN_PARITY_FILTER_WORD_MASK     0x0000007Fu
#define DMSN_PARITY_FILTER_SEGMENT_SHIFT 7u
#define DMSN_PARITY_FILTER_SEGMENT_MASK  0x00000380u
#define DMSN_PARITY_FILTER_FILTER_SHIFT  10u
#define DMSN_PARITY_FILTER_FILTER_MASK   0x00003C00u

/* PARITY_LOG location of a cache line, the word 0 for a tag entry */
#define DMSN_PARITY_CACHE_WORD_SHIFT     0u
#define DMSN_PARITY_CACHE_WORD_MASK      0x0000000Fu
#define DMSN_PARITY_CACHE_WAY_SHIFT      4u
#define DMSN_PARITY_CACHE_WAY_MASK       0x00000030u
#define DMSN_PARITY_CACHE_SET_SHIFT      6u
#define DMSN_PARITY_CACHE_SET_MASK       0x0000FFC0u

/* CACHE_RETIRED: {set, way} of the latest retired cache way, ways retired */
#define DMSN_CACHE_RETIRED_LINE_SHIFT    0u
#define DMSN_CACHE_RETIRED_LINE_MASK     0x0000FFFFu
#define DMSN_CACHE_RETIRED_COUNT_SHIFT   16u
#define DMSN_CACHE_RETIRED_COUNT_MASK    0xFFFF0000u

/* POLICE_ENABLE: bit g turns policing on for rule group g */
#define DMSN_POLICE_ENABLE_MASK          0x0000FFFFu
#define DMSN_POLICE_GROUPS               16u

/* POLICE_GROUP: rate in candidates per 256 payload bytes with 8 fraction
   bits, burst in whole candidates */
#define DMSN_POLICE_RATE_SHIFT           0u
#define DMSN_POLICE_RATE_MASK            0x0000FFFFu
#define DMSN_POLICE_BURST_SHIFT          16u
#define DMSN_POLICE_BURST_MASK           0x00FF0000u

/* ========================================================================== */
/* Interrupt causes (INT_STATUS and INT_ENABLE bits)                          */
/* ========================================================================== */

#define DMSN_CAUSE_SCAN_ERROR            0x00000001u
#define DMSN_CAUSE_DESCRIPTOR_FAILED     0x00000002u
#define DMSN_CAUSE_DRAIN_REACHED         0x00000004u
#define DMSN_CAUSE_PROTOCOL_FAULT        0x00000008u
#define DMSN_CAUSE_DRAM_ERROR            0x00000010u
#define DMSN_CAUSE_PARITY_CORRECTED      0x00000020u
#define DMSN_CAUSE_PARITY_HARD           0x00000040u
#define DMSN_CAUSES                      7u

/* ========================================================================== */
/* Counter indexes                                                            */
/* ========================================================================== */

#define DMSN_COUNT_PACKETS_IN            0u
#define DMSN_COUNT_BYTES_IN              1u
#define DMSN_COUNT_PACKETS_OUT           2u
#define DMSN_COUNT_BYTES_OUT             3u
#define DMSN_COUNT_CANDIDATES            4u
#define DMSN_COUNT_BUCKET_HITS           5u
#define DMSN_COUNT_RECORDS_FETCHED       6u
#define DMSN_COUNT_CACHE_HITS            7u
#define DMSN_COUNT_CACHE_MISSES          8u
#define DMSN_COUNT_DRAM_READS            9u
#define DMSN_COUNT_DRAM_ERRORS           10u
#define DMSN_COUNT_MATCHES               11u
#define DMSN_COUNT_REPORT_OVERFLOWS      12u
#define DMSN_COUNT_SEQUENCE_GAPS         13u
#define DMSN_COUNT_SCAN_ERRORS           14u
#define DMSN_COUNT_OVERSIZE_PACKETS      15u
#define DMSN_COUNT_PROTOCOL_FAULTS       16u
#define DMSN_COUNT_DESCRIPTORS_DONE      17u
#define DMSN_COUNT_DESCRIPTORS_FAILED    18u
#define DMSN_COUNT_INPUT_STALLS          19u
#define DMSN_COUNT_HELD_SEGMENTS         20u
#define DMSN_COUNT_RELEASED_SEGMENTS     21u
#define DMSN_COUNT_FLUSHED_SEGMENTS      22u
#define DMSN_COUNT_REFUSED_HOLDS         23u
#define DMSN_COUNT_PROBE_PARITY          24u
#define DMSN_COUNT_FILTER_REPAIRS        25u
#define DMSN_COUNT_FILTER_HARD           26u
#define DMSN_COUNT_CACHE_TAG_PARITY      27u
#define DMSN_COUNT_CACHE_DATA_PARITY     28u
#define DMSN_COUNT_FILTER_SCRUBS         29u
#define DMSN_COUNT_CACHE_SCRUBS          30u
#define DMSN_COUNT_DRAM_BEATS            31u
#define DMSN_COUNT_DRAM1_READS           32u
#define DMSN_COUNT_DRAM1_BEATS           33u
#define DMSN_COUNT_DRAM1_ERRORS          34u
#define DMSN_COUNT_CACHE_RETIRED         35u
#define DMSN_COUNT_POLICED_PACKETS       36u
#define DMSN_COUNT_DROPPED_0             37u
#define DMSN_COUNT_DROPPED_1             38u
#define DMSN_COUNT_DROPPED_2             39u
#define DMSN_COUNT_DROPPED_3             40u
#define DMSN_COUNT_DROPPED_4             41u
#define DMSN_COUNT_DROPPED_5             42u
#define DMSN_COUNT_DROPPED_6             43u
#define DMSN_COUNT_DROPPED_7             44u
#define DMSN_COUNT_DROPPED_8             45u
#define DMSN_COUNT_DROPPED_9             46u
#define DMSN_COUNT_DROPPED_10            47u
#define DMSN_COUNT_DROPPED_11            48u
#define DMSN_COUNT_DROPPED_12            49u
#define DMSN_COUNT_DROPPED_13            50u
#define DMSN_COUNT_DROPPED_14            51u
#define DMSN_COUNT_DROPPED_15            52u
#define DMSN_COUNT_DROPPED(g)            (DMSN_COUNT_DROPPED_0 + (g))
#define DMSN_COUNTERS_USED               53u

/* ========================================================================== */
/* Report header, first 32-bit word                                           */
/* ========================================================================== */

#define DMSN_REPORT_COUNT_MASK           0x0000001Fu
#define DMSN_REPORT_OVERFLOW             0x00000100u
#define DMSN_REPORT_GAP                  0x00000200u
#define DMSN_REPORT_SCAN_ERROR           0x00000400u
#define DMSN_REPORT_OVERSIZE             0x00000800u
#define DMSN_REPORT_HELD                 0x00001000u
#define DMSN_REPORT_POLICED              0x00002000u
#define DMSN_REPORT_LENGTH_SHIFT         16u
#define DMSN_REPORT_LENGTH_MASK          0x3FFF0000u

/* ========================================================================== */
/* Command descriptor                                                         */
/* ========================================================================== */

#define DMSN_DESCRIPTOR_BYTES            64u

/* Byte offsets */
#define DMSN_DESC_OPCODE                 0u
#define DMSN_DESC_FLAGS                  1u
#define DMSN_DESC_CLASS                  2u
#define DMSN_DESC_RECORD                 4u
#define DMSN_DESC_ROW                    6u
#define DMSN_DESC_HEAD                   8u
#define DMSN_DESC_GENERATION             16u
#define DMSN_DESC_SUFFIX                 48u
#define DMSN_DESC_SUFFIX_BYTES           16u

/* Flags */
#define DMSN_DESC_FLAG_COMMIT            0x01u
#define DMSN_DESC_FLAG_NOCASE            0x02u
#define DMSN_DESC_FLAG_NEW_ROW           0x04u
#define DMSN_DESC_FLAG_ROW_UNLINK        0x08u
#define DMSN_DESC_FLAG_FAMILY_B          0x10u
#define DMSN_DESC_FLAGS_RESERVED         0xE0u

/* Row and head value for the home row or no row */
#define DMSN_ROW_NONE                    0xFFFFu

/* Opcodes */
#define DMSN_OP_NOP                      0u
#define DMSN_OP_ADD                      1u
#define DMSN_OP_DELETE                   2u
#define DMSN_OP_UNLINK                   3u
#define DMSN_OP_REBUILD                  4u
#define DMSN_OP_INSERT                   5u
#define DMSN_OP_SWAP                     6u

/* Error codes (STATUS.ERROR) */
#define DMSN_ERR_NONE                    0u
#define DMSN_ERR_OPCODE                  1u
#define DMSN_ERR_HEAD                    2u
#define DMSN_ERR_GENERATION              3u
#define DMSN_ERR_RING_READ               4u
#define DMSN_ERR_FULL                    5u
#define DMSN_ERR_NOT_FOUND               6u
#define DMSN_ERR_CLASS                   7u
#define DMSN_ERR_REBUILD                 8u
#define DMSN_ERR_FLAGS                   9u
#define DMSN_ERR_ROW                     10u
#define DMSN_ERR_PARITY                  11u

/* ========================================================================== */
/* Signature record                                                           */
/* ========================================================================== */

#define DMSN_RECORD_BYTES                128u
#define DMSN_RECORD_ADD_GEN              0u
#define DMSN_RECORD_DELETE_GEN           8u
#define DMSN_RECORD_SIGNATURE_ID         16u
#define DMSN_RECORD_LENGTH               18u
#define DMSN_RECORD_CLASS                19u
#define DMSN_RECORD_FLAGS                20u
#define DMSN_RECORD_GROUP                21u
#define DMSN_RECORD_OFFSET               22u
#define DMSN_RECORD_DEPTH                24u
#define DMSN_RECORD_SIGNATURE_END        96u
#define DMSN_RECORD_FLAG_NOCASE          0x01u

#endif
