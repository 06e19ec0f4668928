/* =============================================================================
 * sgb_regs.h : register map and record layout of the signal engine
 * ============================================================================= */

#ifndef SGB_REGS_H
#define SGB_REGS_H

/* =============================================================================
 * Identification
 * ============================================================================= */

#define SGB_ID_VALUE                     0x53474244u
#define SGB_VERSION_VALUE                0x00010000u

/* =============================================================================
 * Register windows
 * ============================================================================= */

#define SGB_BASE_GLOBAL                  0x0000u
#define SGB_BASE_COUNTERS                0x0100u
#define SGB_BASE_FILTER                  0x0200u
#define SGB_BASE_SEQUENCE                0x0300u
#define SGB_BASE_TYPE                    0x0400u
#define SGB_BASE_FIELD                   0x0800u
#define SGB_BASE_CONTEXT                 0x0C00u
#define SGB_BASE_UPDATE                  0x1000u
#define SGB_BASE_FEATURE                 0x1800u
#define SGB_BASE_MODEL                   0x2000u
#define SGB_BASE_DECISION                0x2100u
#define SGB_BASE_ERROR                   0x2200u

/* AXI4-Lite responses */
#define SGB_RESP_OKAY                    0u
#define SGB_RESP_SLVERR                  2u
#define SGB_RESP_DECERR                  3u

/* =============================================================================
 * Sizes
 * ============================================================================= */

#define SGB_PARTITIONS                   16u
#define SGB_TYPES                        16u
#define SGB_FIELDS                       16u
#define SGB_STATE_WORDS                  16u
#define SGB_FEATURES                     64u
#define SGB_SYMBOLS                      16384u
#define SGB_TREES                        128u
#define SGB_NODES_PER_TREE               63u
#define SGB_LEAVES_PER_TREE              64u
#define SGB_FILTERS                      16u
#define SGB_OUT_FIFO_RECORDS             32u
#define SGB_FAULT_QUEUE_DEPTH            64u
#define SGB_MODEL_IMAGE_BYTES            97280u

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define SGB_REG_ID                       0x0000u
#define SGB_REG_VERSION                  0x0004u
#define SGB_REG_CTRL                     0x0008u
#define SGB_REG_STATUS                   0x000Cu
#define SGB_REG_IRQ_STATUS               0x0010u
#define SGB_REG_IRQ_ENABLE               0x0014u
#define SGB_REG_COMMAND                  0x0018u
#define SGB_REG_COMMAND_ARG              0x001Cu
#define SGB_REG_COMMAND_STATUS           0x0020u

/* CTRL */
#define SGB_CTRL_ENABLE_SHIFT            0u
#define SGB_CTRL_ENABLE_MASK             0x00000001u

/* STATUS */
#define SGB_STATUS_INIT_DONE_SHIFT       0u
#define SGB_STATUS_INIT_DONE_MASK        0x00000001u
#define SGB_STATUS_IDLE_SHIFT            1u
#define SGB_STATUS_IDLE_MASK             0x00000002u
#define SGB_STATUS_RUNNING_SHIFT         2u
#define SGB_STATUS_RUNNING_MASK          0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define SGB_IRQ_FAULT_SHIFT              0u
#define SGB_IRQ_FAULT_MASK               0x00000001u
#define SGB_IRQ_OVERFLOW_SHIFT           1u
#define SGB_IRQ_OVERFLOW_MASK            0x00000002u
#define SGB_IRQ_GAP_SHIFT                2u
#define SGB_IRQ_GAP_MASK                 0x00000004u
#define SGB_IRQ_RETIRED_SHIFT            3u
#define SGB_IRQ_RETIRED_MASK             0x00000008u
#define SGB_IRQ_VERIFY_DONE_SHIFT        4u
#define SGB_IRQ_VERIFY_DONE_MASK         0x00000010u
#define SGB_IRQ_INIT_DONE_SHIFT          5u
#define SGB_IRQ_INIT_DONE_MASK           0x00000020u

