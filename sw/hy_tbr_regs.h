/* ============================================================================
 * hy_tbr_regs.h : Hylia-TBR register map
 * ============================================================================
 */

#ifndef HY_TBR_REGS_H
#define HY_TBR_REGS_H

/* ==========================================================================
 * Register offsets
 * ========================================================================== */

#define HY_REG_ID                 0x000u
#define HY_REG_VERSION            0x004u
#define HY_REG_CTRL               0x008u
#define HY_REG_STATUS             0x00Cu
#define HY_REG_IRQ_STATUS         0x010u
#define HY_REG_IRQ_ENABLE         0x014u
#define HY_REG_ERR_STATUS         0x018u
#define HY_REG_FRAME_PUSH         0x01Cu
#define HY_REG_FRAMES_DONE        0x020u
#define HY_REG_RT_SIZE            0x040u
#define HY_REG_FORMAT             0x044u
#define HY_REG_COLOR_BASE_LO      0x048u
#define HY_REG_COLOR_BASE_HI      0x04Cu
#define HY_REG_COLOR_STRIDE       0x050u
#define HY_REG_DS_BASE_LO         0x054u
#define HY_REG_DS_BASE_HI         0x058u
#define HY_REG_SPILL_BASE_LO      0x05Cu
#define HY_REG_SPILL_BASE_HI      0x060u
#define HY_REG_HEAP_BASE_LO       0x064u
#define HY_REG_HEAP_BASE_HI       0x068u
#define HY_REG_HEAP_SIZE          0x06Cu
#define HY_REG_TILE_HDR_BASE_LO   0x070u
#define HY_REG_TILE_HDR_BASE_HI   0x074u
#define HY_REG_GROUP_HDR_BASE_LO  0x078u
#define HY_REG_GROUP_HDR_BASE_HI  0x07Cu
#define HY_REG_CLEAR_COLOR        0x080u
#define HY_REG_CLEAR_DS           0x084u
#define HY_REG_COUNTERS           0x100u
#define HY_REG_STATE              0x1000u

#define HY_ID_VALUE               0x48595442u

/* Render state s, word w */
#define HY_STATES                 64u
#define HY_STATE_WORDS            8u
#define HY_REG_STATE_WORD(s, w)   (HY_REG_STATE + 32u * (s) + 4u * (w))

/* ==========================================================================
 * Register fields
 * ========================================================================== */

/* VERSION */
#define HY_VERSION_MINOR_SHIFT    0u
#define HY_VERSION_MINOR_MASK     0x000000FFu
#define HY_VERSION_MAJOR_SHIFT    8u
#define HY_VERSION_MAJOR_MASK     0x0000FF00u
#define HY_VERSION_SMALL          0x00010000u
#define HY_VERSION_TILE_SHIFT     24u
#define HY_VERSION_TILE_MASK      0xFF000000u

/* CTRL */
#define HY_CTRL_COUNTER_CLEAR     0x00000001u
#define HY_CTRL_COUNTER_FREEZE    0x00000002u

/* STATUS */
#define HY_STATUS_BUSY            0x00000001u
#define HY_STATUS_PHASE_SHIFT     1u
#define HY_STATUS_PHASE_MASK      0x0000000Eu
#define HY_STATUS_LEVEL_SHIFT     4u
#define HY_STATUS_LEVEL_MASK      0x00000070u
#define HY_STATUS_PARTIAL         0x00000080u

#define HY_PHASE_IDLE             0u
#define HY_PHASE_LOAD             1u
#define HY_PHASE_BIN              2u
#define HY_PHASE_FLUSH            3u
#define HY_PHASE_RENDER           4u
#define HY_PHASE_RESET            5u

/* IRQ_STATUS and IRQ_ENABLE */
#define HY_IRQ_FRAME_DONE         0x00000001u
#define HY_IRQ_ERROR              0x00000002u

/* ERR_STATUS */
#define HY_ERR_AXI_READ           0x00000001u
#define HY_ERR_AXI_WRITE          0x00000002u
#define HY_ERR_LIST_CHAIN         0x00000004u
#define HY_ERR_SHADER_RSP         0x00000008u
#define HY_ERR_MALFORMED          0x00000010u
#define HY_ERR_PUSH               0x00000020u

