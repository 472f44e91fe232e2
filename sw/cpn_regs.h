#ifndef CPN_REGS_H
#define CPN_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS, BYTES FROM THE BLOCK BASE */
#define CPN_REG_ID 0x000u
#define CPN_REG_CTRL 0x004u
#define CPN_REG_STATUS 0x008u
#define CPN_REG_RETRY_LIMIT 0x00Cu
#define CPN_REG_IRQ_STATUS 0x010u /* write 1 to clear */
#define CPN_REG_IRQ_ENABLE 0x014u
#define CPN_REG_DRING_BASE_LO 0x020u /* bits 5:0 read 0 */
#define CPN_REG_DRING_BASE_HI 0x024u /* bits 47:32 of the base */
#define CPN_REG_DRING_LOG_SIZE 0x028u
#define CPN_REG_DRING_TAIL 0x02Cu /* doorbell */
#define CPN_REG_DRING_HEAD 0x030u
#define CPN_REG_CRING_BASE_LO 0x040u
#define CPN_REG_CRING_BASE_HI 0x044u
#define CPN_REG_CRING_LOG_SIZE 0x048u
#define CPN_REG_CRING_HEAD 0x04Cu /* software consumer index */
#define CPN_REG_CRING_TAIL 0x050u
#define CPN_REG_JOBS_OK 0x060u
#define CPN_REG_JOBS_FAILED 0x064u
#define CPN_REG_ECC_CORRECTED 0x068u
#define CPN_REG_TILE_RETRIES 0x06Cu
#define CPN_REG_BUSY_CYCLES_LO 0x070u /* a read latches the high word */
#define CPN_REG_BUSY_CYCLES_HI 0x074u
#define CPN_REG_ERR_LEVEL 0x080u
#define CPN_REG_ERR_W0 0x084u
#define CPN_REG_ERR_W1 0x088u
#define CPN_REG_ERR_W2 0x08Cu
#define CPN_REG_ERR_W3 0x090u
#define CPN_REG_ERR_POP 0x094u

/* FIELD CONTEXTS */
#define CPN_CTX_COUNT 4u
#define CPN_REG_CTX_BASE 0x100u
#define CPN_REG_CTX_STRIDE 0x080u
#define CPN_CTX_P 0x00u     /* eight words, little-endian */
#define CPN_CTX_MU 0x20u    /* nine words, bit 256 in the ninth */
#define CPN_CTX_K 0x44u     /* read-only, bit length of p */
#define CPN_CTX_VALID 0x48u /* a byte written to P or MU clears it */
#define CPN_REG_CTX(ctx, field) (CPN_REG_CTX_BASE + (ctx) * CPN_REG_CTX_STRIDE + (field))

#define CPN_ID_VALUE 0x43504E01u

/* CTRL */
#define CPN_CTRL_ENABLE (1u << 0)
#define CPN_CTRL_ABORT (1u << 1)      /* write 1, reads 0 */
#define CPN_CTRL_SOFT_RESET (1u << 2) /* write 1, reads 0 */

/* STATUS */
#define CPN_STAT_BUSY (1u << 0)
#define CPN_STAT_RESETTING (1u << 1)
#define CPN_STAT_ERR_PENDING (1u << 2)
#define CPN_STAT_ERR_OVERFLOW (1u << 3)
#define CPN_STAT_CRING_FULL (1u << 4)
#define CPN_STAT_FETCH_STOPPED (1u << 5)
#define CPN_STAT_FATAL (1u << 6) /* ring state failed its check, until soft reset */

/* IRQ_STATUS AND IRQ_ENABLE */
#define CPN_IRQ_DONE (1u << 0)
#define CPN_IRQ_ERROR (1u << 1)

#define CPN_RETRY_LIMIT_RESET 3u
#define CPN_RING_LOG_MIN 1u
#define CPN_RING_LOG_MAX 16u
#define CPN_ERR_FIFO_DEPTH 16u

/* DESCRIPTOR, 128 BYTES, BIT OFFSETS IN THE LITTLE-ENDIAN IMAGE */
#define CPN_DESC_BYTES 128u
#define CPN_D_DIR 0u   /* 0 forward, 1 inverse */
#define CPN_D_COSET 1u
#define CPN_D_ORDER 2u /* 0 natural, 1 bit-reversed output */
#define CPN_D_KEEP 3u  /* twiddle table unchanged since the previous job */
#define CPN_D_CTX_LSB 4u
#define CPN_D_CTX_W 2u
#define CPN_D_LOGN_LSB 8u
#define CPN_D_LOGN_W 5u
#define CPN_D_TAG_LSB 16u
#define CPN_D_TAG_W 16u
#define CPN_D_BATCH_LSB 32u
#define CPN_D_BATCH_W 32u
#define CPN_D_SRC_LSB 64u
#define CPN_D_SCR_LSB 128u
#define CPN_D_DST_LSB 192u
#define CPN_D_TWD_LSB 256u
#define CPN_D_CST_LSB 320u
#define CPN_D_ADDR_W 64u /* bits 63:48 of each address must be zero */
#define CPN_D_NINV_LSB 512u