/* COMMAND */
#define SGB_COMMAND_CODE_SHIFT           0u
#define SGB_COMMAND_CODE_MASK            0x000000FFu
#define SGB_CMD_STATS_SNAPSHOT           1u
#define SGB_CMD_HOST_CLEAR               2u
#define SGB_CMD_HOST_READ                3u

/* COMMAND_STATUS */
#define SGB_COMMAND_STATUS_BUSY_SHIFT    0u
#define SGB_COMMAND_STATUS_BUSY_MASK     0x00000001u

/* =============================================================================
 * Counters
 * ============================================================================= */

#define SGB_REG_COUNTER(id)              (SGB_BASE_COUNTERS + 4u * (id))

#define SGB_CNT_FRAMES                   0u
#define SGB_CNT_PACKETS                  1u
#define SGB_CNT_DROP_NOT_READY           2u
#define SGB_CNT_DROP_RUNT                3u
#define SGB_CNT_DROP_ETHERTYPE           4u
#define SGB_CNT_DROP_IP_HEADER           5u
#define SGB_CNT_DROP_IP_CHECKSUM         6u
#define SGB_CNT_DROP_FRAGMENT            7u
#define SGB_CNT_DROP_PROTOCOL            8u
#define SGB_CNT_DROP_LENGTH              9u
#define SGB_CNT_DROP_FILTER              10u
#define SGB_CNT_PKT_COMMITTED            11u
#define SGB_CNT_PKT_ABORTED              12u
#define SGB_CNT_PKT_TUSER_ERROR          13u
#define SGB_CNT_PKT_FORMAT_ERROR         14u
#define SGB_CNT_PKT_OVERRUN              15u
#define SGB_CNT_PKT_DUPLICATE            16u
#define SGB_CNT_PKT_PARTIAL_DUPLICATE    17u
#define SGB_CNT_MSG_DUPLICATE            18u
#define SGB_CNT_GAPS                     19u
#define SGB_CNT_MESSAGES                 20u
#define SGB_CNT_MSG_UNKNOWN_TYPE         21u
#define SGB_CNT_MSG_UNKNOWN_SYMBOL       22u
#define SGB_CNT_MSG_PARTITION_MISMATCH   23u
#define SGB_CNT_MSG_FORMAT               24u
#define SGB_CNT_EVALUATIONS              25u
#define SGB_CNT_EVAL_DROPPED             26u
#define SGB_CNT_EVAL_SUPPRESSED          27u
#define SGB_CNT_SIGNALS                  28u
#define SGB_CNT_CONFIRMS                 29u
#define SGB_CNT_RETRACTS                 30u
#define SGB_CNT_RECORDS_DROPPED          31u
#define SGB_CNT_NAN_SCORES               32u
#define SGB_CNT_STATE_READS              33u
#define SGB_CNT_STATE_WRITES             34u
#define SGB_CNT_PKT_BUFFER_ECC           35u
#define SGB_CNT_HOST_OPS                 36u
#define SGB_CNT_EVAL_SUPPRESSED_MODEL    37u
#define SGB_CNT_EVAL_SUPPRESSED_ECC      38u
#define SGB_CNT_SCRUB_BUBBLES            39u
#define SGB_CNT_COUNT                    40u

/* =============================================================================
 * Filter table
 * ============================================================================= */

#define SGB_REG_FILTER_ADDR(i)           (SGB_BASE_FILTER + 0x00u + 8u * (i))
#define SGB_REG_FILTER_PORT(i)           (SGB_BASE_FILTER + 0x04u + 8u * (i))

#define SGB_FILTER_PORT_PORT_SHIFT       0u
#define SGB_FILTER_PORT_PORT_MASK        0x0000FFFFu
#define SGB_FILTER_PORT_VALID_SHIFT      31u
#define SGB_FILTER_PORT_VALID_MASK       0x80000000u

/* =============================================================================
 * Sequence state (read only)
 * ============================================================================= */

