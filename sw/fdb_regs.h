/* ============================================================================
 * fdb_regs.h : Farandole-DIBR register offsets and fields
 * ============================================================================
 */

#ifndef FDB_REGS_H
#define FDB_REGS_H

/* ============================================================================
 * Control and status registers, byte offsets
 * ============================================================================
 */
#define FDB_ID                    0x000u
#define FDB_BUILD                 0x004u
#define FDB_CTRL                  0x008u
#define FDB_STATUS                0x00Cu
#define FDB_IRQ_STATUS            0x010u
#define FDB_IRQ_ENABLE            0x014u
#define FDB_ERR_FLAGS             0x018u
#define FDB_JOB_SEQ               0x01Cu
#define FDB_CNT_BAND              0x020u
#define FDB_CNT_WIN               0x024u
#define FDB_CNT_RD_ERR            0x028u
#define FDB_CNT_WR_ERR            0x02Cu
#define FDB_CNT_REFUSED           0x030u
#define FDB_CNT_FRAMES            0x034u
#define FDB_CNT_MESH              0x038u
#define FDB_MESH_STATUS           0x03Cu
#define FDB_DONE_INFO             0x040u
#define FDB_EYE_ROWS(e)           (0x048u + 0x4u * (e))
#define FDB_ISP(r)                (0x050u + 0x4u * (r))
#define FDB_BUILD_MESH            0x058u
#define FDB_BUILD_STRIP           0x05Cu
#define FDB_CNT_HIST_DROP         0x060u
#define FDB_CNT_HIST_RD_ERR       0x064u
#define FDB_HIST_STATUS           0x068u

#define FDB_ID_VALUE              0x46444230u

/* BUILD */
#define FDB_BUILD_MAX_WIDTH_SHIFT 0
#define FDB_BUILD_MAX_WIDTH_MASK  0x0000FFFFu
#define FDB_BUILD_BAND_SHIFT      16
#define FDB_BUILD_BAND_MASK       0x00FF0000u
#define FDB_BUILD_DEPTH_SHIFT     24
#define FDB_BUILD_DEPTH_MASK      0x0F000000u

/* BUILD_MESH */
#define FDB_BUILD_MESH_ROWS_SHIFT 0
#define FDB_BUILD_MESH_ROWS_MASK  0x000000FFu

/* BUILD_STRIP */
#define FDB_BUILD_STRIP_MIN_SHIFT     0
#define FDB_BUILD_STRIP_MIN_MASK      0x0000FFFFu
#define FDB_BUILD_STRIP_PIX_MIN_SHIFT 16
#define FDB_BUILD_STRIP_PIX_MIN_MASK  0xFFFF0000u

/* CTRL, write only */
#define FDB_CTRL_PUSH             (1u << 0)
#define FDB_CTRL_CLR_CNT          (1u << 1)
#define FDB_CTRL_DONE_POP         (1u << 2)

/* STATUS */
#define FDB_STATUS_LEVEL_SHIFT    0
#define FDB_STATUS_LEVEL_MASK     0x00000007u
#define FDB_STATUS_FULL           (1u << 3)
#define FDB_STATUS_IDLE           (1u << 4)
#define FDB_STATUS_BANK0_VALID    (1u << 5)
#define FDB_STATUS_BANK1_VALID    (1u << 6)
#define FDB_STATUS_DONE_PENDING   (1u << 7)

/* IRQ_STATUS and IRQ_ENABLE */
#define FDB_IRQ_FRAME_DONE        (1u << 0)
#define FDB_IRQ_QUEUE_SPACE       (1u << 1)
#define FDB_IRQ_ERROR             (1u << 2)
#define FDB_IRQ_POSE              (1u << 3)
#define FDB_IRQ_HIST_BAND         (1u << 4)
#define FDB_IRQ_ALL               0x0000001Fu

/* ERR_FLAGS */
#define FDB_ERR_RD                (1u << 0)
#define FDB_ERR_WR                (1u << 1)
#define FDB_ERR_PUSH_FULL         (1u << 2)
#define FDB_ERR_PUSH_BAD          (1u << 3)
#define FDB_ERR_ISP_SHORT         (1u << 4)
#define FDB_ERR_POSE              (1u << 5)
#define FDB_ERR_BAND_DROP         (1u << 6)
#define FDB_ERR_WIN_DROP          (1u << 7)
#define FDB_ERR_MESH              (1u << 8)
#define FDB_ERR_HIST_BAND         (1u << 9)
#define FDB_ERR_HIST_DROP         (1u << 10)
#define FDB_ERR_HIST_RD           (1u << 11)
#define FDB_ERR_ALL               0x00000FFFu

