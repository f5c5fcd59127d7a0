/* Chlef-GNSS register map */

#ifndef CG_REGS_H
#define CG_REGS_H

/* Build sizes */
#define CG_NUM_ENGINES 4u
#define CG_NUM_SLOTS 10u
#define CG_NUM_CHANNELS 40u
#define CG_UPDATE_DELAY 512u
#define CG_CMD_LEAD_MIN 64u

/* Block bases */
#define CG_GLOBAL_BASE 0x00000u
#define CG_TB_BASE 0x00100u
#define CG_FE_BASE 0x00200u
#define CG_CHAN_BASE 0x10000u
#define CG_CHAN_ENGINE_STRIDE 0x1000u
#define CG_CHAN_SLOT_STRIDE 0x100u
#define CG_COEF_BASE 0x30000u
#define CG_CODE_BASE 0x80000u
#define CG_CODE_ENGINE_STRIDE 0x10000u
#define CG_CODE_SLOT_STRIDE 0x1000u

/* Channel placement */
#define CG_ENGINE(c) ((unsigned)(c) / CG_NUM_SLOTS)
#define CG_SLOT(c) ((unsigned)(c) % CG_NUM_SLOTS)

/* Channel and code-memory addresses of channel c */
#define CG_CHAN_ADDR(c) \
  (CG_CHAN_BASE + CG_CHAN_ENGINE_STRIDE * CG_ENGINE(c) + CG_CHAN_SLOT_STRIDE * CG_SLOT(c))
#define CG_CHAN_REG(c, off) (CG_CHAN_ADDR(c) + (off))
#define CG_CODE_ADDR(c) \
  (CG_CODE_BASE + CG_CODE_ENGINE_STRIDE * CG_ENGINE(c) + CG_CODE_SLOT_STRIDE * CG_SLOT(c))

/* Global block */
#define CG_ID 0x000u
#define CG_VERSION 0x004u
#define CG_CONFIG 0x008u
#define CG_IRQ_STATUS 0x010u
#define CG_IRQ_ENABLE 0x014u

#define CG_ID_VALUE 0x43474E31u
#define CG_VERSION_VALUE 0x00010000u

#define CG_CONFIG_CHANNELS_SHIFT 0
#define CG_CONFIG_CHANNELS_MASK 0x000000FFu
#define CG_CONFIG_ENGINES_SHIFT 8
#define CG_CONFIG_ENGINES_MASK 0x00000F00u
#define CG_CONFIG_SLOTS_SHIFT 12
#define CG_CONFIG_SLOTS_MASK 0x0000F000u
#define CG_CONFIG_UPDATE_DELAY_SHIFT 16
#define CG_CONFIG_UPDATE_DELAY_MASK 0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CG_IRQ_SAMPLE_GAP (1u << 0)
#define CG_IRQ_FIFO_OVERFLOW (1u << 1)
#define CG_IRQ_DUMP_OVERRUN (1u << 2)
#define CG_IRQ_LATE_UPDATE (1u << 3)
#define CG_IRQ_UPDATE_OVERRUN (1u << 4)
#define CG_IRQ_MEAS_READY (1u << 5)
#define CG_IRQ_EPOCH_DROP (1u << 6)
#define CG_IRQ_STATE_CHANGE (1u << 7)
#define CG_IRQ_CHANNEL_LOST (1u << 8)
#define CG_IRQ_NOTCH_LOCK (1u << 16)
#define CG_IRQ_BLANK_RATE (1u << 17)
#define CG_IRQ_ALL 0x0007FFFFu

/* Timebase and measurement block */
#define CG_SAMPLE_LO 0x100u
#define CG_SAMPLE_HI 0x104u
#define CG_EPOCH_PERIOD 0x108u
#define CG_EPOCH_NEXT_LO 0x10Cu
#define CG_EPOCH_NEXT_HI 0x110u
#define CG_EPOCH_CTRL 0x114u
#define CG_MEAS_STATUS 0x118u
#define CG_MEAS_RELEASE 0x11Cu
#define CG_MEAS_SAMPLE_LO 0x120u
#define CG_MEAS_SAMPLE_HI 0x124u
#define CG_EPOCH_DROPS 0x128u