#define SGB_REG_EXPECTED_LO(p)           (SGB_BASE_SEQUENCE + 0x00u + 16u * (p))
#define SGB_REG_EXPECTED_HI(p)           (SGB_BASE_SEQUENCE + 0x04u + 16u * (p))
#define SGB_REG_EPOCH(p)                 (SGB_BASE_SEQUENCE + 0x08u + 16u * (p))
#define SGB_REG_SYNCED(p)                (SGB_BASE_SEQUENCE + 0x0Cu + 16u * (p))

#define SGB_SYNCED_SYNCED_SHIFT          0u
#define SGB_SYNCED_SYNCED_MASK           0x00000001u

/* =============================================================================
 * Type and field tables (written only while STATUS.IDLE)
 * ============================================================================= */

#define SGB_REG_TYPE(t)                  (SGB_BASE_TYPE + 4u * (t))
#define SGB_REG_FIELD(t, f)              (SGB_BASE_FIELD + 64u * (t) + 4u * (f))

/* TYPE */
#define SGB_TYPE_ENABLE_SHIFT            0u
#define SGB_TYPE_ENABLE_MASK             0x00000001u
#define SGB_TYPE_EVALUATE_SHIFT          1u
#define SGB_TYPE_EVALUATE_MASK           0x00000002u
#define SGB_TYPE_SNAPSHOT_SHIFT          2u
#define SGB_TYPE_SNAPSHOT_MASK           0x00000004u
#define SGB_TYPE_SYMBOL_FIELD_SHIFT      4u
#define SGB_TYPE_SYMBOL_FIELD_MASK       0x000000F0u
#define SGB_TYPE_MARKER_FIELD_SHIFT      8u
#define SGB_TYPE_MARKER_FIELD_MASK       0x00000F00u

/* FIELD */
#define SGB_FIELD_VALID_SHIFT            0u
#define SGB_FIELD_VALID_MASK             0x00000001u
#define SGB_FIELD_OFFSET_SHIFT           1u
#define SGB_FIELD_OFFSET_MASK            0x0000007Eu
#define SGB_FIELD_SIZE8_SHIFT            7u
#define SGB_FIELD_SIZE8_MASK             0x00000080u
#define SGB_FIELD_KIND_SHIFT             8u
#define SGB_FIELD_KIND_MASK              0x00000300u
#define SGB_FIELD_BIG_ENDIAN_SHIFT       10u
#define SGB_FIELD_BIG_ENDIAN_MASK        0x00000400u
#define SGB_FIELD_FRAC_SHIFT             11u
#define SGB_FIELD_FRAC_MASK              0x0001F800u

#define SGB_KIND_UNSIGNED                0u
#define SGB_KIND_SIGNED                  1u
#define SGB_KIND_FP32                    2u
#define SGB_KIND_SYMBOL                  3u

/* =============================================================================
 * Symbol table and state access
 * ============================================================================= */

#define SGB_REG_SYMBOL_INDEX             (SGB_BASE_CONTEXT + 0x00u)
#define SGB_REG_SYMBOL_ENTRY             (SGB_BASE_CONTEXT + 0x04u)
#define SGB_REG_STATE_VALID              (SGB_BASE_CONTEXT + 0x10u)
#define SGB_REG_STATE_EPOCH              (SGB_BASE_CONTEXT + 0x14u)
#define SGB_REG_STATE_WORD(w)            (SGB_BASE_CONTEXT + 0x40u + 4u * (w))

#define SGB_SYMBOL_INDEX_SHIFT           0u
#define SGB_SYMBOL_INDEX_MASK            0x00003FFFu

#define SGB_SYMBOL_ENTRY_SLOT_SHIFT      0u
#define SGB_SYMBOL_ENTRY_SLOT_MASK       0x000003FFu
#define SGB_SYMBOL_ENTRY_PARTITION_SHIFT 10u
#define SGB_SYMBOL_ENTRY_PARTITION_MASK  0x00003C00u
#define SGB_SYMBOL_ENTRY_VALID_SHIFT     31u
#define SGB_SYMBOL_ENTRY_VALID_MASK      0x80000000u

