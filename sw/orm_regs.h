/* =============================================================================
 * orm_regs.h : Ormoc-MLSE register offsets, fields and reset values
 * =============================================================================
 */

#ifndef ORM_REGS_H
#define ORM_REGS_H

/* =============================================================================
 * Register offsets, bytes from the block base
 * =============================================================================
 */

#define ORM_ID                0x000u
#define ORM_BUILD             0x004u
#define ORM_CTRL              0x008u
#define ORM_COMMIT            0x00Cu
#define ORM_STATUS            0x010u
#define ORM_IRQ_STATUS        0x014u
#define ORM_IRQ_MASK          0x018u
#define ORM_POWER             0x020u
#define ORM_IN_CFG            0x040u
#define ORM_LOS_THR           0x044u
#define ORM_BLANK_THR         0x048u
#define ORM_FRM_CFG           0x04Cu
#define ORM_PRBS_TAPS         0x050u
#define ORM_PRBS_SEED_X       0x054u
#define ORM_PRBS_SEED_Y       0x058u
#define ORM_CFO_CFG           0x05Cu
#define ORM_LMS_CFG           0x060u
#define ORM_MSE_THR           0x064u
#define ORM_TRAIN_CFG         0x068u
#define ORM_TRAIN_H01         0x06Cu
#define ORM_TRAIN_H2          0x070u
#define ORM_CPR_CFG           0x074u
#define ORM_CPR_WEIGHT0       0x078u
#define ORM_CPR_WEIGHT1       0x07Cu
#define ORM_CPR_THR           0x080u
#define ORM_TGT_CFG           0x084u
#define ORM_TGT_H01(d)        (0x088u + 8u * (unsigned)(d))
#define ORM_TGT_H2(d)         (0x08Cu + 8u * (unsigned)(d))
#define ORM_LLR_CFG           0x0A8u
#define ORM_CNT_RELOCK        0x100u
#define ORM_CNT_LOF           0x104u
#define ORM_CNT_MISSED        0x108u
#define ORM_CNT_DROP          0x10Cu
#define ORM_CNT_LOS           0x110u
#define ORM_CNT_BLANK         0x114u
#define ORM_CNT_RETRAIN       0x118u
#define ORM_CNT_ACQ_FAIL      0x11Cu
#define ORM_CNT_SLIP          0x120u
#define ORM_CNT_ENG_DROP      0x124u
#define ORM_CNT_PILOT_FAIL    0x128u

/* Real dimensions of the TGT_H01 and TGT_H2 registers */
#define ORM_DIM_XI            0u
#define ORM_DIM_XQ            1u
#define ORM_DIM_YI            2u
#define ORM_DIM_YQ            3u
#define ORM_NUM_DIM           4u

/* =============================================================================
 * Field shifts and masks, masks in register position
 * =============================================================================
 */

#define ORM_FIELD(value, name)   (((unsigned)(value) << name##_SHIFT) & name##_MASK)
#define ORM_GET(reg, name)       (((unsigned)(reg) & name##_MASK) >> name##_SHIFT)

#define ORM_ID_VALUE                      0x4F524D01u

#define ORM_BUILD_SYM_PER_CLK_SHIFT       0
#define ORM_BUILD_SYM_PER_CLK_MASK        0x000000FFu
#define ORM_BUILD_ENGINES_PER_DIM_SHIFT   8
#define ORM_BUILD_ENGINES_PER_DIM_MASK    0x0000FF00u

#define ORM_CTRL_ENABLE_SHIFT             0
#define ORM_CTRL_ENABLE_MASK              0x00000001u
#define ORM_CTRL_RETRAIN_SHIFT            1
#define ORM_CTRL_RETRAIN_MASK             0x00000002u
#define ORM_CTRL_CLEAR_SHIFT              2
#define ORM_CTRL_CLEAR_MASK               0x00000004u

#define ORM_COMMIT_REQUEST_SHIFT          0
#define ORM_COMMIT_REQUEST_MASK           0x00000001u
#define ORM_COMMIT_EPOCH_SHIFT            4
#define ORM_COMMIT_EPOCH_MASK             0x00000030u

