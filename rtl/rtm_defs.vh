// Rotuma-OFA shared definitions
//
// Included inside a module body. Every localparam here is a format, a field
// position or an encoding that more than one unit or the testbench relies on.

`include "rtm_widths.vh"

// Bus widths
localparam integer RTM_AXI_ADDR_W = 32;
localparam integer RTM_AXI_DATA_W = 256;
localparam integer RTM_AXI_STRB_W = 32;
localparam integer RTM_AXI_ID_W = 5;
localparam integer RTM_AXI_ID_CTX_BIT = 4;
localparam integer RTM_AXI_LEN_W = 8;
localparam integer RTM_APB_ADDR_W = 12;
localparam integer RTM_APB_DATA_W = 32;
localparam integer RTM_BEAT_BYTES = 32;
localparam integer RTM_MAX_BURST = 16;

// Dimensions
localparam integer RTM_DIM_W = 12;
localparam integer RTM_LEVEL_W = 3;
localparam integer RTM_MAX_LEVELS = 4;
localparam integer RTM_MIN_LEVEL_DIM = 4;
localparam integer RTM_CAP_W = 8;
localparam integer RTM_ROWB_W = 16;

// Pixel formats
// Level-0 luma: unsigned 10 bits in bits 9:0 of a 16-bit word.
// Pyramid luma (levels 1 to 4): unsigned Q10.6 in 16 bits.
// Flow F and upsampled flow U: signed Q9.6 per component.
// Residual du: signed Q4.11 per component.
// Gradients Ix, Iy, It: signed Q10.5.
// Reciprocal R: mantissa m in 10:0 with the leading one implied at bit 11,
//   exponent E in 15:11, value (2048 + m) * 2^-(E + 11).
localparam integer RTM_L0_BITS = 10;
localparam integer RTM_LUMA_W = 16;
localparam integer RTM_LUMA_FRAC = 6;
localparam integer RTM_FLOW_W = 16;
localparam integer RTM_FLOW_FRAC = 6;
localparam integer RTM_DU_W = 16;
localparam integer RTM_DU_FRAC = 11;
localparam integer RTM_GRAD_W = 16;
localparam integer RTM_GRAD_FRAC = 5;
localparam integer RTM_RECIP_W = 16;
localparam integer RTM_RECIP_MANT_W = 11;
localparam integer RTM_RECIP_EXP_W = 5;
localparam integer RTM_CONF_W = 8;

// Pixel word widths on streams and in memory
localparam integer RTM_PIX_LUMA_W = 16;
localparam integer RTM_PIX_FLOW_W = 32;
localparam integer RTM_PIX_GRAD_W = 64;
localparam integer RTM_PIX_CONF_W = 8;

// Flow word: u in 15:0, v in 31:16
localparam integer RTM_FLOW_U_LSB = 0;
localparam integer RTM_FLOW_V_LSB = 16;

// Gradient record fields
localparam integer RTM_G_IX_LSB = 0;
localparam integer RTM_G_IY_LSB = 16;
localparam integer RTM_G_IT_LSB = 32;
localparam integer RTM_G_R_LSB = 48;

// Luma tuple from warp to grad: unwarped, warped at x+U, warped at x-U
localparam integer RTM_TUPLE_W = 48;
localparam integer RTM_TUPLE_I0_LSB = 0;
localparam integer RTM_TUPLE_IP_LSB = 16;
localparam integer RTM_TUPLE_IM_LSB = 32;

// Solver output record: flow or du in 31:0, gradient record in 95:32
localparam integer RTM_REC_W = 96;
localparam integer RTM_REC_FLOW_LSB = 0;
localparam integer RTM_REC_G_LSB = 32;

// Propagated record from prop to post: flow F in 31:0, du in 63:32,
// gradient record in 127:64
localparam integer RTM_PREC_W = 128;
localparam integer RTM_PREC_F_LSB = 0;
localparam integer RTM_PREC_DU_LSB = 32;
localparam integer RTM_PREC_G_LSB = 64;

// Arithmetic constants
localparam integer RTM_AVG_MUL = 43691;
localparam integer RTM_AVG_SHIFT = 19;
localparam integer RTM_S_W = 24;
localparam integer RTM_T_W = 24;
localparam integer RTM_T_FRAC = 20;
localparam integer RTM_COEF_W = 16;
localparam integer RTM_COEF_FRAC = 14;
localparam integer RTM_KERNEL_SUM = 256;
localparam integer RTM_SEED_BITS = 7;
localparam integer RTM_ACC_W = 48;

// Warp line cache
localparam integer RTM_WARP_ABOVE = 32;
localparam integer RTM_WARP_BELOW = 33;
localparam integer RTM_WARP_ROWS = 68;

// Pass kinds
localparam [2:0] RTM_PASS_PYR = 3'd0;
localparam [2:0] RTM_PASS_SOLVE0 = 3'd1;
localparam [2:0] RTM_PASS_SOLVE = 3'd2;
localparam [2:0] RTM_PASS_FINAL = 3'd3;
localparam [2:0] RTM_PASS_PROP = 3'd4;
localparam [2:0] RTM_PASS_ZERO = 3'd5;
localparam [2:0] RTM_PASS_GRAD = 3'd6;
localparam [2:0] RTM_PASS_COPY = 3'd7;

// Scratchpad port of the DMA. Addresses count 32-byte beats. Read data return
// in request order, from RTM_SPAD_RD_LAT to RTM_SPAD_RD_MAX_LAT cycles after
// the handshake, and a read channel has at most RTM_SPAD_RD_OUT reads in
// flight.
localparam integer RTM_SPAD_ADDR_W = 14;
localparam integer RTM_SPAD_RD_LAT = 4;
localparam integer RTM_SPAD_RD_MAX_LAT = 24;
localparam integer RTM_SPAD_RD_OUT = 5;
localparam integer RTM_SPAD_MAX_KIB = 512;

// DMA channels and AXI IDs. The ID is the channel number with the context
// of the pass in its top bit.
localparam integer RTM_NUM_RD = 6;
localparam integer RTM_NUM_WR = 5;
localparam integer RTM_NUM_CH = 11;
localparam integer RTM_CH_W = 4;
localparam [3:0] RTM_CH_RD0 = 4'd0;
localparam [3:0] RTM_CH_RD1 = 4'd1;
localparam [3:0] RTM_CH_RD2 = 4'd2;
localparam [3:0] RTM_CH_RD3 = 4'd3;
localparam [3:0] RTM_CH_RD4 = 4'd4;
localparam [3:0] RTM_CH_RD5 = 4'd5;
localparam [3:0] RTM_CH_WR0 = 4'd6;
localparam [3:0] RTM_CH_WR1 = 4'd7;
localparam [3:0] RTM_CH_WR2 = 4'd8;
localparam [3:0] RTM_CH_WR3 = 4'd9;
localparam [3:0] RTM_CH_WR4 = 4'd10;

// Pass configuration bus from rtm_seq, stable from pass_start to the next.
// In a striped SOLVE pass width is the read width of the stripe, sx0 its first
// read column in the level, sw the number of core columns written, and
// core_lo and core_hi the first and last core column counted from sx0.
// A split pass is divided between the two chains at cut, counted from sx0 and
// a multiple of 8 columns of the level. Chain 0 reads [0, min(width, cut + S))
// and chain 1 [max(0, cut - S), width), and chain 0 owns the core columns
// below cut. Split is clear in one-chain builds and in bypass passes.
localparam integer RTM_PCFG_KIND_LSB = 0;
localparam integer RTM_PCFG_LEVEL_LSB = 3;
localparam integer RTM_PCFG_WIDTH_LSB = 6;
localparam integer RTM_PCFG_HEIGHT_LSB = 18;
localparam integer RTM_PCFG_NLEVELS_LSB = 30;
localparam integer RTM_PCFG_TRI_BIT = 33;
localparam integer RTM_PCFG_COARSEST_BIT = 34;
localparam integer RTM_PCFG_OUTPUT_BIT = 35;
localparam integer RTM_PCFG_DU_ZERO_BIT = 36;
localparam integer RTM_PCFG_G_READ_BIT = 37;
localparam integer RTM_PCFG_K0_LSB = 38;
localparam integer RTM_PCFG_K1_LSB = 47;
localparam integer RTM_PCFG_K2_LSB = 55;
localparam integer RTM_PCFG_P0_LSB = 63;
localparam integer RTM_PCFG_P1_LSB = 79;
localparam integer RTM_PCFG_D1_LSB = 95;
localparam integer RTM_PCFG_ALPHA2_LSB = 111;
localparam integer RTM_PCFG_GAIN_LSB = 127;
localparam integer RTM_PCFG_STRIPED_BIT = 143;
localparam integer RTM_PCFG_SX0_LSB = 144;
localparam integer RTM_PCFG_SW_LSB = 156;
localparam integer RTM_PCFG_CORE_LO_LSB = 168;
localparam integer RTM_PCFG_CORE_HI_LSB = 180;
localparam integer RTM_PCFG_SPLIT_BIT = 192;
localparam integer RTM_PCFG_CUT_LSB = 193;
localparam integer RTM_PCFG_W = `RTM_PCFG_W;