#define SGB_STATE_VALID_WORDS_SHIFT      0u
#define SGB_STATE_VALID_WORDS_MASK       0x0000FFFFu
#define SGB_STATE_VALID_RESULT_SHIFT     31u
#define SGB_STATE_VALID_RESULT_MASK      0x80000000u

/* =============================================================================
 * Update and feature programs (written only while STATUS.IDLE)
 * ============================================================================= */

#define SGB_REG_UPDATE_OP(t, w)          (SGB_BASE_UPDATE + 128u * (t) + 8u * (w))
#define SGB_REG_UPDATE_COEF(t, w)        (SGB_REG_UPDATE_OP(t, w) + 4u)
#define SGB_REG_FEATURE(j)               (SGB_BASE_FEATURE + 4u * (j))

/* UPDATE_OP */
#define SGB_UPDATE_OP_SHIFT              0u
#define SGB_UPDATE_OP_MASK               0x00000007u
#define SGB_UPDATE_SRC_SHIFT             4u
#define SGB_UPDATE_SRC_MASK              0x000000F0u

#define SGB_UOP_NONE                     0u
#define SGB_UOP_STORE                    1u
#define SGB_UOP_MIN                      2u
#define SGB_UOP_MAX                      3u
#define SGB_UOP_EWMA                     4u

/* UPDATE_COEF, BF16 coefficients */
#define SGB_UPDATE_ALPHA_SHIFT           0u
#define SGB_UPDATE_ALPHA_MASK            0x0000FFFFu
#define SGB_UPDATE_BETA_SHIFT            16u
#define SGB_UPDATE_BETA_MASK             0xFFFF0000u

/* FEATURE */
#define SGB_FEATURE_OP_SHIFT             0u
#define SGB_FEATURE_OP_MASK              0x00000007u
#define SGB_FEATURE_A_SHIFT              3u
#define SGB_FEATURE_A_MASK               0x000001F8u
#define SGB_FEATURE_B_SHIFT              9u
#define SGB_FEATURE_B_MASK               0x00003E00u

#define SGB_FOP_OFF                      0u
#define SGB_FOP_COPY                     1u
#define SGB_FOP_DELTA                    2u
#define SGB_FOP_MIN                      3u
#define SGB_FOP_MAX                      4u
#define SGB_FOP_IMBALANCE                5u

/* Operand codes */
#define SGB_OPND_FIELD(f)                (0u + (f))
#define SGB_OPND_BEFORE(w)               (16u + (w))
#define SGB_OPND_AFTER(w)                (32u + (w))
#define SGB_OPND_MISSING                 48u

/* =============================================================================
 * Model store
 * ============================================================================= */

#define SGB_REG_MODEL_ADDR               (SGB_BASE_MODEL + 0x00u)
#define SGB_REG_MODEL_DATA0              (SGB_BASE_MODEL + 0x04u)
#define SGB_REG_MODEL_DATA1              (SGB_BASE_MODEL + 0x08u)
#define SGB_REG_MODEL_CMD                (SGB_BASE_MODEL + 0x0Cu)
#define SGB_REG_MODEL_STATUS             (SGB_BASE_MODEL + 0x10u)
#define SGB_REG_MODEL_CRC                (SGB_BASE_MODEL + 0x14u)
#define SGB_REG_MODEL_CRC_RESULT         (SGB_BASE_MODEL + 0x18u)

/* MODEL_ADDR */
#define SGB_MODEL_ADDR_INDEX_SHIFT       0u
#define SGB_MODEL_ADDR_INDEX_MASK        0x0000003Fu
#define SGB_MODEL_ADDR_TREE_SHIFT        6u
#define SGB_MODEL_ADDR_TREE_MASK         0x00001FC0u
#define SGB_MODEL_ADDR_LEAF_SHIFT        13u
#define SGB_MODEL_ADDR_LEAF_MASK         0x00002000u
#define SGB_MODEL_ADDR_SLOT_SHIFT        14u
#define SGB_MODEL_ADDR_SLOT_MASK         0x00004000u

