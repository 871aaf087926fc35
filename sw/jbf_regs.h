/* Juterbog-BF register map */

#ifndef JBF_REGS_H
#define JBF_REGS_H

#include <stdint.h>

/* Block identifier and version 1.0 */
#define JBF_ID_VALUE 0x4A424610u

/* Control and status */
#define JBF_ID          0x0000u
#define JBF_CTRL        0x0004u
#define JBF_CMD         0x0008u
#define JBF_STATUS      0x000Cu
#define JBF_ERR         0x0010u
#define JBF_IRQ_EN      0x0014u
#define JBF_LANE_ERR    0x0018u
#define JBF_LANE_SILENT 0x001Cu
#define JBF_LANE_EN     0x0020u
#define JBF_POSITION    0x0024u
#define JBF_OOW_COUNT   0x0028u
#define JBF_DROP_COUNT  0x002Cu
#define JBF_TRUNC_COUNT 0x0030u
#define JBF_ACQ_COUNT   0x0034u

/* Scan registers */
#define JBF_FIRING_COUNT 0x0100u
#define JBF_ARRAY        0x0104u
#define JBF_CURVE_RADIUS 0x0108u
#define JBF_NCO_STEP     0x010Cu
#define JBF_DEMOD        0x0110u
#define JBF_APOD         0x0114u
#define JBF_APOD_COS     0x0118u
#define JBF_READ_LAG     0x011Cu
#define JBF_SYS_OFFSET   0x0120u
#define JBF_POST         0x0124u
#define JBF_TX_APERTURE  0x0128u

#define JBF_PATTERN_COUNT        4u
#define JBF_PATTERN_LO(p)        (0x0140u + 16u * (uint32_t)(p))
#define JBF_PATTERN_HI(p)        (0x0144u + 16u * (uint32_t)(p))
#define JBF_PATTERN_TIME(p)      (0x0148u + 16u * (uint32_t)(p))
#define JBF_PATTERN_CENTROID(p)  (0x014Cu + 16u * (uint32_t)(p))

#define JBF_CHAN_MAP_WORDS   32u
#define JBF_CHAN_MAP(w)      (0x0200u + 4u * (uint32_t)(w))
#define JBF_DEAD_MASK_WORDS  4u
#define JBF_DEAD_MASK(w)     (0x0280u + 4u * (uint32_t)(w))
#define JBF_GAIN_TRIM_WORDS  64u
#define JBF_GAIN_TRIM(w)     (0x0300u + 4u * (uint32_t)(w))
#define JBF_ELEMENTS         128u
#define JBF_ELEMENT_X(e)     (0x0400u + 4u * (uint32_t)(e))
#define JBF_ELEMENT_Z(e)     (0x0600u + 4u * (uint32_t)(e))

/* Scan table, two words per entry */
#define JBF_SCAN_ENTRIES     16u
#define JBF_SCAN_WORD0(s)    (0x0800u + 8u * (uint32_t)(s))
#define JBF_SCAN_WORD1(s)    (0x0804u + 8u * (uint32_t)(s))

/* Firing table, one word per entry */
#define JBF_FIRING_ENTRIES   1024u
#define JBF_FIRING(f)        (0x1000u + 4u * (uint32_t)(f))

/* Reset values */
#define JBF_CTRL_RESET           0x00000000u
#define JBF_IRQ_EN_RESET         0x00000000u
#define JBF_LANE_EN_RESET        0x000000FFu
#define JBF_FIRING_COUNT_RESET   0x00000001u
#define JBF_ARRAY_RESET          0x00007F00u
#define JBF_APOD_RESET           0x00000020u
#define JBF_POST_RESET           0x01000000u
#define JBF_GAIN_TRIM_RESET      0x04000400u
#define JBF_CHAN_MAP_RESET(w)                                                  \
  ((4u * (uint32_t)(w) + 0u) | ((4u * (uint32_t)(w) + 1u) << 8) |              \
   ((4u * (uint32_t)(w) + 2u) << 16) | ((4u * (uint32_t)(w) + 3u) << 24))