#define CG_EPOCH_CTRL_ENABLE (1u << 0)

#define CG_MEAS_STATUS_BANK0_FULL (1u << 0)
#define CG_MEAS_STATUS_BANK1_FULL (1u << 1)
#define CG_MEAS_STATUS_OLDEST (1u << 2)

/* Front-end block */
#define CG_FE_CTRL 0x200u
#define CG_FE_STATUS 0x204u
#define CG_FE_GAIN 0x208u

#define CG_FE_CTRL_SCALE_SHIFT 0
#define CG_FE_CTRL_SCALE_MASK 0x000000FFu
#define CG_FE_CTRL_SCALE_RESET 16u

#define CG_FE_STATUS_STROBING (1u << 0)

#define CG_FE_GAIN_SHIFT 0
#define CG_FE_GAIN_MASK 0x0000003Fu
#define CG_FE_GAIN_RESET 32u

#define CG_FE_STATUS_NOTCH1_LOCKED (1u << 1)
#define CG_FE_STATUS_NOTCH2_LOCKED (1u << 2)
#define CG_FE_STATUS_COMMIT_PENDING (1u << 3)

/* Front-end chain, staged registers take effect on FE_COMMIT */
#define CG_FE_STAGE 0x20Cu
#define CG_FE_COMMIT 0x210u
#define CG_FE_APPLY 0x214u
#define CG_FE_APPLIED 0x218u
#define CG_FE_SAMPLE 0x21Cu
#define CG_DC_CTRL 0x220u
#define CG_DC_I 0x224u
#define CG_DC_Q 0x228u
#define CG_BLANK_CTRL 0x230u
#define CG_BLANK_AUTO 0x234u
#define CG_BLANK_COUNT 0x238u
#define CG_BLANK_THRESH 0x23Cu
#define CG_BLANK_WINDOW 0x240u
#define CG_AGC_CTRL 0x250u
#define CG_AGC_TARGET 0x254u
#define CG_AGC_HIGH 0x258u
#define CG_AGC_LOW 0x25Cu
#define CG_AGC_WINDOWS 0x260u
#define CG_REQ_CLIPS 0x264u
#define CG_NOTCH_SEP 0x270u
#define CG_NOTCH_BASE(n) (0x280u + 0x20u * (uint32_t)(n))
#define CG_NOTCH_CTRL 0x00u
#define CG_NOTCH_INIT 0x04u
#define CG_NOTCH_DET 0x08u
#define CG_NOTCH_Z 0x0Cu
#define CG_NOTCH_POWER 0x10u
#define CG_NOTCH_STATUS 0x14u

#define CG_FE_STAGE_DC (1u << 0)
#define CG_FE_STAGE_BLANK (1u << 1)
#define CG_FE_STAGE_BLANK_AUTO (1u << 2)
#define CG_FE_STAGE_AGC (1u << 3)
#define CG_FE_STAGE_AGC_FREEZE (1u << 4)
#define CG_FE_STAGE_ROUND_SYM (1u << 5)
#define CG_FE_STAGE_REQ_BYPASS (1u << 6)
#define CG_FE_STAGE_NOTCH_SHIFT(n) (8u + 2u * (uint32_t)(n))
#define CG_NOTCH_MODE_OFF 0u
#define CG_NOTCH_MODE_ON 1u
#define CG_NOTCH_MODE_AUTO 2u
#define CG_NOTCH_MODE_WATCH 3u

#define CG_FE_COMMIT_AT_APPLY (1u << 0)
#define CG_FE_COMMIT_CANCEL (1u << 1)

#define CG_DC_CTRL_SHIFT_MASK 0x0000000Fu
#define CG_DC_CTRL_RESET 10u

#define CG_BLANK_CTRL_THRESHOLD_SHIFT 0
#define CG_BLANK_CTRL_THRESHOLD_MASK 0x00000FFFu
#define CG_BLANK_CTRL_HOLD_SHIFT 16
#define CG_BLANK_CTRL_HOLD_MASK 0x00FF0000u
#define CG_BLANK_CTRL_RESET 0x00000FFFu
#define CG_BLANK_AUTO_FACTOR_SHIFT 0
#define CG_BLANK_AUTO_FACTOR_MASK 0x000000FFu
#define CG_BLANK_AUTO_RATE_SHIFT 16
#define CG_BLANK_AUTO_RATE_MASK 0xFFFF0000u
#define CG_BLANK_AUTO_RESET 0xFFFF0010u

