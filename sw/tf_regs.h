/* Toile-FEC register map, descriptor and completion record layouts */
#ifndef TF_REGS_H
#define TF_REGS_H

#include <stdint.h>

/* Pages */
#define TF_PAGE_BYTES 0x1000u
#define TF_PRIV_PAGE 0x0000u
#define TF_TENANT_PAGE(q) (TF_PAGE_BYTES * ((q) + 1u))
#define TF_QUEUES 8u

/* Privileged page, global registers */
#define TF_REG_ID 0x000u
#define TF_REG_CONFIG 0x004u
#define TF_REG_CTRL 0x008u
#define TF_REG_STATUS 0x00Cu
#define TF_REG_DRR_QUANTUM 0x010u
#define TF_REG_HALF_ITER_COST 0x014u
#define TF_REG_CORRECTION_CLAMP 0x018u

#define TF_ID_VALUE 0x54460001u
#define TF_CONFIG_VALUE 0x04600884u
#define TF_CONFIG_ENGINES(v) ((v) & 0xFu)
#define TF_CONFIG_MAP_UNITS(v) (((v) >> 4) & 0xFu)
#define TF_CONFIG_QUEUES(v) (((v) >> 8) & 0xFu)
#define TF_CONFIG_K_MAX_DIV8(v) (((v) >> 16) & 0xFFFu)

#define TF_CTRL_SOFT_RESET (1u << 0)
#define TF_STATUS_SOFT_RESET_BUSY (1u << 0)

#define TF_DRR_QUANTUM_RESET 64u
#define TF_HALF_ITER_COST_RESET 65u
#define TF_CORRECTION_CLAMP_RESET 4096u

/* Privileged page, block of queue q */
#define TF_PQ_BLOCK(q) (0x100u + 0x100u * (q))
#define TF_PQ_WIN_BASE_LO 0x00u
#define TF_PQ_WIN_BASE_HI 0x04u
#define TF_PQ_WIN_LIMIT_LO 0x08u
#define TF_PQ_WIN_LIMIT_HI 0x0Cu
#define TF_PQ_HARQ_BASE_LO 0x10u
#define TF_PQ_HARQ_BASE_HI 0x14u
#define TF_PQ_HARQ_LIMIT_LO 0x18u
#define TF_PQ_HARQ_LIMIT_HI 0x1Cu
#define TF_PQ_SCHED 0x20u
#define TF_PQ_DECODE 0x24u
#define TF_PQ_CRC_POLY 0x28u
#define TF_PQ_CRC_LENGTH 0x2Cu
#define TF_PQ_CRC_INIT 0x30u
#define TF_PQ_COLPERM(n) (0x40u + 4u * (n))
#define TF_PQ_COLPERM_REGS 8u

#define TF_PQ_ADDR_LO_MASK 0xFFFFFFE0u
#define TF_PQ_ADDR_HI_MASK 0x000000FFu

#define TF_SCHED_WEIGHT(v) ((uint32_t)(v) & 0xFFu)
#define TF_SCHED_CAP(v) (((uint32_t)(v) & 0xFu) << 8)
#define TF_SCHED_LATENCY (1u << 16)
#define TF_SCHED_RESET 0x00000801u

#define TF_DECODE_ITER_CAP(v) ((uint32_t)(v) & 0xFu)
#define TF_DECODE_CORRECTION(v) (((uint32_t)(v) & 0x3u) << 4)
#define TF_DECODE_SCALE(v) (((uint32_t)(v) & 0x1Fu) << 8)
#define TF_DECODE_RESET 0x00001026u

#define TF_CORRECTION_MAXLOG 0u
#define TF_CORRECTION_CONSTANT 1u
#define TF_CORRECTION_BESTFIT 2u

#define TF_CRC_POLY_MASK 0x00FFFFFFu
#define TF_CRC_LENGTH_MASK 0x1Fu
#define TF_CRC_LENGTH_MAX 24u
#define TF_CRC_INIT_MASK 0x00FFFFFFu