/* JOB_SEQ */
#define FDB_JOB_SEQ_MASK          0x0000FFFFu

/* DONE_INFO */
#define FDB_DONE_SEQ_SHIFT        0
#define FDB_DONE_SEQ_MASK         0x0000FFFFu
#define FDB_DONE_FLAGS_SHIFT      16
#define FDB_DONE_FLAGS_MASK       0x0FFF0000u
#define FDB_DONE_RD_ERR           (1u << 16)
#define FDB_DONE_WR_ERR           (1u << 17)
#define FDB_DONE_ISP_SHORT        (1u << 18)
#define FDB_DONE_POSE             (1u << 19)
#define FDB_DONE_BAND_DROP        (1u << 20)
#define FDB_DONE_WIN_DROP         (1u << 21)
#define FDB_DONE_MESH             (1u << 22)
#define FDB_DONE_MESH_PACE        (1u << 23)
#define FDB_DONE_HIST_BAND        (1u << 24)
#define FDB_DONE_HIST_DROP        (1u << 25)
#define FDB_DONE_HIST_RD_ERR      (1u << 26)
#define FDB_DONE_HIST_SKIPPED     (1u << 27)
#define FDB_DONE_OVERFLOW         (1u << 30)
#define FDB_DONE_VALID            (1u << 31)

/* EYEn_ROWS */
#define FDB_EYE_ROWS_SHIFT        0
#define FDB_EYE_ROWS_MASK         0x0000FFFFu
#define FDB_EYE_SEQ_SHIFT         16
#define FDB_EYE_SEQ_MASK          0xFFFF0000u
#define FDB_EYE_ROWS_RESET        0xFFFF0000u

/* ISPn */
#define FDB_ISP_CUR_FRAME_SHIFT   0
#define FDB_ISP_CUR_FRAME_MASK    0x0000FFFFu
#define FDB_ISP_ROWS_SHIFT        16
#define FDB_ISP_ROWS_MASK         0x7FFF0000u
#define FDB_ISP_STARTED           (1u << 31)

/* MESH_STATUS */
#define FDB_MESH_STATUS_PACE0     (1u << 0)
#define FDB_MESH_STATUS_PACE1     (1u << 1)

/* HIST_STATUS */
#define FDB_HIST_STATUS_SKIPPED   (1u << 0)

/* ============================================================================
 * Job staging registers
 * ============================================================================
 */
#define FDB_CAM_REF0              0
#define FDB_CAM_REF1              1
#define FDB_CAM_EYE0              2
#define FDB_CAM_EYE1              3
#define FDB_NUM_CAMS              4

#define FDB_CAM(c)                (0x100u + 0x40u * (c))
#define FDB_CAM_FX(c)             (FDB_CAM(c) + 0x00u)
#define FDB_CAM_FY(c)             (FDB_CAM(c) + 0x04u)
#define FDB_CAM_CX(c)             (FDB_CAM(c) + 0x08u)
#define FDB_CAM_CY(c)             (FDB_CAM(c) + 0x0Cu)
#define FDB_CAM_R(c, k)           (FDB_CAM(c) + 0x10u + 0x4u * (k))
#define FDB_CAM_T(c, k)           (FDB_CAM(c) + 0x34u + 0x4u * (k))

#define FDB_NEAR                  0x200u
#define FDB_FAR                   0x204u
#define FDB_SIZE                  0x208u
#define FDB_BLEND_THR             0x20Cu
#define FDB_BG_THR                0x210u
#define FDB_HOLE                  0x214u
#define FDB_ISP_FRAME             0x218u

#define FDB_PLANE_R0_Y            0
#define FDB_PLANE_R0_C            1
#define FDB_PLANE_R0_D            2
#define FDB_PLANE_R1_Y            3
#define FDB_PLANE_R1_C            4
#define FDB_PLANE_R1_D            5
#define FDB_PLANE_E0_Y            6
#define FDB_PLANE_E0_C            7
#define FDB_PLANE_E1_Y            8
#define FDB_PLANE_E1_C            9
#define FDB_PLANE_E0_M            10
#define FDB_PLANE_E1_M            11
#define FDB_NUM_PLANES            12