// APB register offsets
localparam [11:0] RTM_REG_ID = 12'h000;
localparam [11:0] RTM_REG_BUILD_STAGES = 12'h004;
localparam [11:0] RTM_REG_BUILD_LINES = 12'h008;
localparam [11:0] RTM_REG_BUILD_OPTIONS = 12'h00C;
localparam [11:0] RTM_REG_CMD = 12'h010;
localparam [11:0] RTM_REG_STATUS = 12'h014;
localparam [11:0] RTM_REG_STICKY = 12'h018;
localparam [11:0] RTM_REG_IRQ_RAW = 12'h020;
localparam [11:0] RTM_REG_IRQ_EN = 12'h024;
localparam [11:0] RTM_REG_IRQ_STATUS = 12'h028;
localparam [11:0] RTM_REG_ERR_STATUS = 12'h030;
localparam [11:0] RTM_REG_ERR_ADDR = 12'h034;
localparam [11:0] RTM_REG_DESC_TAG = 12'h040;
localparam [11:0] RTM_REG_DESC_FLAGS = 12'h044;
localparam [11:0] RTM_REG_IN_BASE = 12'h048;
localparam [11:0] RTM_REG_IN_STRIDE = 12'h04C;
localparam [11:0] RTM_REG_PYR_BASE = 12'h050;
localparam [11:0] RTM_REG_PREV_BASE = 12'h054;
localparam [11:0] RTM_REG_PREV2_BASE = 12'h058;
localparam [11:0] RTM_REG_WORK_BASE = 12'h05C;
localparam [11:0] RTM_REG_FLOW_BASE = 12'h060;
localparam [11:0] RTM_REG_FLOW_STRIDE = 12'h064;
localparam [11:0] RTM_REG_CONF_BASE = 12'h068;
localparam [11:0] RTM_REG_CONF_STRIDE = 12'h06C;
localparam [11:0] RTM_REG_SIZE = 12'h080;
localparam [11:0] RTM_REG_MODE = 12'h084;
localparam [11:0] RTM_REG_CAPS = 12'h088;
localparam [11:0] RTM_REG_THRESH = 12'h08C;
localparam [11:0] RTM_REG_BUDGET = 12'h090;
localparam [11:0] RTM_REG_ALPHA2 = 12'h094;
localparam [11:0] RTM_REG_PYR_KERNEL = 12'h098;
localparam [11:0] RTM_REG_PREFILTER = 12'h09C;
localparam [11:0] RTM_REG_DERIV = 12'h0A0;
localparam [11:0] RTM_REG_CONF_MAP = 12'h0A4;
localparam [11:0] RTM_REG_AXI_ATTR = 12'h0A8;
localparam [11:0] RTM_REG_CQ_TAG = 12'h100;
localparam [11:0] RTM_REG_CQ_STATUS = 12'h104;
localparam [11:0] RTM_REG_CQ_PASSES = 12'h108;
localparam [11:0] RTM_REG_CQ_CYCLES = 12'h10C;
localparam [11:0] RTM_REG_CQ_RD_BYTES = 12'h110;
localparam [11:0] RTM_REG_CQ_WR_BYTES = 12'h114;
localparam [11:0] RTM_REG_CQ_CLAMPED = 12'h118;
localparam [11:0] RTM_REG_CQ_PREEMPTS = 12'h11C;
localparam [11:0] RTM_REG_CQ_PREEMPT_CYCLES = 12'h120;

