/* Rotuma-OFA registers */

#ifndef RTM_REGS_H
#define RTM_REGS_H

#include <stdint.h>

/* Register offsets */
#define RTM_REG_ID 0x000u
#define RTM_REG_BUILD_STAGES 0x004u
#define RTM_REG_BUILD_LINES 0x008u
#define RTM_REG_BUILD_OPTIONS 0x00Cu
#define RTM_REG_CMD 0x010u
#define RTM_REG_STATUS 0x014u
#define RTM_REG_STICKY 0x018u
#define RTM_REG_IRQ_RAW 0x020u
#define RTM_REG_IRQ_EN 0x024u
#define RTM_REG_IRQ_STATUS 0x028u
#define RTM_REG_ERR_STATUS 0x030u
#define RTM_REG_ERR_ADDR 0x034u
#define RTM_REG_DESC_TAG 0x040u
#define RTM_REG_DESC_FLAGS 0x044u
#define RTM_REG_IN_BASE 0x048u
#define RTM_REG_IN_STRIDE 0x04Cu
#define RTM_REG_PYR_BASE 0x050u
#define RTM_REG_PREV_BASE 0x054u
#define RTM_REG_PREV2_BASE 0x058u
#define RTM_REG_WORK_BASE 0x05Cu
#define RTM_REG_FLOW_BASE 0x060u
#define RTM_REG_FLOW_STRIDE 0x064u
#define RTM_REG_CONF_BASE 0x068u
#define RTM_REG_CONF_STRIDE 0x06Cu
#define RTM_REG_SIZE 0x080u
#define RTM_REG_MODE 0x084u
#define RTM_REG_CAPS 0x088u
#define RTM_REG_THRESH 0x08Cu
#define RTM_REG_BUDGET 0x090u
#define RTM_REG_ALPHA2 0x094u
#define RTM_REG_PYR_KERNEL 0x098u
#define RTM_REG_PREFILTER 0x09Cu
#define RTM_REG_DERIV 0x0A0u
#define RTM_REG_CONF_MAP 0x0A4u
#define RTM_REG_AXI_ATTR 0x0A8u
#define RTM_REG_CQ_TAG 0x100u
#define RTM_REG_CQ_STATUS 0x104u
#define RTM_REG_CQ_PASSES 0x108u
#define RTM_REG_CQ_CYCLES 0x10Cu
#define RTM_REG_CQ_RD_BYTES 0x110u
#define RTM_REG_CQ_WR_BYTES 0x114u
#define RTM_REG_CQ_CLAMPED 0x118u
#define RTM_REG_CQ_PREEMPTS 0x11Cu
#define RTM_REG_CQ_PREEMPT_CYCLES 0x120u
#define RTM_REG_SCHED 0x1C0u
#define RTM_REG_GSTATUS 0x1C4u
#define RTM_REG_GCMD 0x1C8u

/* Context pages. The ID, BUILD and global registers read the same from both. */
#define RTM_NUM_CTX 2
#define RTM_PAGE_STRIDE 0x200u
#define RTM_CTX_REG(ctx, reg) ((uint32_t)(ctx) * RTM_PAGE_STRIDE + (uint32_t)(reg))

/* ID */
#define RTM_ID_VALUE 0x52544D41u

/* BUILD_STAGES */
#define RTM_BUILD_STAGES_SHIFT 0
#define RTM_BUILD_STAGES_MASK 0x000000FFu
#define RTM_BUILD_CHAINS_SHIFT 8
#define RTM_BUILD_CHAINS_MASK 0x0000FF00u
#define RTM_BUILD_CHAIN_W_SHIFT 16
#define RTM_BUILD_CHAIN_W_MASK 0xFFFF0000u

/* BUILD_LINES */
#define RTM_BUILD_LINE_W_SHIFT 0
#define RTM_BUILD_LINE_W_MASK 0x0000FFFFu
#define RTM_BUILD_MAX_WIDTH_SHIFT 16
#define RTM_BUILD_MAX_WIDTH_MASK 0xFFFF0000u

/* BUILD_OPTIONS */
#define RTM_BUILD_SPAD_SHIFT 0
#define RTM_BUILD_SPAD_MASK 0x00000001u
#define RTM_BUILD_POST_SHIFT 1
#define RTM_BUILD_POST_MASK 0x00000002u
#define RTM_BUILD_TRI_SHIFT 2
#define RTM_BUILD_TRI_MASK 0x00000004u