#define CG_AGC_CTRL_WINDOW_SHIFT 0
#define CG_AGC_CTRL_WINDOW_MASK 0x0000001Fu
#define CG_AGC_CTRL_LOW_SHIFT 8
#define CG_AGC_CTRL_LOW_MASK 0x0000FF00u
#define CG_AGC_CTRL_HIGH_SHIFT 16
#define CG_AGC_CTRL_HIGH_MASK 0x00FF0000u
#define CG_AGC_CTRL_RESET 0x00701010u
#define CG_AGC_TARGET_HIGH_SHIFT 0
#define CG_AGC_TARGET_HIGH_MASK 0x000000FFu
#define CG_AGC_TARGET_LOW_SHIFT 8
#define CG_AGC_TARGET_LOW_MASK 0x0000FF00u
#define CG_AGC_TARGET_RESET 0x00004008u

#define CG_NOTCH_SEP_RESET 1638u

#define CG_NOTCH_CTRL_MODE_MASK 0x00000003u
#define CG_NOTCH_CTRL_RADIUS_SHIFT 8
#define CG_NOTCH_CTRL_RADIUS_MASK 0x0000FF00u
#define CG_NOTCH_CTRL_MU_SHIFT 16
#define CG_NOTCH_CTRL_MU_MASK 0x001F0000u
#define CG_NOTCH_CTRL_PS_SHIFT 24
#define CG_NOTCH_CTRL_PS_MASK 0x0F000000u
#define CG_NOTCH_CTRL_RESET 0x0808E600u
#define CG_NOTCH1_INIT_RESET 0x338725F5u
#define CG_NOTCH2_INIT_RESET 0xCC7925F5u
#define CG_NOTCH_DET_RESET 0x01000000u
#define CG_NOTCH_STATUS_LOCKED (1u << 0)
#define CG_NOTCH_STATUS_APPLIED (1u << 1)

/* Channel block offsets */
#define CG_SET_REPLICA 0x00u
#define CG_SET_MASK_LO 0x04u
#define CG_SET_MASK_HI 0x08u
#define CG_SET_TAPS 0x0Cu
#define CG_SET_TAPS6 0x10u
#define CG_SET_WEIGHTS 0x14u
#define CG_SET_TLP 0x18u
#define CG_SET_COMMIT 0x1Cu
#define CG_CMD_APPLY 0x20u
#define CG_CMD_CARR_FREQ 0x24u
#define CG_CMD_CODE_FREQ 0x28u
#define CG_CMD_CARR_PHASE 0x2Cu
#define CG_CMD_CODE_FRAC 0x30u
#define CG_CMD_CODE_POS 0x34u
#define CG_CMD_CODE_STEP 0x38u
#define CG_CMD_OVERLAY 0x3Cu
#define CG_CMD_PERIOD 0x40u
#define CG_CMD_DUMP 0x44u
#define CG_CMD_ISSUE 0x48u
#define CG_CH_STATUS 0x50u
#define CG_CH_FLAGS 0x54u
#define CG_CH_CARR_FREQ 0x58u
#define CG_CH_CODE_FREQ 0x5Cu
#define CG_MEAS_PERIOD 0x60u
#define CG_MEAS_CHIP 0x64u
#define CG_MEAS_CODE_FRAC 0x68u
#define CG_MEAS_CYCLES 0x6Cu
#define CG_MEAS_CARR_FRAC 0x70u
#define CG_MEAS_STATE 0x74u

