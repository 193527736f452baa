#ifndef SKR_SIFT_REGS_H
#define SKR_SIFT_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base, in bytes */
#define SKR_ID                  0x000u
#define SKR_BUILD               0x004u
#define SKR_CTRL                0x008u
#define SKR_STATUS              0x00Cu
#define SKR_INT_ENABLE          0x010u
#define SKR_INT_STATUS          0x014u
#define SKR_ERR_INFO            0x018u
#define SKR_RING_RD             0x020u
#define SKR_RING_WR             0x024u
#define SKR_RING_WATERMARK      0x028u

#define SKR_IN_ADDR_LO          0x040u
#define SKR_IN_ADDR_HI          0x044u
#define SKR_IN_PITCH            0x048u
#define SKR_FRAME_SIZE          0x04Cu
#define SKR_FORMAT              0x050u
#define SKR_OCTAVES             0x054u
#define SKR_STRIPE_W            0x058u
#define SKR_CONTRAST            0x05Cu
#define SKR_EDGE_RATIO          0x060u
#define SKR_BUDGET              0x064u
#define SKR_RING_BASE_LO        0x068u
#define SKR_RING_BASE_HI        0x06Cu
#define SKR_RING_SIZE           0x070u
#define SKR_STAGE_BASE_LO       0x074u
#define SKR_STAGE_BASE_HI       0x078u
#define SKR_STAGE_SIZE          0x07Cu

/* Base buffer of octave o, 1 to 3 */
#define SKR_BASE_ADDR_LO(o)     (0x080u + 0x10u * ((o) - 1u))
#define SKR_BASE_ADDR_HI(o)     (0x084u + 0x10u * ((o) - 1u))
#define SKR_BASE_PITCH(o)       (0x088u + 0x10u * ((o) - 1u))

/* Counters */
#define SKR_CNT_CANDIDATES      0x100u
#define SKR_CNT_ACCEPTED        0x104u
#define SKR_CNT_REJ_CONTRAST    0x108u
#define SKR_CNT_REJ_EDGE        0x10Cu
#define SKR_CNT_REJ_SINGULAR    0x110u
#define SKR_CNT_REJ_UNSTABLE    0x114u
#define SKR_CNT_DROP_TILE_CAP   0x118u
#define SKR_CNT_DROP_BUDGET     0x11Cu
#define SKR_CNT_DROP_NO_PEAK    0x120u
#define SKR_CNT_DROP_RING_FULL  0x124u
#define SKR_CNT_DROP_ERROR      0x128u
#define SKR_CNT_ORIENTED        0x12Cu
#define SKR_CNT_RECORD_JOBS     0x130u
#define SKR_CNT_RECORDS         0x134u
#define SKR_CNT_CYCLES          0x138u  /* clocks with BUSY set */
#define SKR_CNT_FRONT_PAIRS     0x13Cu
#define SKR_CNT_FRONT_CYCLES    0x140u
#define SKR_CNT_KP_CYCLES       0x144u
#define SKR_CNT_DROP_STAGE      0x148u
#define SKR_CNT_DROP_KP_STOP    0x14Cu
#define SKR_CNT_MERGE_CYCLES    0x150u
#define SKR_NUM_COUNTERS        21u

/* Frame-end copy of the counter at offset c, final from the clock DONE reads 1 until the next frame ends */
#define SKR_LAST_CNT(c)         ((c) + 0x080u)
#define SKR_LAST_CNT_FIRST      0x180u

/* Coefficient t (0 to 15) of scale s (0 to 5) in bank b (0 for octave 0, 1 for octaves 1 to 3) */
#define SKR_COEF(b, s, t)       (0x400u + 0x200u * (b) + 0x40u * (s) + 4u * (t))
#define SKR_NUM_BANKS           2u
#define SKR_NUM_SCALES          6u
#define SKR_NUM_TAPS            16u
#define SKR_COEF0_MASK          0x1FFFFu
#define SKR_COEF_MASK           0xFFFFu
#define SKR_KERNEL_SUM          65536u

/* ID and BUILD */
#define SKR_ID_VALUE            0x534B5231u
#define SKR_BUILD_DESC_EN       (1u << 0)
#define SKR_BUILD_BUDGET_EN     (1u << 1)
#define SKR_BUILD_VERSION_SHIFT 8u
#define SKR_BUILD_VERSION_MASK  (0xFFu << SKR_BUILD_VERSION_SHIFT)
#define SKR_BUILD_MAJOR_SHIFT   12u
#define SKR_BUILD_MAJOR_MASK    (0xFu << SKR_BUILD_MAJOR_SHIFT)
#define SKR_BUILD_MINOR_SHIFT   8u
#define SKR_BUILD_MINOR_MASK    (0xFu << SKR_BUILD_MINOR_SHIFT)
#define SKR_BUILD_MAJOR         1u
#define SKR_BUILD_MINOR         2u
#define SKR_BUILD_VERSION       (SKR_BUILD_MAJOR << 4 | SKR_BUILD_MINOR)

/* CTRL */
#define SKR_CTRL_START          (1u << 0)
#define SKR_CTRL_ABORT          (1u << 1)

