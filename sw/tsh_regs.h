#ifndef TSH_REGS_H
#define TSH_REGS_H

#include <stdint.h>

/* offsets */
#define TSH_ID                  0x000u
#define TSH_CTRL                0x004u
#define TSH_FMT                 0x008u
#define TSH_STRENGTH            0x00Cu
#define TSH_MOTION              0x010u
#define TSH_SCENE               0x014u
#define TSH_STATUS              0x020u
#define TSH_ERROR               0x024u
#define TSH_IRQ_STATUS          0x028u
#define TSH_IRQ_ENABLE          0x02Cu
#define TSH_FRAME_IN            0x030u
#define TSH_FRAME_OUT           0x034u
#define TSH_SCENE_CUTS          0x038u
#define TSH_CONFIDENCE          0x03Cu
#define TSH_PEAK_LATE           0x040u
#define TSH_REF_BASE_LO(n)      (0x080u + 8u * (uint32_t)(n))
#define TSH_REF_BASE_HI(n)      (0x084u + 8u * (uint32_t)(n))
#define TSH_DEC_BASE_LO         0x098u
#define TSH_DEC_BASE_HI         0x09Cu
#define TSH_SPEC_BASE_LO        0x0A0u
#define TSH_SPEC_BASE_HI        0x0A4u
#define TSH_VEC_BASE_LO         0x0A8u
#define TSH_VEC_BASE_HI         0x0ACu
#define TSH_NOISE_LUT(n)        (0x100u + 4u * (uint32_t)(n))
#define TSH_HIST(n)             (0x200u + 4u * (uint32_t)(n))

#define TSH_REF_BUFFERS         3u
#define TSH_NOISE_LUT_ENTRIES   64u
#define TSH_HIST_ENTRIES        256u
#define TSH_HIST_DIFF_BINS      16u

/* reset values, FMT as in the default build */
#define TSH_ID_VALUE            0x74530100u
#define TSH_CTRL_RESET          0x00000000u
#define TSH_FMT_RESET           0x04380780u
#define TSH_STRENGTH_RESET      0x00408010u
#define TSH_MOTION_RESET        0x00200440u
#define TSH_SCENE_RESET         0x00000080u
#define TSH_NOISE_LUT_RESET     0x00000200u

/* CTRL */
#define TSH_CTRL_EN             (1u << 0)
#define TSH_CTRL_BYPASS         (1u << 1)
#define TSH_CTRL_RESTART        (1u << 2)

/* FMT */
#define TSH_FMT_WIDTH_SHIFT     0
#define TSH_FMT_WIDTH_MASK      0x00001FFFu
#define TSH_FMT_HEIGHT_SHIFT    16
#define TSH_FMT_HEIGHT_MASK     0x1FFF0000u

/* STRENGTH */
#define TSH_STRENGTH_K_MIN_SHIFT        0
#define TSH_STRENGTH_K_MIN_MASK         0x000000FFu
#define TSH_STRENGTH_K_MAX_SHIFT        8
#define TSH_STRENGTH_K_MAX_MASK         0x0000FF00u
#define TSH_STRENGTH_CHROMA_GAIN_SHIFT  16
#define TSH_STRENGTH_CHROMA_GAIN_MASK   0x00FF0000u

/* MOTION */
#define TSH_MOTION_PEAK_FRAC_SHIFT      0
#define TSH_MOTION_PEAK_FRAC_MASK       0x000000FFu
#define TSH_MOTION_LAMBDA_SHIFT         8
#define TSH_MOTION_LAMBDA_MASK          0x0000FF00u
#define TSH_MOTION_CONF_GAIN_SHIFT      16
#define TSH_MOTION_CONF_GAIN_MASK       0x00FF0000u

/* SCENE */
#define TSH_SCENE_CUT_FRAC_SHIFT        0
#define TSH_SCENE_CUT_FRAC_MASK         0x000000FFu

