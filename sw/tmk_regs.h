/* Temuka-SDE register map, byte offsets within the 4 KB APB window */
#ifndef TMK_REGS_H
#define TMK_REGS_H

#define TMK_ID                    0x000u
#define TMK_CTRL                  0x004u
#define TMK_STATUS                0x008u
#define TMK_INT_STATUS            0x00Cu
#define TMK_INT_ENABLE            0x010u
#define TMK_REC_ACK               0x014u
#define TMK_SEQ                   0x018u
#define TMK_FRAME_WIDTH           0x020u
#define TMK_FRAME_HEIGHT          0x024u
#define TMK_NDISP                 0x028u
#define TMK_OUTSIDE               0x02Cu
#define TMK_SRC_LY_BASE           0x030u
#define TMK_SRC_LY_STRIDE         0x034u
#define TMK_SRC_LUV_BASE          0x038u
#define TMK_SRC_LUV_STRIDE        0x03Cu
#define TMK_SRC_RY_BASE           0x040u
#define TMK_SRC_RY_STRIDE         0x044u
#define TMK_MESH_L_BASE           0x048u
#define TMK_MESH_L_STRIDE         0x04Cu
#define TMK_MESH_R_BASE           0x050u
#define TMK_MESH_R_STRIDE         0x054u
#define TMK_OUT_DISP_BASE         0x058u
#define TMK_OUT_DISP_STRIDE       0x05Cu
#define TMK_OUT_CONF_BASE         0x060u
#define TMK_OUT_CONF_STRIDE       0x064u
#define TMK_CENSUS_COUNT          0x068u
#define TMK_WEIGHT_SHIFT          0x06Cu
#define TMK_WEIGHT_TABLE(n)       (0x070u + 4u * (n)) /* n = 0 to 3 */
#define TMK_UNIQUENESS            0x080u
#define TMK_LR_CTRL               0x084u
#define TMK_POST_CTRL             0x088u
#define TMK_CONF_CTRL             0x08Cu
#define TMK_SGM_CTRL              0x090u
#define TMK_SEARCH_OFFSET         0x094u
#define TMK_CENSUS_POINT(n)       (0x100u + 4u * (n)) /* n = 0 to 23 */

/* Frame records, r = 0 or 1 */
#define TMK_REC_BASE(r)           (0x200u + 0x40u * (r))
#define TMK_REC_SEQ(r)            (TMK_REC_BASE(r) + 0x00u)
#define TMK_REC_CAUSE(r)          (TMK_REC_BASE(r) + 0x04u)
#define TMK_REC_CFG_ERR(r)        (TMK_REC_BASE(r) + 0x08u)
#define TMK_REC_CYCLES(r)         (TMK_REC_BASE(r) + 0x0Cu)
#define TMK_REC_RD_BURSTS(r)      (TMK_REC_BASE(r) + 0x10u)
#define TMK_REC_WR_BURSTS(r)      (TMK_REC_BASE(r) + 0x14u)
#define TMK_REC_MISS_LEFT(r)      (TMK_REC_BASE(r) + 0x18u)
#define TMK_REC_MISS_RIGHT(r)     (TMK_REC_BASE(r) + 0x1Cu)
#define TMK_REC_INVALID(r)        (TMK_REC_BASE(r) + 0x20u)

/* CTRL */
#define TMK_CTRL_START            (1u << 0)
#define TMK_CTRL_ABORT            (1u << 1)

/* STATUS */
#define TMK_STATUS_BUSY           (1u << 0)
#define TMK_STATUS_ABORTING       (1u << 1)
#define TMK_STATUS_PENDING        (1u << 2)
#define TMK_STATUS_IDLE           (1u << 3)
#define TMK_STATUS_HOLD           (1u << 4)

/* INT_STATUS and INT_ENABLE */
#define TMK_INT_DONE              (1u << 0)
#define TMK_INT_ERROR             (1u << 1)
#define TMK_INT_OVERRUN           (1u << 2)

/* REC_ACK */
#define TMK_REC_ACK_FULL(r)       (1u << (r))