#define FDB_PLANE(p)              (0x220u + 0x10u * (p))
#define FDB_PLANE_LO(p)           (FDB_PLANE(p) + 0x0u)
#define FDB_PLANE_HI(p)           (FDB_PLANE(p) + 0x4u)
#define FDB_PLANE_STRIDE(p)       (FDB_PLANE(p) + 0x8u)
#define FDB_PLANE_HI_MASK         0x000000FFu
#define FDB_PLANE_ALIGN           256u

/* SIZE */
#define FDB_SIZE_WIDTH_SHIFT      0
#define FDB_SIZE_WIDTH_MASK       0x0000FFFFu
#define FDB_SIZE_HEIGHT_SHIFT     16
#define FDB_SIZE_HEIGHT_MASK      0xFFFF0000u
#define FDB_WIDTH_ALIGN           64u

/* OUT_SIZE and MESH */
#define FDB_OUT_SIZE              0x2E0u
#define FDB_OUT_SIZE_WIDTH_SHIFT  0
#define FDB_OUT_SIZE_WIDTH_MASK   0x0000FFFFu
#define FDB_OUT_SIZE_HEIGHT_SHIFT 16
#define FDB_OUT_SIZE_HEIGHT_MASK  0xFFFF0000u
#define FDB_MESH                  0x2E4u
#define FDB_MESH_ENABLE           (1u << 0)

/* STRIP and pose tables */
#define FDB_STRIP                 0x2E8u
#define FDB_STRIP_ENABLE          (1u << 0)
#define FDB_STRIP_ROWS_SHIFT      16
#define FDB_STRIP_ROWS_MASK       0xFFFF0000u
#define FDB_POSE_LO(r)            (0x2ECu + 0x8u * (r))
#define FDB_POSE_HI(r)            (0x2F0u + 0x8u * (r))
#define FDB_POSE_HI_MASK          0x000000FFu
#define FDB_POSE_ALIGN            256u
#define FDB_POSE_ENTRY_BYTES      64u

/* Temporal filling */
#define FDB_TEMPORAL              0x300u
#define FDB_TEMPORAL_ENABLE       (1u << 0)
#define FDB_TEMPORAL_AGE_LIMIT_SHIFT 4
#define FDB_TEMPORAL_AGE_LIMIT_MASK  0x00000070u
#define FDB_HIST_THR              0x304u
#define FDB_HIST(e)               (0x310u + 0x10u * (e))
#define FDB_HIST_LO(e)            (FDB_HIST(e) + 0x0u)
#define FDB_HIST_HI(e)            (FDB_HIST(e) + 0x4u)
#define FDB_HIST_STRIDE(e)        (FDB_HIST(e) + 0x8u)
#define FDB_HIST_HI_MASK          0x000000FFu
#define FDB_MOTION_R(k)           (0x330u + 0x4u * (k))
#define FDB_MOTION_T(k)           (0x354u + 0x4u * (k))

/* Mesh knots */
#define FDB_MESH_CELL             32u
#define FDB_KNOT_BYTES            8u

/* BLEND_THR and BG_THR */
#define FDB_THR_MASK              0x00FFFFFFu

/* HOLE */
#define FDB_HOLE_EXPAND_SHIFT     0
#define FDB_HOLE_EXPAND_MASK      0x00000003u
#define FDB_HOLE_NARROW_SHIFT     4
#define FDB_HOLE_NARROW_MASK      0x00000070u

/* ISP_FRAME */
#define FDB_ISP_FRAME_REF0_SHIFT  0
#define FDB_ISP_FRAME_REF0_MASK   0x0000FFFFu
#define FDB_ISP_FRAME_REF1_SHIFT  16
#define FDB_ISP_FRAME_REF1_MASK   0xFFFF0000u

/* Fixed-point fraction bits of the staging values */
#define FDB_INTR_FRAC             16 /* fx fy cx cy, unsigned Q16.16 px */
#define FDB_ROT_FRAC              30 /* rotation, signed Q2.30 */
#define FDB_TRANS_FRAC            20 /* translation, signed Q12.20 mm */
#define FDB_PLANE_FRAC            16 /* near and far, unsigned Q16.16 mm */
#define FDB_QDEPTH_FRAC           4  /* thresholds, unsigned Q20.4 */
#define FDB_KNOT_FRAC             8  /* knot x and y, signed Q24.8 px */

#endif /* FDB_REGS_H */