/* MODEL_DATA1, node control word */
#define SGB_NODE_FEATURE_SHIFT           0u
#define SGB_NODE_FEATURE_MASK            0x0000003Fu
#define SGB_NODE_DEFAULT_RIGHT_SHIFT     8u
#define SGB_NODE_DEFAULT_RIGHT_MASK      0x00000100u

/* MODEL_CMD */
#define SGB_MODEL_CMD_CODE_SHIFT         0u
#define SGB_MODEL_CMD_CODE_MASK          0x000000FFu
#define SGB_MCMD_WRITE                   1u
#define SGB_MCMD_READ                    2u
#define SGB_MCMD_VERIFY                  3u
#define SGB_MCMD_ACTIVATE                4u
#define SGB_MCMD_REVERT                  5u

/* MODEL_STATUS */
#define SGB_MODEL_ACTIVE_SLOT_SHIFT      0u
#define SGB_MODEL_ACTIVE_SLOT_MASK       0x00000001u
#define SGB_MODEL_VERIFIED0_SHIFT        1u
#define SGB_MODEL_VERIFIED0_MASK         0x00000002u
#define SGB_MODEL_VERIFIED1_SHIFT        2u
#define SGB_MODEL_VERIFIED1_MASK         0x00000004u
#define SGB_MODEL_RETIRED_SHIFT          3u
#define SGB_MODEL_RETIRED_MASK           0x00000008u
#define SGB_MODEL_BUSY_SHIFT             4u
#define SGB_MODEL_BUSY_MASK              0x00000010u
#define SGB_MODEL_VERIFY_DONE_SHIFT      5u
#define SGB_MODEL_VERIFY_DONE_MASK       0x00000020u
#define SGB_MODEL_VERIFY_PASS_SHIFT      6u
#define SGB_MODEL_VERIFY_PASS_MASK       0x00000040u
#define SGB_MODEL_ACTIVATE_PENDING_SHIFT 7u
#define SGB_MODEL_ACTIVATE_PENDING_MASK  0x00000080u
#define SGB_MODEL_ACTIVATE_REFUSED_SHIFT 8u
#define SGB_MODEL_ACTIVATE_REFUSED_MASK  0x00000100u
#define SGB_MODEL_READ_UE_SHIFT          9u
#define SGB_MODEL_READ_UE_MASK           0x00000200u

/* =============================================================================
 * Thresholds and output
 * ============================================================================= */

#define SGB_REG_THR_UPPER                (SGB_BASE_DECISION + 0x00u)
#define SGB_REG_THR_LOWER                (SGB_BASE_DECISION + 0x04u)
#define SGB_REG_THR_INSTR                (SGB_BASE_DECISION + 0x08u)
#define SGB_REG_OUT_STATUS               (SGB_BASE_DECISION + 0x0Cu)
#define SGB_REG_THR_READ_UPPER           (SGB_BASE_DECISION + 0x10u)
#define SGB_REG_THR_READ_LOWER           (SGB_BASE_DECISION + 0x14u)

#define SGB_THR_INSTR_INSTRUMENT_SHIFT   0u
#define SGB_THR_INSTR_INSTRUMENT_MASK    0x000003FFu
#define SGB_THR_INSTR_READ_SHIFT         31u
#define SGB_THR_INSTR_READ_MASK          0x80000000u

#define SGB_OUT_STATUS_OCCUPANCY_SHIFT   0u
#define SGB_OUT_STATUS_OCCUPANCY_MASK    0x0000003Fu
#define SGB_OUT_STATUS_RESERVED_SHIFT    8u
#define SGB_OUT_STATUS_RESERVED_MASK     0x00003F00u

#define SGB_FP32_POS_INF                 0x7F800000u
#define SGB_FP32_NEG_INF                 0xFF800000u
#define SGB_FP32_QNAN                    0x7FC00000u

