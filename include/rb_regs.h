#ifndef RB_REGS_H
#define RB_REGS_H

/* global registers */
#define RB_ID                   0x00000u
#define RB_ID_VALUE             0x52424753u
#define RB_VERSION              0x00004u
#define RB_VERSION_VALUE        0x00010000u
#define RB_BUILD                0x00008u
#define RB_BUILD_L1_SHIFT       0
#define RB_BUILD_L1_MASK        0x000000FFu
#define RB_BUILD_E5_SHIFT       8
#define RB_BUILD_E5_MASK        0x0000FF00u
#define RB_BUILD_LANES_SHIFT    16
#define RB_BUILD_LANES_MASK     0x000F0000u
#define RB_BUILD_INPUTS_SHIFT   20
#define RB_BUILD_INPUTS_MASK    0x00F00000u

#define RB_CTRL                 0x00010u
#define RB_CTRL_ENABLE          0x00000001u

#define RB_E5_MODE              0x00014u
#define RB_E5_MODE_SIDEBAND     0x00000001u

#define RB_CMD_STATUS                   0x00018u
#define RB_CMD_STATUS_OUTSTANDING       0x00000001u
#define RB_CMD_STATUS_OP_SHIFT          1
#define RB_CMD_STATUS_OP_MASK           0x00000006u
#define RB_CMD_OP_COMMIT                0u
#define RB_CMD_OP_START                 1u
#define RB_CMD_OP_STOP                  2u
#define RB_CMD_STATUS_CHANNEL_SHIFT     4
#define RB_CMD_STATUS_CHANNEL_MASK      0x000007F0u
#define RB_CMD_STATUS_ERROR_SHIFT       12
#define RB_CMD_STATUS_ERROR_MASK        0x0000F000u

#define RB_IF_RATE_LO(s)        (0x00020u + 8u * (s))
#define RB_IF_RATE_HI(s)        (0x00024u + 8u * (s))
#define RB_IF_RATE_HI_MASK      0x0000FFFFu

#define RB_LATE_COUNT           0x00040u
#define RB_OVERRUN_COUNT        0x00044u
#define RB_REFUSED_COUNT        0x00048u
#define RB_FE_STATUS            0x0004Cu
#define RB_FE_STATUS_CONFIGURED (1u << 0)
#define RB_FE_STATUS_MODE       (1u << 1)
#define RB_L1_DROP_COUNT        0x00050u
#define RB_E5_DROP_COUNT        0x00054u

#define RB_STREAM_COUNT_LO(s)   (0x000C0u + 0x10u * (s))
#define RB_STREAM_COUNT_HI(s)   (0x000C4u + 0x10u * (s))
#define RB_STREAM_COUNT_HI_MASK 0x000003FFu
#define RB_STREAM_RUNNING       (1u << 31)
#define RB_STREAM_ORIGIN_LO(s)  (0x000C8u + 0x10u * (s))
#define RB_STREAM_ORIGIN_HI(s)  (0x000CCu + 0x10u * (s))

#define RB_IRQ_STATUS           0x00080u
#define RB_IRQ_ENABLE           0x00084u
#define RB_IRQ_RAW              0x00088u

/* streams and rings */
#define RB_STREAM_L1            0u
#define RB_STREAM_E5            1u
#define RB_STREAM_E5L           2u
#define RB_STREAM_E5U           3u

#define RB_RING_DUMP            0u
#define RB_RING_MEAS            1u
#define RB_RING_SYM             2u
#define RB_RING_ACQ             3u
#define RB_RING_DEC             4u

/* interrupt causes */
#define RB_IRQ_DUMP_RING        (1u << 0)
#define RB_IRQ_MEAS_RING        (1u << 1)
#define RB_IRQ_SYM_RING         (1u << 2)
#define RB_IRQ_ACQ_RING         (1u << 3)
#define RB_IRQ_RECORD_DROP      (1u << 4)
#define RB_IRQ_AXI_ERROR        (1u << 5)
#define RB_IRQ_OVERRUN          (1u << 6)
#define RB_IRQ_LATE             (1u << 7)
#define RB_IRQ_CFG_ERROR        (1u << 8)
#define RB_IRQ_LOCK             (1u << 9)
#define RB_IRQ_STREAM_RESTART   (1u << 10)
#define RB_IRQ_ACQ_DONE         (1u << 11)
#define RB_IRQ_COAST_TIMEOUT    (1u << 12)
#define RB_IRQ_TIME_MARK        (1u << 13)
#define RB_IRQ_DEC_RING         (1u << 14)
#define RB_IRQ_DEC_DROP         (1u << 15)
#define RB_IRQ_ALL              0x0000FFFFu

/* unit register ranges, forwarded to the unit that holds them */
#define RB_UNIT_INTAKE          0u
#define RB_UNIT_MEAS            1u
#define RB_UNIT_ACQ             2u
#define RB_UNIT_COMB            3u
#define RB_UNIT_LOOP            4u
#define RB_UNIT_DEC             5u
#define RB_UNIT_COUNT           6u
#define RB_UNIT_BASE(u)         (0x01000u * ((u) + 1u))
#define RB_UNIT_SIZE            0x01000u
#define RB_UNIT_REG(u, w)       (RB_UNIT_BASE(u) + 4u * (w))
/* word address that a unit sees for a byte offset in its range */
#define RB_UNIT_WORD(offset)    (((offset) & 0x00FFFu) >> 2)
/* word address that the loop sees for a channel's offset 0xC0 to 0xFF */
#define RB_CHAN_LOOP_OFFSET     0xC0u
#define RB_CHAN_LOOP_WORD(c, offset) (0x8000u + 16u * (c) + (((offset) - 0xC0u) >> 2))