// Context pages and global registers. Context c sees its page at offset
// c * RTM_PAGE_STRIDE. The identification, build and global registers read
// the same from both pages.
localparam integer RTM_NUM_CTX = `RTM_NUM_CTX;
localparam [11:0] RTM_PAGE_STRIDE = 12'h200;
localparam [11:0] RTM_REG_SCHED = 12'h1C0;
localparam [11:0] RTM_REG_GSTATUS = 12'h1C4;
localparam [11:0] RTM_REG_GCMD = 12'h1C8;

// ID register value ("RTMA")
localparam [31:0] RTM_ID_VALUE = 32'h52544D41;

// CMD bits
localparam integer RTM_CMD_PUSH = 0;
localparam integer RTM_CMD_POP = 1;
localparam integer RTM_CMD_ABORT = 2;
localparam integer RTM_CMD_ERR_CLEAR = 3;

// STATUS fields
localparam integer RTM_STATUS_BUSY = 0;
localparam integer RTM_STATUS_HALTED = 1;
localparam integer RTM_STATUS_DRAINED = 2;
localparam integer RTM_STATUS_ABORTING = 3;
localparam integer RTM_STATUS_DQ_COUNT_LSB = 4;
localparam integer RTM_STATUS_CQ_COUNT_LSB = 8;
localparam integer RTM_STATUS_PREEMPTED = 12;

// SCHED modes, taking effect at the next pass boundary
localparam integer RTM_SCHED_MODE_LSB = 0;
localparam [1:0] RTM_SCHED_EQUAL = 2'd0;
localparam [1:0] RTM_SCHED_CTX0_HIGH = 2'd1;
localparam [1:0] RTM_SCHED_CTX1_HIGH = 2'd2;

// GSTATUS fields
localparam integer RTM_GSTATUS_DRAINED = 0;
localparam integer RTM_GSTATUS_RUNNING = 1;
localparam integer RTM_GSTATUS_RUN_CTX = 2;
localparam integer RTM_GSTATUS_PREEMPTED_LSB = 4;
localparam integer RTM_GSTATUS_SAVED_LSB = 6;
localparam integer RTM_GSTATUS_MODE_LSB = 8;

// GCMD bits
localparam integer RTM_GCMD_ABORT = 0;

// STICKY bits (write 1 to clear)
localparam integer RTM_STICKY_OVERFLOW = 0;
localparam integer RTM_STICKY_STRAY = 1;

// Interrupt bits
localparam integer RTM_IRQ_DONE = 0;
localparam integer RTM_IRQ_ERROR = 1;
localparam integer RTM_IRQ_ABORTED = 2;
localparam integer RTM_IRQ_OVERFLOW = 3;
localparam integer RTM_IRQ_STRAY = 4;
localparam integer RTM_IRQ_W = 5;

// ERR_STATUS fields
localparam integer RTM_ERR_CODE_LSB = 0;
localparam integer RTM_ERR_CHANNEL_LSB = 8;
localparam integer RTM_ERR_RESP_LSB = 12;
localparam integer RTM_ERR_VALID_BIT = 31;

// Error codes
localparam [7:0] RTM_ERR_NONE = 8'h00;
localparam [7:0] RTM_ERR_SIZE = 8'h01;
localparam [7:0] RTM_ERR_LEVELS = 8'h02;
localparam [7:0] RTM_ERR_ALIGN = 8'h03;
localparam [7:0] RTM_ERR_CAP = 8'h04;
localparam [7:0] RTM_ERR_MODE = 8'h05;
localparam [7:0] RTM_ERR_KERNEL = 8'h06;
localparam [7:0] RTM_ERR_ALPHA = 8'h07;
localparam [7:0] RTM_ERR_AXI_READ = 8'h10;
localparam [7:0] RTM_ERR_AXI_WRITE = 8'h11;

// DESC_FLAGS bits
localparam integer RTM_FLAG_SEQ_START = 0;
localparam integer RTM_FLAG_PREV_VALID = 1;

// MODE fields
localparam integer RTM_MODE_LEVELS_LSB = 0;
localparam integer RTM_MODE_TRI_BIT = 4;

// AXI_ATTR fields
localparam integer RTM_ATTR_ARCACHE_LSB = 0;
localparam integer RTM_ATTR_ARPROT_LSB = 4;
localparam integer RTM_ATTR_AWCACHE_LSB = 8;
localparam integer RTM_ATTR_AWPROT_LSB = 12;

// Register reset values
localparam [31:0] RTM_RST_SIZE = {4'd0, 12'd1080, 4'd0, 12'd1920};
localparam [31:0] RTM_RST_MODE = 32'h0000_0004;
localparam [31:0] RTM_RST_CAPS = 32'h1010_0804;
localparam [31:0] RTM_RST_ALPHA2 = 32'd1600;
localparam [31:0] RTM_RST_PYR_KERNEL = {8'd14, 8'd63, 7'd0, 9'd102};
localparam [31:0] RTM_RST_PREFILTER = {16'd3685, 16'd9014};
localparam [31:0] RTM_RST_DERIV = 32'd7395;
localparam [31:0] RTM_RST_CONF_MAP = 32'd2048;
localparam [31:0] RTM_RST_AXI_ATTR = 32'h0000_0303;

// Completion outcome
localparam [1:0] RTM_OUT_DONE = 2'd0;
localparam [1:0] RTM_OUT_ERROR = 2'd1;
localparam [1:0] RTM_OUT_ABORTED = 2'd2;

// CQ_STATUS fields
localparam integer RTM_CQS_OUTCOME_LSB = 0;
localparam integer RTM_CQS_SEQ_START = 2;
localparam integer RTM_CQS_NO_FLOW = 3;
localparam integer RTM_CQS_DEADLINE = 4;
localparam integer RTM_CQS_DL_LEVEL_LSB = 5;
localparam integer RTM_CQS_EARLY_LSB = 8;
localparam integer RTM_CQS_DL_PASS_LSB = 16;
localparam integer RTM_CQS_ERR_CODE_LSB = 24;

// Descriptor queue entry: descriptor registers then job configuration
localparam integer RTM_DESC_TAG_LSB = 0;
localparam integer RTM_DESC_FLAGS_LSB = 32;
localparam integer RTM_DESC_IN_BASE_LSB = 34;
localparam integer RTM_DESC_IN_STRIDE_LSB = 66;
localparam integer RTM_DESC_PYR_BASE_LSB = 98;
localparam integer RTM_DESC_PREV_BASE_LSB = 130;
localparam integer RTM_DESC_PREV2_BASE_LSB = 162;
localparam integer RTM_DESC_WORK_BASE_LSB = 194;
localparam integer RTM_DESC_FLOW_BASE_LSB = 226;
localparam integer RTM_DESC_FLOW_STRIDE_LSB = 258;
localparam integer RTM_DESC_CONF_BASE_LSB = 290;
localparam integer RTM_DESC_CONF_STRIDE_LSB = 322;
localparam integer RTM_DESC_WIDTH_LSB = 354;
localparam integer RTM_DESC_HEIGHT_LSB = 366;
localparam integer RTM_DESC_LEVELS_LSB = 378;
localparam integer RTM_DESC_TRI_BIT = 381;
localparam integer RTM_DESC_CAPS_LSB = 382;
localparam integer RTM_DESC_THRESH_LSB = 414;
localparam integer RTM_DESC_BUDGET_LSB = 430;
localparam integer RTM_DESC_ALPHA2_LSB = 462;
localparam integer RTM_DESC_K0_LSB = 478;
localparam integer RTM_DESC_K1_LSB = 487;
localparam integer RTM_DESC_K2_LSB = 495;
localparam integer RTM_DESC_P0_LSB = 503;
localparam integer RTM_DESC_P1_LSB = 519;
localparam integer RTM_DESC_D1_LSB = 535;
localparam integer RTM_DESC_GAIN_LSB = 551;
localparam integer RTM_DESC_ATTR_LSB = 567;
localparam integer RTM_DESC_W = `RTM_DESC_W;