/* CMD */
#define RTM_CMD_PUSH_SHIFT 0
#define RTM_CMD_PUSH_MASK 0x00000001u
#define RTM_CMD_POP_SHIFT 1
#define RTM_CMD_POP_MASK 0x00000002u
#define RTM_CMD_ABORT_SHIFT 2
#define RTM_CMD_ABORT_MASK 0x00000004u
#define RTM_CMD_ERR_CLEAR_SHIFT 3
#define RTM_CMD_ERR_CLEAR_MASK 0x00000008u

/* STATUS */
#define RTM_STATUS_BUSY_SHIFT 0
#define RTM_STATUS_BUSY_MASK 0x00000001u
#define RTM_STATUS_HALTED_SHIFT 1
#define RTM_STATUS_HALTED_MASK 0x00000002u
#define RTM_STATUS_DRAINED_SHIFT 2
#define RTM_STATUS_DRAINED_MASK 0x00000004u
#define RTM_STATUS_ABORTING_SHIFT 3
#define RTM_STATUS_ABORTING_MASK 0x00000008u
#define RTM_STATUS_DQ_COUNT_SHIFT 4
#define RTM_STATUS_DQ_COUNT_MASK 0x000000F0u
#define RTM_STATUS_CQ_COUNT_SHIFT 8
#define RTM_STATUS_CQ_COUNT_MASK 0x00000F00u
#define RTM_STATUS_PREEMPTED_SHIFT 12
#define RTM_STATUS_PREEMPTED_MASK 0x00001000u

/* SCHED */
#define RTM_SCHED_MODE_SHIFT 0
#define RTM_SCHED_MODE_MASK 0x00000003u

/* GSTATUS, bit c of PREEMPTED and SAVED for context c */
#define RTM_GSTATUS_DRAINED_SHIFT 0
#define RTM_GSTATUS_DRAINED_MASK 0x00000001u
#define RTM_GSTATUS_RUNNING_SHIFT 1
#define RTM_GSTATUS_RUNNING_MASK 0x00000002u
#define RTM_GSTATUS_RUN_CTX_SHIFT 2
#define RTM_GSTATUS_RUN_CTX_MASK 0x00000004u
#define RTM_GSTATUS_PREEMPTED_SHIFT 4
#define RTM_GSTATUS_PREEMPTED_MASK 0x00000030u
#define RTM_GSTATUS_SAVED_SHIFT 6
#define RTM_GSTATUS_SAVED_MASK 0x000000C0u
#define RTM_GSTATUS_MODE_SHIFT 8
#define RTM_GSTATUS_MODE_MASK 0x00000300u

/* GCMD */
#define RTM_GCMD_ABORT_SHIFT 0
#define RTM_GCMD_ABORT_MASK 0x00000001u

/* STICKY */
#define RTM_STICKY_OVERFLOW_SHIFT 0
#define RTM_STICKY_OVERFLOW_MASK 0x00000001u
#define RTM_STICKY_STRAY_SHIFT 1
#define RTM_STICKY_STRAY_MASK 0x00000002u

/* IRQ_RAW, IRQ_EN and IRQ_STATUS */
#define RTM_IRQ_W 5
#define RTM_IRQ_DONE_SHIFT 0
#define RTM_IRQ_DONE_MASK 0x00000001u
#define RTM_IRQ_ERROR_SHIFT 1
#define RTM_IRQ_ERROR_MASK 0x00000002u
#define RTM_IRQ_ABORTED_SHIFT 2
#define RTM_IRQ_ABORTED_MASK 0x00000004u
#define RTM_IRQ_OVERFLOW_SHIFT 3
#define RTM_IRQ_OVERFLOW_MASK 0x00000008u
#define RTM_IRQ_STRAY_SHIFT 4
#define RTM_IRQ_STRAY_MASK 0x00000010u

/* ERR_STATUS */
#define RTM_ERR_CODE_SHIFT 0
#define RTM_ERR_CODE_MASK 0x000000FFu
#define RTM_ERR_CHANNEL_SHIFT 8
#define RTM_ERR_CHANNEL_MASK 0x00000F00u
#define RTM_ERR_RESP_SHIFT 12
#define RTM_ERR_RESP_MASK 0x00003000u
#define RTM_ERR_VALID_SHIFT 31
#define RTM_ERR_VALID_MASK 0x80000000u