/* intake conditioning registers, path p: 0 L1, 1 E5 or E5L, 2 E5U */
#define RB_INTAKE_PATH(p)               (RB_UNIT_BASE(RB_UNIT_INTAKE) + 0x100u * (p))
#define RB_INTAKE_CTRL(p)               (RB_INTAKE_PATH(p) + 0x00u)
#define RB_INTAKE_CTRL_DC_SHIFT_MASK    0x0000000Fu
#define RB_INTAKE_CTRL_BLANK_EN         0x00000010u
#define RB_INTAKE_CTRL_NOTCH_EN(k)      (0x00000020u << (2u * (k)))
#define RB_INTAKE_CTRL_NOTCH_FREEZE(k)  (0x00000040u << (2u * (k)))
#define RB_INTAKE_CTRL_AGC_EN           0x00000200u
#define RB_INTAKE_CTRL_REQUANT_SHIFT    10
#define RB_INTAKE_CTRL_REQUANT_MASK     0x00000C00u
#define RB_INTAKE_BLANK(p)              (RB_INTAKE_PATH(p) + 0x04u)
#define RB_INTAKE_BLANK_THRESHOLD_MASK  0x00000FFFu
#define RB_INTAKE_BLANK_HOLD_SHIFT      16
#define RB_INTAKE_BLANK_HOLD_MASK       0x00FF0000u
#define RB_INTAKE_NOTCH(p)              (RB_INTAKE_PATH(p) + 0x08u)
#define RB_INTAKE_NOTCH_MU_SHIFT(k)     (8u * (k))
#define RB_INTAKE_NOTCH_MU_MASK(k)      (0x0000001Fu << (8u * (k)))
#define RB_INTAKE_NOTCH_R_SHIFT(k)      (5u + 8u * (k))
#define RB_INTAKE_NOTCH_R_MASK(k)       (0x000000E0u << (8u * (k)))
#define RB_INTAKE_AGC(p)                (RB_INTAKE_PATH(p) + 0x0Cu)
#define RB_INTAKE_AGC_WINDOW_MASK       0x0000000Fu
#define RB_INTAKE_AGC_BIN_SHIFT         4
#define RB_INTAKE_AGC_BIN_MASK          0x00000070u
#define RB_INTAKE_AGC_SHIFT_SHIFT       8
#define RB_INTAKE_AGC_SHIFT_MASK        0x00000F00u
#define RB_INTAKE_AGC_PRESET_SHIFT      16
#define RB_INTAKE_AGC_PRESET_MASK       0x00FF0000u
#define RB_INTAKE_AGC_TARGET(p)         (RB_INTAKE_PATH(p) + 0x10u)
#define RB_INTAKE_NOTCH_PRESET(p, k)    (RB_INTAKE_PATH(p) + 0x14u + 4u * (k))
#define RB_INTAKE_HIST(p, j)            (RB_INTAKE_PATH(p) + 0x20u + 4u * (j))
#define RB_INTAKE_AGC_STATUS(p)         (RB_INTAKE_PATH(p) + 0x30u)
#define RB_INTAKE_AGC_STATUS_GAIN_MASK  0x000000FFu
#define RB_INTAKE_AGC_STATUS_WINDOWS_SHIFT 8
#define RB_INTAKE_AGC_STATUS_WINDOWS_MASK  0x0000FF00u
#define RB_INTAKE_BLANK_COUNT(p)        (RB_INTAKE_PATH(p) + 0x34u)
#define RB_INTAKE_NOTCH_Z(p, k)         (RB_INTAKE_PATH(p) + 0x38u + 4u * (k))
#define RB_INTAKE_DC(p)                 (RB_INTAKE_PATH(p) + 0x40u)
#define RB_INTAKE_STATUS_HOLD           (RB_UNIT_BASE(RB_UNIT_INTAKE) + 0x300u)
#define RB_INTAKE_STATUS_COUNT          (RB_UNIT_BASE(RB_UNIT_INTAKE) + 0x304u)