#define ORM_STATUS_SYNC_SHIFT             0
#define ORM_STATUS_SYNC_MASK              0x00000003u
#define ORM_STATUS_LOS_SHIFT              2
#define ORM_STATUS_LOS_MASK               0x00000004u
#define ORM_STATUS_BLANK_SHIFT            3
#define ORM_STATUS_BLANK_MASK             0x00000008u
#define ORM_STATUS_ACQUIRED_SHIFT         4
#define ORM_STATUS_ACQUIRED_MASK          0x00000010u
#define ORM_STATUS_RETRAIN_SHIFT          5
#define ORM_STATUS_RETRAIN_MASK           0x00000020u

#define ORM_SYNC_HUNT                     0u
#define ORM_SYNC_VERIFY                   1u
#define ORM_SYNC_LOCK                     2u
#define ORM_SYNC_FLYWHEEL                 3u

/* IRQ_STATUS (write 1 to clear) and IRQ_MASK */
#define ORM_IRQ_LOF                       0x00000001u
#define ORM_IRQ_LOCK                      0x00000002u
#define ORM_IRQ_LOS                       0x00000004u
#define ORM_IRQ_BLANK                     0x00000008u
#define ORM_IRQ_DROP                      0x00000010u
#define ORM_IRQ_RETRAIN                   0x00000020u
#define ORM_IRQ_SLIP                      0x00000040u
#define ORM_IRQ_ENG_DROP                  0x00000080u
#define ORM_IRQ_COMMIT                    0x00000100u
#define ORM_IRQ_ACQ_FAIL                  0x00000200u
#define ORM_IRQ_ALL                       0x000003FFu

#define ORM_POWER_X_SHIFT                 0
#define ORM_POWER_X_MASK                  0x0000FFFFu
#define ORM_POWER_Y_SHIFT                 16
#define ORM_POWER_Y_MASK                  0xFFFF0000u

#define ORM_IN_CFG_PWR_WINDOW_LOG2_SHIFT  0
#define ORM_IN_CFG_PWR_WINDOW_LOG2_MASK   0x0000000Fu
#define ORM_IN_CFG_BLANK_RUN_SHIFT        8
#define ORM_IN_CFG_BLANK_RUN_MASK         0x0000FF00u

#define ORM_LOS_THR_THR_SHIFT             0
#define ORM_LOS_THR_THR_MASK              0x0000FFFFu
#define ORM_LOS_THR_HYST_SHIFT            16
#define ORM_LOS_THR_HYST_MASK             0xFFFF0000u

#define ORM_BLANK_THR_THR_SHIFT           0
#define ORM_BLANK_THR_THR_MASK            0x0000FFFFu

#define ORM_FRM_CFG_CORR_THR_SHIFT        0
#define ORM_FRM_CFG_CORR_THR_MASK         0x000000FFu
#define ORM_FRM_CFG_PRBS_LEN_SHIFT        8
#define ORM_FRM_CFG_PRBS_LEN_MASK         0x00001F00u
#define ORM_FRM_CFG_LOF_PILOT_RUN_SHIFT   16
#define ORM_FRM_CFG_LOF_PILOT_RUN_MASK    0x00FF0000u

#define ORM_PRBS_SHIFT                    0
#define ORM_PRBS_MASK                     0x7FFFFFFFu

#define ORM_CFO_CFG_KP_SHIFT              0
#define ORM_CFO_CFG_KP_MASK               0x000000FFu
#define ORM_CFO_CFG_KI_SHIFT              8
#define ORM_CFO_CFG_KI_MASK               0x0000FF00u

#define ORM_LMS_CFG_MU_ACQ_LOG2_SHIFT     0
#define ORM_LMS_CFG_MU_ACQ_LOG2_MASK      0x0000000Fu
#define ORM_LMS_CFG_MU_TRK_LOG2_SHIFT     4
#define ORM_LMS_CFG_MU_TRK_LOG2_MASK      0x000000F0u
#define ORM_LMS_CFG_LEAK_LOG2_SHIFT       8
#define ORM_LMS_CFG_LEAK_LOG2_MASK        0x00000F00u
#define ORM_LMS_CFG_ACQ_MAX_PASS_SHIFT    12
#define ORM_LMS_CFG_ACQ_MAX_PASS_MASK     0x0000F000u
#define ORM_LMS_CFG_DIV_RUN_SHIFT         16
#define ORM_LMS_CFG_DIV_RUN_MASK          0x00FF0000u