/* DESC_FLAGS */
#define RTM_FLAG_SEQ_START_SHIFT 0
#define RTM_FLAG_SEQ_START_MASK 0x00000001u
#define RTM_FLAG_PREV_VALID_SHIFT 1
#define RTM_FLAG_PREV_VALID_MASK 0x00000002u

/* SIZE */
#define RTM_SIZE_WIDTH_SHIFT 0
#define RTM_SIZE_WIDTH_MASK 0x00000FFFu
#define RTM_SIZE_HEIGHT_SHIFT 16
#define RTM_SIZE_HEIGHT_MASK 0x0FFF0000u

/* MODE */
#define RTM_MODE_LEVELS_SHIFT 0
#define RTM_MODE_LEVELS_MASK 0x00000007u
#define RTM_MODE_TRI_SHIFT 4
#define RTM_MODE_TRI_MASK 0x00000010u

/* CAPS, passes per level */
#define RTM_CAPS_L1_SHIFT 0
#define RTM_CAPS_L1_MASK 0x000000FFu
#define RTM_CAPS_L2_SHIFT 8
#define RTM_CAPS_L2_MASK 0x0000FF00u
#define RTM_CAPS_L3_SHIFT 16
#define RTM_CAPS_L3_MASK 0x00FF0000u
#define RTM_CAPS_L4_SHIFT 24
#define RTM_CAPS_L4_MASK 0xFF000000u
#define RTM_MAX_ITERATIONS 512u

/* THRESH */
#define RTM_THRESH_VALUE_SHIFT 0
#define RTM_THRESH_VALUE_MASK 0x0000FFFFu

/* BUDGET */
#define RTM_BUDGET_CYCLES_SHIFT 0
#define RTM_BUDGET_CYCLES_MASK 0xFFFFFFFFu

/* ALPHA2 */
#define RTM_ALPHA2_VALUE_SHIFT 0
#define RTM_ALPHA2_VALUE_MASK 0x0000FFFFu

/* PYR_KERNEL */
#define RTM_KERNEL_K0_SHIFT 0
#define RTM_KERNEL_K0_MASK 0x000001FFu
#define RTM_KERNEL_K1_SHIFT 16
#define RTM_KERNEL_K1_MASK 0x00FF0000u
#define RTM_KERNEL_K2_SHIFT 24
#define RTM_KERNEL_K2_MASK 0xFF000000u
#define RTM_KERNEL_SUM 256u

/* PREFILTER */
#define RTM_PREFILTER_P0_SHIFT 0
#define RTM_PREFILTER_P0_MASK 0x0000FFFFu
#define RTM_PREFILTER_P1_SHIFT 16
#define RTM_PREFILTER_P1_MASK 0xFFFF0000u
#define RTM_PREFILTER_SUM 16384u

/* DERIV */
#define RTM_DERIV_D1_SHIFT 0
#define RTM_DERIV_D1_MASK 0x0000FFFFu

/* CONF_MAP */
#define RTM_CONF_MAP_GAIN_SHIFT 0
#define RTM_CONF_MAP_GAIN_MASK 0x0000FFFFu

/* AXI_ATTR */
#define RTM_ATTR_ARCACHE_SHIFT 0
#define RTM_ATTR_ARCACHE_MASK 0x0000000Fu
#define RTM_ATTR_ARPROT_SHIFT 4
#define RTM_ATTR_ARPROT_MASK 0x00000070u
#define RTM_ATTR_AWCACHE_SHIFT 8
#define RTM_ATTR_AWCACHE_MASK 0x00000F00u
#define RTM_ATTR_AWPROT_SHIFT 12
#define RTM_ATTR_AWPROT_MASK 0x00007000u

/* Reset values */
#define RTM_RST_SIZE 0x04380780u
#define RTM_RST_MODE 0x00000004u
#define RTM_RST_CAPS 0x10100804u
#define RTM_RST_ALPHA2 0x00000640u
#define RTM_RST_PYR_KERNEL 0x0E3F0066u
#define RTM_RST_PREFILTER 0x0E652336u
#define RTM_RST_DERIV 0x00001CE3u
#define RTM_RST_CONF_MAP 0x00000800u
#define RTM_RST_AXI_ATTR 0x00000303u