/* acquisition registers */
#define RB_ACQ_REG(offset)              (RB_UNIT_BASE(RB_UNIT_ACQ) + (offset))
#define RB_ACQ_CTRL                     RB_ACQ_REG(0x00u)
#define RB_ACQ_CTRL_START               0x00000001u
#define RB_ACQ_CTRL_ABORT               0x00000002u
#define RB_ACQ_CTRL_REUSE               0x00000004u
#define RB_ACQ_STATUS                   RB_ACQ_REG(0x04u)
#define RB_ACQ_STATUS_BUSY              0x00000001u
#define RB_ACQ_STATUS_SNAPSHOT          0x00000002u
#define RB_ACQ_STATUS_SEARCH            0x00000004u
#define RB_ACQ_STATUS_SNAP_VALID        0x00000008u
#define RB_ACQ_STATUS_COUNT_SHIFT       16
#define RB_ACQ_STATUS_COUNT_MASK        0xFFFF0000u
#define RB_ACQ_SNAP_CFG                 RB_ACQ_REG(0x08u)
#define RB_ACQ_SNAP_CFG_STREAM_MASK     0x00000003u
#define RB_ACQ_SNAP_CFG_DECIM_SHIFT     4
#define RB_ACQ_SNAP_CFG_DECIM_MASK      0x000000F0u
#define RB_ACQ_SNAP_CFG_SHIFT_SHIFT     8
#define RB_ACQ_SNAP_CFG_SHIFT_MASK      0x00000F00u
#define RB_ACQ_SNAP_CFG_WORDS_SHIFT     16
#define RB_ACQ_SNAP_CFG_WORDS_MASK      0x0FFF0000u
#define RB_ACQ_SNAP_FREQ                RB_ACQ_REG(0x0Cu)
#define RB_ACQ_CODE_CFG                 RB_ACQ_REG(0x10u)
#define RB_ACQ_CODE_CFG_SLOT_MASK       0x0000003Fu
#define RB_ACQ_CODE_CFG_SYM_SHIFT       8
#define RB_ACQ_CODE_CFG_SYM_MASK        0x00000F00u
#define RB_ACQ_CODE_CFG_CH_SHIFT        16
#define RB_ACQ_CODE_CFG_CH_MASK         0x007F0000u
#define RB_ACQ_CODE_LEN                 RB_ACQ_REG(0x14u)
#define RB_ACQ_PERIOD                   RB_ACQ_REG(0x18u)
#define RB_ACQ_CODE_RATE                RB_ACQ_REG(0x1Cu)
#define RB_ACQ_LFSR_INIT                RB_ACQ_REG(0x20u)
#define RB_ACQ_LFSR_INIT_B_SHIFT        16
#define RB_ACQ_SHAPE                    RB_ACQ_REG(0x24u)
#define RB_ACQ_SHAPE_K_MASK             0x0000001Fu
#define RB_ACQ_SHAPE_Q_SHIFT            8
#define RB_ACQ_SHAPE_Q_MASK             0x00001F00u
#define RB_ACQ_SHAPE_H_SHIFT            16
#define RB_ACQ_SHAPE_H_MASK             0x007F0000u
#define RB_ACQ_HYP_LO                   RB_ACQ_REG(0x28u)
#define RB_ACQ_HYP_HI                   RB_ACQ_REG(0x2Cu)
#define RB_ACQ_BIN_FIRST                RB_ACQ_REG(0x30u)
#define RB_ACQ_BIN_STEP                 RB_ACQ_REG(0x34u)
#define RB_ACQ_BIN_COUNT                RB_ACQ_REG(0x38u)
#define RB_ACQ_SCALE_FWD                RB_ACQ_REG(0x3Cu)
#define RB_ACQ_SCALE_FWD_REPLICA_SHIFT  16
#define RB_ACQ_SCALE_INV                RB_ACQ_REG(0x40u)
#define RB_ACQ_SCALE_INV_PSH_SHIFT      16
#define RB_ACQ_SCALE_MASK               0x00001FFFu
#define RB_ACQ_CYCLES                   RB_ACQ_REG(0x44u)
#define RB_ACQ_FLAG_DONE                0x01u
#define RB_ACQ_FLAG_ABORTED             0x02u
#define RB_ACQ_FLAG_LOST                0x04u

/* measurement unit, in the unit range RB_UNIT_BASE(RB_UNIT_MEAS) */
#define RB_MEAS(offset)         (RB_UNIT_BASE(RB_UNIT_MEAS) + (offset))
#define RB_MEAS_CTRL            RB_MEAS(0x00u)
#define RB_MEAS_CTRL_PERIODIC   0x00000001u
#define RB_MEAS_COMMAND         RB_MEAS(0x04u)
#define RB_MEAS_INTERVAL        RB_MEAS(0x08u)
#define RB_MEAS_BOUND           RB_MEAS(0x0Cu)
#define RB_MEAS_NEXT_LO         RB_MEAS(0x10u)
#define RB_MEAS_NEXT_HI         RB_MEAS(0x14u)
#define RB_MEAS_EPOCH_COUNT     RB_MEAS(0x18u)
#define RB_MEAS_SKIP_COUNT      RB_MEAS(0x1Cu)
#define RB_MEAS_STATUS          RB_MEAS(0x20u)
#define RB_MEAS_STATUS_OPEN     0x00000001u
#define RB_MEAS_STATUS_TIME_VALID 0x00000002u
#define RB_MEAS_TIME_LO         RB_MEAS(0x24u)
#define RB_MEAS_TIME_HI         RB_MEAS(0x28u)
#define RB_MEAS_LAST_T_LO       RB_MEAS(0x2Cu)
#define RB_MEAS_LAST_T_HI       RB_MEAS(0x30u)
#define RB_MEAS_PPS_CTRL        RB_MEAS(0x40u)
#define RB_MEAS_PPS_CTRL_ENABLE 0x00000001u
#define RB_MEAS_PPS_PERIOD      RB_MEAS(0x44u)
#define RB_MEAS_PPS_WIDTH       RB_MEAS(0x48u)
#define RB_MEAS_PPS_OFFSET_LO   RB_MEAS(0x4Cu)
#define RB_MEAS_PPS_OFFSET_HI   RB_MEAS(0x50u)
#define RB_MEAS_MARK_LO         RB_MEAS(0x60u)
#define RB_MEAS_MARK_HI         RB_MEAS(0x64u)
#define RB_MEAS_MARK_COUNT      RB_MEAS(0x68u)
#define RB_MEAS_MARK_LOST       RB_MEAS(0x6Cu)

/* measurement records: header flags bits 1:0 give the kind */
#define RB_MEAS_KIND_MASK       0x3u
#define RB_MEAS_KIND_CHANNEL    0u
#define RB_MEAS_KIND_EPOCH      1u
#define RB_MEAS_KIND_MARK       2u
#define RB_MEAS_NO_CHANNEL      127u

