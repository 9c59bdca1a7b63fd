/* Ouessant-RC soft detector register map and profile layout */
#ifndef OUS_DET_REGS_H
#define OUS_DET_REGS_H

#include <stdint.h>

#define OUS_DET_ID_VALUE 0x4F440100u

/* Register byte offsets */
#define OUS_DET_REG_ID 0x000u
#define OUS_DET_REG_CONFIG 0x004u
#define OUS_DET_REG_STATUS 0x008u
#define OUS_DET_REG_IRQ_EN 0x00Cu
#define OUS_DET_REG_PROF_COMMIT 0x010u
#define OUS_DET_REG_PROF_ACTIVE 0x014u
#define OUS_DET_REG_PROF_VALID 0x018u
#define OUS_DET_REG_PROF_INVAL 0x01Cu
#define OUS_DET_REG_SET_STATUS 0x020u
#define OUS_DET_REG_SECTOR_INFO 0x024u
#define OUS_DET_REG_SAT_COUNT 0x028u
#define OUS_DET_REG_SECTOR_COUNT 0x02Cu

/* Profile table window, shadow bank only; words 25 to 31 are unmapped */
#define OUS_DET_PROF_BASE 0x800u
#define OUS_DET_PROFILES 16u
#define OUS_DET_PROF_WORDS 25u
#define OUS_DET_PROF_STRIDE 0x80u
#define OUS_DET_PROF_WORD(prof, word) \
  (OUS_DET_PROF_BASE + (prof) * OUS_DET_PROF_STRIDE + (word) * 4u)

/* CONFIG */
#define OUS_DET_CONFIG_ENGINES_SHIFT 0u
#define OUS_DET_CONFIG_ENGINES_MASK 0x0000000Fu
#define OUS_DET_CONFIG_WIN_SHIFT 8u
#define OUS_DET_CONFIG_WIN_MASK 0x0000FF00u
#define OUS_DET_CONFIG_WARM_SHIFT 16u
#define OUS_DET_CONFIG_WARM_MASK 0x00FF0000u

/* STATUS and IRQ_EN bits */
#define OUS_DET_ST_SECTOR_DONE (1u << 0)
#define OUS_DET_ST_PROF_ERR (1u << 1)
#define OUS_DET_ST_FRAME_ERR (1u << 2)
#define OUS_DET_ST_LLR_SAT (1u << 3)
#define OUS_DET_ST_LOAD_DONE (1u << 4)
#define OUS_DET_ST_ALL 0x0000001Fu

/* PROF_COMMIT, PROF_ACTIVE, PROF_VALID and PROF_INVAL */
#define OUS_DET_PROF_COMMIT_SHIFT 0u
#define OUS_DET_PROF_COMMIT_MASK 0x0000000Fu
#define OUS_DET_PROF_BIT(prof) (1u << (prof))
#define OUS_DET_PROF_ALL 0x0000FFFFu

/* SET_STATUS, set i in bits 16i + 15 to 16i */
#define OUS_DET_SETS 2u
#define OUS_DET_SS_SHIFT(set) (16u * (set))
#define OUS_DET_SS_PROF_SHIFT 0u
#define OUS_DET_SS_PROF_MASK 0x0000000Fu
#define OUS_DET_SS_LOADED (1u << 4)
#define OUS_DET_SS_LOADING (1u << 5)
#define OUS_DET_SS_COUNT_SHIFT 8u
#define OUS_DET_SS_COUNT_MASK 0x0000FF00u
#define OUS_DET_SS_FIELD(value, set) (((value) >> OUS_DET_SS_SHIFT(set)) & 0xFFFFu)

/* SECTOR_INFO */
#define OUS_DET_SI_BAUDS_SHIFT 0u
#define OUS_DET_SI_BAUDS_MASK 0x0000FFFFu
#define OUS_DET_SI_BAD (1u << 16)
#define OUS_DET_SI_PROF_ERR (1u << 17)
#define OUS_DET_SI_FRAME_ERR (1u << 18)
#define OUS_DET_SI_FIRST (1u << 19)
#define OUS_DET_SI_PROF_SHIFT 20u
#define OUS_DET_SI_PROF_MASK 0x00F00000u
#define OUS_DET_SI_IN_BAD (1u << 24)

/* SAT_COUNT and SECTOR_COUNT */
#define OUS_DET_SAT_COUNT_MASK 0x0000FFFFu
#define OUS_DET_SAT_COUNT_MAX 0xFFFFu
#define OUS_DET_SECTOR_COUNT_MASK 0x0000FFFFu

/* Profile words */
#define OUS_DET_PW_CLASS(cls) (0u + (cls))
#define OUS_DET_PW_MEAN(pair) (8u + (pair))
#define OUS_DET_PW_SHIFT 24u
#define OUS_DET_CLASSES 8u
#define OUS_DET_BRANCHES 32u

/* CLASS word of class c: signed taps, unsigned bias */
#define OUS_DET_PF_W0_SHIFT 0u
#define OUS_DET_PF_W0_MASK 0x000000FFu
#define OUS_DET_PF_W1_SHIFT 8u
#define OUS_DET_PF_W1_MASK 0x0000FF00u
#define OUS_DET_PF_W2_SHIFT 16u
#define OUS_DET_PF_W2_MASK 0x00FF0000u
#define OUS_DET_PF_LAMBDA_SHIFT 24u
#define OUS_DET_PF_LAMBDA_MASK 0xFF000000u

/* MEAN word 8 + i: signed means of branches 2i and 2i + 1 */
#define OUS_DET_PW_MEAN_OF(branch) (8u + (branch) / 2u)
#define OUS_DET_PF_MEAN_SHIFT(branch) (16u * ((branch) & 1u))
#define OUS_DET_PF_MEAN_EVEN_MASK 0x0000FFFFu
#define OUS_DET_PF_MEAN_ODD_MASK 0xFFFF0000u

/* SHIFT word */
#define OUS_DET_PF_SHIFT_E_SHIFT 0u
#define OUS_DET_PF_SHIFT_E_MASK 0x0000000Fu
#define OUS_DET_PF_SHIFT_LLR_SHIFT 8u
#define OUS_DET_PF_SHIFT_LLR_MASK 0x00000700u

/* Field helpers */
#define OUS_DET_GET(value, shift, mask) (((value) & (mask)) >> (shift))
#define OUS_DET_PUT(field, shift, mask) (((uint32_t)(field) << (shift)) & (mask))

#endif /* OUS_DET_REGS_H */