/* STATUS */
#define SKR_STATUS_BUSY           (1u << 0)
#define SKR_STATUS_HELD           (1u << 1)  /* the pending start was written during a frame */
#define SKR_STATUS_DRAIN_WAIT     (1u << 2)  /* idle, the pending start waits for the ring */
#define SKR_STATUS_MERGE          (1u << 3)
#define SKR_STATUS_OCTAVE_SHIFT   4u  /* running pass, or the last pass while idle */
#define SKR_STATUS_OCTAVE_MASK    (0x3u << SKR_STATUS_OCTAVE_SHIFT)
#define SKR_STATUS_CFG_CODE_SHIFT 16u
#define SKR_STATUS_CFG_CODE_MASK  (0xFFu << SKR_STATUS_CFG_CODE_SHIFT)

/* INT_ENABLE and INT_STATUS */
#define SKR_INT_DONE            (1u << 0)
#define SKR_INT_ERROR           (1u << 1)
#define SKR_INT_WATERMARK       (1u << 2)

/* ERR_INFO */
#define SKR_ERR_CFG             (1u << 0)
#define SKR_ERR_AXI_READ        (1u << 1)
#define SKR_ERR_AXI_WRITE       (1u << 2)
#define SKR_ERR_START_OVERRUN   (1u << 3)
#define SKR_ERR_RD_INDEX        (1u << 4)
#define SKR_ERR_ABORTED         (1u << 5)
#define SKR_ERR_HELD_CANCELLED  (1u << 6)
#define SKR_ERR_STAGE_FULL      (1u << 7)

/* STATUS.CFG_CODE values */
#define SKR_CFG_OK              0u
#define SKR_CFG_FRAME_W         1u
#define SKR_CFG_FRAME_H         2u
#define SKR_CFG_FORMAT          3u
#define SKR_CFG_OCTAVES         4u
#define SKR_CFG_STRIPE_W        5u
#define SKR_CFG_IN_ALIGN        6u
#define SKR_CFG_BASE_ALIGN      7u
#define SKR_CFG_RING_ALIGN      8u
#define SKR_CFG_RING_SIZE       9u
#define SKR_CFG_RING_INDEX      10u
#define SKR_CFG_KERNEL0         11u
#define SKR_CFG_KERNEL1         12u
#define SKR_CFG_STAGE           13u
#define SKR_CFG_STAGE_RING      14u
#define SKR_CFG_STAGE_BASE      15u
#define SKR_CFG_STAGE_INPUT     16u

/* Ring indices and watermark */
#define SKR_RING_INDEX_MASK     0xFFFFu
#define SKR_RING_WATERMARK_RESET 0xFFFFu

/* Staged fields */
#define SKR_ADDR_HI_MASK        0xFFu
#define SKR_PITCH_MASK          0xFFFFFFu
#define SKR_FRAME_SIZE_W_SHIFT  0u
#define SKR_FRAME_SIZE_W_MASK   (0xFFFu << SKR_FRAME_SIZE_W_SHIFT)
#define SKR_FRAME_SIZE_H_SHIFT  16u
#define SKR_FRAME_SIZE_H_MASK   (0xFFFu << SKR_FRAME_SIZE_H_SHIFT)
#define SKR_FRAME_SIZE_VALUE(w, h) ((((uint32_t)(h) & 0xFFFu) << 16) | ((uint32_t)(w) & 0xFFFu))
#define SKR_FORMAT_8BIT         0u
#define SKR_FORMAT_10BIT        1u
#define SKR_FORMAT_RESERVED     0xFFFFFFFEu  /* stored, nonzero refuses the start */
#define SKR_OCTAVES_MASK        0x7u
#define SKR_STRIPE_W_MASK       0x3FFu
#define SKR_CONTRAST_MASK       0xFFFFu
#define SKR_EDGE_RATIO_MASK     0xFFu
#define SKR_BUDGET_MASK         0xFu
#define SKR_RING_SIZE_MASK      0xFFFFu
#define SKR_STAGE_SIZE_MASK     0xFFFFu
#define SKR_STAGE_MAX_RECORDS   16384u

/* Records in memory */
#define SKR_HDR_BYTES           16u
#define SKR_DESC_BYTES          128u
#define SKR_REC_BYTES           144u
#define SKR_REC_X               0u   /* 3 bytes, unsigned Q12.12 */
#define SKR_REC_Y               3u   /* 3 bytes, unsigned Q12.12 */
#define SKR_REC_SCALE           6u   /* 2 bytes, unsigned Q3.13 */
#define SKR_REC_ANGLE           8u   /* 2 bytes, 2 pi / 65536 */
#define SKR_REC_RESPONSE        10u  /* 3 bytes, signed Q18.6 */
#define SKR_REC_OCTAVE_LEVEL    13u
#define SKR_REC_PEAK            14u
#define SKR_REC_FLAGS           15u
#define SKR_REC_DESC            16u
#define SKR_REC_OCTAVE_MASK     0x03u
#define SKR_REC_LEVEL_SHIFT     2u
#define SKR_REC_LEVEL_MASK      (0x3u << SKR_REC_LEVEL_SHIFT)
#define SKR_FLAG_MINIMUM        (1u << 1)  /* detected DoG sample negative */
#define SKR_FLAG_RELOCATED      (1u << 2)
#define SKR_FLAG_NO_DESC        (1u << 3)

#endif
