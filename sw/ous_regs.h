/* Ouessant-RC register map and zone-set layout */
#ifndef OUS_REGS_H
#define OUS_REGS_H

#include <stdint.h>

#define OUS_ID_VALUE 0x4F550100u

/* Register byte offsets */
#define OUS_REG_ID 0x000u
#define OUS_REG_CONFIG 0x004u
#define OUS_REG_STATUS 0x008u
#define OUS_REG_IRQ_EN 0x00Cu
#define OUS_REG_ZONE_COMMIT 0x010u
#define OUS_REG_ZONE_ACTIVE 0x014u
#define OUS_REG_ZONE_VALID 0x018u
#define OUS_REG_ZONE_INVAL 0x01Cu
#define OUS_REG_SEQ_STATUS 0x020u
#define OUS_REG_SYNC_PATTERN 0x024u
#define OUS_REG_SYNC_CTRL 0x028u
#define OUS_REG_SYNC_WINDOW 0x02Cu
#define OUS_REG_TA_CTRL 0x030u
#define OUS_REG_DROPOUT_CTRL 0x034u
#define OUS_REG_SYNC_INDEX 0x040u
#define OUS_REG_SYNC_TIME 0x044u
#define OUS_REG_SECTOR_INFO 0x048u
#define OUS_REG_SECTOR_COUNT 0x04Cu
#define OUS_REG_NCO_STEP 0x050u
#define OUS_REG_LMS_SNAP 0x060u
#define OUS_REG_LMS_TAP(reader, word) (0x080u + (reader) * 0x20u + (word) * 4u)
#define OUS_REG_ACQ_STEP 0x054u
#define OUS_REG_ACQ_PHASE 0x058u
#define OUS_REG_ACQ_MAG 0x05Cu

/* Zone table window, shadow bank only */
#define OUS_ZONE_BASE 0x800u
#define OUS_ZONES 16u
#define OUS_ZONE_WORDS 32u
#define OUS_ZONE_STRIDE 0x80u
#define OUS_ZONE_WORD(zone, word) \
  (OUS_ZONE_BASE + (zone) * OUS_ZONE_STRIDE + (word) * 4u)

/* Field helpers */
#define OUS_FIELD(lsb, width) ((((width) >= 32u) ? 0xFFFFFFFFu : ((1u << (width)) - 1u)) << (lsb))
#define OUS_GET(value, lsb, width) (((value) & OUS_FIELD(lsb, width)) >> (lsb))
#define OUS_PUT(field, lsb, width) (((uint32_t)(field) << (lsb)) & OUS_FIELD(lsb, width))

/* CONFIG */
#define OUS_CONFIG_READERS_SHIFT 0u
#define OUS_CONFIG_READERS_MASK 0x00000003u

/* STATUS and IRQ_EN bits */
#define OUS_ST_SECTOR_DONE (1u << 0)
#define OUS_ST_SYNC_FOUND (1u << 1)
#define OUS_ST_SYNC_MISS (1u << 2)
#define OUS_ST_ACQ_FAIL (1u << 3)
#define OUS_ST_ZONE_ERR (1u << 4)
#define OUS_ST_OVERFLOW (1u << 5)
#define OUS_ST_CLOSE_LOST (1u << 6)
#define OUS_ST_STEP_SAT (1u << 7)
#define OUS_ST_HOLD (1u << 8)
#define OUS_ST_COPY_DONE (1u << 9)
#define OUS_ST_FREQ_LIM (1u << 10)
#define OUS_ST_ALL 0x000007FFu

/* ZONE_COMMIT */
#define OUS_ZONE_COMMIT_SHIFT 0u
#define OUS_ZONE_COMMIT_MASK 0x0000000Fu

/* SEQ_STATUS */
#define OUS_SEQ_ZONE_SHIFT 0u
#define OUS_SEQ_ZONE_MASK 0x0000000Fu
#define OUS_SEQ_VALID (1u << 4)
#define OUS_SEQ_STALE (1u << 5)
#define OUS_SEQ_COPY (1u << 6)
#define OUS_SEQ_OPEN (1u << 7)
#define OUS_SEQ_LOCK (1u << 8)

/* SYNC_CTRL */
#define OUS_SYNC_EN (1u << 0)
#define OUS_SYNC_TOL_SHIFT 8u
#define OUS_SYNC_TOL_MASK 0x00003F00u

/* SYNC_WINDOW */
#define OUS_SYNC_START_SHIFT 0u
#define OUS_SYNC_START_MASK 0x0000FFFFu
#define OUS_SYNC_LENGTH_SHIFT 16u
#define OUS_SYNC_LENGTH_MASK 0xFFFF0000u

/* TA_CTRL */
#define OUS_TA_THRESH_SHIFT 0u
#define OUS_TA_THRESH_MASK 0x000003FFu
#define OUS_TA_HANG_SHIFT 16u
#define OUS_TA_HANG_MASK 0x00FF0000u