/* entry 4n + i sits in bits 8i + 4:8i of COLPERMn */
#define TF_COLPERM_ENTRY(i, v) (((uint32_t)(v) & 0x1Fu) << (8u * ((i) & 3u)))
#define TF_COLPERM_RESET(n)                                      \
  (TF_COLPERM_ENTRY(0, 4u * (n)) | TF_COLPERM_ENTRY(1, 4u * (n) + 1u) | \
   TF_COLPERM_ENTRY(2, 4u * (n) + 2u) | TF_COLPERM_ENTRY(3, 4u * (n) + 3u))

/* Tenant page. The ring base and size registers, like the window and HARQ
   registers, take a write only while QSTATUS reads enabled 0 and idle 1,
   and answer any other write with SLVERR. */
#define TF_TQ_DESC_BASE_LO 0x000u
#define TF_TQ_DESC_BASE_HI 0x004u
#define TF_TQ_DESC_SIZE 0x008u
#define TF_TQ_DESC_TAIL 0x00Cu
#define TF_TQ_DESC_HEAD 0x010u
#define TF_TQ_CPL_BASE_LO 0x014u
#define TF_TQ_CPL_BASE_HI 0x018u
#define TF_TQ_CPL_SIZE 0x01Cu
#define TF_TQ_CPL_TAIL 0x020u
#define TF_TQ_CPL_HEAD 0x024u
#define TF_TQ_IRQ_ENABLE 0x028u
#define TF_TQ_IRQ_STATUS 0x02Cu
#define TF_TQ_QCTRL 0x030u
#define TF_TQ_QSTATUS 0x034u
#define TF_TQ_STAT_JOBS_LO 0x040u
#define TF_TQ_STAT_JOBS_HI 0x044u
#define TF_TQ_STAT_ITERS_LO 0x048u
#define TF_TQ_STAT_ITERS_HI 0x04Cu
#define TF_TQ_STAT_CRC_FAIL_LO 0x050u
#define TF_TQ_STAT_CRC_FAIL_HI 0x054u
#define TF_TQ_STAT_CYCLES_LO 0x058u
#define TF_TQ_STAT_CYCLES_HI 0x05Cu

#define TF_DESC_BASE_LO_MASK 0xFFFFFFC0u
#define TF_CPL_BASE_LO_MASK 0xFFFFFFE0u
#define TF_RING_SIZE_MIN 1u
#define TF_RING_SIZE_MAX 12u
#define TF_RING_INDEX_MASK 0xFFFu

#define TF_IRQ_COMPLETION (1u << 0)
#define TF_IRQ_ERROR (1u << 1)
#define TF_IRQ_DONE (1u << 2)

#define TF_QCTRL_ENABLE (1u << 0)
#define TF_QCTRL_DRAIN (1u << 1)
#define TF_QCTRL_RESET (1u << 2)

#define TF_QSTATUS_ENABLED (1u << 0)
#define TF_QSTATUS_DRAIN_DONE (1u << 1)
#define TF_QSTATUS_RESET_BUSY (1u << 2)
#define TF_QSTATUS_ERROR (1u << 3)
#define TF_QSTATUS_IDLE (1u << 4)
#define TF_QSTATUS_RESET_DONE (1u << 5)
#define TF_QSTATUS_CAUSE(v) (((v) >> 8) & 0x3u)
#define TF_QSTATUS_IN_FLIGHT(v) (((v) >> 16) & 0xFu)
#define TF_QSTATUS_RESET 0x00000010u

#define TF_CAUSE_NONE 0u
#define TF_CAUSE_DESC_RING 1u
#define TF_CAUSE_CPL_RING 2u
#define TF_CAUSE_BUS 3u

/* Descriptor, sixteen little-endian words */
#define TF_DESC_BYTES 64u