/* ID */
#define JBF_ID_MINOR_SHIFT       0
#define JBF_ID_MINOR_MASK        0x0000000Fu
#define JBF_ID_MAJOR_SHIFT       4
#define JBF_ID_MAJOR_MASK        0x000000F0u
#define JBF_ID_BLOCK_SHIFT       8
#define JBF_ID_BLOCK_MASK        0xFFFFFF00u

/* CTRL */
#define JBF_CTRL_RUN_SHIFT       0
#define JBF_CTRL_RUN_MASK        0x00000001u
#define JBF_CTRL_FREEZE_SHIFT    1
#define JBF_CTRL_FREEZE_MASK     0x00000002u
#define JBF_CTRL_TRIG_EXT_SHIFT  2
#define JBF_CTRL_TRIG_EXT_MASK   0x00000004u

/* CMD */
#define JBF_CMD_SINGLE_SHIFT     0
#define JBF_CMD_SINGLE_MASK      0x00000001u
#define JBF_CMD_ABORT_SHIFT      1
#define JBF_CMD_ABORT_MASK       0x00000002u
#define JBF_CMD_SWAP_SHIFT       2
#define JBF_CMD_SWAP_MASK        0x00000004u
#define JBF_CMD_REACQUIRE_SHIFT  3
#define JBF_CMD_REACQUIRE_MASK   0x00000008u

/* STATUS */
#define JBF_STATUS_ACQUIRED_SHIFT      0
#define JBF_STATUS_ACQUIRED_MASK       0x00000001u
#define JBF_STATUS_SCANNING_SHIFT      1
#define JBF_STATUS_SCANNING_MASK       0x00000002u
#define JBF_STATUS_FROZEN_SHIFT        2
#define JBF_STATUS_FROZEN_MASK         0x00000004u
#define JBF_STATUS_SWAP_PENDING_SHIFT  3
#define JBF_STATUS_SWAP_PENDING_MASK   0x00000008u
#define JBF_STATUS_COPY_BUSY_SHIFT     4
#define JBF_STATUS_COPY_BUSY_MASK      0x00000010u
#define JBF_STATUS_LANE_UP_SHIFT       8
#define JBF_STATUS_LANE_UP_MASK        0x0000FF00u

/* ERR and IRQ_EN share one bit layout */
#define JBF_ERR_ACQUIRED_SHIFT         0
#define JBF_ERR_ACQUIRED_MASK          0x00000001u
#define JBF_ERR_SILENT_SHIFT           1
#define JBF_ERR_SILENT_MASK            0x00000002u
#define JBF_ERR_OUT_OF_WINDOW_SHIFT    2
#define JBF_ERR_OUT_OF_WINDOW_MASK     0x00000004u
#define JBF_ERR_TRUNCATED_SHIFT        3
#define JBF_ERR_TRUNCATED_MASK         0x00000008u
#define JBF_ERR_DROPPED_SHIFT          4
#define JBF_ERR_DROPPED_MASK           0x00000010u
#define JBF_ERR_PRI_STRETCH_SHIFT      5
#define JBF_ERR_PRI_STRETCH_MASK       0x00000020u
#define JBF_ERR_TRIGGER_EARLY_SHIFT    6
#define JBF_ERR_TRIGGER_EARLY_MASK     0x00000040u
#define JBF_ERR_CONFIG_INVALID_SHIFT   7
#define JBF_ERR_CONFIG_INVALID_MASK    0x00000080u
#define JBF_ERR_SATURATED_SHIFT        8
#define JBF_ERR_SATURATED_MASK         0x00000100u
#define JBF_ERR_LANE_SHIFT             9
#define JBF_ERR_LANE_MASK              0x00000200u
#define JBF_ERR_LAG_RANGE_SHIFT        10
#define JBF_ERR_LAG_RANGE_MASK         0x00000400u
#define JBF_ERR_CLIPPED_SHIFT          11
#define JBF_ERR_CLIPPED_MASK           0x00000800u
#define JBF_ERR_ALL_MASK               0x00000FFFu

#define JBF_IRQ_EN_SHIFT               0
#define JBF_IRQ_EN_MASK                0x00000FFFu

