/* =============================================================================
 * lzp_regs.h : Lanzhou-PKA registers and memory formats
 * ============================================================================= */

#ifndef LZP_REGS_H
#define LZP_REGS_H

/* =============================================================================
 * Build sizes
 * ============================================================================= */

#define LZP_NUM_RINGS          16u
#define LZP_NUM_SLOTS          64u
#define LZP_NUM_CURVES         16u
#define LZP_KEY_BITS           576u
#define LZP_KEY_BEATS          9u
#define LZP_KEY_WORDS          18u

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define LZP_REG_ID             0x000u
#define LZP_REG_VERSION        0x004u
#define LZP_REG_CTRL           0x008u
#define LZP_REG_STATUS         0x00Cu
#define LZP_REG_IRQ_CAUSE      0x010u
#define LZP_REG_IRQ_ERR        0x014u
#define LZP_REG_IRQ_ENABLE     0x018u
#define LZP_REG_IRQ_ERR_EN     0x01Cu
#define LZP_REG_CURVE_PERM     0x020u
#define LZP_REG_ENT_TIMEOUT    0x024u
#define LZP_REG_ZEROIZE        0x028u
#define LZP_REG_CURVE_VALID    0x02Cu
#define LZP_REG_SLOT_VALID_LO  0x030u
#define LZP_REG_SLOT_VALID_HI  0x034u
#define LZP_REG_SLOT_SCRUB_LO  0x038u
#define LZP_REG_SLOT_SCRUB_HI  0x03Cu
#define LZP_REG_SLOT_OWNER     0x040u
#define LZP_REG_KEY_CMD        0x060u
#define LZP_REG_KEY_DATA       0x100u

#define LZP_REG_SLOT_OWNER_N(i) (LZP_REG_SLOT_OWNER + 4u * (i))
#define LZP_REG_KEY_DATA_N(i)   (LZP_REG_KEY_DATA + 4u * (i))

/* fixed values */
#define LZP_ID_VALUE           0x4C5A504Bu
#define LZP_VERSION_VALUE      0x00010100u
#define LZP_VERSION_LONG_VALUE 0x00010100u

/* reset values that are not zero */
#define LZP_STATUS_RESET       0x00000001u
#define LZP_CURVE_PERM_RESET   0x00000001u
#define LZP_ENT_TIMEOUT_RESET  0x00100000u
#define LZP_SLOT_SCRUB_RESET   0xFFFFFFFFu
#define LZP_RING_SIZE_RESET    0x00000001u

/* CTRL */
#define LZP_CTRL_QUIESCE       (1u << 0)

/* STATUS */
#define LZP_STATUS_IDLE        (1u << 0)
#define LZP_STATUS_SCRUB_DONE  (1u << 1)
#define LZP_STATUS_QUIESCED    (1u << 2)

/* IRQ_CAUSE, IRQ_ERR, IRQ_ENABLE, IRQ_ERR_EN, CURVE_PERM, CURVE_VALID */
#define LZP_RING_BIT(r)        (1u << (r))
#define LZP_RING_MASK          0x0000FFFFu

/* ZEROIZE */
#define LZP_ZEROIZE_SLOT_MASK  0x0000003Fu

/* SLOT_OWNER: slot 8i+j in word i, bits [4j+3:4j] */
#define LZP_SLOT_OWNER_WORD(s)  ((s) >> 3)
#define LZP_SLOT_OWNER_SHIFT(s) (4u * ((s) & 7u))
#define LZP_SLOT_OWNER_MASK     0xFu

/* KEY_CMD */
#define LZP_KEY_CMD_SLOT_SHIFT 0u
#define LZP_KEY_CMD_SLOT_MASK  0x3Fu
#define LZP_KEY_CMD_RING_SHIFT 8u
#define LZP_KEY_CMD_RING_MASK  0xFu
#define LZP_KEY_CMD_KIND_SHIFT    12u
#define LZP_KEY_CMD_KIND_MASK     0x7u
#define LZP_KEY_CMD_BINDING_SHIFT 16u
#define LZP_KEY_CMD_BINDING_MASK  0x3Fu
#define LZP_KEY_CMD_SPAN_SHIFT    24u
#define LZP_KEY_CMD_SPAN_MASK     0x1Fu
#define LZP_KEY_CMD(ring, slot) \
  ((((ring) & LZP_KEY_CMD_RING_MASK) << LZP_KEY_CMD_RING_SHIFT) | \
   (((slot) & LZP_KEY_CMD_SLOT_MASK) << LZP_KEY_CMD_SLOT_SHIFT))