#define TF_D0_OP(v) ((uint32_t)(v) & 0x3u)
#define TF_D0_CODE(v) (((uint32_t)(v) & 0x1u) << 2)
#define TF_D0_INTERLEAVER(v) (((uint32_t)(v) & 0x1u) << 3)
#define TF_D0_TABLE_REUSE (1u << 4)
#define TF_D0_FORMAT(v) (((uint32_t)(v) & 0x3u) << 5)
#define TF_D0_MODULATION(v) (((uint32_t)(v) & 0x7u) << 8)
#define TF_D0_HARQ(v) (((uint32_t)(v) & 0x3u) << 11)
#define TF_D0_EXPORT_LLR (1u << 13)
#define TF_D0_EARLY_TERM(v) (((uint32_t)(v) & 0x3u) << 14)
#define TF_D0_ITER_CAP(v) (((uint32_t)(v) & 0xFu) << 16)

#define TF_OP_DECODE 0u
#define TF_OP_ENCODE 1u
#define TF_OP_DEMAP 2u
#define TF_CODE_LTE 0u
#define TF_CODE_CCSDS 1u
#define TF_ILV_QPP 0u
#define TF_ILV_TABLE 1u
#define TF_FORMAT_CIRCULAR 0u
#define TF_FORMAT_NATURAL 1u
#define TF_FORMAT_SYMBOLS 2u
#define TF_HARQ_NONE 0u
#define TF_HARQ_COMBINE 1u
#define TF_HARQ_STORE 2u
#define TF_ET_OFF 0u
#define TF_ET_CRC 1u
#define TF_ET_STABLE 2u
#define TF_ET_BOTH 3u

#define TF_D1_K(v) ((uint32_t)(v) & 0x3FFFu)
#define TF_D1_FILLER(v) (((uint32_t)(v) & 0x3FFFu) << 16)
#define TF_D2_E(v) ((uint32_t)(v) & 0xFFFFFu)
#define TF_D3_K0(v) ((uint32_t)(v) & 0x7FFFu)
#define TF_D4_F1(v) ((uint32_t)(v) & 0x3FFFu)
#define TF_D4_F2(v) (((uint32_t)(v) & 0x3FFFu) << 16)
#define TF_ADDR_LO(a) ((uint32_t)(a) & 0xFFFFFFE0u)
#define TF_ADDR_HI(a) ((uint32_t)((uint64_t)(a) >> 32) & 0xFFu)
#define TF_HARQ_OFFSET(v) ((uint32_t)(v) & 0x00FFFFE0u)

#define TF_K_MIN 40u
#define TF_K_MAX 8960u

struct tf_descriptor {
  uint32_t control;      /* word 0 */
  uint32_t k_filler;     /* word 1 */
  uint32_t e;            /* word 2 */
  uint32_t k0;           /* word 3 */
  uint32_t qpp;          /* word 4 */
  uint32_t tag;          /* word 5 */
  uint32_t input_lo;     /* words 6 and 7 */
  uint32_t input_hi;
  uint32_t output_lo;    /* words 8 and 9 */
  uint32_t output_hi;
  uint32_t llr_lo;       /* words 10 and 11 */
  uint32_t llr_hi;
  uint32_t table_lo;     /* words 12 and 13 */
  uint32_t table_hi;
  uint32_t harq_input;   /* word 14 */
  uint32_t harq_output;  /* word 15 */
};

/* Completion record, eight little-endian words */
#define TF_CPL_BYTES 32u

#define TF_C0_STATUS(v) ((v) & 0xFu)
#define TF_C0_QUEUE(v) (((v) >> 8) & 0x7u)
#define TF_C0_HALF_ITERATIONS(v) (((v) >> 16) & 0x1Fu)
#define TF_C0_PHASE(v) (((v) >> 31) & 0x1u)
#define TF_C2_INDEX(v) ((v) & 0xFFFu)

#define TF_STATUS_OK 0u
#define TF_STATUS_CRC_FAIL 1u
#define TF_STATUS_BAD_DESCRIPTOR 2u
#define TF_STATUS_TABLE 3u
#define TF_STATUS_WINDOW 4u
#define TF_STATUS_HARQ 5u
#define TF_STATUS_BUS 6u
#define TF_STATUS_ABORTED 7u

struct tf_completion {
  uint32_t status;   /* status, queue, half-iterations, phase */
  uint32_t tag;
  uint32_t index;
  uint32_t cycles;
  uint32_t reserved[4];
};

#endif