/* DROPOUT_CTRL */
#define OUS_DO_THRESH_SHIFT 0u
#define OUS_DO_THRESH_MASK 0x00003FFFu
#define OUS_DO_COUNT_SHIFT 16u
#define OUS_DO_COUNT_MASK 0x00FF0000u

/* SYNC_INDEX and SYNC_TIME */
#define OUS_SYNC_INDEX_MASK 0x0000FFFFu
#define OUS_SYNC_TIME_MU_SHIFT 0u
#define OUS_SYNC_TIME_MU_MASK 0x0000003Fu
#define OUS_SYNC_TIME_SAMPLE_SHIFT 6u
#define OUS_SYNC_TIME_SAMPLE_MASK 0x003FFFC0u

/* SECTOR_INFO */
#define OUS_SI_BAUDS_SHIFT 0u
#define OUS_SI_BAUDS_MASK 0x0000FFFFu
#define OUS_SI_BAD (1u << 16)
#define OUS_SI_SYNC_FOUND (1u << 17)
#define OUS_SI_SYNC_MISS (1u << 18)
#define OUS_SI_ACQ_FAIL (1u << 19)
#define OUS_SI_ZONE_ERR (1u << 20)
#define OUS_SI_OVERFLOW (1u << 21)

/* SECTOR_COUNT and NCO_STEP */
#define OUS_SECTOR_COUNT_MASK 0x0000FFFFu
#define OUS_NCO_STEP_MASK 0x00FFFFFFu

/* LMS_SNAP; reads give PENDING in bit 0 */
#define OUS_SNAP_TAKE (1u << 0)
#define OUS_SNAP_PENDING (1u << 0)
#define OUS_SNAP_AT_END (1u << 1)
#define OUS_SNAP_DONE (1u << 2)

/* LMS_TAP words, two signed 10-bit taps each as in FSE_TAP */
#define OUS_LMS_TAP_WORDS 8u
#define OUS_LMS_TAP_WORD(tap) ((tap) / 2u)
/* ACQ_STEP, ACQ_PHASE and ACQ_MAG */
#define OUS_AS_STEP_SHIFT 0u
#define OUS_AS_STEP_MASK 0x00FFFFFFu
#define OUS_AS_VALID (1u << 24)
#define OUS_AS_HANDOFF (1u << 25)
#define OUS_AS_FAIL_DEADLINE (1u << 26)
#define OUS_AS_FAIL_MAG (1u << 27)
#define OUS_AS_FAIL_END (1u << 28)
/* m of the hand-off, two's complement */
#define OUS_AS_WRAP_SHIFT 29u
#define OUS_AS_WRAP_MASK 0x60000000u
#define OUS_AM_MAG_SHIFT 0u
#define OUS_AM_MAG_MASK 0x0000FFFFu
#define OUS_AM_BLOCKS_SHIFT 16u
#define OUS_AM_BLOCKS_MASK 0x007F0000u
#define OUS_AM_PAIRS_SHIFT 23u
#define OUS_AM_PAIRS_MASK 0x1F800000u

/* Zone words */
#define OUS_ZW_STEP 0u
#define OUS_ZW_RSTEP 1u
#define OUS_ZW_FE_CTRL 2u
#define OUS_ZW_FE_GAIN 3u
#define OUS_ZW_FSE_TAP0 4u
#define OUS_ZW_FSE_CTRL 12u
#define OUS_ZW_TARGET 13u
#define OUS_ZW_LOOP_GAIN 14u
#define OUS_ZW_GEAR 15u
#define OUS_ZW_ACQ_MODE 16u
#define OUS_ZW_ACQ_WIN 17u
#define OUS_ZW_ACQ_LIMIT 18u
#define OUS_ZW_ACQ_REF 19u
#define OUS_ZW_OFFSET 20u
#define OUS_ZW_JEQ_TAP0 21u
#define OUS_ZW_FREQ_LIM 26u

/* STEP and RSTEP */
#define OUS_ZF_STEP_SHIFT 0u
#define OUS_ZF_STEP_MASK 0x00FFFFFFu
#define OUS_ZF_RSTEP_SHIFT 0u
#define OUS_ZF_RSTEP_MASK 0x00FFFFFFu

/* FE_CTRL */
#define OUS_ZF_GREF_SHIFT 0u
#define OUS_ZF_GREF_MASK 0x000000FFu
#define OUS_ZF_KDC_SHIFT 8u
#define OUS_ZF_KDC_MASK 0x00000F00u
#define OUS_ZF_KGAIN_SHIFT 12u
#define OUS_ZF_KGAIN_MASK 0x0000F000u
#define OUS_ZF_GAIN_LOAD (1u << 16)
#define OUS_ZF_DC_EN (1u << 17)
#define OUS_ZF_GAIN_EN (1u << 18)

/* FE_GAIN, 4.8 */
#define OUS_ZF_GAIN_SHIFT 0u
#define OUS_ZF_GAIN_MASK 0x00000FFFu