/* Field masks and shifts */
#define TMK_FRAME_WIDTH_MASK      0x7FFu
#define TMK_FRAME_HEIGHT_MASK     0x7FFu
#define TMK_NDISP_MASK            0xFFu
#define TMK_OUTSIDE_POLICY        (1u << 0)
#define TMK_CENSUS_COUNT_MASK     0x1Fu
#define TMK_WEIGHT_SHIFT_MASK     0x7u
#define TMK_WEIGHT_CODE_MASK      0x7u
#define TMK_WEIGHT_ENTRY_REG(k)   ((k) / 8u)
#define TMK_WEIGHT_ENTRY_SHIFT(k) (4u * ((k) % 8u))
#define TMK_UNIQUENESS_MASK       0xFFFFu
#define TMK_UNIQUENESS_RATIO_SHIFT  0u
#define TMK_UNIQUENESS_RATIO_MASK   0xFFu
#define TMK_UNIQUENESS_FLOOR_SHIFT  8u
#define TMK_UNIQUENESS_FLOOR_MASK   (0xFFu << 8)
#define TMK_LR_CTRL_ENABLE        (1u << 0)
#define TMK_LR_CTRL_THRESHOLD_SHIFT 8u
#define TMK_LR_CTRL_THRESHOLD_MASK  (0x7Fu << 8)
#define TMK_POST_CTRL_MEDIAN      (1u << 0)
#define TMK_POST_CTRL_REFINE      (1u << 1)
#define TMK_CONF_CTRL_GAIN_MASK   0x7u
#define TMK_SGM_CTRL_MODE         (1u << 0)
#define TMK_SGM_CTRL_P1_SHIFT     8u
#define TMK_SGM_CTRL_P1_MASK      (0x7Fu << 8)
#define TMK_SGM_CTRL_P2_SHIFT     16u
#define TMK_SGM_CTRL_P2_MASK      (0x7Fu << 16)
#define TMK_SGM_CTRL_MASK         0x007F7F01u
#define TMK_SEARCH_OFFSET_SHIFT   0u
#define TMK_SEARCH_OFFSET_MASK    0xFFu
#define TMK_SEARCH_RANGE          256u /* OFFSET + NDISP at most this */
#define TMK_CENSUS_DX_SHIFT       0u
#define TMK_CENSUS_DX_MASK        0xFu
#define TMK_CENSUS_DY_SHIFT       8u
#define TMK_CENSUS_DY_MASK        (0xFu << 8)
#define TMK_CENSUS_POINT_VALUE(dx, dy) \
  ((((unsigned)(dx) & 0xFu) << TMK_CENSUS_DX_SHIFT) | (((unsigned)(dy) & 0xFu) << TMK_CENSUS_DY_SHIFT))

/* REC_CAUSE */
#define TMK_CAUSE_CONFIG          (1u << 0)
#define TMK_CAUSE_ABORT           (1u << 1)
#define TMK_CAUSE_RD_SLVERR       (1u << 2)
#define TMK_CAUSE_RD_DECERR       (1u << 3)
#define TMK_CAUSE_WR_SLVERR       (1u << 4)
#define TMK_CAUSE_WR_DECERR       (1u << 5)

/* REC_CFG_ERR */
#define TMK_CFG_ERR_WIDTH         (1u << 0)
#define TMK_CFG_ERR_HEIGHT        (1u << 1)
#define TMK_CFG_ERR_NDISP         (1u << 2)
#define TMK_CFG_ERR_SRC_LY        (1u << 3)
#define TMK_CFG_ERR_SRC_LUV       (1u << 4)
#define TMK_CFG_ERR_SRC_RY        (1u << 5)
#define TMK_CFG_ERR_MESH_L        (1u << 6)
#define TMK_CFG_ERR_MESH_R        (1u << 7)
#define TMK_CFG_ERR_OUT_DISP      (1u << 8)
#define TMK_CFG_ERR_OUT_CONF      (1u << 9)
#define TMK_CFG_ERR_CENSUS_COUNT  (1u << 10)
#define TMK_CFG_ERR_CENSUS_POINT  (1u << 11)
#define TMK_CFG_ERR_SEARCH_OFFSET (1u << 12)

/* ID fields */
#define TMK_ID_BLOCK_SHIFT        8u
#define TMK_ID_MAJOR_SHIFT        4u
#define TMK_ID_MAJOR_MASK         0xF0u
#define TMK_ID_MINOR_MASK         0x0Fu

/* Reset values */
#define TMK_ID_VALUE              0x544D4B12u
#define TMK_STATUS_RESET          0x00000008u
#define TMK_FRAME_WIDTH_RESET     1280u
#define TMK_FRAME_HEIGHT_RESET    800u
#define TMK_NDISP_RESET           128u
#define TMK_OUTSIDE_RESET         0x1u
#define TMK_SRC_LY_STRIDE_RESET   1280u
#define TMK_SRC_LUV_STRIDE_RESET  1280u
#define TMK_SRC_RY_STRIDE_RESET   1280u
#define TMK_MESH_STRIDE_RESET     704u
#define TMK_OUT_DISP_STRIDE_RESET 2560u
#define TMK_OUT_CONF_STRIDE_RESET 1280u
#define TMK_CENSUS_COUNT_RESET    6u
#define TMK_WEIGHT_SHIFT_RESET    1u
#define TMK_WEIGHT_TABLE0_RESET   0x55566667u
#define TMK_WEIGHT_TABLE1_RESET   0x34444455u
#define TMK_WEIGHT_TABLE2_RESET   0x22223333u
#define TMK_WEIGHT_TABLE3_RESET   0x00111112u
#define TMK_UNIQUENESS_RESET      0x10u
#define TMK_LR_CTRL_RESET         0x101u
#define TMK_POST_CTRL_RESET       0x3u
#define TMK_CONF_CTRL_RESET       0x0u
#define TMK_SGM_CTRL_RESET        0x00020000u
#define TMK_SEARCH_OFFSET_RESET   0x0u
#define TMK_CENSUS_POINT0_RESET   0x0D0Eu /* (-2, -3) */
#define TMK_CENSUS_POINT1_RESET   0x0D02u /* (2, -3) */
#define TMK_CENSUS_POINT2_RESET   0x000Du /* (-3, 0) */
#define TMK_CENSUS_POINT3_RESET   0x0003u /* (3, 0) */
#define TMK_CENSUS_POINT4_RESET   0x030Eu /* (-2, 3) */
#define TMK_CENSUS_POINT5_RESET   0x0302u /* (2, 3) */

#endif /* TMK_REGS_H */