/* host ring registers */
#define RB_RING(r)              (0x00100u + 0x40u * (r))
#define RB_RING_BASE_LO(r)      (RB_RING(r) + 0x00u)
#define RB_RING_BASE_LO_MASK    0xFFFFF000u
#define RB_RING_BASE_HI(r)      (RB_RING(r) + 0x04u)
#define RB_RING_BASE_HI_MASK    0x000000FFu
#define RB_RING_SIZE(r)         (RB_RING(r) + 0x08u)
#define RB_RING_SIZE_MASK       0x0000001Fu
#define RB_RING_SIZE_MIN        12u
#define RB_RING_WR_INDEX(r)     (RB_RING(r) + 0x0Cu)
#define RB_RING_RD_INDEX(r)     (RB_RING(r) + 0x10u)
#define RB_RING_INDEX_MASK      0xFFFFFFF0u
#define RB_RING_CTRL(r)         (RB_RING(r) + 0x14u)
#define RB_RING_CTRL_ENABLE     0x00000001u
#define RB_RING_CTRL_REARM      0x00000002u
#define RB_RING_STATUS(r)       (RB_RING(r) + 0x18u)
#define RB_RING_STATUS_STOPPED  0x00000001u
#define RB_RING_STATUS_RESP_SHIFT 1
#define RB_RING_STATUS_RESP_MASK  0x00000006u
#define RB_RING_STATUS_BUSY     0x00000008u
#define RB_RING_DROP_COUNT(r)   (RB_RING(r) + 0x1Cu)
#define RB_RING_RECORD_COUNT(r) (RB_RING(r) + 0x20u)

/* channel registers */
#define RB_CHAN(c)              (0x10000u + 0x100u * (c))
#define RB_CHAN_CFG(c, k)       (RB_CHAN(c) + 4u * (k))
#define RB_CHAN_COMMIT(c)       (RB_CHAN(c) + 0x40u)
#define RB_CHAN_START(c)        (RB_CHAN(c) + 0x44u)
#define RB_CHAN_STOP(c)         (RB_CHAN(c) + 0x48u)
#define RB_CHAN_STATUS(c)       (RB_CHAN(c) + 0x4Cu)
#define RB_CHAN_NEXT_CHUNK(c)   (RB_CHAN(c) + 0x50u)
#define RB_CHAN_START_PARAM(c, k) (RB_CHAN(c) + 0x80u + 4u * (k))
#define RB_CHAN_CFG_WORDS       16u
#define RB_CHAN_START_WORDS     16u

#define RB_CHAN_STATUS_ACTIVE         0x00000001u
#define RB_CHAN_STATUS_BUSY           0x00000002u
#define RB_CHAN_STATUS_UPDATE_PENDING 0x00000004u
#define RB_CHAN_STATUS_COMMIT_PENDING 0x00000008u
#define RB_CHAN_STATUS_START_PENDING  0x00000010u
#define RB_CHAN_STATUS_GEN_SHIFT      5
#define RB_CHAN_STATUS_GEN_MASK       0x00000060u
#define RB_CHAN_STATUS_OUTSTANDING    0x00000100u
#define RB_CHAN_STATUS_ERROR_SHIFT    12
#define RB_CHAN_STATUS_ERROR_MASK     0x0000F000u

/* start parameter words */
#define RB_START_NCO_WORD0      0u
#define RB_START_CHUNK          8u
#define RB_START_CARR_RATE      9u
#define RB_START_CODE_RATE      10u
#define RB_START_LFSR_WORD0     11u

/* command errors (cfg_err_t) */
#define RB_CFG_OK               0u
#define RB_CFG_ERR_CODE_LEN     1u
#define RB_CFG_ERR_TAP_OFF      2u
#define RB_CFG_ERR_ALTBOC_EL    3u
#define RB_CFG_ERR_INT_LEN      4u
#define RB_CFG_ERR_SEC          5u
#define RB_CFG_ERR_SYM          6u
#define RB_CFG_ERR_BUSY         7u
#define RB_CFG_ERR_START_WINDOW 8u
#define RB_CFG_ERR_E5_MODE      9u
#define RB_CFG_ERR_STREAM       10u
#define RB_CFG_ERR_SYNC         11u

/* shadow configuration fields: register index, shift and mask */
#define RB_CFG_SPLIT_REG            0u
#define RB_CFG_SPLIT_SHIFT          0
#define RB_CFG_SPLIT_MASK           0x00000001u
#define RB_CFG_SIDEBAND_SEL_REG     0u
#define RB_CFG_SIDEBAND_SEL_SHIFT   1
#define RB_CFG_SIDEBAND_SEL_MASK    0x00000002u
#define RB_CFG_ALTBOC_REG           0u
#define RB_CFG_ALTBOC_SHIFT         2
#define RB_CFG_ALTBOC_MASK          0x00000004u
#define RB_CFG_DATA_EN_REG          0u
#define RB_CFG_DATA_EN_SHIFT        3
#define RB_CFG_DATA_EN_MASK         0x00000008u
#define RB_CFG_SYM_PER_CHIP_REG     0u
#define RB_CFG_SYM_PER_CHIP_SHIFT   4
#define RB_CFG_SYM_PER_CHIP_MASK    0x000000F0u
#define RB_CFG_INT_LEN_REG          0u
#define RB_CFG_INT_LEN_SHIFT        8
#define RB_CFG_INT_LEN_MASK         0x0000FF00u
#define RB_CFG_CODE_LEN_REG         0u
#define RB_CFG_CODE_LEN_SHIFT       16
#define RB_CFG_CODE_LEN_MASK        0x3FFF0000u