/* LANE_ERR */
#define JBF_LANE_ERR_SLIP_SHIFT        0
#define JBF_LANE_ERR_SLIP_MASK         0x000000FFu
#define JBF_LANE_ERR_MISSING_SHIFT     8
#define JBF_LANE_ERR_MISSING_MASK      0x0000FF00u
#define JBF_LANE_ERR_LOST_SHIFT        16
#define JBF_LANE_ERR_LOST_MASK         0x00FF0000u
#define JBF_LANE_ERR_OVERFLOW_SHIFT    24
#define JBF_LANE_ERR_OVERFLOW_MASK     0xFF000000u

/* LANE_SILENT and LANE_EN */
#define JBF_LANE_SILENT_SHIFT          0
#define JBF_LANE_SILENT_MASK           0x000000FFu
#define JBF_LANE_EN_SHIFT              0
#define JBF_LANE_EN_MASK               0x000000FFu

/* POSITION */
#define JBF_POSITION_FRAME_SHIFT       0
#define JBF_POSITION_FRAME_MASK        0x0000FFFFu
#define JBF_POSITION_FIRING_SHIFT      16
#define JBF_POSITION_FIRING_MASK       0x03FF0000u

/* Counters, saturating at all ones */
#define JBF_COUNT_MAX                  0xFFFFFFFFu

/* FIRING_COUNT */
#define JBF_FIRING_COUNT_SHIFT         0
#define JBF_FIRING_COUNT_MASK          0x000007FFu

/* ARRAY */
#define JBF_ARRAY_TYPE_SHIFT           0
#define JBF_ARRAY_TYPE_MASK            0x00000003u
#define JBF_ARRAY_TYPE_LINEAR          0u
#define JBF_ARRAY_TYPE_CURVED          1u
#define JBF_ARRAY_TYPE_PHASED          2u
#define JBF_ARRAY_LAST_SHIFT           8
#define JBF_ARRAY_LAST_MASK            0x00007F00u

/* CURVE_RADIUS */
#define JBF_CURVE_RADIUS_SHIFT         0
#define JBF_CURVE_RADIUS_MASK          0x00FFFFFFu

/* NCO_STEP */
#define JBF_NCO_STEP_SHIFT             0
#define JBF_NCO_STEP_MASK              0x0000FFFFu

/* DEMOD */
#define JBF_DEMOD_DC_SHIFT_SHIFT       0
#define JBF_DEMOD_DC_SHIFT_MASK        0x0000000Fu

/* APOD */
#define JBF_APOD_FNUMBER_SHIFT         0
#define JBF_APOD_FNUMBER_MASK          0x000000FFu
#define JBF_APOD_WINDOW_SHIFT          8
#define JBF_APOD_WINDOW_MASK           0x00000300u
#define JBF_APOD_WINDOW_RECT           0u
#define JBF_APOD_WINDOW_HANN           1u
#define JBF_APOD_WINDOW_TUKEY          2u
#define JBF_APOD_TUKEY_SHIFT           16
#define JBF_APOD_TUKEY_MASK            0x00FF0000u

/* APOD_COS */
#define JBF_APOD_COS_SHIFT             0
#define JBF_APOD_COS_MASK              0x0000FFFFu

/* READ_LAG */
#define JBF_READ_LAG_SHIFT             0
#define JBF_READ_LAG_MASK              0x00000FFFu

/* SYS_OFFSET */
#define JBF_SYS_OFFSET_SHIFT           0
#define JBF_SYS_OFFSET_MASK            0x00FFFFFFu

/* POST */
#define JBF_POST_DECIM_SHIFT           0
#define JBF_POST_DECIM_MASK            0x00000003u
#define JBF_POST_WIDE_SHIFT            8
#define JBF_POST_WIDE_MASK             0x00000100u
/* Output gain, unsigned 8.8 (0x0100 is 1.0) */
#define JBF_POST_GAIN_SHIFT            16
#define JBF_POST_GAIN_MASK             0xFFFF0000u

/* TX_APERTURE */
#define JBF_TX_APERTURE_SHIFT          0
#define JBF_TX_APERTURE_MASK           0x001FFFFFu

/* PATTERN_LO and PATTERN_HI, two bits per half-cycle */
#define JBF_PATTERN_LEVEL_SHIFT(h)     (2u * ((uint32_t)(h) & 15u))
#define JBF_PATTERN_LEVEL_MASK(h)      (3u << JBF_PATTERN_LEVEL_SHIFT(h))
#define JBF_PATTERN_LEVEL_OFF          0u
#define JBF_PATTERN_LEVEL_POSITIVE     1u
#define JBF_PATTERN_LEVEL_NEGATIVE     2u

