#ifndef MSN_FEC_REGS_H
#define MSN_FEC_REGS_H

/* Register addresses (byte offsets) */
#define MSN_REG_ID               0x000u
#define MSN_REG_CTRL             0x004u
#define MSN_REG_STATUS           0x008u
#define MSN_REG_IRQ_STATUS       0x00Cu
#define MSN_REG_IRQ_ENABLE       0x010u
#define MSN_REG_BUILD_ID         0x018u
#define MSN_REG_TX_CFG           0x020u
#define MSN_REG_TX_OH_USER       0x024u
#define MSN_REG_TX_COMMIT        0x028u
#define MSN_REG_TX_ACTIVE        0x02Cu
#define MSN_REG_RX_CFG           0x030u
#define MSN_REG_RX_PASSES        0x034u
#define MSN_REG_RX_COMMIT        0x038u
#define MSN_REG_RX_ACTIVE        0x03Cu
#define MSN_REG_RX_PASSES_ACTIVE 0x040u
#define MSN_REG_RX_OH_USER       0x044u
#define MSN_REG_RX_OH_STATUS     0x048u
#define MSN_REG_LATENCY          0x050u
#define MSN_REG_CNT_SNAPSHOT     0x060u
#define MSN_REG_CNT_LO(i)        (0x100u + 8u * (unsigned)(i))
#define MSN_REG_CNT_HI(i)        (0x104u + 8u * (unsigned)(i))

/* ID */
#define MSN_ID_HD 0x4D530001u
#define MSN_ID_SD 0x4D530002u

/* BUILD_ID */
#define MSN_BUILD_ID_BUILD_SHIFT   0u
#define MSN_BUILD_ID_BUILD_MASK    0x000000FFu
#define MSN_BUILD_ID_ENGINES_SHIFT 8u
#define MSN_BUILD_ID_ENGINES_MASK  0x0000FF00u
#define MSN_BUILD_ID_MINOR_SHIFT   16u
#define MSN_BUILD_ID_MINOR_MASK    0x00FF0000u
#define MSN_BUILD_ID_MAJOR_SHIFT   24u
#define MSN_BUILD_ID_MAJOR_MASK    0xFF000000u
#define MSN_BUILD_ID_RESET_HD      0x01004000u /* at 64 engines */
#define MSN_BUILD_ID_RESET_SD      0x01001001u

/* BUILD_ID.BUILD values */
#define MSN_BUILD_HD 0u
#define MSN_BUILD_SD 1u

/* CTRL */
#define MSN_CTRL_TX_SRST_SHIFT 0u
#define MSN_CTRL_TX_SRST_MASK  0x00000001u
#define MSN_CTRL_RX_SRST_SHIFT 1u
#define MSN_CTRL_RX_SRST_MASK  0x00000002u

/* STATUS */
#define MSN_STATUS_RX_STATE_SHIFT          0u
#define MSN_STATUS_RX_STATE_MASK           0x00000003u
#define MSN_STATUS_RX_ROTATION_SHIFT       2u
#define MSN_STATUS_RX_ROTATION_MASK        0x0000000Cu
#define MSN_STATUS_TX_COMMIT_PENDING_SHIFT 4u
#define MSN_STATUS_TX_COMMIT_PENDING_MASK  0x00000010u
#define MSN_STATUS_RX_COMMIT_PENDING_SHIFT 5u
#define MSN_STATUS_RX_COMMIT_PENDING_MASK  0x00000020u
#define MSN_STATUS_TX_DRAIN_SHIFT          6u
#define MSN_STATUS_TX_DRAIN_MASK           0x00000040u
#define MSN_STATUS_RX_CFG_WAIT_SHIFT       7u
#define MSN_STATUS_RX_CFG_WAIT_MASK        0x00000080u
#define MSN_STATUS_RX_MODE_SHIFT           8u
#define MSN_STATUS_RX_MODE_MASK            0x00003F00u
#define MSN_STATUS_RX_MODE_VALID_SHIFT     14u
#define MSN_STATUS_RX_MODE_VALID_MASK      0x00004000u
#define MSN_STATUS_PRBS_LOCK_SHIFT         15u
#define MSN_STATUS_PRBS_LOCK_MASK          0x00008000u
#define MSN_STATUS_TX_MODE_SHIFT           16u
#define MSN_STATUS_TX_MODE_MASK            0x003F0000u

/* STATUS.RX_STATE values */
#define MSN_RX_STATE_HUNT    0u
#define MSN_RX_STATE_PRESYNC 1u
#define MSN_RX_STATE_SYNC    2u

/* STATUS.RX_ROTATION values */
#define MSN_RX_ROTATION_0   0u
#define MSN_RX_ROTATION_90  1u
#define MSN_RX_ROTATION_180 2u
#define MSN_RX_ROTATION_270 3u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define MSN_IRQ_TX_CFG_APPLIED  0x00000001u
#define MSN_IRQ_TX_CFG_REJECTED 0x00000002u
#define MSN_IRQ_RX_CFG_APPLIED  0x00000004u
#define MSN_IRQ_RX_CFG_REJECTED 0x00000008u
#define MSN_IRQ_SYNC            0x00000010u
#define MSN_IRQ_LOF             0x00000020u
#define MSN_IRQ_LOM             0x00000040u
#define MSN_IRQ_HDR_ERROR       0x00000080u
#define MSN_IRQ_UNCORRECTABLE   0x00000100u
#define MSN_IRQ_TX_UNDERRUN     0x00000200u
#define MSN_IRQ_SD_OVERRUN      0x00000400u
#define MSN_IRQ_PRBS_ERROR      0x00000800u
#define MSN_IRQ_RX_MODE_CHANGE  0x00001000u
#define MSN_IRQ_PRBS_LOSS       0x00002000u
#define MSN_IRQ_ALL             0x00003FFFu