/* Active set, in the layout of the SET_ registers */
#define CG_ACT_OFFSET 0x80u
#define CG_ACT_REPLICA (CG_ACT_OFFSET + CG_SET_REPLICA)
#define CG_ACT_MASK_LO (CG_ACT_OFFSET + CG_SET_MASK_LO)
#define CG_ACT_MASK_HI (CG_ACT_OFFSET + CG_SET_MASK_HI)
#define CG_ACT_TAPS (CG_ACT_OFFSET + CG_SET_TAPS)
#define CG_ACT_TAPS6 (CG_ACT_OFFSET + CG_SET_TAPS6)
#define CG_ACT_WEIGHTS (CG_ACT_OFFSET + CG_SET_WEIGHTS)
#define CG_ACT_TLP (CG_ACT_OFFSET + CG_SET_TLP)

/* SET_REPLICA fields */
#define CG_REPLICA_PILOT_SEL_SHIFT 0
#define CG_REPLICA_PILOT_SEL_MASK 0x00000003u
#define CG_REPLICA_B6_BLANK (1u << 2)
#define CG_REPLICA_B6_INVERT (1u << 3)
#define CG_REPLICA_CODE_MS_SHIFT 4
#define CG_REPLICA_CODE_MS_MASK 0x000000F0u
#define CG_REPLICA_OVERLAY_LEN_SHIFT 8
#define CG_REPLICA_OVERLAY_LEN_MASK 0x000FFF00u
#define CG_REPLICA_RESET 0x00001940u

/* Pilot replica selection */
#define CG_PILOT_BOC11 0u
#define CG_PILOT_BOC61 1u
#define CG_PILOT_BOC11_BLANK 2u
#define CG_PILOT_BOC61_BLANK 3u

/* Setting limits */
#define CG_CODE_MS_MIN 1u
#define CG_CODE_MS_MAX 10u
#define CG_OVERLAY_LEN_MIN 1u
#define CG_OVERLAY_LEN_MAX 2048u
#define CG_TAP_OFFSET_MIN (-96)
#define CG_TAP_OFFSET_MAX 96

/* SET_MASK_HI fields */
#define CG_MASK_HI_BIT32 (1u << 0)

/* SET_TAPS and SET_TAPS6 fields, signed 1/64 chip */
#define CG_TAPS_VE_SHIFT 0
#define CG_TAPS_VE_MASK 0x000000FFu
#define CG_TAPS_E_SHIFT 8
#define CG_TAPS_E_MASK 0x0000FF00u
#define CG_TAPS_L_SHIFT 16
#define CG_TAPS_L_MASK 0x00FF0000u
#define CG_TAPS_VL_SHIFT 24
#define CG_TAPS_VL_MASK 0xFF000000u
#define CG_TAPS6_E6_SHIFT 0
#define CG_TAPS6_E6_MASK 0x000000FFu
#define CG_TAPS6_L6_SHIFT 8
#define CG_TAPS6_L6_MASK 0x0000FF00u

/* SET_WEIGHTS fields, signed */
#define CG_WEIGHTS_RHO_SHIFT 0
#define CG_WEIGHTS_RHO_MASK 0x0000FFFFu
#define CG_WEIGHTS_BETA_SHIFT 16
#define CG_WEIGHTS_BETA_MASK 0xFFFF0000u

/* SET_TLP fields */
#define CG_TLP_MODE_SHIFT 0
#define CG_TLP_MODE_MASK 0x000000FFu
#define CG_TLP_COEF_BANK (1u << 8)

/* SET_COMMIT fields */
#define CG_COMMIT (1u << 0)

/* CMD_CODE_POS fields */
#define CG_CODE_POS_CHIP_IN_MS_SHIFT 0
#define CG_CODE_POS_CHIP_IN_MS_MASK 0x000003FFu
#define CG_CODE_POS_MS_IN_CODE_SHIFT 10
#define CG_CODE_POS_MS_IN_CODE_MASK 0x00003C00u

/* CMD_CODE_STEP fields, signed 1/64 chip */
#define CG_CODE_STEP_SHIFT 0
#define CG_CODE_STEP_MASK 0x000000FFu

/* CMD_OVERLAY fields */
#define CG_OVERLAY_INDEX_SHIFT 0
#define CG_OVERLAY_INDEX_MASK 0x000007FFu

/* CMD_DUMP fields */
#define CG_DUMP_MS_SHIFT 0
#define CG_DUMP_MS_MASK 0x0000001Fu
#define CG_DUMP_WIPE (1u << 8)
#define CG_DUMP_STAGE (1u << 9)
#define CG_DUMP_MS_MIN 1u
#define CG_DUMP_MS_MAX 20u