/* PATTERN_TIME */
#define JBF_PATTERN_TIME_LENGTH_SHIFT     0
#define JBF_PATTERN_TIME_LENGTH_MASK      0x0000003Fu
#define JBF_PATTERN_TIME_HALF_CYCLE_SHIFT 16
#define JBF_PATTERN_TIME_HALF_CYCLE_MASK  0x03FF0000u

/* PATTERN_CENTROID */
#define JBF_PATTERN_CENTROID_SHIFT     0
#define JBF_PATTERN_CENTROID_MASK      0x0000FFFFu

/* CHAN_MAP, one element per byte */
#define JBF_CHAN_MAP_SLOT_SHIFT(j)     (8u * ((uint32_t)(j) & 3u))
#define JBF_CHAN_MAP_SLOT_MASK(j)      (0x7Fu << JBF_CHAN_MAP_SLOT_SHIFT(j))

/* DEAD_MASK, one element per bit */
#define JBF_DEAD_MASK_ELEMENT_SHIFT(e) ((uint32_t)(e) & 31u)
#define JBF_DEAD_MASK_ELEMENT_MASK(e)  (1u << JBF_DEAD_MASK_ELEMENT_SHIFT(e))

/* GAIN_TRIM, two slots per word */
#define JBF_GAIN_TRIM_EVEN_SHIFT       0
#define JBF_GAIN_TRIM_EVEN_MASK        0x00000FFFu
#define JBF_GAIN_TRIM_ODD_SHIFT        16
#define JBF_GAIN_TRIM_ODD_MASK         0x0FFF0000u

/* ELEMENT_X and ELEMENT_Z */
#define JBF_ELEMENT_POS_SHIFT          0
#define JBF_ELEMENT_POS_MASK           0x001FFFFFu
#define JBF_ELEMENT_FRAC_SHIFT         24
#define JBF_ELEMENT_FRAC_MASK          0x3F000000u

/* Scan table word 0 */
#define JBF_SCAN_BEAMS_M1_SHIFT        0
#define JBF_SCAN_BEAMS_M1_MASK         0x00000003u
#define JBF_SCAN_MLA_SPACING_SHIFT     2
#define JBF_SCAN_MLA_SPACING_MASK      0x000003FCu
#define JBF_SCAN_DEPTH_SHIFT           10
#define JBF_SCAN_DEPTH_MASK            0x003FFC00u
#define JBF_SCAN_PATTERN_SHIFT         22
#define JBF_SCAN_PATTERN_MASK          0x00C00000u

/* Scan table word 1 */
#define JBF_SCAN_PRI_SHIFT             0
#define JBF_SCAN_PRI_MASK              0x0000FFFFu
#define JBF_SCAN_TX_ANGLE_SHIFT        16
#define JBF_SCAN_TX_ANGLE_MASK         0x01FF0000u

/* Firing table entry */
#define JBF_FIRING_MODE_SHIFT          0
#define JBF_FIRING_MODE_MASK           0x00000003u
#define JBF_FIRING_MODE_FOCUSED        0u
#define JBF_FIRING_MODE_PLANE          1u
#define JBF_FIRING_MODE_DIVERGING      2u
#define JBF_FIRING_SCAN_INDEX_SHIFT    2
#define JBF_FIRING_SCAN_INDEX_MASK     0x0000003Cu
#define JBF_FIRING_ORIGIN_SHIFT        6
#define JBF_FIRING_ORIGIN_MASK         0x0000FFC0u
#define JBF_FIRING_ANGLE_SHIFT         16
#define JBF_FIRING_ANGLE_MASK          0x01FF0000u
#define JBF_FIRING_FOCUS_SHIFT         25
#define JBF_FIRING_FOCUS_MASK          0xFE000000u

/* Place a value into a field, and extract one */
#define JBF_FIELD(name, value)                                                 \
  ((((uint32_t)(value)) << name##_SHIFT) & name##_MASK)
#define JBF_FIELD_GET(name, word)                                              \
  ((((uint32_t)(word)) & name##_MASK) >> name##_SHIFT)

#endif /* JBF_REGS_H */