/* FRAME_PUSH */
#define HY_FRAME_PUSH_GO          0x00000001u

/* RT_SIZE */
#define HY_RT_SIZE_WIDTH_SHIFT    0u
#define HY_RT_SIZE_WIDTH_MASK     0x00003FFFu
#define HY_RT_SIZE_HEIGHT_SHIFT   16u
#define HY_RT_SIZE_HEIGHT_MASK    0x3FFF0000u

/* FORMAT */
#define HY_FORMAT_RGB10A2         0x00000001u
#define HY_FORMAT_STORE_DS        0x00000002u

/* *_BASE_HI */
#define HY_BASE_HI_MASK           0x000000FFu

/* CLEAR_DS */
#define HY_CLEAR_DS_DEPTH_SHIFT   0u
#define HY_CLEAR_DS_DEPTH_MASK    0x00FFFFFFu
#define HY_CLEAR_DS_STENCIL_SHIFT 24u
#define HY_CLEAR_DS_STENCIL_MASK  0xFF000000u

/* Descriptor rules */
#define HY_ALIGN_BYTES            64u
#define HY_HEAP_MIN_BYTES         192u

/* ==========================================================================
 * Performance counters
 * ========================================================================== */

/* Each counter is a LO word and a HI word at +4. A LO read captures HI. */
#define HY_CNT_LO(n)              (HY_REG_COUNTERS + 8u * (n))
#define HY_CNT_HI(n)              (HY_REG_COUNTERS + 8u * (n) + 4u)

#define HY_CNT_CYCLES_ACTIVE      0u
#define HY_CNT_TRI_RECEIVED       1u
#define HY_CNT_TRI_CULLED         2u
#define HY_CNT_TRI_MALFORMED      3u
#define HY_CNT_TILE_ENTRIES       4u
#define HY_CNT_GROUP_ENTRIES      5u
#define HY_CNT_WORK_EMPTY         6u
#define HY_CNT_COARSE_REJECT      7u
#define HY_CNT_QUADS_RASTER       8u
#define HY_CNT_QUADS_EARLY_KILL   9u
#define HY_CNT_QUADS_SHADER       10u
#define HY_CNT_QUADS_DISCARD      11u
#define HY_CNT_QUADS_RETIRED      12u
#define HY_CNT_TILES_RENDERED     13u
#define HY_CNT_PARTIAL_RENDERS    14u
#define HY_CNT_AXI_READ_BEATS     15u
#define HY_CNT_AXI_WRITE_BEATS    16u
#define HY_CNT_SHADER_STALL       17u
#define HY_COUNTERS               18u

/* ==========================================================================
 * Render state words
 * ========================================================================== */

/* Word 0 */
#define HY_RS0_DEPTH_TEST               0x00000001u
#define HY_RS0_DEPTH_FUNC_SHIFT         1u
#define HY_RS0_DEPTH_FUNC_MASK          0x0000000Eu
#define HY_RS0_DEPTH_WRITE              0x00000010u
#define HY_RS0_STENCIL_EN               0x00000020u
#define HY_RS0_CULL_FRONT               0x00000040u
#define HY_RS0_CULL_BACK                0x00000080u
#define HY_RS0_SHADER_WRITES_DEPTH      0x00000100u
#define HY_RS0_SHADER_MAY_DISCARD       0x00000200u
#define HY_RS0_COLOR_MASK_SHIFT         12u
#define HY_RS0_COLOR_MASK_MASK          0x0000F000u

/* Word 1 */
#define HY_RS1_BLEND_EN                 0x00000001u
#define HY_RS1_EQ_RGB_SHIFT             1u
#define HY_RS1_EQ_RGB_MASK              0x0000000Eu
#define HY_RS1_EQ_ALPHA_SHIFT           4u
#define HY_RS1_EQ_ALPHA_MASK            0x00000070u
#define HY_RS1_SRC_RGB_SHIFT            8u
#define HY_RS1_SRC_RGB_MASK             0x00000F00u
#define HY_RS1_DST_RGB_SHIFT            12u
#define HY_RS1_DST_RGB_MASK             0x0000F000u
#define HY_RS1_SRC_ALPHA_SHIFT          16u
#define HY_RS1_SRC_ALPHA_MASK           0x000F0000u
#define HY_RS1_DST_ALPHA_SHIFT          20u
#define HY_RS1_DST_ALPHA_MASK           0x00F00000u