/* CQ_STATUS */
#define RTM_CQS_OUTCOME_SHIFT 0
#define RTM_CQS_OUTCOME_MASK 0x00000003u
#define RTM_CQS_SEQ_START_SHIFT 2
#define RTM_CQS_SEQ_START_MASK 0x00000004u
#define RTM_CQS_NO_FLOW_SHIFT 3
#define RTM_CQS_NO_FLOW_MASK 0x00000008u
#define RTM_CQS_DEADLINE_SHIFT 4
#define RTM_CQS_DEADLINE_MASK 0x00000010u
#define RTM_CQS_DL_LEVEL_SHIFT 5
#define RTM_CQS_DL_LEVEL_MASK 0x000000E0u
#define RTM_CQS_EARLY_SHIFT 8
#define RTM_CQS_EARLY_MASK 0x00000F00u
#define RTM_CQS_DL_PASS_SHIFT 16
#define RTM_CQS_DL_PASS_MASK 0x00FF0000u
#define RTM_CQS_ERR_CODE_SHIFT 24
#define RTM_CQS_ERR_CODE_MASK 0xFF000000u

/* CQ_PASSES, passes run per level */
#define RTM_CQ_PASSES_L1_SHIFT 0
#define RTM_CQ_PASSES_L1_MASK 0x000000FFu
#define RTM_CQ_PASSES_L2_SHIFT 8
#define RTM_CQ_PASSES_L2_MASK 0x0000FF00u
#define RTM_CQ_PASSES_L3_SHIFT 16
#define RTM_CQ_PASSES_L3_MASK 0x00FF0000u
#define RTM_CQ_PASSES_L4_SHIFT 24
#define RTM_CQ_PASSES_L4_MASK 0xFF000000u

/* Memory word fields */
#define RTM_FLOW_U_SHIFT 0
#define RTM_FLOW_U_MASK 0x0000FFFFu
#define RTM_FLOW_V_SHIFT 16
#define RTM_FLOW_V_MASK 0xFFFF0000u
#define RTM_FLOW_FRAC 6
#define RTM_DU_FRAC 11
#define RTM_LUMA_FRAC 6
#define RTM_G_IX_SHIFT 0
#define RTM_G_IX_MASK 0x000000000000FFFFull
#define RTM_G_IY_SHIFT 16
#define RTM_G_IY_MASK 0x00000000FFFF0000ull
#define RTM_G_IT_SHIFT 32
#define RTM_G_IT_MASK 0x0000FFFF00000000ull
#define RTM_G_R_SHIFT 48
#define RTM_G_R_MASK 0xFFFF000000000000ull
#define RTM_GRAD_FRAC 5

/* Queues, levels and bursts */
#define RTM_DQ_DEPTH 8
#define RTM_CQ_DEPTH 8
#define RTM_MAX_LEVELS 4
#define RTM_MIN_LEVEL_DIM 4
#define RTM_BEAT_BYTES 32u
#define RTM_MAX_BURST 16
#define RTM_CMPL_W 288

/* AXI IDs: the context of the pass above the channel number */
#define RTM_AXI_ID_W 5
#define RTM_AXI_ID_CTX_BIT 4
#define RTM_AXI_ID(ctx, ch) (((uint32_t)(ctx) << RTM_AXI_ID_CTX_BIT) | (uint32_t)(ch))

/* Scheduling modes */
enum rtm_sched_mode {
  RTM_SCHED_EQUAL = 0,
  RTM_SCHED_CTX0_HIGH = 1,
  RTM_SCHED_CTX1_HIGH = 2
};

/* Completion outcomes */
enum rtm_outcome {
  RTM_OUT_DONE = 0,
  RTM_OUT_ERROR = 1,
  RTM_OUT_ABORTED = 2
};

/* Error codes */
enum rtm_err_code {
  RTM_ERR_NONE = 0x00,
  RTM_ERR_SIZE = 0x01,
  RTM_ERR_LEVELS = 0x02,
  RTM_ERR_ALIGN = 0x03,
  RTM_ERR_CAP = 0x04,
  RTM_ERR_MODE = 0x05,
  RTM_ERR_KERNEL = 0x06,
  RTM_ERR_ALPHA = 0x07,
  RTM_ERR_AXI_READ = 0x10,
  RTM_ERR_AXI_WRITE = 0x11
};

/* Pass kinds */
enum rtm_pass_kind {
  RTM_PASS_PYR = 0,
  RTM_PASS_SOLVE0 = 1,
  RTM_PASS_SOLVE = 2,
  RTM_PASS_FINAL = 3,
  RTM_PASS_PROP = 4,
  RTM_PASS_ZERO = 5,
  RTM_PASS_GRAD = 6,
  RTM_PASS_COPY = 7
};

