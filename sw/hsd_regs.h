#ifndef HSD_REGS_H
#define HSD_REGS_H

#include <stdint.h>

/* Release 1.0 */

/* Register offsets in bytes */
#define HSD_ID          0x000u
#define HSD_CTRL        0x004u
#define HSD_STATUS      0x008u
#define HSD_ERR         0x00Cu
#define HSD_ERR_EN      0x010u
#define HSD_POOL_MAX    0x014u
#define HSD_POOL        0x018u
#define HSD_TAIL_COUNT  0x01Cu
#define HSD_NODES_LO    0x020u
#define HSD_NODES_HI    0x024u
#define HSD_RE_COUNT    0x028u
#define HSD_EXH_COUNT   0x02Cu
#define HSD_CAP_COUNT   0x030u
#define HSD_CUT_COUNT   0x034u
#define HSD_ALLOC_COUNT 0x038u
#define HSD_ERR_COUNT   0x03Cu
#define HSD_DESC0       0x040u
#define HSD_DESC1       0x044u
#define HSD_DESC2       0x048u
#define HSD_DESC3       0x04Cu
#define HSD_PUSH        0x050u
#define HSD_ZAPR_COUNT  0x054u

/* Reset values */
#define HSD_ID_VALUE          0x48534401u
#define HSD_CTRL_RESET        0x00000000u
#define HSD_ERR_EN_RESET      0x00000000u
#define HSD_POOL_MAX_RESET    1024u
#define HSD_DESC_RESET        0x00000000u

/* Field helpers */
#define HSD_FIELD(value, name)  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define HSD_GET(reg, name)      (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

/* CTRL */
#define HSD_CTRL_ENABLE_SHIFT 0
#define HSD_CTRL_ENABLE_MASK  0x00000001u

/* STATUS */
#define HSD_STATUS_BUSY_SHIFT    0
#define HSD_STATUS_BUSY_MASK     0x00000001u
#define HSD_STATUS_HELD_SHIFT    8
#define HSD_STATUS_HELD_MASK     0x00001F00u
#define HSD_STATUS_PENDING_SHIFT 16
#define HSD_STATUS_PENDING_MASK  0x001F0000u

/* ERR and ERR_EN bits; ERR is write-one-to-clear */
#define HSD_ERR_BADDESC   (1u << 0)
#define HSD_ERR_QFULL     (1u << 1)
#define HSD_ERR_MISORDER  (1u << 2)
#define HSD_ERR_SHORT     (1u << 3)
#define HSD_ERR_NOTLAST   (1u << 4)
#define HSD_ERR_NLIM      (1u << 5)
#define HSD_ERR_POOLWR    (1u << 6)
#define HSD_ERR_AMISORDER (1u << 7)
#define HSD_ERR_ASHORT    (1u << 8)
#define HSD_ERR_ANOTLAST  (1u << 9)
#define HSD_ERR_ALL       0x000003FFu

/* POOL_MAX, written only while no queue entry is held */
#define HSD_POOL_MAX_VALUE_SHIFT 0
#define HSD_POOL_MAX_VALUE_MASK  0x00000FFFu
#define HSD_POOL_MAX_MIN         512u
#define HSD_POOL_MAX_MAX         4095u

/* POOL */
#define HSD_POOL_FREE_SHIFT 0
#define HSD_POOL_FREE_MASK  0x00000FFFu
#define HSD_POOL_LENT_SHIFT 16
#define HSD_POOL_LENT_MASK  0x0FFF0000u

/* NODES_HI holds bits 47:32 of the node total */
#define HSD_NODES_HI_MASK 0x0000FFFFu

/* DESC0 */
#define HSD_DESC0_FIRST_PRB_SHIFT 0
#define HSD_DESC0_FIRST_PRB_MASK  0x000001FFu
#define HSD_DESC0_NPRB_SHIFT      16
#define HSD_DESC0_NPRB_MASK       0x01FF0000u