#define LZP_KEY_CMD_META(slot, ring, kind, binding, span) \
  (LZP_KEY_CMD((ring), (slot)) | \
   (((kind) & LZP_KEY_CMD_KIND_MASK) << LZP_KEY_CMD_KIND_SHIFT) | \
   (((binding) & LZP_KEY_CMD_BINDING_MASK) << LZP_KEY_CMD_BINDING_SHIFT) | \
   (((span) & LZP_KEY_CMD_SPAN_MASK) << LZP_KEY_CMD_SPAN_SHIFT))

/* key kinds, in KEY_CMD and the secure port's meta */
#define LZP_KIND_EC            0u
#define LZP_KIND_RSA_CRT       1u
#define LZP_KIND_RSA_PRIV      2u
#define LZP_KIND_FFDH          3u
#define LZP_KIND_CONT          4u
#define LZP_KIND_COUNT         5u

/* =============================================================================
 * Per-ring registers
 * ============================================================================= */

#define LZP_RING_BASE          0x400u
#define LZP_RING_STRIDE        0x40u
#define LZP_RING_REG(r, off)   (LZP_RING_BASE + LZP_RING_STRIDE * (r) + (off))

#define LZP_RING_DESC_LO       0x00u
#define LZP_RING_DESC_HI       0x04u
#define LZP_RING_CPL_LO        0x08u
#define LZP_RING_CPL_HI        0x0Cu
#define LZP_RING_SIZE          0x10u
#define LZP_RING_PROD          0x14u
#define LZP_RING_CONS          0x18u
#define LZP_RING_CPL_PROD      0x1Cu
#define LZP_RING_CPL_CONS      0x20u
#define LZP_RING_CTRL          0x24u
#define LZP_RING_COAL_CNT      0x28u
#define LZP_RING_COAL_TMO      0x2Cu
#define LZP_RING_STATUS        0x30u

/* DESC_LO, CPL_LO alignment */
#define LZP_DESC_BASE_ALIGN    64u
#define LZP_CPL_BASE_ALIGN     16u

/* SIZE: log2 entries of both rings */
#define LZP_SIZE_MASK          0xFu
#define LZP_SIZE_MIN           1u
#define LZP_SIZE_MAX           12u

/* PROD, CONS, CPL_PROD, CPL_CONS: 16-bit free-running */
#define LZP_INDEX_MASK         0xFFFFu

/* ring CTRL */
#define LZP_RING_CTRL_ENABLE       (1u << 0)
#define LZP_RING_CTRL_ABORT        (1u << 1)
#define LZP_RING_CTRL_RESET        (1u << 2)
#define LZP_RING_CTRL_WEIGHT_SHIFT 4u
#define LZP_RING_CTRL_WEIGHT_MASK  0xFu

/* COAL_CNT */
#define LZP_COAL_CNT_MASK      0xFFu

/* ring STATUS */
#define LZP_RING_STATUS_ENABLED      (1u << 0)
#define LZP_RING_STATUS_ABORTING     (1u << 1)
#define LZP_RING_STATUS_RESETTING    (1u << 2)
#define LZP_RING_STATUS_HALTED       (1u << 3)
#define LZP_RING_STATUS_CAUSE_SHIFT  8u
#define LZP_RING_STATUS_CAUSE_MASK   0xFFu
#define LZP_RING_STATUS_UNSIG_SHIFT  16u
#define LZP_RING_STATUS_UNSIG_MASK   0xFFFFu

/* entry addresses in host memory */
#define LZP_DESC_ADDR(base, size_log2, i) \
  ((base) + 64u * ((i) & ((1u << (size_log2)) - 1u)))