/* Mode encoding (TX_CFG.MODE, STATUS.RX_MODE, STATUS.TX_MODE) */
#define MSN_MODE_CODE_MASK   0x01u
#define MSN_MODE_CODE_HD     0x00u
#define MSN_MODE_CODE_SD     0x01u
#define MSN_MODE_M_SEL_SHIFT 1u
#define MSN_MODE_M_SEL_MASK  0x0Eu
#define MSN_MODE_T_SEL_SHIFT 4u
#define MSN_MODE_T_SEL_MASK  0x30u
#define MSN_M_SEL_256        0u
#define MSN_M_SEL_320        1u
#define MSN_M_SEL_384        2u
#define MSN_M_SEL_448        3u
#define MSN_M_SEL_512        4u
#define MSN_T_SEL_2          0u
#define MSN_T_SEL_3          1u
#define MSN_T_SEL_4          2u
#define MSN_MODE_HD(m_sel, t_sel) \
  ((((unsigned)(m_sel) << MSN_MODE_M_SEL_SHIFT) & MSN_MODE_M_SEL_MASK) | \
   (((unsigned)(t_sel) << MSN_MODE_T_SEL_SHIFT) & MSN_MODE_T_SEL_MASK))
#define MSN_MODE_SD          0x01u

/* TX_CFG and TX_ACTIVE */
#define MSN_TX_CFG_MODE_SHIFT    0u
#define MSN_TX_CFG_MODE_MASK     0x0000003Fu
#define MSN_TX_CFG_PRBS_EN_SHIFT 8u
#define MSN_TX_CFG_PRBS_EN_MASK  0x00000100u
#define MSN_TX_CFG_RESET_HD      0x00000008u
#define MSN_TX_CFG_RESET_SD      0x00000001u

/* TX_COMMIT and RX_COMMIT */
#define MSN_COMMIT_SHIFT 0u
#define MSN_COMMIT_MASK  0x00000001u

/* RX_CFG and RX_ACTIVE */
#define MSN_RX_CFG_WINDOW_SHIFT      0u
#define MSN_RX_CFG_WINDOW_MASK       0x0000000Fu
#define MSN_RX_CFG_PRBS_CHK_EN_SHIFT 8u
#define MSN_RX_CFG_PRBS_CHK_EN_MASK  0x00000100u
#define MSN_RX_CFG_TOL_SHIFT         12u
#define MSN_RX_CFG_TOL_MASK          0x0000F000u
#define MSN_RX_CFG_RESET             0x00006007u

/* RX_PASSES and RX_PASSES_ACTIVE, one field per m select */
#define MSN_RX_PASSES_SHIFT(m_sel) (4u * (unsigned)(m_sel))
#define MSN_RX_PASSES_MASK(m_sel)  (0xFu << MSN_RX_PASSES_SHIFT(m_sel))
#define MSN_RX_PASSES_RESET        0x00043322u

/* RX_OH_STATUS */
#define MSN_RX_OH_STATUS_COUNT_SHIFT                0u
#define MSN_RX_OH_STATUS_COUNT_MASK                 0x000000FFu
#define MSN_RX_OH_STATUS_REMOTE_DEFECT_SHIFT        8u
#define MSN_RX_OH_STATUS_REMOTE_DEFECT_MASK         0x00000100u
#define MSN_RX_OH_STATUS_REMOTE_UNCORRECTABLE_SHIFT 9u
#define MSN_RX_OH_STATUS_REMOTE_UNCORRECTABLE_MASK  0x00000200u
#define MSN_RX_OH_STATUS_REMOTE_MODE_SHIFT          10u
#define MSN_RX_OH_STATUS_REMOTE_MODE_MASK           0x0000FC00u

/* LATENCY */
#define MSN_LATENCY_SHIFT 0u
#define MSN_LATENCY_MASK  0x0000FFFFu

/* CNT_SNAPSHOT */
#define MSN_CNT_SNAPSHOT_TAKE 0x00000001u

/* Counter indices for MSN_REG_CNT_LO and MSN_REG_CNT_HI */
#define MSN_CNT_CORR_ONES   0u
#define MSN_CNT_CORR_ZEROS  1u
#define MSN_CNT_UNCORR      2u
#define MSN_CNT_LOF         3u
#define MSN_CNT_LOF_FRAMES  4u
#define MSN_CNT_LOM         5u
#define MSN_CNT_HDR_ERR     6u
#define MSN_CNT_PRBS_ERR    7u
#define MSN_CNT_BIP_ERR     8u
#define MSN_CNT_TX_UNDERRUN 9u
#define MSN_CNT_SD_OVERRUN  10u
#define MSN_CNT_TX_FRAMES   11u
#define MSN_CNT_RX_FRAMES   12u
#define MSN_CNT_DECODE_DROP 13u
#define MSN_CNT_TX_WORDS    14u
#define MSN_CNT_RX_WORDS    15u
#define MSN_CNT_NUM         16u

#endif