#define RB_CFG_EL_OFF_REG           1u
#define RB_CFG_EL_OFF_SHIFT         0
#define RB_CFG_EL_OFF_MASK          0x00000FFFu
#define RB_CFG_BIT_WIN_REG          1u
#define RB_CFG_BIT_WIN_SHIFT        12
#define RB_CFG_BIT_WIN_MASK         0x0000F000u
#define RB_CFG_VEL_OFF_REG          1u
#define RB_CFG_VEL_OFF_SHIFT        16
#define RB_CFG_VEL_OFF_MASK         0x0FFF0000u
#define RB_CFG_SEC_WIN_REG          1u
#define RB_CFG_SEC_WIN_SHIFT        28
#define RB_CFG_SEC_WIN_MASK         0xF0000000u

#define RB_CFG_LOBE_RATIO_REG       2u
#define RB_CFG_LOBE_RATIO_SHIFT     0
#define RB_CFG_LOBE_RATIO_MASK      0x0000FFFFu
#define RB_CFG_PILOT_SLOT0_REG      2u
#define RB_CFG_PILOT_SLOT0_SHIFT    16
#define RB_CFG_PILOT_SLOT0_MASK     0x003F0000u
#define RB_CFG_PILOT_SLOT1_REG      2u
#define RB_CFG_PILOT_SLOT1_SHIFT    24
#define RB_CFG_PILOT_SLOT1_MASK     0x3F000000u

#define RB_CFG_DATA_SLOT0_REG       3u
#define RB_CFG_DATA_SLOT0_SHIFT     0
#define RB_CFG_DATA_SLOT0_MASK      0x0000003Fu
#define RB_CFG_DATA_SLOT1_REG       3u
#define RB_CFG_DATA_SLOT1_SHIFT     8
#define RB_CFG_DATA_SLOT1_MASK      0x00003F00u

/* symbol synchronization settings in CFG3 */
#define RB_CFG_SYM_REG              3u
#define RB_CFG_SYM_MODE_SHIFT       14
#define RB_CFG_SYM_MODE_MASK        0x0000C000u
#define RB_CFG_SYM_LEN0_SHIFT       16
#define RB_CFG_SYM_LEN0_MASK        0x001F0000u
#define RB_CFG_SYM_LOBES            0x00200000u
#define RB_CFG_SYM_OUT              0x00400000u
#define RB_CFG_SYM_SEC_SEARCH       0x00800000u
#define RB_CFG_SYM_LEN1_SHIFT       24
#define RB_CFG_SYM_LEN1_MASK        0x1F000000u
#define RB_CFG_SYM_QUAD             0x20000000u
#define RB_SYM_OFF                  0u
#define RB_SYM_HISTOGRAM            1u
#define RB_SYM_SECONDARY            2u

/* secondary code i (code_sel_t order) in CFG4 + i */
#define RB_CFG_SEC_REG(i)           (4u + (i))
#define RB_CFG_SEC_BASE_SHIFT       0
#define RB_CFG_SEC_BASE_MASK        0x000007FFu
#define RB_CFG_SEC_LEN_SHIFT        16
#define RB_CFG_SEC_LEN_MASK         0x0FFF0000u
/* codes 1 to 3: index taken from code 0 at every move, offset in epochs */
#define RB_CFG_SEC_OFFSET_SHIFT     11
#define RB_CFG_SEC_OFFSET_MASK      0x0000F800u
#define RB_CFG_SEC_FOLLOW           0x80000000u

#define RB_CFG_DLL_TYPE_REG         8u
#define RB_CFG_DLL_TYPE_SHIFT       0
#define RB_CFG_DLL_TYPE_MASK        0x00000001u
#define RB_CFG_DLL_NORM_REG         8u
#define RB_CFG_DLL_NORM_SHIFT       1
#define RB_CFG_DLL_NORM_MASK        0x00000002u
#define RB_CFG_PLL_TYPE_REG         8u
#define RB_CFG_PLL_TYPE_SHIFT       2
#define RB_CFG_PLL_TYPE_MASK        0x00000004u
#define RB_CFG_LOOP_CLOSED_REG      8u
#define RB_CFG_LOOP_CLOSED_SHIFT    3
#define RB_CFG_LOOP_CLOSED_MASK     0x00000008u
#define RB_CFG_CN0_THRESHOLD_REG    8u
#define RB_CFG_CN0_THRESHOLD_SHIFT  8
#define RB_CFG_CN0_THRESHOLD_MASK   0x0000FF00u
#define RB_CFG_LOBE_PHASE_REG       8u
#define RB_CFG_LOBE_PHASE_SHIFT     16
#define RB_CFG_LOBE_PHASE_MASK      0xFFFF0000u

#define RB_CFG_PLL_K1_REG           9u
#define RB_CFG_PLL_K1_SHIFT         0
#define RB_CFG_PLL_K2_REG           9u
#define RB_CFG_PLL_K2_SHIFT         16
#define RB_CFG_PLL_K3_REG           10u
#define RB_CFG_PLL_K3_SHIFT         0
#define RB_CFG_FLL_K1_REG           10u
#define RB_CFG_FLL_K1_SHIFT         16
#define RB_CFG_FLL_K2_REG           11u
#define RB_CFG_FLL_K2_SHIFT         0
#define RB_CFG_DLL_K1_REG           11u
#define RB_CFG_DLL_K1_SHIFT         16
#define RB_CFG_GAIN_LOW_MASK        0x0000FFFFu
#define RB_CFG_GAIN_HIGH_MASK       0xFFFF0000u