#define LZP_CPL_ADDR(base, size_log2, i) \
  ((base) + 16u * ((i) & ((1u << (size_log2)) - 1u)))

/* =============================================================================
 * Descriptor
 * ============================================================================= */

#define LZP_DESC_BYTES         64u

#define LZP_DESC_OPCODE        0u
#define LZP_DESC_CURVE         1u
#define LZP_DESC_FLAGS         2u
#define LZP_DESC_KEY_SLOT      3u
#define LZP_DESC_RESERVED      4u
#define LZP_DESC_MOD_BITS      4u
#define LZP_DESC_EXP_BITS      6u
#define LZP_DESC_IN0           8u
#define LZP_DESC_IN1           16u
#define LZP_DESC_IN2           24u
#define LZP_DESC_IN3           32u
#define LZP_DESC_OUT0          40u
#define LZP_DESC_OUT1          48u
#define LZP_DESC_TAG           56u

/* flags */
#define LZP_FLAG_COFACTOR      (1u << 0)
#define LZP_FLAG_IN_BIG        (1u << 1)
#define LZP_FLAG_OUT_BIG       (1u << 2)
#define LZP_FLAG_KEY_IN_SLOT   (1u << 3)
#define LZP_FLAG_PRIME         (1u << 4)
#define LZP_FLAG_FULL_CHECK    (1u << 5)

/* opcodes */
#define LZP_OP_CURVE_LOAD      0x01u
#define LZP_OP_KEYGEN          0x02u
#define LZP_OP_VALIDATE        0x03u
#define LZP_OP_ECDH            0x04u
#define LZP_OP_SIGN            0x05u
#define LZP_OP_VERIFY          0x06u
#define LZP_OP_POINT_MUL       0x07u
#define LZP_OP_X25519          0x08u

/* long-integer opcodes */
#define LZP_OP_MODEXP_PUB      0x09u
#define LZP_OP_MODEXP          0x0Au
#define LZP_OP_RSA_PRIV        0x0Bu
#define LZP_OP_RSA_CRT         0x0Cu
#define LZP_OP_FFDH_KEYGEN     0x0Du
#define LZP_OP_FFDH            0x0Eu
#define LZP_OP_LAST            0x0Eu

/* long-integer lengths */
#define LZP_MOD_BITS_MIN       256u
#define LZP_MOD_BITS_MAX       4096u
#define LZP_LONG_BYTES_MAX     512u

/* =============================================================================
 * Long key objects
 * ============================================================================= */

#define LZP_SPAN_MAX           31u
#define LZP_SLOT_BYTES         72u

/* RSA header, bit offsets in S */
#define LZP_RSA_HDR_BITS_N     0u
#define LZP_RSA_HDR_BITS_P     0u
#define LZP_RSA_HDR_BITS_Q     16u
#define LZP_RSA_HDR_BITS_E     32u
#define LZP_RSA_HDR_E          64u
#define LZP_RSA_E_BITS_MAX     256u
#define LZP_RSA_COMPONENTS     576u

/* RSA limits */
#define LZP_RSA_N_BITS_MIN     256u
#define LZP_RSA_N_BITS_MAX     4096u
#define LZP_RSA_PQ_BITS_MIN    128u
#define LZP_RSA_PQ_BITS_MAX    2048u
#define LZP_RSA_PART_BYTES     512u

/* words of 64 bits per component, and span length in slots */
#define LZP_CEIL_DIV(a, b)         (((a) + (b) - 1u) / (b))
#define LZP_RSA_PRIV_K(bits_n)     LZP_CEIL_DIV((bits_n), 64u)
#define LZP_RSA_CRT_K(bits_p, bits_q) \
  LZP_CEIL_DIV(((bits_p) > (bits_q) ? (bits_p) : (bits_q)), 64u)
#define LZP_RSA_PRIV_SPAN(k)       (1u + LZP_CEIL_DIV(2u * (k), 9u))
#define LZP_RSA_CRT_SPAN(k)        (1u + LZP_CEIL_DIV(5u * (k), 9u))
#define LZP_FFDH_SPAN(kp)          LZP_CEIL_DIV((kp), 9u)
#define LZP_KEY_IMAGE_BYTES(span)  (LZP_SLOT_BYTES * (span))