/* DMA channels, bits 3:0 of their AXI IDs */
enum rtm_channel {
  RTM_CH_RD0 = 0,
  RTM_CH_RD1 = 1,
  RTM_CH_RD2 = 2,
  RTM_CH_RD3 = 3,
  RTM_CH_RD4 = 4,
  RTM_CH_RD5 = 5,
  RTM_CH_WR0 = 6,
  RTM_CH_WR1 = 7,
  RTM_CH_WR2 = 8,
  RTM_CH_WR3 = 9,
  RTM_CH_WR4 = 10
};

/* Channels of SPILL and RESTORE */
#define RTM_COPY_BLOCK_RD 5
#define RTM_COPY_BLOCK_WR 6
#define RTM_COPY_FLOW_RD 4
#define RTM_COPY_FLOW_WR 7
#define RTM_COPY_OVERHEAD 512u

/* Level sizes */
static inline uint32_t rtm_level_width(uint32_t width0, int level)
{
  uint32_t width = width0;
  int l;

  for (l = 0; l < level; l++) {
    width = (width + 1u) >> 1;
  }
  return width;
}

static inline uint32_t rtm_level_height(uint32_t height0, int level)
{
  return rtm_level_width(height0, level);
}

/* Row strides in bytes */
static inline uint32_t rtm_roundup32(uint32_t bytes)
{
  return (bytes + 31u) & ~31u;
}

static inline uint32_t rtm_luma_stride(uint32_t width)
{
  return rtm_roundup32(2u * width);
}

static inline uint32_t rtm_flow_stride(uint32_t width)
{
  return rtm_roundup32(4u * width);
}

static inline uint32_t rtm_grad_stride(uint32_t width)
{
  return rtm_roundup32(8u * width);
}

/* Pyramid buffer at PYR_BASE, PREV_BASE and PREV2_BASE */
static inline uint32_t rtm_pyramid_level_offset(uint32_t width0, uint32_t height0, int level)
{
  uint32_t offset = 0;
  int l;

  for (l = 1; l < level; l++) {
    offset += rtm_luma_stride(rtm_level_width(width0, l)) * rtm_level_height(height0, l);
  }
  return offset;
}

static inline uint32_t rtm_pyramid_bytes(uint32_t width0, uint32_t height0, int levels)
{
  return rtm_pyramid_level_offset(width0, height0, levels + 1);
}

/* Work buffer at WORK_BASE */
static inline uint32_t rtm_work_block_bytes(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return height * (rtm_grad_stride(width) + 2u * rtm_flow_stride(width));
}

static inline uint32_t rtm_work_grad_offset(uint32_t width0, uint32_t height0, int level)
{
  uint32_t offset = 0;
  int l;

  for (l = 1; l < level; l++) {
    offset += rtm_work_block_bytes(width0, height0, l);
  }
  return offset;
}

static inline uint32_t rtm_work_du_offset(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return rtm_work_grad_offset(width0, height0, level) + height * rtm_grad_stride(width);
}

static inline uint32_t rtm_work_du2_offset(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return rtm_work_du_offset(width0, height0, level) + height * rtm_flow_stride(width);
}

static inline uint32_t rtm_work_bytes(uint32_t width0, uint32_t height0, int levels)
{
  return rtm_work_grad_offset(width0, height0, levels + 1);
}

/* Scratchpad image segments of a level, in beats */
static inline uint32_t rtm_image_block_beats(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return height * (rtm_grad_stride(width) + rtm_flow_stride(width)) / RTM_BEAT_BYTES;
}

static inline uint32_t rtm_image_flow_beats(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return height * rtm_flow_stride(width) / RTM_BEAT_BYTES;
}

/* The du plane of level l alone, which is what a SPILL copies of segment
   A(l) once the saved flag of G(l) is set */
static inline uint32_t rtm_image_du_beats(uint32_t width0, uint32_t height0, int level)
{
  uint32_t width = rtm_level_width(width0, level);
  uint32_t height = rtm_level_height(height0, level);

  return height * rtm_flow_stride(width) / RTM_BEAT_BYTES;
}

/* Nominal cycles of a SPILL or RESTORE of an image */
static inline uint32_t rtm_copy_cycles(uint32_t beats)
{
  if (beats == 0u) {
    return 0u;
  }
  return beats + beats / 2u + RTM_COPY_OVERHEAD;
}

#endif