#define RB_CFG_CODE_RATE_NOMINAL_REG  12u
#define RB_CFG_CARRIER_TO_CODE_REG    13u
#define RB_CFG_PLI_THRESHOLD_REG      14u
#define RB_CFG_PLI_THRESHOLD_SHIFT    0
#define RB_CFG_PLI_THRESHOLD_MASK     0x0000FFFFu
#define RB_CFG_SDLL_K1_REG            14u
#define RB_CFG_SDLL_K1_SHIFT          16
#define RB_CFG_SC_HALF_PERIOD_REG     15u
#define RB_CFG_SC_HALF_PERIOD_SHIFT   0
#define RB_CFG_SC_HALF_PERIOD_MASK    0x0000FFFFu
#define RB_CFG_DLL_K2_REG             15u
#define RB_CFG_DLL_K2_SHIFT           16

/* global loop registers */
#define RB_LOOP_SETTLE              (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x00u)
#define RB_LOOP_SETTLE_THRESHOLD_MASK 0x0000FFFFu
#define RB_LOOP_SETTLE_DUMPS_SHIFT  16
#define RB_LOOP_FLOCK               (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x04u)
#define RB_LOOP_FLOCK_THRESHOLD_MASK 0x0000FFFFu
#define RB_LOOP_FLOCK_DUMPS_SHIFT   16
#define RB_LOOP_COAST               (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x08u)
#define RB_LOOP_COAST_TIMEOUT_MASK  0x0000FFFFu
#define RB_LOOP_COAST_PLL_GRACE_SHIFT 16
#define RB_LOOP_SIDEPEAK            (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x0Cu)
#define RB_LOOP_SIDEPEAK_LIMIT_MASK 0x0000000Fu
#define RB_LOOP_SIDEPEAK_THRESHOLD_SHIFT 16
#define RB_LOOP_SIDEPEAK_THRESHOLD_MASK  0x7FFF0000u
#define RB_LOOP_AID_LIMIT           (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x10u)
#define RB_LOOP_EVENTS              (RB_UNIT_BASE(RB_UNIT_LOOP) + 0x14u)
#define RB_LOOP_EVENTS_SP_MASK      0x0000FFFFu
#define RB_LOOP_EVENTS_COAST_SHIFT  16

/* per-channel loop registers */
#define RB_CHAN_AID_RATE(c)         (RB_CHAN(c) + 0xC0u)
#define RB_CHAN_AID_CTL(c)          (RB_CHAN(c) + 0xC4u)
#define RB_AID_CTL_VALID            0x00000001u
#define RB_AID_CTL_MONITOR          0x00000002u
#define RB_CHAN_LOOP_STATUS(c)      (RB_CHAN(c) + 0xC8u)
#define RB_LOOP_STATUS_MODE_MASK    0x00000007u
#define RB_LOOP_STATUS_AID_ON       0x00000008u
#define RB_LOOP_STATUS_SP_EVENTS_SHIFT 4
#define RB_LOOP_STATUS_SP_EVENTS_MASK  0x000000F0u
#define RB_LOOP_STATUS_SP_STEPS_SHIFT  8
#define RB_LOOP_STATUS_SP_STEPS_MASK   0x0000FF00u
#define RB_LOOP_STATUS_COUNT_SHIFT  16

/* loop modes (loop_mode_t) */
#define RB_MODE_OPEN                0u
#define RB_MODE_CODE_ONLY           1u
#define RB_MODE_FLL                 2u
#define RB_MODE_PLL                 3u
#define RB_MODE_SUBCARRIER          4u
#define RB_MODE_COAST               5u

/*
 * Fields of the start parameters as the bit position of their least
 * significant bit and their width. Bit b is bit (b % 32) of START(b / 32),
 * and a field may span two registers.
 */
/* START0 to START7 (nco_state_t) */
#define RB_START_CARR_PHASE_LSB     0
#define RB_START_CARR_PHASE_WIDTH   32
#define RB_START_CARR_CYCLES_LSB    32
#define RB_START_CARR_CYCLES_WIDTH  32
#define RB_START_CODE_IDX_LSB       64
#define RB_START_CODE_IDX_WIDTH     14
#define RB_START_CODE_FRAC_LSB      78
#define RB_START_CODE_FRAC_WIDTH    32
#define RB_START_EPOCH_LSB          110
#define RB_START_EPOCH_WIDTH        8
#define RB_START_SEC_IDX_LSB(i)     (118 + 11 * (i))
#define RB_START_SEC_IDX_WIDTH      11

/* START11 to START14 (lfsr_states_t), counted from bit 0 of START11 */
#define RB_START_LFSR_A_LSB(i)      (28 * (i))
#define RB_START_LFSR_B_LSB(i)      (28 * (i) + 14)
#define RB_START_LFSR_WIDTH         14