/* CMD_ISSUE fields */
#define CG_ISSUE_KIND_SHIFT 0
#define CG_ISSUE_KIND_MASK 0x00000003u
#define CG_ISSUE_PENDING (1u << 0)

/* Command kinds */
#define CG_CMD_NONE 0u
#define CG_CMD_HANDOFF 1u
#define CG_CMD_NCO 2u
#define CG_CMD_STOP 3u

/* CH_STATUS and MEAS_STATE fields */
#define CG_STATUS_ACTIVE (1u << 0)
#define CG_STATUS_ARMING (1u << 1)
#define CG_STATUS_CMD_PENDING (1u << 2)
#define CG_STATUS_UPDATE_PENDING (1u << 3)
#define CG_STATUS_STATE_SHIFT 4
#define CG_STATUS_STATE_MASK 0x000000F0u
#define CG_STATUS_LOCK_SHIFT 8
#define CG_STATUS_LOCK_MASK 0x00000300u
#define CG_STATUS_CN0_SHIFT 16
#define CG_STATUS_CN0_MASK 0x00FF0000u
#define CG_STATUS_CMD_SEQ_SHIFT 24
#define CG_STATUS_CMD_SEQ_MASK 0x0F000000u

/* Lock flags */
#define CG_LOCK_PHASE (1u << 0)
#define CG_LOCK_CODE (1u << 1)

/* Channel states */
#define CG_STATE_IDLE 0u
#define CG_STATE_WAIT 1u
#define CG_STATE_PULL_IN 2u
#define CG_STATE_OVERLAY 3u
#define CG_STATE_LOCK 4u
#define CG_STATE_REACQ 5u
#define CG_STATE_LOST 6u

/* CH_FLAGS bits */
#define CG_FLAG_DUMP_OVERRUN (1u << 0)
#define CG_FLAG_LATE_UPDATE (1u << 1)
#define CG_FLAG_UPDATE_OVERRUN (1u << 2)
#define CG_FLAG_UPDATE_DISCARD (1u << 3)

/* MEAS_CHIP fields */
#define CG_MEAS_CHIP_MASK 0x00003FFFu

/* Code memory regions, offsets from the slot base */
#define CG_CODE_PILOT 0x000u
#define CG_CODE_DATA 0x800u
#define CG_CODE_OVERLAY 0xE00u
#define CG_CODE_PILOT_WORDS 320u
#define CG_CODE_DATA_WORDS 320u
#define CG_CODE_OVERLAY_WORDS 64u

/* Word k of each region of channel c */
#define CG_CODE_PILOT_ADDR(c, k) (CG_CODE_ADDR(c) + CG_CODE_PILOT + 4u * (unsigned)(k))
#define CG_CODE_DATA_ADDR(c, k) (CG_CODE_ADDR(c) + CG_CODE_DATA + 4u * (unsigned)(k))
#define CG_CODE_OVERLAY_ADDR(c, k) (CG_CODE_ADDR(c) + CG_CODE_OVERLAY + 4u * (unsigned)(k))

/* PPS and event marks, in the timebase block */
#define CG_PPS_CTRL 0x12Cu
#define CG_PPS_NEXT_LO 0x130u
#define CG_PPS_NEXT_HI 0x134u
#define CG_PPS_PERIOD 0x138u
#define CG_PPS_WIDTH 0x13Cu
#define CG_EVENT_CTRL 0x140u
#define CG_EVENT_SAMPLE_LO(k) (0x144u + 0xCu * (unsigned)(k))
#define CG_EVENT_SAMPLE_HI(k) (0x148u + 0xCu * (unsigned)(k))
#define CG_EVENT_INFO(k) (0x14Cu + 0xCu * (unsigned)(k))
#define CG_PPS_STATUS 0x15Cu
#define CG_PPS_INVALID_LO 0x160u
#define CG_PPS_INVALID_HI 0x164u