/* Words 2 (front) and 4 (back) */
#define HY_RS_STENCIL_FUNC_SHIFT        0u
#define HY_RS_STENCIL_FUNC_MASK         0x00000007u
#define HY_RS_STENCIL_FAIL_SHIFT        3u
#define HY_RS_STENCIL_FAIL_MASK         0x00000038u
#define HY_RS_STENCIL_ZFAIL_SHIFT       6u
#define HY_RS_STENCIL_ZFAIL_MASK        0x000001C0u
#define HY_RS_STENCIL_PASS_SHIFT        9u
#define HY_RS_STENCIL_PASS_MASK         0x00000E00u
#define HY_RS_STENCIL_REF_SHIFT         16u
#define HY_RS_STENCIL_REF_MASK          0x00FF0000u

/* Words 3 (front) and 5 (back) */
#define HY_RS_STENCIL_CMP_MASK_SHIFT    0u
#define HY_RS_STENCIL_CMP_MASK_MASK     0x000000FFu
#define HY_RS_STENCIL_WR_MASK_SHIFT     8u
#define HY_RS_STENCIL_WR_MASK_MASK      0x0000FF00u

#define HY_RS_WORD_DEPTH                0u
#define HY_RS_WORD_BLEND                1u
#define HY_RS_WORD_FRONT_OPS            2u
#define HY_RS_WORD_FRONT_MASKS          3u
#define HY_RS_WORD_BACK_OPS             4u
#define HY_RS_WORD_BACK_MASKS           5u
#define HY_RS_WORD_CONST_RG             6u
#define HY_RS_WORD_CONST_BA             7u

/* Words 6 and 7, constant color */
#define HY_RS_CONST_LOW_SHIFT           0u
#define HY_RS_CONST_LOW_MASK            0x0000FFFFu
#define HY_RS_CONST_HIGH_SHIFT          16u
#define HY_RS_CONST_HIGH_MASK           0xFFFF0000u

/* Comparison functions */
#define HY_FUNC_NEVER                   0u
#define HY_FUNC_LESS                    1u
#define HY_FUNC_EQUAL                   2u
#define HY_FUNC_LEQUAL                  3u
#define HY_FUNC_GREATER                 4u
#define HY_FUNC_NOTEQUAL                5u
#define HY_FUNC_GEQUAL                  6u
#define HY_FUNC_ALWAYS                  7u

/* Stencil operations */
#define HY_SOP_KEEP                     0u
#define HY_SOP_ZERO                     1u
#define HY_SOP_REPLACE                  2u
#define HY_SOP_INCR                     3u
#define HY_SOP_DECR                     4u
#define HY_SOP_INVERT                   5u
#define HY_SOP_INCR_WRAP                6u
#define HY_SOP_DECR_WRAP                7u

/* Blend equations */
#define HY_EQ_ADD                       0u
#define HY_EQ_SUBTRACT                  1u
#define HY_EQ_REVERSE_SUBTRACT          2u
#define HY_EQ_MIN                       3u
#define HY_EQ_MAX                       4u

/* Blend factors */
#define HY_BF_ZERO                      0u
#define HY_BF_ONE                       1u
#define HY_BF_SRC_COLOR                 2u
#define HY_BF_ONE_MINUS_SRC_COLOR       3u
#define HY_BF_DST_COLOR                 4u
#define HY_BF_ONE_MINUS_DST_COLOR       5u
#define HY_BF_SRC_ALPHA                 6u
#define HY_BF_ONE_MINUS_SRC_ALPHA       7u
#define HY_BF_DST_ALPHA                 8u
#define HY_BF_ONE_MINUS_DST_ALPHA       9u
#define HY_BF_CONSTANT_COLOR            10u
#define HY_BF_ONE_MINUS_CONSTANT_COLOR  11u
#define HY_BF_CONSTANT_ALPHA            12u
#define HY_BF_ONE_MINUS_CONSTANT_ALPHA  13u
#define HY_BF_SRC_ALPHA_SATURATE        14u

#endif /* HY_TBR_REGS_H */
