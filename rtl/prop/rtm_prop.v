// Flow propagation

`include "rtm_widths.vh"

module rtm_prop #(
    parameter integer PCFG_W = `RTM_PCFG_W,
    parameter integer REC_W  = 96,
    parameter integer UP_W   = 32,
    parameter integer PREC_W = 128
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              pass_start,
    // Only the pass kind is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              s_rec_valid,
    output wire              s_rec_ready,
    input  wire [ REC_W-1:0] s_rec_data,
    input  wire              s_rec_eol,
    input  wire              s_rec_eof,
    input  wire              s_up_valid,
    output wire              s_up_ready,
    input  wire [  UP_W-1:0] s_up_data,
    input  wire              s_up_eol,
    input  wire              s_up_eof,
    output wire              m_rec_valid,
    input  wire              m_rec_ready,
    output wire [PREC_W-1:0] m_rec_data,
    output wire              m_rec_eol,
    output wire              m_rec_eof
);

  // Shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_FWD = 2'd1;
  localparam [1:0] MODE_JOIN = 2'd2;
  localparam [1:0] MODE_ZERO = 2'd3;

  localparam integer FW = RTM_FLOW_W;
  localparam integer DU_SHIFT = RTM_DU_FRAC - RTM_FLOW_FRAC;
  localparam integer STEP_W = FW - DU_SHIFT + 1;
  localparam integer SUM_W = FW + 1;

  localparam signed [FW:0] ROUND_HALF = 1 <<< (DU_SHIFT - 1);
  localparam signed [SUM_W-1:0] FLOW_MAX = (1 <<< (FW - 1)) - 1;
  localparam signed [SUM_W-1:0] FLOW_MIN = -(1 <<< (FW - 1));

  reg [1:0] mode_reg;

  // Stage 1: rounded residual beside U
  reg s1_valid_reg;
  reg s1_add_reg;
  reg [RTM_PIX_FLOW_W-1:0] s1_up_reg;
  reg [RTM_PIX_FLOW_W-1:0] s1_du_reg;
  reg [RTM_PIX_GRAD_W-1:0] s1_g_reg;
  reg signed [STEP_W-1:0] s1_step_u_reg;
  reg signed [STEP_W-1:0] s1_step_v_reg;
  reg s1_eol_reg;
  reg s1_eof_reg;

  // Stage 2: output record
  reg s2_valid_reg;
  reg [RTM_PIX_FLOW_W-1:0] s2_f_reg;
  reg [RTM_PIX_FLOW_W-1:0] s2_du_reg;
  reg [RTM_PIX_GRAD_W-1:0] s2_g_reg;
  reg s2_eol_reg;
  reg s2_eof_reg;

  wire advance = ~s2_valid_reg | m_rec_ready;

  wire mode_fwd = (mode_reg == MODE_FWD);
  wire mode_join = (mode_reg == MODE_JOIN);
  wire mode_zero = (mode_reg == MODE_ZERO);

  wire take_rec = s_rec_valid & s_rec_ready;
  wire take_up = s_up_valid & s_up_ready;
  wire take = mode_zero ? take_up : take_rec;

  wire [RTM_PIX_FLOW_W-1:0] in_du = s_rec_data[RTM_REC_FLOW_LSB+:RTM_PIX_FLOW_W];
  wire [RTM_PIX_GRAD_W-1:0] in_g = s_rec_data[RTM_REC_G_LSB+:RTM_PIX_GRAD_W];
  wire signed [FW-1:0] in_du_u = in_du[RTM_FLOW_U_LSB+:FW];
  wire signed [FW-1:0] in_du_v = in_du[RTM_FLOW_V_LSB+:FW];
  // The low bits fall away in the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FW:0] round_u = {in_du_u[FW-1], in_du_u} + ROUND_HALF;
  wire signed [FW:0] round_v = {in_du_v[FW-1], in_du_v} + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [SUM_W-1:0] sum_u = $signed(
      {s1_up_reg[RTM_FLOW_U_LSB+FW-1], s1_up_reg[RTM_FLOW_U_LSB+:FW]}
  ) + {{(SUM_W - STEP_W) {s1_step_u_reg[STEP_W-1]}}, s1_step_u_reg};
  wire signed [SUM_W-1:0] sum_v = $signed(
      {s1_up_reg[RTM_FLOW_V_LSB+FW-1], s1_up_reg[RTM_FLOW_V_LSB+:FW]}
  ) + {{(SUM_W - STEP_W) {s1_step_v_reg[STEP_W-1]}}, s1_step_v_reg};
  wire [FW-1:0] f_u = (sum_u > FLOW_MAX) ? FLOW_MAX[FW-1:0] :
                      (sum_u < FLOW_MIN) ? FLOW_MIN[FW-1:0] : sum_u[FW-1:0];
  wire [FW-1:0] f_v = (sum_v > FLOW_MAX) ? FLOW_MAX[FW-1:0] :
                      (sum_v < FLOW_MIN) ? FLOW_MIN[FW-1:0] : sum_v[FW-1:0];

  // Join the two streams in order, one pixel from each
  assign s_rec_ready = advance & (mode_fwd | (mode_join & s_up_valid));
  assign s_up_ready  = advance & (mode_zero | (mode_join & s_rec_valid));

  assign m_rec_valid = s2_valid_reg;
  assign m_rec_data  = {s2_g_reg, s2_du_reg, s2_f_reg};
  assign m_rec_eol   = s2_eol_reg;
  assign m_rec_eof   = s2_eof_reg;

  // Latch the pass kind
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mode_reg <= MODE_IDLE;
    end else if (pass_start) begin
      case (pcfg[RTM_PCFG_KIND_LSB+:3])
        RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_GRAD: mode_reg <= MODE_FWD;
        RTM_PASS_FINAL, RTM_PASS_PROP:                  mode_reg <= MODE_JOIN;
        RTM_PASS_ZERO:                                  mode_reg <= MODE_ZERO;
        default:                                        mode_reg <= MODE_IDLE;
      endcase
    end
  end

  // Pipeline valid bits
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= take;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // Round the residual to the flow format
  always @(posedge clk) begin
    if (advance) begin
      s1_add_reg    <= mode_join;
      s1_up_reg     <= mode_fwd ? in_du : s_up_data;
      s1_du_reg     <= mode_zero ? {RTM_PIX_FLOW_W{1'b0}} : in_du;
      s1_g_reg      <= mode_zero ? {RTM_PIX_GRAD_W{1'b0}} : in_g;
      s1_step_u_reg <= round_u[FW:DU_SHIFT];
      s1_step_v_reg <= round_v[FW:DU_SHIFT];
      s1_eol_reg    <= mode_zero ? s_up_eol : s_rec_eol;
      s1_eof_reg    <= mode_zero ? s_up_eof : s_rec_eof;
    end
  end

  // Add and saturate
  always @(posedge clk) begin
    if (advance) begin
      s2_f_reg   <= s1_add_reg ? {f_v, f_u} : s1_up_reg;
      s2_du_reg  <= s1_du_reg;
      s2_g_reg   <= s1_g_reg;
      s2_eol_reg <= s1_eol_reg;
      s2_eof_reg <= s1_eof_reg;
    end
  end

endmodule