#define CG_PPS_CTRL_ENABLE (1u << 0)
#define CG_PPS_CTRL_PHASE_SHIFT 4
#define CG_PPS_CTRL_PHASE_MASK 0x000000F0u
#define CG_PPS_STATUS_INVALID (1u << 0)
#define CG_PPS_STATUS_SKIPPED (1u << 1)
#define CG_EVENT_INFO_CYCLE_MASK 0x0000000Fu
#define CG_EVENT_INFO_VALID (1u << 4)
#define CG_EVENT_INFO_COUNT_SHIFT 16

/* Sample time at the ADC port, in core cycles and samples */
#define CG_PORT_LATENCY 51u
#define CG_PPS_LEAD 6u

/* Record ring block, ring n */
#define CG_RING_BASE 0x00300u
#define CG_RING_STRIDE 0x40u
#define CG_RING_REG(n, off) (CG_RING_BASE + CG_RING_STRIDE * (unsigned)(n) + (off))
#define CG_RING_BASE_LO 0x00u
#define CG_RING_BASE_HI 0x04u
#define CG_RING_SIZE 0x08u
#define CG_RING_WRITE 0x0Cu
#define CG_RING_READ 0x10u
#define CG_RING_THRESHOLD 0x14u
#define CG_RING_CTRL 0x18u
#define CG_RING_STATUS 0x1Cu
#define CG_RING_DROPS 0x20u

#define CG_RING_CTRL_ENABLE (1u << 0)
#define CG_RING_STATUS_ERROR (1u << 0)
#define CG_RING_STATUS_BUSY (1u << 1)
#define CG_RING_UNIT_BYTES 64u
#define CG_RING_SIZE_MAX 0x000FFFFFu

/* Record ring block, common registers */
#define CG_REC_CTRL 0x380u
#define CG_DUMP_REC_LO 0x384u
#define CG_DUMP_REC_HI 0x388u
#define CG_SOURCE_DROPS 0x38Cu
#define CG_REC_STATUS 0x390u

#define CG_REC_CTRL_MEAS (1u << 0)
#define CG_REC_CTRL_EVENT (1u << 1)
#define CG_REC_STATUS_MEAS_BUSY (1u << 0)

/* SOURCE_DROPS fields; ring drops are counted in RING1_DROPS instead */
#define CG_SOURCE_DROPS_DUMP_MASK 0x0000FFFFu
#define CG_SOURCE_DROPS_MARK_SHIFT 16
#define CG_SOURCE_DROPS_MARK_MASK 0xFFFF0000u
#define CG_DUMP_BUFFER_RECORDS 40u

/* Record kinds and lengths in units */
#define CG_REC_KIND_MEAS 1u
#define CG_REC_KIND_DUMP 2u
#define CG_REC_KIND_EVENT 3u
#define CG_REC_KIND_ACQ 4u
#define CG_REC_MEAS_UNITS 16u
#define CG_REC_DUMP_UNITS 2u
#define CG_REC_EVENT_UNITS 1u
#define CG_REC_MEAS_CHANNEL_OFFSET(c) (16u + 24u * (unsigned)(c))

/* IRQ_STATUS bits of the record writer and the event marks */
#define CG_IRQ_RING0_WRITTEN (1u << 9)
#define CG_IRQ_RING1_WRITTEN (1u << 10)
#define CG_IRQ_RING0_THRESHOLD (1u << 11)
#define CG_IRQ_RING1_THRESHOLD (1u << 12)
#define CG_IRQ_RING_ERROR (1u << 13)
#define CG_IRQ_RECORD_DROP (1u << 14)
#define CG_IRQ_EVENT_MARK (1u << 15)

/* Lock estimators and channel controller, common registers */
#define CG_LOOP_BASE 0x00400u
#define CG_LOCK_CFG 0x400u
#define CG_PLI_THRESH 0x404u
#define CG_PULL_CFG 0x408u
#define CG_OVERLAY_CFG 0x40Cu
#define CG_TRACK_CFG 0x410u
#define CG_REACQ_CFG 0x414u
#define CG_STATE_CHANGE_LO 0x420u
#define CG_STATE_CHANGE_HI 0x424u
#define CG_CHANNEL_LOST_LO 0x428u
#define CG_CHANNEL_LOST_HI 0x42Cu
#define CG_REACQ_PAT(p) (0x440u + 4u * (unsigned)(p))
#define CG_REACQ_ENTRIES 8u