/* combiner and synchronization unit registers */
#define RB_COMB_SB_CAL              (RB_UNIT_BASE(RB_UNIT_COMB) + 0x000u)
#define RB_COMB_SB_CAL_MASK         0x0000FFFFu
#define RB_SYNC_SEARCH              (RB_UNIT_BASE(RB_UNIT_COMB) + 0x004u)
#define RB_SYNC_SEARCH_SIGNED_MASK  0x000000FFu
#define RB_SYNC_SEARCH_MAGNITUDE_SHIFT 8
#define RB_SYNC_SEARCH_MAGNITUDE_MASK  0x0000FF00u
#define RB_SYNC_SEARCH_RESET        0x00005040u
#define RB_COMB_CN0                 (RB_UNIT_BASE(RB_UNIT_COMB) + 0x008u)
#define RB_COMB_CN0_AVG_MASK        0x0000000Fu
#define RB_COMB_CN0_HYST_SHIFT      8
#define RB_COMB_CN0_HYST_MASK       0x0000FF00u
#define RB_COMB_CN0_RESET           0x00000004u

/* memory windows */
#define RB_CODE_RAM_WINDOW      0x20000u
#define RB_CODE_RAM_WORD(k)     (RB_CODE_RAM_WINDOW + 4u * (k))
#define RB_SECONDARY(c)         (0x40000u + 0x100u * (c))
#define RB_CODE_SLOT(s)         (0x48000u + 0x20u * (s))
#define RB_STAGE_WORDS          8u

/* code slot fields: first bit and width in the 256-bit slot word, whose
   bit b is bit (b & 31) of window register b >> 5 */
#define RB_SLOT_SOURCE_LSB        140u
#define RB_SLOT_SOURCE_WIDTH      1u
#define RB_SLOT_RAM_BASE_LSB      120u
#define RB_SLOT_RAM_BASE_WIDTH    20u
#define RB_SLOT_LENGTH_LSB        106u
#define RB_SLOT_LENGTH_WIDTH      14u
#define RB_SLOT_LFSR_LEN_A_LSB    102u
#define RB_SLOT_LFSR_LEN_A_WIDTH  4u
#define RB_SLOT_LFSR_LEN_B_LSB    98u
#define RB_SLOT_LFSR_LEN_B_WIDTH  4u
#define RB_SLOT_TAPS_A_LSB        84u
#define RB_SLOT_TAPS_A_WIDTH      14u
#define RB_SLOT_TAPS_B_LSB        70u
#define RB_SLOT_TAPS_B_WIDTH      14u
#define RB_SLOT_INIT_A_LSB        56u
#define RB_SLOT_INIT_A_WIDTH      14u
#define RB_SLOT_INIT_B_LSB        42u
#define RB_SLOT_INIT_B_WIDTH      14u
#define RB_SLOT_OUT_A_LSB         28u
#define RB_SLOT_OUT_A_WIDTH       14u
#define RB_SLOT_OUT_B_LSB         14u
#define RB_SLOT_OUT_B_WIDTH       14u
#define RB_SLOT_SHORT_LEN_A_LSB   0u
#define RB_SLOT_SHORT_LEN_A_WIDTH 14u
#define RB_SLOT_SOURCE_RAM        0u
#define RB_SLOT_SOURCE_LFSR       1u

/* decoder registers, in the unit range RB_UNIT_BASE(RB_UNIT_DEC) */
#define RB_DEC_REG(w)               (RB_UNIT_BASE(RB_UNIT_DEC) + 4u * (w))
#define RB_DEC_INFO                 RB_DEC_REG(0x000u)
#define RB_DEC_INFO_STREAMS_MASK    0x000000FFu
#define RB_DEC_INFO_MEM_WORDS_SHIFT 8
#define RB_DEC_INFO_MEM_WORDS_MASK  0x000FFF00u
#define RB_DEC_INFO_JOBS_SHIFT      20
#define RB_DEC_INFO_JOBS_MASK       0x0FF00000u
#define RB_DEC_ERROR                RB_DEC_REG(0x001u)
#define RB_DEC_ERROR_CODE_MASK      0x0000000Fu
#define RB_DEC_ERROR_STREAM_SHIFT   8
#define RB_DEC_ERROR_STREAM_MASK    0x00007F00u
#define RB_DEC_FRAMES               RB_DEC_REG(0x002u)
#define RB_DEC_DROPS                RB_DEC_REG(0x003u)
#define RB_DEC_FLUSHED              RB_DEC_REG(0x004u)
#define RB_DEC_LOST                 RB_DEC_REG(0x005u)
#define RB_DEC_FAILS                RB_DEC_REG(0x006u)
#define RB_DEC_SLIPS                RB_DEC_REG(0x007u)

/* refused stream commits, DEC_ERROR code */
#define RB_DEC_ERR_REGION           1u
#define RB_DEC_ERR_FORMAT           2u
#define RB_DEC_ERR_POLARITY         3u

/* format f (0 to 7), word i */
#define RB_DEC_FORMAT(f, i)         RB_DEC_REG(0x040u + 16u * (f) + (i))
#define RB_DEC_FMT_ALIGN_MASK       0x00000003u
#define RB_DEC_FMT_ALIGN_NONE       0u
#define RB_DEC_FMT_ALIGN_PATTERN    1u
#define RB_DEC_FMT_ALIGN_SECONDARY  2u
#define RB_DEC_FMT_CONTINUOUS       0x00000004u
#define RB_DEC_FMT_FRAME_LEN_SHIFT  4
#define RB_DEC_FMT_FRAME_LEN_MASK   0x0000FFF0u
#define RB_DEC_FMT_PATTERN_LEN_SHIFT 16
#define RB_DEC_FMT_PATTERN_LEN_MASK  0x001F0000u
#define RB_DEC_FMT_SECTIONS_SHIFT   24
#define RB_DEC_FMT_SECTIONS_MASK    0x03000000u
#define RB_DEC_FMT_MISS_LIMIT_SHIFT 28
#define RB_DEC_FMT_MISS_LIMIT_MASK  0xF0000000u
#define RB_DEC_FMT_PATTERN_MASK     0x00FFFFFFu
#define RB_DEC_FMT_SEC_START_MASK   0x000007FFu
#define RB_DEC_FMT_SLIP_COST_SHIFT  16
#define RB_DEC_FMT_SLIP_COST_MASK   0x0FFF0000u
#define RB_DEC_FMT_SLIP_WINDOWS_SHIFT 28
#define RB_DEC_FMT_SLIP_WINDOWS_MASK  0xF0000000u