/* named groups, in the curve byte of FFDH_KEYGEN and FFDH */
#define LZP_GROUP_FFDHE2048    0u
#define LZP_GROUP_FFDHE3072    1u
#define LZP_GROUP_FFDHE4096    2u
#define LZP_GROUP_MODP2048     3u
#define LZP_GROUP_MODP3072     4u
#define LZP_GROUP_MODP4096     5u
#define LZP_GROUP_COUNT        6u

/* =============================================================================
 * Completion record
 * ============================================================================= */

#define LZP_CPL_BYTES          16u

#define LZP_CPL_INDEX          0u
#define LZP_CPL_STATUS         2u
#define LZP_CPL_PHASE          3u
#define LZP_CPL_CYCLES         4u
#define LZP_CPL_ZERO           8u

#define LZP_CPL_PHASE_BIT      0x80u

/* phase of the record for index i: inverse of bit size_log2 */
#define LZP_CPL_PHASE_OF(size_log2, i) ((((i) >> (size_log2)) & 1u) ^ 1u)

/* status codes */
#define LZP_ST_OK              0x00u
#define LZP_ST_VERIFY_FAIL     0x01u
#define LZP_ST_DESC_ERROR      0x02u
#define LZP_ST_BUS_ERROR       0x03u
#define LZP_ST_BAD_OPCODE      0x04u
#define LZP_ST_BAD_CURVE       0x05u
#define LZP_ST_KEY_ERROR       0x06u
#define LZP_ST_POINT_INVALID   0x07u
#define LZP_ST_POINT_INFINITY  0x08u
#define LZP_ST_FAULT           0x09u
#define LZP_ST_CURVE_ERROR     0x0Au
#define LZP_ST_ENTROPY_ERROR   0x0Bu
#define LZP_ST_ABORTED         0x0Cu
#define LZP_ST_KEY_ZEROIZED    0x0Du
#define LZP_ST_SCALAR_RANGE    0x0Eu

/* long-integer status codes */
#define LZP_ST_OPERAND_INVALID 0x0Fu
#define LZP_ST_LENGTH_ERROR    0x10u

/* =============================================================================
 * Curve parameter block
 * ============================================================================= */

#define LZP_CURVE_HDR_BYTES    16u
#define LZP_CURVE_VALUE_BYTES  72u
#define LZP_CURVE_BLOCK_BYTES  (LZP_CURVE_HDR_BYTES + 6u * LZP_CURVE_VALUE_BYTES)

/* header */
#define LZP_CURVE_FIELD        0u
#define LZP_CURVE_COFACTOR     1u
#define LZP_CURVE_M            2u
#define LZP_CURVE_K1           4u
#define LZP_CURVE_K2           6u
#define LZP_CURVE_K3           8u

#define LZP_FIELD_BINARY       0u
#define LZP_FIELD_PRIME        1u
#define LZP_FIELD_MONT         2u

/* values, little-endian */
#define LZP_CURVE_VALUE(k)     (LZP_CURVE_HDR_BYTES + LZP_CURVE_VALUE_BYTES * (k))
#define LZP_CURVE_P            LZP_CURVE_VALUE(0u)
#define LZP_CURVE_A            LZP_CURVE_VALUE(1u)
#define LZP_CURVE_B            LZP_CURVE_VALUE(2u)
#define LZP_CURVE_GX           LZP_CURVE_VALUE(3u)
#define LZP_CURVE_GY           LZP_CURVE_VALUE(4u)
#define LZP_CURVE_N            LZP_CURVE_VALUE(5u)

/* =============================================================================
 * Secure key port
 * ============================================================================= */

#define LZP_SKEY_OK            0u
#define LZP_SKEY_REFUSED       1u
#define LZP_SKEY_ABORTED       2u

/* =============================================================================
 * AXI IDs on the memory port
 * ============================================================================= */

#define LZP_AXI_ID_DESC        0u
#define LZP_AXI_ID_LOAD        1u
#define LZP_AXI_ID_STORE       2u
#define LZP_AXI_ID_CPL         3u

#endif /* LZP_REGS_H */
