/* ============================================================================
 * fdb_regs_check.c : register header offsets for the testbench
 * ============================================================================
 */

#include "../../../sw/fdb_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int fdb_regs_offset(int index);
int fdb_regs_cam(int cam, int word);
int fdb_regs_plane(int plane, int word);

/* Control registers in offset order, then the job registers outside the
 * camera and plane blocks */
int fdb_regs_offset(int index)
{
    static const unsigned offsets[] = {
        FDB_ID,          FDB_BUILD,       FDB_CTRL,        FDB_STATUS,
        FDB_IRQ_STATUS,  FDB_IRQ_ENABLE,  FDB_ERR_FLAGS,   FDB_JOB_SEQ,
        FDB_CNT_BAND,    FDB_CNT_WIN,     FDB_CNT_RD_ERR,  FDB_CNT_WR_ERR,
        FDB_CNT_REFUSED, FDB_CNT_FRAMES,  FDB_CNT_MESH,    FDB_MESH_STATUS,
        FDB_DONE_INFO,   FDB_EYE_ROWS(0), FDB_EYE_ROWS(1), FDB_ISP(0),
        FDB_ISP(1),      FDB_BUILD_MESH,  FDB_BUILD_STRIP, FDB_NEAR,
        FDB_FAR,         FDB_SIZE,        FDB_BLEND_THR,   FDB_BG_THR,
        FDB_HOLE,        FDB_ISP_FRAME,   FDB_OUT_SIZE,    FDB_MESH,
        FDB_STRIP,       FDB_POSE_LO(0),  FDB_POSE_HI(0),  FDB_POSE_LO(1),
        FDB_POSE_HI(1)
    };
    if (index < 0 || index >= (int)(sizeof(offsets) / sizeof(offsets[0]))) {
        return -1;
    }
    return (int)offsets[index];
}

/* Words of a camera in the order FX, FY, CX, CY, R0 to R8, T0 to T2 */
int fdb_regs_cam(int cam, int word)
{
    switch (word) {
    case 0:
        return (int)FDB_CAM_FX(cam);
    case 1:
        return (int)FDB_CAM_FY(cam);
    case 2:
        return (int)FDB_CAM_CX(cam);
    case 3:
        return (int)FDB_CAM_CY(cam);
    default:
        break;
    }
    if (word < 13) {
        return (int)FDB_CAM_R(cam, word - 4);
    }
    return (int)FDB_CAM_T(cam, word - 13);
}

/* Words of a plane in the order LO, HI, STRIDE */
int fdb_regs_plane(int plane, int word)
{
    if (word == 0) {
        return (int)FDB_PLANE_LO(plane);
    }
    if (word == 1) {
        return (int)FDB_PLANE_HI(plane);
    }
    return (int)FDB_PLANE_STRIDE(plane);
}

#ifdef __cplusplus
}
#endif
