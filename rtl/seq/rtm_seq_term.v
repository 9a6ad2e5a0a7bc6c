// Nominal length of one pure SOLVE window with two chains

module rtm_seq_term #(
    parameter integer STAGES = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire        cancel,
    input  wire        start,
    input  wire [11:0] width,
    input  wire [11:0] core_lo,
    input  wire [11:0] core_hi,
    input  wire [11:0] height,
    output wire        busy,
    output wire [31:0] term
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CUT = 4'd1;
  localparam [3:0] ST_ROWS = 4'd2;
  localparam [3:0] ST_BEATS = 4'd3;
  localparam [3:0] ST_FILL = 4'd4;
  localparam [3:0] ST_SCALE = 4'd5;
  localparam [3:0] ST_DIVIDE = 4'd6;
  localparam [3:0] ST_PEAK = 4'd7;
  localparam [3:0] ST_SUM = 4'd8;
  localparam [1:0] CUT_CLOCKS = 2'd3;
  localparam integer QUOTIENT_W = 32;
  localparam [11:0] ROW_EXTRA = 12'd64;
  localparam [11:0] FILL_EXTRA = 12'd21;

  reg [3:0] state_reg;
  reg issue_reg;
  reg [1:0] wait_reg;
  reg [5:0] bit_reg;

  reg [11:0] width_reg;
  reg [11:0] lo_reg;
  reg [11:0] hi_reg;
  reg [11:0] height_reg;
  reg [11:0] beats_reg;
  reg [31:0] rows_reg;
  reg [31:0] read_reg;
  reg [31:0] fill_reg;
  reg [31:0] dividend_reg;
  reg [31:0] quotient_reg;
  reg [2:0] remainder_reg;
  reg [31:0] peak_reg;
  reg [31:0] term_reg;

  // Column division of the window
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] cut;
  wire split;
  wire [11:0] near_width;
  wire [11:0] far_width;
  wire [11:0] far_column;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] span;

  rtm_seq_cut #(
      .STAGES(STAGES)
  ) u_cut (
      .clk       (clk),
      .width     (width_reg),
      .core_lo   (lo_reg),
      .core_hi   (hi_reg),
      .first     (12'd0),
      .cut       (cut),
      .split     (split),
      .near_width(near_width),
      .far_width (far_width),
      .far_column(far_column),
      .span      (span)
  );

  // Multiplier
  reg  [15:0] mul_a;
  reg  [31:0] mul_b;
  wire        mul_busy;
  // Every product here stays below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] mul_product;
  /* verilator lint_on UNUSEDSIGNAL */

  rtm_seq_mul #(
      .A_W(16),
      .B_W(32)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (issue_reg),
      .a      (mul_a),
      .b      (mul_b),
      .busy   (mul_busy),
      .product(mul_product)
  );

  always @(*) begin
    mul_a = {4'd0, height_reg};
    mul_b = {20'd0, span + ROW_EXTRA};
    case (state_reg)
      ST_BEATS: mul_b = {20'd0, beats_reg};
      ST_FILL: begin
        mul_a = STAGES[15:0];
        mul_b = {20'd0, span + FILL_EXTRA};
      end
      default: ;
    endcase
  end

  // Read beats of a row, du and G
  wire [9:0] du_beats = {1'b0, width_reg[11:3]} + {9'd0, (width_reg[2:0] != 3'd0)};
  wire [10:0] grad_beats = {1'b0, width_reg[11:2]} + {10'd0, (width_reg[1:0] != 2'd0)};

  // Divide by 7 one quotient bit a clock, rounding up through the dividend
  wire [3:0] partial = {remainder_reg, dividend_reg[QUOTIENT_W-1]};
  wire take_seven = (partial >= 4'd7);
  wire [2:0] partial_left = take_seven ? partial[2:0] - 3'd7 : partial[2:0];

  wire mul_ready = ~issue_reg & ~mul_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      issue_reg <= 1'b0;
    end else begin
      issue_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_CUT;
            wait_reg  <= CUT_CLOCKS;
          end
        end
        ST_CUT: begin
          if (wait_reg != 2'd0) begin
            wait_reg <= wait_reg - 2'd1;
          end else begin
            state_reg <= ST_ROWS;
            issue_reg <= 1'b1;
          end
        end
        ST_ROWS, ST_BEATS: begin
          if (mul_ready) begin
            state_reg <= state_reg + 4'd1;
            issue_reg <= 1'b1;
          end
        end
        ST_FILL: begin
          if (mul_ready) begin
            state_reg <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          state_reg <= ST_DIVIDE;
          bit_reg   <= QUOTIENT_W[5:0];
        end
        ST_DIVIDE: begin
          bit_reg <= bit_reg - 6'd1;
          if (bit_reg == 6'd1) begin
            state_reg <= ST_PEAK;
          end
        end
        ST_PEAK: state_reg <= ST_SUM;
        ST_SUM: state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase

      // Drop a window left over from a layout cut short by a new job
      if (cancel) begin
        state_reg <= ST_IDLE;
        issue_reg <= 1'b0;
      end
    end
  end

  // Commit each step
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && start) begin
      width_reg  <= width;
      lo_reg     <= core_lo;
      hi_reg     <= core_hi;
      height_reg <= height;
    end
    if (state_reg == ST_CUT) begin
      beats_reg <= {2'd0, du_beats} + {1'd0, grad_beats};
    end
    if (mul_ready) begin
      case (state_reg)
        ST_ROWS: rows_reg <= mul_product[31:0];
        ST_BEATS: read_reg <= mul_product[31:0];
        ST_FILL: fill_reg <= mul_product[31:0];
        default: ;
      endcase
    end
    if (state_reg == ST_SCALE) begin
      dividend_reg  <= (read_reg << 3) + (read_reg << 1) + 32'd6;
      quotient_reg  <= 32'd0;
      remainder_reg <= 3'd0;
    end
    if (state_reg == ST_DIVIDE) begin
      dividend_reg  <= {dividend_reg[QUOTIENT_W-2:0], 1'b0};
      quotient_reg  <= {quotient_reg[QUOTIENT_W-2:0], take_seven};
      remainder_reg <= partial_left;
    end
    if (state_reg == ST_PEAK) begin
      peak_reg <= (quotient_reg > rows_reg) ? quotient_reg : rows_reg;
    end
    if (state_reg == ST_SUM) begin
      term_reg <= peak_reg + fill_reg;
    end
  end

  assign busy = (state_reg != ST_IDLE) || start;
  assign term = term_reg;

endmodule