/* FSE_TAP words, two signed 10-bit taps each */
#define OUS_ZF_TAP_EVEN_SHIFT 0u
#define OUS_ZF_TAP_EVEN_MASK 0x000003FFu
#define OUS_ZF_TAP_ODD_SHIFT 16u
#define OUS_ZF_TAP_ODD_MASK 0x03FF0000u
#define OUS_FSE_TAP_WORD(tap) (OUS_ZW_FSE_TAP0 + (tap) / 2u)

/* FSE_CTRL */
#define OUS_ZF_MAIN_SHIFT 0u
#define OUS_ZF_MAIN_MASK 0x0000000Fu
#define OUS_ZF_LMS_EN (1u << 8)
#define OUS_ZF_LMS_MU_SHIFT 12u
#define OUS_ZF_LMS_MU_MASK 0x0000F000u

/* TARGET, three signed 10-bit taps */
#define OUS_ZF_G0_SHIFT 0u
#define OUS_ZF_G0_MASK 0x000003FFu
#define OUS_ZF_G1_SHIFT 10u
#define OUS_ZF_G1_MASK 0x000FFC00u
#define OUS_ZF_G2_SHIFT 20u
#define OUS_ZF_G2_MASK 0x3FF00000u

/* LOOP_GAIN, five-bit shifts for gears 0 to 2 */
#define OUS_ZF_KP_SHIFT(gear) (10u * (gear))
#define OUS_ZF_KI_SHIFT(gear) (10u * (gear) + 5u)
#define OUS_ZF_SHIFT_MASK 0x1Fu

/* GEAR */
#define OUS_ZF_GEAR1_SHIFT 0u
#define OUS_ZF_GEAR1_MASK 0x0000FFFFu
#define OUS_ZF_GEAR2_SHIFT 16u
#define OUS_ZF_GEAR2_MASK 0xFFFF0000u

/* ACQ_MODE */
#define OUS_ZF_HANDOFF_SHIFT 0u
#define OUS_ZF_HANDOFF_MASK 0x0000FFFFu
#define OUS_ZF_BYPASS (1u << 16)

/* ACQ_WIN, block code 0: 4, 1: 8, 2 and 3: 16 bauds; lag 0 acts as 1 */
#define OUS_ZF_SETTLE_SHIFT 0u
#define OUS_ZF_SETTLE_MASK 0x000000FFu
#define OUS_ZF_WINDOW_SHIFT 8u
#define OUS_ZF_WINDOW_MASK 0x0000FF00u
#define OUS_ZF_BLOCK_SHIFT 16u
#define OUS_ZF_BLOCK_MASK 0x00030000u
#define OUS_ZF_LAG_SHIFT 18u
#define OUS_ZF_LAG_MASK 0x003C0000u

/* ACQ_LIMIT */
#define OUS_ZF_DEADLINE_SHIFT 0u
#define OUS_ZF_DEADLINE_MASK 0x0000FFFFu
#define OUS_ZF_DMIN_SHIFT 16u
#define OUS_ZF_DMIN_MASK 0xFFFF0000u

/* ACQ_REF, 2^-16 of a quarter turn */
#define OUS_ZF_REF_SHIFT 0u
#define OUS_ZF_REF_MASK 0x0000FFFFu

/* OFFSET, signed 9-bit in 1/64 sample */
#define OUS_ZF_OFS0_SHIFT 0u
#define OUS_ZF_OFS0_MASK 0x000001FFu
#define OUS_ZF_OFS1_SHIFT 16u
#define OUS_ZF_OFS1_MASK 0x01FF0000u
#define OUS_OFS_MIN (-128)
#define OUS_OFS_MAX 128

/* JEQ_TAP words, joint tap m = word - 23, per reader, signed with 8
   fractional bits */
#define OUS_JEQ_TAP_WORD(m) (OUS_ZW_JEQ_TAP0 + (m) + 2u)
#define OUS_ZF_JEQ_R0_SHIFT 0u
#define OUS_ZF_JEQ_R0_MASK 0x000003FFu
#define OUS_ZF_JEQ_R1_SHIFT 16u
#define OUS_ZF_JEQ_R1_MASK 0x03FF0000u
#define OUS_JEQ_TAP_ONE 256

/* FREQ_LIM, limit in 2^-22 sample around the step at the start of tracking */
#define OUS_ZF_FLIM_SHIFT 0u
#define OUS_ZF_FLIM_MASK 0x0000FFFFu
#define OUS_ZF_FLIM_EN (1u << 16)

/* Stream sideband. TUSER holds the tentative bit of lane i in bit i and
   the bad flag of a TLAST beat in bit 8. TDEST is the zone_sel sampled at
   the sector's rise, on every beat of the sector, zone-error sectors
   included. */
#define OUS_TUSER_BIT(lane) (1u << (lane))
#define OUS_TUSER_BAD (1u << 8)
#define OUS_TDEST_WIDTH 4u
#define OUS_TDEST_MASK 0x0000000Fu

#endif /* OUS_REGS_H */