/* =============================================================================
 * Faults, ECC and scrub
 * ============================================================================= */

#define SGB_REG_FAULT_COUNT              (SGB_BASE_ERROR + 0x00u)
#define SGB_REG_FAULT_LO                 (SGB_BASE_ERROR + 0x04u)
#define SGB_REG_FAULT_HI                 (SGB_BASE_ERROR + 0x08u)
#define SGB_REG_FAULT_FLAGS              (SGB_BASE_ERROR + 0x0Cu)
#define SGB_REG_SCRUB_INTERVAL           (SGB_BASE_ERROR + 0x10u)
#define SGB_REG_ECC_INJECT               (SGB_BASE_ERROR + 0x14u)
#define SGB_REG_SCRUB_PASSES             (SGB_BASE_ERROR + 0x20u)
#define SGB_REG_ECC_CORRECTED(a)         (SGB_BASE_ERROR + 0x40u + 8u * (a))
#define SGB_REG_ECC_UNCORRECTABLE(a)     (SGB_BASE_ERROR + 0x44u + 8u * (a))
#define SGB_REG_SCRUB_PASSES_ARRAY(a)    (SGB_BASE_ERROR + 0xC0u + 4u * (a))

#define SGB_FAULT_COUNT_SHIFT            0u
#define SGB_FAULT_COUNT_MASK             0x0000007Fu

#define SGB_FAULT_FLAGS_OVERFLOW_SHIFT   0u
#define SGB_FAULT_FLAGS_OVERFLOW_MASK    0x00000001u

#define SGB_SCRUB_INTERVAL_SHIFT         0u
#define SGB_SCRUB_INTERVAL_MASK          0x0000FFFFu
#define SGB_SCRUB_INTERVAL_DEFAULT       64u

/* ECC_INJECT */
#define SGB_ECC_INJECT_ARM_SHIFT         0u
#define SGB_ECC_INJECT_ARM_MASK          0x00000001u
#define SGB_ECC_INJECT_ARRAY_SHIFT       1u
#define SGB_ECC_INJECT_ARRAY_MASK        0x0000003Eu
#define SGB_ECC_INJECT_BIT_A_SHIFT       6u
#define SGB_ECC_INJECT_BIT_A_MASK        0x00003FC0u
#define SGB_ECC_INJECT_BIT_B_SHIFT       14u
#define SGB_ECC_INJECT_BIT_B_MASK        0x003FC000u
#define SGB_ECC_INJECT_DOUBLE_SHIFT      22u
#define SGB_ECC_INJECT_DOUBLE_MASK       0x00400000u

/* Fault entry, FAULT_LO holds bits 31:0 and FAULT_HI bits 63:32 */
#define SGB_FAULT_CODE_SHIFT             0u
#define SGB_FAULT_CODE_MASK              0x000000FFu
#define SGB_FAULT_ARRAY_SHIFT            8u
#define SGB_FAULT_ARRAY_MASK             0x0000FF00u
#define SGB_FAULT_INDEX_SHIFT            16u
#define SGB_FAULT_INDEX_MASK             0xFFFF0000u

/* Fault codes */
#define SGB_FAULT_GAP                    0x01u
#define SGB_FAULT_FORMAT                 0x02u
#define SGB_FAULT_OVERRUN                0x03u
#define SGB_FAULT_EVAL_QUEUE_FULL        0x04u
#define SGB_FAULT_OUTPUT_FULL            0x05u
#define SGB_FAULT_ECC_CORRECTED          0x06u
#define SGB_FAULT_ECC_UNCORRECTED        0x07u
#define SGB_FAULT_SLOT_RETIRED           0x08u
#define SGB_FAULT_VERIFY_FAILED          0x09u
#define SGB_FAULT_TABLE_CORRUPT          0x0Au