/* DESC1 */
#define HSD_DESC1_NSYM_SHIFT      0
#define HSD_DESC1_NSYM_MASK       0x0000000Fu
#define HSD_DESC1_L_SHIFT         4
#define HSD_DESC1_L_MASK          0x00000070u
#define HSD_DESC1_QM_SHIFT        8
#define HSD_DESC1_QM_MASK         0x00000F00u
#define HSD_DESC1_GROUP_SHIFT     12
#define HSD_DESC1_GROUP_MASK      0x0000F000u
#define HSD_DESC1_ORDER_SHIFT     16
#define HSD_DESC1_ORDER_MASK      0x00030000u
#define HSD_DESC1_UNLIMITED_SHIFT 20
#define HSD_DESC1_UNLIMITED_MASK  0x00100000u
#define HSD_DESC1_STAT_EN_SHIFT   21
#define HSD_DESC1_STAT_EN_MASK    0x00200000u
#define HSD_DESC1_SOFT_SHIFT      22
#define HSD_DESC1_SOFT_MASK       0x00400000u
#define HSD_DESC1_POST_SHIFT      23
#define HSD_DESC1_POST_MASK       0x00800000u
#define HSD_DESC1_F_SHIFT         24
#define HSD_DESC1_F_MASK          0x03000000u
#define HSD_DESC1_FA_SHIFT        26
#define HSD_DESC1_FA_MASK         0x0C000000u
#define HSD_DESC1_RADIUS_SHIFT    28
#define HSD_DESC1_RADIUS_MASK     0x70000000u

#define HSD_ORDER_NATURAL      0u
#define HSD_ORDER_SORTED       1u
#define HSD_ORDER_MIN_RESIDUAL 2u

#define HSD_RADIUS_NONE             0u
#define HSD_RADIUS_FIXED            1u
#define HSD_RADIUS_ONE_SPHERE_S1    2u
#define HSD_RADIUS_ONE_SPHERE_S2    3u
#define HSD_RADIUS_PER_LAYER_S1     4u
#define HSD_RADIUS_PER_LAYER_S2     5u
#define HSD_RADIUS_TWO_PER_LAYER_S1 6u
#define HSD_RADIUS_TWO_PER_LAYER_S2 7u

/* Recommended descriptor settings */
#define HSD_DEFAULT_ORDER  HSD_ORDER_MIN_RESIDUAL
#define HSD_DEFAULT_RADIUS HSD_RADIUS_PER_LAYER_S1
#define HSD_DEFAULT_F      3u
#define HSD_DEFAULT_CLIP   127u
#define HSD_DEFAULT_AVG    64u
#define HSD_DEFAULT_CAP    512u

/* DESC2 */
#define HSD_DESC2_AVG_SHIFT 0
#define HSD_DESC2_AVG_MASK  0x000003FFu
#define HSD_DESC2_CAP_SHIFT 16
#define HSD_DESC2_CAP_MASK  0x03FF0000u

/* DESC3 */
#define HSD_DESC3_CLIP_SHIFT      0
#define HSD_DESC3_CLIP_MASK       0x0000007Fu
#define HSD_DESC3_ALLOC_NUM_SHIFT 8
#define HSD_DESC3_ALLOC_NUM_MASK  0x0000FF00u

/* Status beat, 128 bits per RE, as two 64-bit words with bits 63:0 first */
#define HSD_STAT_NODES_SHIFT 0
#define HSD_STAT_NODES_MASK  0x000000000003FFFFull
#define HSD_STAT_GRANT_SHIFT 18
#define HSD_STAT_GRANT_MASK  0x0000000FFFFC0000ull
#define HSD_STAT_TAG_SHIFT   36
#define HSD_STAT_TAG_MASK    0x000000F000000000ull
#define HSD_STAT_EXH         (1ull << 40)
#define HSD_STAT_CAPL        (1ull << 41)
#define HSD_STAT_CUT         (1ull << 42)
#define HSD_STAT_ERAS        (1ull << 43)
#define HSD_STAT_ZDIAG       (1ull << 44)
#define HSD_STAT_NLIM        (1ull << 45)
#define HSD_STAT_DONE        (1ull << 46)
#define HSD_STAT_TAIL        (1ull << 47)
#define HSD_STAT_INDEX_SHIFT 48
#define HSD_STAT_INDEX_MASK  0xFFFF000000000000ull
#define HSD_STAT_GET(word, name) (((uint64_t)(word) & name##_MASK) >> name##_SHIFT)

/* Second word of the status beat, bits 127:64 */
#define HSD_STAT_HARD_SHIFT 0
#define HSD_STAT_HARD_MASK  0x00000000FFFFFFFFull
#define HSD_STAT_ZAPR       (1ull << 32)

/* Descriptor limits checked at PUSH */
#define HSD_MAX_PRB_END 273u
#define HSD_MAX_NSYM    14u
#define HSD_MAX_LAYERS  4u
#define HSD_MAX_BUDGET  512u
#define HSD_QUEUE_DEPTH 16u

#endif