// Completion record
localparam integer RTM_CMPL_TAG_LSB = 0;
localparam integer RTM_CMPL_STATUS_LSB = 32;
localparam integer RTM_CMPL_PASSES_LSB = 64;
localparam integer RTM_CMPL_CYCLES_LSB = 96;
localparam integer RTM_CMPL_RD_BYTES_LSB = 128;
localparam integer RTM_CMPL_WR_BYTES_LSB = 160;
localparam integer RTM_CMPL_CLAMPED_LSB = 192;
localparam integer RTM_CMPL_PREEMPTS_LSB = 224;
localparam integer RTM_CMPL_PREEMPT_CYCLES_LSB = 256;
localparam integer RTM_CMPL_W = `RTM_CMPL_W;

// Pass setup of a context, from the job state to the shared pass control
localparam integer RTM_SETUP_GAIN_LSB = 0;
localparam integer RTM_SETUP_ALPHA2_LSB = 16;
localparam integer RTM_SETUP_D1_LSB = 32;
localparam integer RTM_SETUP_P1_LSB = 48;
localparam integer RTM_SETUP_P0_LSB = 64;
localparam integer RTM_SETUP_K2_LSB = 80;
localparam integer RTM_SETUP_K1_LSB = 88;
localparam integer RTM_SETUP_K0_LSB = 96;
localparam integer RTM_SETUP_CORE_HI_LSB = 105;
localparam integer RTM_SETUP_CORE_LO_LSB = 117;
localparam integer RTM_SETUP_CORE_W_LSB = 129;
localparam integer RTM_SETUP_READ_W_LSB = 141;
localparam integer RTM_SETUP_READ_START_LSB = 153;
localparam integer RTM_SETUP_DU_SKIP_BIT = 165;
localparam integer RTM_SETUP_STRIPE_BIT = 166;
localparam integer RTM_SETUP_H_HERE_LSB = 167;
localparam integer RTM_SETUP_W_HERE_LSB = 179;
localparam integer RTM_SETUP_HEIGHT_LSB = 191;
localparam integer RTM_SETUP_WIDTH_LSB = 203;
localparam integer RTM_SETUP_TRI_BIT = 215;
localparam integer RTM_SETUP_NLEVELS_LSB = 216;
localparam integer RTM_SETUP_LEVEL_LSB = 219;
localparam integer RTM_SETUP_SPLIT_BIT = 222;
localparam integer RTM_SETUP_CUT_LSB = 223;
localparam integer RTM_SETUP_KIND_LSB = 235;
localparam integer RTM_SETUP_W = `RTM_SETUP_W;

// Each packed bus ends with its last field
localparam RTM_WIDTHS_OK = (RTM_DESC_ATTR_LSB + 16 == RTM_DESC_W)
    && (RTM_CMPL_PREEMPT_CYCLES_LSB + 32 == RTM_CMPL_W)
    && (RTM_PCFG_CUT_LSB + RTM_DIM_W == RTM_PCFG_W)
    && (RTM_SETUP_KIND_LSB + 3 == RTM_SETUP_W);

// Queue depths
localparam integer RTM_DQ_DEPTH = 8;
localparam integer RTM_CQ_DEPTH = 8;

// Scratchpad image copies. SPILL and RESTORE move the block of G and du of
// the level in progress on RD5 into WR0, and the du plane holding the flow of
// the next coarser level on RD4 into WR1. The nominal length of a copy of B
// beats is B + B / 2 + RTM_COPY_OVERHEAD cycles.
localparam [3:0] RTM_COPY_BLOCK_RD = 4'd5;
localparam [3:0] RTM_COPY_BLOCK_WR = 4'd6;
localparam [3:0] RTM_COPY_FLOW_RD = 4'd4;
localparam [3:0] RTM_COPY_FLOW_WR = 4'd7;
localparam integer RTM_COPY_OVERHEAD = 512;