/* STATUS */
#define TSH_STATUS_IN_FRAME             (1u << 0)
#define TSH_STATUS_OUT_FRAME            (1u << 1)
#define TSH_STATUS_RESTARTED            (1u << 2)
#define TSH_STATUS_EN_ACTIVE            (1u << 3)
#define TSH_STATUS_BYPASS_ACTIVE        (1u << 4)
#define TSH_STATUS_FRAMES_SHIFT         8
#define TSH_STATUS_FRAMES_MASK          0x00000700u

/* ERROR, write 1 to clear */
#define TSH_ERROR_SHORT_LINE            (1u << 0)
#define TSH_ERROR_LONG_LINE             (1u << 1)
#define TSH_ERROR_SHORT_FRAME           (1u << 2)
#define TSH_ERROR_LONG_FRAME            (1u << 3)
#define TSH_ERROR_REF_READ              (1u << 4)
#define TSH_ERROR_AUX_READ              (1u << 5)
#define TSH_ERROR_WRITE                 (1u << 6)
#define TSH_ERROR_PEAK_LATE             (1u << 7)
#define TSH_ERROR_ERROR_TABLE_FULL      (1u << 8)
#define TSH_ERROR_INPUT_MASK            0x0000000Fu
#define TSH_ERROR_MEMORY_MASK           0x000001F0u
#define TSH_ERROR_MASK                  0x000001FFu

/* IRQ_STATUS, write 1 to clear, and IRQ_ENABLE */
#define TSH_IRQ_FRAME_DONE              (1u << 0)
#define TSH_IRQ_INPUT_ERROR             (1u << 1)
#define TSH_IRQ_MEMORY_ERROR            (1u << 2)
#define TSH_IRQ_SCENE_CUT               (1u << 3)
#define TSH_IRQ_MASK                    0x0000000Fu

/* FRAME_IN, FRAME_OUT, SCENE_CUTS and PEAK_LATE */
#define TSH_COUNT_MASK                  0x0000FFFFu

/* CONFIDENCE */
#define TSH_CONFIDENCE_MEAN_SHIFT       0
#define TSH_CONFIDENCE_MEAN_MASK        0x000000FFu
#define TSH_CONFIDENCE_LOW_SHIFT        16
#define TSH_CONFIDENCE_LOW_MASK         0xFFFF0000u

/* base pairs, LO written first and entering with HI */
#define TSH_BASE_LO_MASK                0xFFFFF000u
#define TSH_BASE_HI_MASK                0x000000FFu
#define TSH_BASE_ALIGN                  0x1000u

/* NOISE_LUT and HIST */
#define TSH_NOISE_LUT_SIGMA_MASK        0x00000FFFu
#define TSH_HIST_COUNT_MASK             0x0000FFFFu

/* slot sizes in memory */
#define TSH_DEC_SLOT_BYTES              0x200000u
#define TSH_SPEC_SLOT_BYTES             0x400000u
#define TSH_VEC_SLOT_BYTES              0x80000u

/* field helpers */
static inline uint32_t tsh_field_get(uint32_t value, uint32_t mask, unsigned shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t tsh_field_set(uint32_t value, uint32_t mask, unsigned shift,
                                     uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

static inline uint32_t tsh_fmt(uint32_t width, uint32_t height)
{
    return ((width << TSH_FMT_WIDTH_SHIFT) & TSH_FMT_WIDTH_MASK) |
           ((height << TSH_FMT_HEIGHT_SHIFT) & TSH_FMT_HEIGHT_MASK);
}

static inline uint32_t tsh_hist_index(uint32_t luma_bin, uint32_t diff_bin)
{
    return TSH_HIST_DIFF_BINS * luma_bin + diff_bin;
}

static inline uint32_t tsh_base_lo(uint64_t base)
{
    return (uint32_t)base & TSH_BASE_LO_MASK;
}

static inline uint32_t tsh_base_hi(uint64_t base)
{
    return (uint32_t)(base >> 32) & TSH_BASE_HI_MASK;
}

#endif