/* section j of a format: words 4 + 4j to 7 + 4j */
#define RB_DEC_FMT_SECTION_WORD(j)  (4u + 4u * (j))
#define RB_DEC_SEC_KIND_MASK        0x00000003u
#define RB_DEC_SEC_KIND_UNCODED     0u
#define RB_DEC_SEC_KIND_INTERLEAVER 1u
#define RB_DEC_SEC_KIND_CONTINUOUS  2u
#define RB_DEC_SEC_BY_COLUMNS       0x00000004u
#define RB_DEC_SEC_TWO              0x00000008u
#define RB_DEC_SEC_MASK_SPLIT       0x00000010u
#define RB_DEC_SEC_CODE0_SHIFT      5
#define RB_DEC_SEC_CODE0_MASK       0x000000E0u
#define RB_DEC_SEC_CODE1_SHIFT      8
#define RB_DEC_SEC_CODE1_MASK       0x00000700u
#define RB_DEC_SEC_LENGTH_SHIFT     12
#define RB_DEC_SEC_LENGTH_MASK      0x00FFF000u
#define RB_DEC_SEC_ROWS_MASK        0x00000FFFu
#define RB_DEC_SEC_COLUMNS_SHIFT    16
#define RB_DEC_SEC_COLUMNS_MASK     0x0FFF0000u

/* code slot d (0 to 7), word i (0 to 2) */
#define RB_DEC_CODE(d, i)           RB_DEC_REG(0x0C0u + 4u * (d) + (i))
#define RB_DEC_CODE_TYPE_MASK       0x00000003u
#define RB_DEC_CODE_TYPE_NONE       0u
#define RB_DEC_CODE_TYPE_CONV       1u
#define RB_DEC_CODE_TYPE_LDPC       2u
#define RB_DEC_CODE_TYPE_GF64       3u
#define RB_DEC_CODE_G0_SHIFT        2
#define RB_DEC_CODE_G0_MASK         0x000001FCu
#define RB_DEC_CODE_G1_SHIFT        9
#define RB_DEC_CODE_G1_MASK         0x0000FE00u
#define RB_DEC_CODE_INV0            0x00010000u
#define RB_DEC_CODE_INV1            0x00020000u
#define RB_DEC_CODE_COLUMNS_MASK    0x000007FFu
#define RB_DEC_CODE_ROWS_SHIFT      16
#define RB_DEC_CODE_ROWS_MASK       0x03FF0000u
#define RB_DEC_CODE_BASE_MASK       0x00001FFFu
#define RB_DEC_CODE_ITER_LIMIT_SHIFT 16
#define RB_DEC_CODE_ITER_LIMIT_MASK  0x001F0000u

/* stream s: channel c for lobe 0, CHANNELS + c - L1_CHANNELS for lobe 1 */
#define RB_DEC_STREAM_CFG(s)        RB_DEC_REG(0x100u + 4u * (s))
#define RB_DEC_STREAM_ENABLE        0x00000001u
#define RB_DEC_STREAM_FORMAT_SHIFT  1
#define RB_DEC_STREAM_FORMAT_MASK   0x0000000Eu
#define RB_DEC_STREAM_REGION(s)     RB_DEC_REG(0x101u + 4u * (s))
#define RB_DEC_REGION_BASE_MASK     0x000007FFu
#define RB_DEC_REGION_SIZE_SHIFT    16
#define RB_DEC_REGION_SIZE_MASK     0x0FFF0000u
#define RB_DEC_STREAM_STATUS(s)     RB_DEC_REG(0x102u + 4u * (s))
#define RB_DEC_STATUS_ALIGNED       0x00000001u
#define RB_DEC_STATUS_INVERTED      0x00000002u
#define RB_DEC_STATUS_CONFIRMING    0x00000004u
#define RB_DEC_STATUS_MISSES_SHIFT  4
#define RB_DEC_STATUS_MISSES_MASK   0x000000F0u
#define RB_DEC_STATUS_FRAME_SHIFT   16
#define RB_DEC_STATUS_FRAME_MASK    0xFFFF0000u

/* decoder code memory window, entry e (0 to 8191) */
#define RB_DEC_CODE_MEM_WINDOW      0x50000u
#define RB_DEC_CODE_MEM(e)          (RB_DEC_CODE_MEM_WINDOW + 4u * (e))
#define RB_DEC_CODE_MEM_ENTRIES     8192u
#define RB_DEC_ENTRY_COLUMN_MASK    0x000007FFu
#define RB_DEC_ENTRY_LAST           0x00000800u
#define RB_DEC_ENTRY_COEF_SHIFT     12
#define RB_DEC_ENTRY_COEF_MASK      0x0003F000u

#endif
