// Sequencer stripe progress

module rtm_seq_stripe #(
    parameter integer STAGES  = 32,
    parameter integer STRIPE_W = 960
) (
    input wire clk,
    input wire rst_n,

    // Stripe steps of a striped SOLVE pass
    input  wire        restart,
    input  wire        step,
    input  wire        striped,
    input  wire [11:0] width,
    output wire [11:0] core_start,
    output wire        more,
    output wire        left,

    // Registered window of the current stripe
    output wire [11:0] read_start,
    output wire [11:0] read_width,
    output wire [11:0] core_width,
    output wire [11:0] core_lo,
    output wire [11:0] core_hi,

    // Change sum and early-stop compare
    input  wire        clear,
    input  wire        add,
    input  wire [47:0] change,
    input  wire        split,
    input  wire [47:0] limit,
    output wire        stop
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CORE_RAW = STRIPE_W - 2 * STAGES;
  localparam [11:0] CORE_STEP = (CORE_RAW > 0) ? CORE_RAW[11:0] : 12'd1;
  localparam integer ACC_SUM_W = RTM_ACC_W + 8;
  localparam integer SCALED_W = ACC_SUM_W + 5;
  localparam integer HALF_W = SCALED_W / 2;

  reg [11:0] stripe_start_reg;
  reg stripe_more_reg;
  reg [ACC_SUM_W-1:0] acc_total_reg;
  reg stop_hi_lt_reg;
  reg stop_hi_eq_reg;
  reg stop_lo_lt_reg;

  // Register the stripe window, which settles a clock after a stripe or level change
  wire window_last;
  wire [11:0] window_read_start;
  wire [11:0] window_read_width;
  wire [11:0] window_core_width;
  wire [11:0] window_core_lo;
  wire [11:0] window_core_hi;
  reg window_last_reg;
  reg [11:0] window_read_start_reg;
  reg [11:0] window_read_width_reg;
  reg [11:0] window_core_width_reg;
  reg [11:0] window_core_lo_reg;
  reg [11:0] window_core_hi_reg;

  rtm_seq_window #(
      .STAGES  (STAGES),
      .STRIPE_W(STRIPE_W)
  ) u_window (
      .width     (width),
      .core_start(stripe_start_reg),
      .last      (window_last),
      .read_start(window_read_start),
      .read_width(window_read_width),
      .core_width(window_core_width),
      .core_lo   (window_core_lo),
      .core_hi   (window_core_hi)
  );

  always @(posedge clk) begin
    window_last_reg       <= window_last;
    window_read_start_reg <= window_read_start;
    window_read_width_reg <= window_read_width;
    window_core_width_reg <= window_core_width;
    window_core_lo_reg    <= window_core_lo;
    window_core_hi_reg    <= window_core_hi;
  end

  // Step to the next stripe at the end of each one
  wire stripes_left = striped && !window_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stripe_start_reg <= 12'd0;
      stripe_more_reg  <= 1'b0;
    end else if (restart) begin
      stripe_start_reg <= 12'd0;
      stripe_more_reg  <= 1'b0;
    end else if (step) begin
      stripe_start_reg <= stripes_left ? stripe_start_reg + CORE_STEP : 12'd0;
      stripe_more_reg  <= stripes_left;
    end
  end

  // Sum the change over the stripes of a pass
  always @(posedge clk) begin
    if (clear) begin
      acc_total_reg <= {ACC_SUM_W{1'b0}};
    end else if (add) begin
      acc_total_reg <= acc_total_reg + {{(ACC_SUM_W - RTM_ACC_W) {1'b0}}, change};
    end
  end

  // Split the early-stop compare over two clocks
  wire [SCALED_W-1:0] acc_scaled = {acc_total_reg, 5'd0};
  wire [SCALED_W-1:0] limit_wide = {{(SCALED_W - 48) {1'b0}}, limit};

  always @(posedge clk) begin
    if (split) begin
      stop_hi_lt_reg <= acc_scaled[SCALED_W-1:HALF_W] < limit_wide[SCALED_W-1:HALF_W];
      stop_hi_eq_reg <= acc_scaled[SCALED_W-1:HALF_W] == limit_wide[SCALED_W-1:HALF_W];
      stop_lo_lt_reg <= acc_scaled[HALF_W-1:0] < limit_wide[HALF_W-1:0];
    end
  end

  assign core_start = stripe_start_reg;
  assign more       = stripe_more_reg;
  assign left       = stripes_left;
  assign read_start = window_read_start_reg;
  assign read_width = window_read_width_reg;
  assign core_width = window_core_width_reg;
  assign core_lo    = window_core_lo_reg;
  assign core_hi    = window_core_hi_reg;
  assign stop       = stop_hi_lt_reg || (stop_hi_eq_reg && stop_lo_lt_reg);

endmodule