#define ORM_MSE_THR_ACQ_SHIFT             0
#define ORM_MSE_THR_ACQ_MASK              0x0000FFFFu
#define ORM_MSE_THR_DIV_SHIFT             16
#define ORM_MSE_THR_DIV_MASK              0xFFFF0000u

#define ORM_TRAIN_CFG_THREE_TAP_SHIFT     0
#define ORM_TRAIN_CFG_THREE_TAP_MASK      0x00000001u

/* TRAIN_H01, TRAIN_H2, TGT_H01 and TGT_H2: signed taps, 7 fraction bits */
#define ORM_H0_SHIFT                      0
#define ORM_H0_MASK                       0x000003FFu
#define ORM_H1_SHIFT                      16
#define ORM_H1_MASK                       0x03FF0000u
#define ORM_H2_SHIFT                      0
#define ORM_H2_MASK                       0x000003FFu
#define ORM_TGT_H2_NVAR_SHIFT             16
#define ORM_TGT_H2_NVAR_MASK              0xFFFF0000u

#define ORM_CPR_CFG_SPAN_SHIFT            0
#define ORM_CPR_CFG_SPAN_MASK             0x00000007u
#define ORM_CPR_CFG_OUTLIER_THR_SHIFT     16
#define ORM_CPR_CFG_OUTLIER_THR_MASK      0x3FFF0000u

/* CPR_WEIGHT0 holds weights 0 to 3, a byte each, CPR_WEIGHT1 weight 4 */
#define ORM_CPR_WEIGHT_SHIFT(n)           (8 * ((n) & 3))
#define ORM_CPR_WEIGHT_MASK(n)            (0xFFu << ORM_CPR_WEIGHT_SHIFT(n))

#define ORM_CPR_THR_ENERGY_SHIFT          0
#define ORM_CPR_THR_ENERGY_MASK           0x0000FFFFu
#define ORM_CPR_THR_PILOT_ERR_SHIFT       16
#define ORM_CPR_THR_PILOT_ERR_MASK        0xFFFF0000u

#define ORM_TGT_CFG_LS_MODE_SHIFT         0
#define ORM_TGT_CFG_LS_MODE_MASK          0x00000001u
#define ORM_TGT_CFG_THREE_TAP_SHIFT       1
#define ORM_TGT_CFG_THREE_TAP_MASK        0x00000002u
#define ORM_TGT_CFG_BM_GAIN_SHIFT         8
#define ORM_TGT_CFG_BM_GAIN_MASK          0x0000FF00u

#define ORM_LLR_CFG_SCALE_SHIFT           0
#define ORM_LLR_CFG_SCALE_MASK            0x000000FFu

/* =============================================================================
 * Reset values of whole registers
 * =============================================================================
 */

#define ORM_CTRL_RESET                    0x00000001u
#define ORM_COMMIT_RESET                  0x00000000u
#define ORM_IRQ_STATUS_RESET              0x00000000u
#define ORM_IRQ_MASK_RESET                0x00000000u
#define ORM_IN_CFG_RESET                  0x00001006u
#define ORM_LOS_THR_RESET                 0x01000100u
#define ORM_BLANK_THR_RESET               0x00000080u
#define ORM_FRM_CFG_RESET                 0x00100F40u
#define ORM_PRBS_TAPS_RESET               0x00006000u
#define ORM_PRBS_SEED_X_RESET             0x00002A5Bu
#define ORM_PRBS_SEED_Y_RESET             0x00001C3Du
#define ORM_CFO_CFG_RESET                 0x00000210u
#define ORM_LMS_CFG_RESET                 0x00108CCAu
#define ORM_MSE_THR_RESET                 0x08000200u
#define ORM_TRAIN_CFG_RESET               0x00000001u
#define ORM_TRAIN_H01_RESET               0x00400080u
#define ORM_TRAIN_H2_RESET                0x00000020u
#define ORM_CPR_CFG_RESET                 0x10000004u
#define ORM_CPR_WEIGHT0_RESET             0x10101010u
#define ORM_CPR_WEIGHT1_RESET             0x00000010u
#define ORM_CPR_THR_RESET                 0x04000100u
#define ORM_TGT_CFG_RESET                 0x00001002u
#define ORM_TGT_H01_RESET                 0x00400080u
#define ORM_TGT_H2_RESET                  0x04000020u
#define ORM_LLR_CFG_RESET                 0x00000040u

#endif /* ORM_REGS_H */