/* Array ids */
#define SGB_ARR_FILTER                   0u
#define SGB_ARR_INGRESS_BUF              1u
#define SGB_ARR_TYPE                     2u
#define SGB_ARR_FIELD                    3u
#define SGB_ARR_SYMBOL                   4u
#define SGB_ARR_STATE                    5u
#define SGB_ARR_SCB                      6u
#define SGB_ARR_UPDATE                   7u
#define SGB_ARR_FEATURE                  8u
#define SGB_ARR_EVAL_QUEUE               9u
#define SGB_ARR_NODE                     10u
#define SGB_ARR_LEAF                     11u
#define SGB_ARR_THRESHOLD                12u
#define SGB_ARR_OUT_FIFO                 13u
#define SGB_ARR_FAULT_QUEUE              14u
#define SGB_ARR_MAP                      15u
#define SGB_ARR_COUNT                    16u

/* =============================================================================
 * Output records, two 64-bit beats each
 * ============================================================================= */

#define SGB_REC_SIGNAL                   0x01u
#define SGB_REC_CONFIRM                  0x02u
#define SGB_REC_RETRACT                  0x03u

/* Beat 0, every record */
#define SGB_REC0_KIND_SHIFT              0u
#define SGB_REC0_KIND_MASK               0x00000000000000FFull
#define SGB_REC0_DROPPED_SHIFT           8u
#define SGB_REC0_DROPPED_MASK            0x0000000000000100ull
#define SGB_REC0_SIDE_SHIFT              9u
#define SGB_REC0_SIDE_MASK               0x0000000000000200ull
#define SGB_REC0_MODEL_SLOT_SHIFT        10u
#define SGB_REC0_MODEL_SLOT_MASK         0x0000000000000400ull
#define SGB_REC0_FLAGS_SHIFT             11u
#define SGB_REC0_FLAGS_MASK              0x000000000000F800ull
#define SGB_REC0_MSG_INDEX_SHIFT         16u
#define SGB_REC0_MSG_INDEX_MASK          0x0000000000FF0000ull
#define SGB_REC0_PACKET_ID_SHIFT         32u
#define SGB_REC0_PACKET_ID_MASK          0xFFFFFFFF00000000ull

#define SGB_SIDE_HIGH                    0u
#define SGB_SIDE_LOW                     1u

/* FLAGS field and score flags, SoftFloat order */
#define SGB_FLAG_INEXACT                 0x01u
#define SGB_FLAG_UNDERFLOW               0x02u
#define SGB_FLAG_OVERFLOW                0x04u
#define SGB_FLAG_INFINITE                0x08u
#define SGB_FLAG_INVALID                 0x10u

/* Beat 1, signal */
#define SGB_REC1_SCORE_SHIFT             0u
#define SGB_REC1_SCORE_MASK              0x00000000FFFFFFFFull
#define SGB_REC1_SYMBOL_SHIFT            32u
#define SGB_REC1_SYMBOL_MASK             0x00003FFF00000000ull
#define SGB_REC1_INSTRUMENT_SHIFT        48u
#define SGB_REC1_INSTRUMENT_MASK         0x03FF000000000000ull

/* Beat 1, confirm and retract */
#define SGB_REC1_SIGNAL_COUNT_SHIFT      0u
#define SGB_REC1_SIGNAL_COUNT_MASK       0x00000000000000FFull

/* =============================================================================
 * Packet and message headers (little-endian)
 * ============================================================================= */

#define SGB_PKT_HDR_BYTES                16u
#define SGB_PKT_PARTITION_OFFSET         0u
#define SGB_PKT_FLAGS_OFFSET             1u
#define SGB_PKT_COUNT_OFFSET             2u
#define SGB_PKT_SEQUENCE_OFFSET          8u
#define SGB_PKT_FLAG_RESET               0x01u

#define SGB_MSG_HDR_BYTES                4u
#define SGB_MSG_LENGTH_OFFSET            0u
#define SGB_MSG_TYPE_OFFSET              2u
#define SGB_MSG_FLAGS_OFFSET             3u
#define SGB_MSG_MIN_BYTES                16u
#define SGB_MSG_MAX_BYTES                64u

#endif /* SGB_REGS_H */