/* LOCK_CFG fields */
#define CG_LOCK_CN0_MS_SHIFT 0
#define CG_LOCK_CN0_MS_MASK 0x000000FFu
#define CG_LOCK_PLI_SHIFT_SHIFT 8
#define CG_LOCK_PLI_SHIFT_MASK 0x00000F00u
#define CG_LOCK_CN0_THRESH_SHIFT 16
#define CG_LOCK_CN0_THRESH_MASK 0x00FF0000u

/* Controller settings fields */
#define CG_PULL_QUAL_MASK 0x000000FFu
#define CG_PULL_TIMEOUT_SHIFT 16
#define CG_OVL_CONFIRM_MASK 0x000000FFu
#define CG_OVL_ERRORS_SHIFT 8
#define CG_OVL_ERRORS_MASK 0x00001F00u
#define CG_LOSS_MS_MASK 0x000000FFu
#define CG_BUMP_THRESH_SHIFT 8
#define CG_BUMP_THRESH_MASK 0x0000FF00u
#define CG_REACQ_LEN_MASK 0x0000000Fu
#define CG_REACQ_DWELL_SHIFT 8
#define CG_REACQ_DWELL_MASK 0x0000FF00u
#define CG_REACQ_PAT_WORD(step, offset) \
  (((unsigned)(step) & 0xFFu) | (((unsigned)(offset) & 0xFFFFFFu) << 8))

/* Acquisition engine */
#define CG_ACQ_BASE 0x00500u
#define CG_ACQ_CTRL 0x500u
#define CG_ACQ_START 0x504u
#define CG_ACQ_SEARCH 0x508u
#define CG_ACQ_DOPPLER 0x50Cu
#define CG_ACQ_CFAR 0x510u
#define CG_ACQ_SCALE 0x514u
#define CG_ACQ_LENGTH 0x518u
#define CG_ACQ_CAPTURE_LO 0x51Cu
#define CG_ACQ_CAPTURE_HI 0x520u
#define CG_ACQ_STATUS 0x524u
#define CG_ACQ_SNAP_LO 0x528u
#define CG_ACQ_SNAP_HI 0x52Cu
#define CG_ACQ_SNAP_LENGTH 0x530u
#define CG_ACQ_EXPONENT 0x534u
#define CG_ACQ_NOISE_LO 0x538u
#define CG_ACQ_NOISE_HI 0x53Cu
#define CG_ACQ_PEAK_VALUE(p) (0x540u + 0x10u * (unsigned)(p))
#define CG_ACQ_PEAK_CODE(p) (0x544u + 0x10u * (unsigned)(p))
#define CG_ACQ_PEAK_BIN(p) (0x548u + 0x10u * (unsigned)(p))
#define CG_ACQ_PEAKS 3u
#define CG_ACQ_BLANK_LO 0x570u
#define CG_ACQ_BLANK_HI 0x574u
#define CG_ACQ_SNAPSHOT_MAX 130944u
#define CG_ACQ_DECIM_DELAY 100u
#define CG_ACQ_CFAR_RESET 314u
#define CG_REC_ACQ_UNITS 1u
#define CG_REC_ACQ_FLAGS_BYTE 31u
#define CG_REC_ACQ_FLAG_GAP 0x80u

/* ACQ_CTRL, ACQ_SEARCH and ACQ_STATUS fields */
#define CG_ACQ_CTRL_CAPTURE (1u << 0)
#define CG_ACQ_CTRL_RECORD (1u << 1)
#define CG_ACQ_SEARCH_CHANNEL_MASK 0x0000003Fu
#define CG_ACQ_SEARCH_K_SHIFT 8
#define CG_ACQ_SEARCH_K_MASK 0x00000F00u
#define CG_ACQ_SEARCH_M_SHIFT 12
#define CG_ACQ_SEARCH_M_MASK 0x0000F000u
#define CG_ACQ_SEARCH_N_SHIFT 16
#define CG_ACQ_SEARCH_N_MASK 0x001F0000u
#define CG_ACQ_SEARCH_WORD(channel, k, m, n)                                    \
  (((unsigned)(channel) & 0x3Fu) | (((unsigned)(k) & 0xFu) << 8) |              \
   (((unsigned)(m) & 0xFu) << 12) | (((unsigned)(n) & 0x1Fu) << 16))