struct cpn_desc {
  uint32_t flags;   /* dir, coset, order, keep, ctx, log2 N, tag */
  uint32_t batch;
  uint64_t src;
  uint64_t scratch;
  uint64_t dst;
  uint64_t twiddle;
  uint64_t coset;
  uint64_t reserved[2];
  uint32_t n_inv[8]; /* little-endian words */
  uint32_t spare[8];
};

#define CPN_DESC_FLAGS(dir, coset, order, keep, ctx, log_n, tag)                             \
  ((uint32_t)(dir) | ((uint32_t)(coset) << CPN_D_COSET) | ((uint32_t)(order) << CPN_D_ORDER) | \
   ((uint32_t)(keep) << CPN_D_KEEP) | ((uint32_t)(ctx) << CPN_D_CTX_LSB) |                    \
   ((uint32_t)(log_n) << CPN_D_LOGN_LSB) | ((uint32_t)(tag) << CPN_D_TAG_LSB))

/* COMPLETION RECORD, 64 BYTES, BIT OFFSETS */
#define CPN_CPL_BYTES 64u
#define CPN_C_TAG_LSB 0u
#define CPN_C_STATUS_LSB 16u
#define CPN_C_STATUS_W 8u
#define CPN_C_PHASE 24u
#define CPN_C_INDEX_LSB 32u /* descriptor ring index */
#define CPN_C_RETRIES_LSB 64u
#define CPN_C_CORRECTED_LSB 96u
#define CPN_C_CYCLES_LSB 128u /* 64 bits */
#define CPN_C_FLAGS_LSB 192u
#define CPN_C_FAIL_TILE_LSB 224u

struct cpn_cpl {
  uint16_t tag;
  uint8_t status;
  uint8_t phase; /* bit 0 */
  uint32_t index;
  uint32_t retries;
  uint32_t corrected;
  uint64_t cycles;
  uint16_t flags;
  uint16_t reserved0;
  uint32_t fail_tile;
  uint32_t reserved1[8];
};

/* COMPLETION STATUS */
#define CPN_ST_OK 0u
#define CPN_ST_BAD_DESC 1u
#define CPN_ST_BAD_INPUT 2u /* input or coset factor not below p */
#define CPN_ST_BAD_TABLE 3u /* twiddle entry not below p */
#define CPN_ST_RETRY_LIMIT 4u
#define CPN_ST_ABORTED 5u
#define CPN_ST_FETCH_ERROR 6u /* descriptor read not OKAY */
#define CPN_ST_CONST_ERROR 7u /* held p, mu, k or N^-1 failed its check */
#define CPN_ST_DESC_ERROR 8u /* held descriptor failed its check, tag 0 */
#define CPN_ST_RECORD_ERROR 9u /* completion record failed its check, tag and index 0 */
#define CPN_ST_ESCAPED 10u /* a write left a port different from the shadow's */

/* ERROR FLAG BITS, COMPLETION RECORD AND ERROR RECORD */
#define CPN_EF_ECC_CORR 0u
#define CPN_EF_ECC_UNCORR 1u
#define CPN_EF_RESIDUE 2u
#define CPN_EF_RANGE 3u /* lane result not below p */
#define CPN_EF_NTT_CHECK 4u
#define CPN_EF_XPOSE_CHECK 5u
#define CPN_EF_LOCKSTEP 6u
#define CPN_EF_RRESP 7u
#define CPN_EF_BRESP 8u
#define CPN_EF_INPUT 9u
#define CPN_EF_TABLE 10u
#define CPN_EF_CONST 11u /* held p, mu, k or N^-1 check bits */
#define CPN_EF_DESC 12u

/* ERROR RECORD, ERR_W0 TO ERR_W3, BIT OFFSETS */
#define CPN_E_TAG_LSB 0u
#define CPN_E_KIND_LSB 16u /* flag bit number, 4 bits */
#define CPN_E_PASS_LSB 20u
#define CPN_E_RETRY_LSB 24u
#define CPN_E_TILE_LSB 32u
#define CPN_E_INDEX_LSB 64u
#define CPN_E_FINAL 96u /* record ends the job */
#define CPN_E_CORRUPT 97u /* record failed its check in the FIFO */
#define CPN_E_ESCAPED 98u /* TILE and ADDR_HI give the address of a write that left */
#define CPN_E_ADDR_HI_LSB 112u

/* PASSES */
#define CPN_PASS_NTT 0u
#define CPN_PASS_T0 1u
#define CPN_PASS_S1 2u
#define CPN_PASS_S2 3u
#define CPN_PASS_S3 4u
#define CPN_PASS_T3 5u

#endif