#define CG_ACQ_STATUS_BUSY (1u << 0)
#define CG_ACQ_STATUS_CAPTURING (1u << 1)
#define CG_ACQ_STATUS_DONE (1u << 2)
#define CG_ACQ_STATUS_HELD (1u << 3)
#define CG_ACQ_STATUS_VALID_SHIFT 4
#define CG_ACQ_STATUS_DETECTED_SHIFT 8
#define CG_ACQ_STATUS_GAP (1u << 11)
#define CG_ACQ_CODE_PHASE_MASK 0x0000FFFFu
#define CG_ACQ_CODE_CHIP_SHIFT 16
#define CG_ACQ_CODE_CHIP_MASK 0x3FFF0000u
#define CG_ACQ_BIN_MASK 0x000000FFu
#define CG_ACQ_BIN_VALID (1u << 8)
#define CG_ACQ_BIN_DETECTED (1u << 9)
#define CG_IRQ_ACQ_DONE (1u << 18)

/* Loop coefficients, offsets from CG_COEF_ADDR(c) */
#define CG_COEF_ADDR(c) \
  (CG_COEF_BASE + CG_CHAN_ENGINE_STRIDE * CG_ENGINE(c) + CG_CHAN_SLOT_STRIDE * CG_SLOT(c))
#define CG_COEF_WORD(bank, set, k) \
  (0x40u * (unsigned)(bank) + 0x20u * (unsigned)(set) + 4u * (unsigned)(k))
#define CG_COEF_MANTISSA_MASK 0x0000FFFFu
#define CG_COEF_SHIFT_SHIFT 16
#define CG_COEF_SHIFT_MASK 0x003F0000u

/* COEF_STATUS, a write to a busy bank answers SLVERR */
#define CG_COEF_STATUS 0x80u
#define CG_COEF_STATUS_BUSY(bank) (1u << (unsigned)(bank))

/* Channel loop registers, offsets from CG_LOOP_ADDR(c) */
#define CG_LOOP_CHAN_BASE 0x40000u
#define CG_LOOP_ADDR(c) \
  (CG_LOOP_CHAN_BASE + CG_CHAN_ENGINE_STRIDE * CG_ENGINE(c) + CG_CHAN_SLOT_STRIDE * CG_SLOT(c))
#define CG_CTRL_CFG 0x00u
#define CG_CTRL_STATE 0x10u
#define CG_LOCK_STATUS 0x14u
#define CG_CTRL_COUNTS 0x18u
#define CG_BUMP_STATUS 0x1Cu
#define CG_OVERLAY_STATUS 0x20u
#define CG_OVERLAY_COLLECT 0x24u
#define CG_OVERLAY_SIGNS 0x28u
#define CG_OVERLAY_BITS 0x2Cu
#define CG_REACQ_STATUS 0x30u
#define CG_STATE_ENTRIES 0x34u
#define CG_GOOD_CARR 0x38u
#define CG_GOOD_CODE 0x3Cu

/* CTRL_CFG fields */
#define CG_CTRL_TRACK_MS_MASK 0x0000001Fu
#define CG_CTRL_OVERLAY_SEARCH (1u << 8)
#define CG_CTRL_CN0_OFFSET_SHIFT 16
#define CG_CTRL_CN0_OFFSET_MASK 0x00FF0000u

/* OVERLAY_STATUS fields */
#define CG_OVL_ROTATION_MASK 0x0000001Fu
#define CG_OVL_INVERTED (1u << 5)
#define CG_OVL_OUTCOME_SHIFT 6
#define CG_OVL_OUTCOME_MASK 0x000000C0u
#define CG_OVL_OUTCOME_SUCCESS 1u
#define CG_OVL_OUTCOME_FAILURE 2u
#define CG_OVL_STATUS_ERRORS_SHIFT 8
#define CG_OVL_PERIODS_SHIFT 16

#endif /* CG_REGS_H */
