// Job layout: level sizes, buffer offsets and pass lengths

module rtm_seq_layout #(
    parameter integer STAGES   = 32,
    parameter integer CHAINS   = 1,
    parameter integer STRIPE_W = 960,
    parameter integer SPAD_EN  = 1,
    parameter integer SPAD_KIB = 512
) (
    input wire clk,
    input wire rst_n,

    // Job size and threshold, held from start to done
    input  wire        start,
    input  wire [11:0] width,
    input  wire [11:0] height,
    input  wire [15:0] thresh,
    input  wire [ 2:0] nlevels,
    output wire        done,

    // Per level l = 1 to 4 at slice l-1
    output wire [4*12-1:0] level_width,
    output wire [4*12-1:0] level_height,
    output wire [4*16-1:0] luma_stride,
    output wire [4*16-1:0] flow_stride,
    output wire [4*16-1:0] grad_stride,
    output wire [4*32-1:0] pyr_offset,
    output wire [4*32-1:0] grad_offset,
    output wire [4*32-1:0] du_offset,
    output wire [4*32-1:0] du2_offset,
    output wire [4*48-1:0] stop_limit,
    output wire [4*32-1:0] solve0_nominal,
    output wire [4*32-1:0] final_nominal,
    output wire [4*32-1:0] solve_nominal,
    output wire [4*32-1:0] other_nominal,
    output wire [4*32-1:0] grad_nominal,
    output wire [4*32-1:0] stripe_nominal,
    output wire [4*32-1:0] zero_below,
    output wire [   3:0] level_striped,

    // Scratchpad planes of levels 3 and 4 at slices 0 and 1
    output wire [2*32-1:0] spad_grad_offset,
    output wire [2*32-1:0] spad_du_offset,
    output wire            spad_fit,

    // Deadline reserve for a SPILL and a RESTORE after a pass of level l that
    // continues the level, that ends it, and after GRAD at the coarsest level
    output wire [4*32-1:0] reserve_run,
    output wire [4*32-1:0] reserve_end,
    output wire [4*32-1:0] reserve_top
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEVELS = 4;
  localparam [31:0] PASS_FIXED = 32'd1024;
  localparam [11:0] FILL_EXTRA = 12'd21;
  localparam integer SKEW_RAW = FILL_EXTRA * STAGES;
  localparam [19:0] SKEW_FILL = SKEW_RAW[19:0];
  localparam [11:0] DIVIDE_MIN = 12'd8;
  localparam integer ROW_SHIFT = 6;
  localparam integer WARP_ROWS = RTM_WARP_BELOW + 1;
  localparam [11:0] STRIPE_LINE = STRIPE_W[11:0];
  localparam [31:0] SPAD_BYTES = SPAD_KIB * 1024;
  localparam CORE_RAW = STRIPE_W - 2 * STAGES;
  localparam [11:0] CORE_STEP = (CORE_RAW > 0) ? CORE_RAW[11:0] : 12'd1;

  // Steps of one level, then of the scratchpad placement
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_SIZE = 5'd1;
  localparam [4:0] ST_PYR = 5'd2;
  localparam [4:0] ST_GRAD = 5'd3;
  localparam [4:0] ST_FLOW = 5'd4;
  localparam [4:0] ST_PIX = 5'd5;
  localparam [4:0] ST_LIMIT = 5'd6;
  localparam [4:0] ST_FILL = 5'd7;
  localparam [4:0] ST_NOM = 5'd8;
  localparam [4:0] ST_SUM = 5'd9;
  localparam [4:0] ST_DONE = 5'd10;
  localparam [4:0] ST_STRIPE = 5'd11;
  localparam [4:0] ST_SPIX = 5'd12;
  localparam [4:0] ST_SFILL = 5'd13;
  localparam [4:0] ST_SNOM = 5'd14;
  localparam [4:0] ST_SPAD_A = 5'd15;
  localparam [4:0] ST_SPAD_B = 5'd16;
  localparam [4:0] ST_SPAD_C = 5'd17;
  localparam [4:0] ST_SPAD_D = 5'd18;
  localparam [4:0] ST_IMAGE = 5'd19;
  localparam [4:0] ST_COPY = 5'd20;
  localparam [4:0] ST_RESERVE = 5'd21;
  localparam [4:0] ST_TERM = 5'd22;
  localparam [4:0] ST_TERM_WAIT = 5'd23;
  localparam [4:0] ST_PAIR = 5'd24;
  localparam [4:0] ST_PAIR_WAIT = 5'd25;
  localparam [4:0] ST_PAIR_NOM = 5'd26;

  reg  [ 4:0] state_reg;
  reg         issue_reg;
  reg  [ 1:0] index_reg;

  // Level values
  reg  [11:0] width_reg         [0:LEVELS-1];
  reg  [11:0] height_reg        [0:LEVELS-1];
  reg  [15:0] luma_stride_reg   [0:LEVELS-1];
  reg  [15:0] flow_stride_reg   [0:LEVELS-1];
  reg  [15:0] grad_stride_reg   [0:LEVELS-1];
  reg  [31:0] pyr_offset_reg    [0:LEVELS-1];
  reg  [31:0] grad_offset_reg   [0:LEVELS-1];
  reg  [31:0] du_offset_reg     [0:LEVELS-1];
  reg  [31:0] du2_offset_reg    [0:LEVELS-1];
  reg  [47:0] stop_limit_reg    [0:LEVELS-1];
  reg  [31:0] solve0_nominal_reg[0:LEVELS-1];
  reg  [31:0] final_nominal_reg [0:LEVELS-1];
  reg  [31:0] solve_nominal_reg [0:LEVELS-1];
  reg  [31:0] other_nominal_reg [0:LEVELS-1];
  reg  [31:0] grad_nominal_reg  [0:LEVELS-1];
  reg  [31:0] stripe_nominal_reg[0:LEVELS-1];
  reg  [31:0] zero_below_reg    [0:LEVELS-1];
  reg  [ 3:0] striped_reg;

  // Stripe walk of one level
  reg  [11:0] stripe_start_reg;
  reg  [15:0] stripe_sum_reg;
  reg  [ 9:0] stripe_count_reg;
  reg  [31:0] stripe_pix_reg;
  reg  [31:0] term_sum_reg;

  // Plane sizes of levels 3 and 4, then their scratchpad places
  reg  [31:0] grad_bytes_reg    [       0:1];
  reg  [31:0] flow_bytes_reg    [       0:1];
  reg  [31:0] spad_grad3_reg;
  reg  [31:0] spad_du3_reg;
  reg  [31:0] spad_du4_reg;
  reg  [31:0] spad_end_reg;
  reg         spad_fit_reg;

  // Images in beats while level 4, level 3 and level 2 run, and after levels
  // 4 and 3 end, then their nominal copy lengths
  reg  [15:0] image_beats_reg   [       0:4];
  reg  [31:0] copy_cycles_reg   [       0:4];
  reg  [31:0] reserve_run_reg   [0:LEVELS-1];
  reg  [31:0] reserve_end_reg   [0:LEVELS-1];
  reg  [31:0] reserve_top_reg   [0:LEVELS-1];

  // Running sums carried to the next level
  reg  [31:0] next_pyr_reg;
  reg  [31:0] next_grad_reg;
  reg  [31:0] next_zero_reg;
  reg  [31:0] pixels_reg;
  reg  [31:0] fill_reg;

  // Level being walked, halved again for the next level. Every step reads
  // these copies and not the level arrays, because an operand selected by
  // index_reg ahead of a 32-bit add does not meet the clock.
  reg  [11:0] this_width_reg;
  reg  [11:0] this_height_reg;
  reg  [15:0] this_luma_stride_reg;
  reg  [15:0] this_flow_stride_reg;
  reg  [15:0] this_grad_stride_reg;
  reg  [31:0] this_du_offset_reg;
  reg  [31:0] this_other_reg;
  reg  [17:0] row_fixed_reg;
  reg  [19:0] solve0_extra_reg;
  reg  [31:0] solve0_fill_reg;

  // Multiplier
  reg  [15:0] mul_a;
  reg  [31:0] mul_b;
  wire        mul_busy;
  wire [47:0] mul_product;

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

  // Warp cache fill of a level, min(H, 34) rows at two pixels a clock. The
  // product is read at ST_FILL and ST_SUM, long after this multiplier ends.
  wire [5:0] fill_rows = (this_height_reg > WARP_ROWS[11:0]) ? WARP_ROWS[5:0] :
      this_height_reg[5:0];
  wire [11:0] fill_pairs = {1'b0, this_width_reg[11:1]} + {11'd0, this_width_reg[0]};
  wire [17:0] warp_fill;
  /* verilator lint_off UNUSEDSIGNAL */
  wire warp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  rtm_seq_mul #(
      .A_W(12),
      .B_W(6)
  ) u_warp_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (issue_reg && (state_reg == ST_PYR)),
      .a      (fill_pairs),
      .b      (fill_rows),
      .busy   (warp_busy),
      .product(warp_fill)
  );

  // Halve with rounding up
  wire [11:0] half_width = this_width_reg[11:1] + {11'd0, this_width_reg[0]};
  wire [11:0] half_height = this_height_reg[11:1] + {11'd0, this_height_reg[0]};

  // Round row bytes up to whole beats
  wire [15:0] luma_row = {3'd0, half_width, 1'b0};
  wire [15:0] flow_row = {2'd0, half_width, 2'b0};
  wire [15:0] grad_row = {1'd0, half_width, 3'b0};
  wire [15:0] luma_round = (luma_row + 16'd31) & 16'hFFE0;
  wire [15:0] flow_round = (flow_row + 16'd31) & 16'hFFE0;
  wire [15:0] grad_round = (grad_row + 16'd31) & 16'hFFE0;

  // Select multiplier operands
  always @(*) begin
    mul_a = 16'd0;
    mul_b = 32'd0;
    case (state_reg)
      ST_PYR: begin
        mul_a = this_luma_stride_reg;
        mul_b = {20'd0, this_height_reg};
      end
      ST_GRAD: begin
        mul_a = this_grad_stride_reg;
        mul_b = {20'd0, this_height_reg};
      end
      ST_FLOW: begin
        mul_a = this_flow_stride_reg;
        mul_b = {20'd0, this_height_reg};
      end
      ST_PIX: begin
        mul_a = {4'd0, this_width_reg};
        mul_b = {20'd0, this_height_reg};
      end
      ST_LIMIT: begin
        mul_a = thresh;
        mul_b = pixels_reg;
      end
      ST_FILL: begin
        mul_a = STAGES[15:0];
        mul_b = {20'd0, this_width_reg + FILL_EXTRA};
      end
      ST_SPIX: begin
        mul_a = {4'd0, this_height_reg};
        mul_b = {16'd0, stripe_sum_reg} + ({22'd0, stripe_count_reg} << ROW_SHIFT);
      end
      ST_SFILL: begin
        mul_a = STAGES[15:0];
        mul_b = {16'd0, stripe_sum_reg + {2'd0, stripe_count_reg, 4'd0} +
            {4'd0, stripe_count_reg, 2'd0} + {6'd0, stripe_count_reg}};
      end
      default: ;
    endcase
  end

  // Plane sizes in beats, and the copy length of an image
  wire has_three = spad_fit_reg && (nlevels >= 3'd3);
  wire has_four = spad_fit_reg && (nlevels == 3'd4);
  wire [15:0] block_beats[0:1];
  wire [15:0] flow_beats[0:1];
  integer image;

  assign block_beats[0] = grad_bytes_reg[0][20:5] + flow_bytes_reg[0][20:5];
  assign block_beats[1] = grad_bytes_reg[1][20:5] + flow_bytes_reg[1][20:5];
  assign flow_beats[0]  = flow_bytes_reg[0][20:5];
  assign flow_beats[1]  = flow_bytes_reg[1][20:5];

  function automatic [31:0] copy_cycles;
    input [15:0] beats;
    begin
      if (beats == 16'd0) begin
        copy_cycles = 32'd0;
      end else begin
        copy_cycles = {16'd0, beats} + {17'd0, beats[15:1]} + RTM_COPY_OVERHEAD;
      end
    end
  endfunction

  // Window of the stripe being walked
  wire        window_last;
  wire [11:0] window_read_width;
  wire [11:0] window_core_lo;
  wire [11:0] window_core_hi;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] window_read_start;
  wire [11:0] window_core_width;
  /* verilator lint_on UNUSEDSIGNAL */

  rtm_seq_window #(
      .STAGES  (STAGES),
      .STRIPE_W(STRIPE_W)
  ) u_window (
      .width     (this_width_reg),
      .core_start(stripe_start_reg),
      .last      (window_last),
      .read_start(window_read_start),
      .read_width(window_read_width),
      .core_width(window_core_width),
      .core_lo   (window_core_lo),
      .core_hi   (window_core_hi)
  );

  // Pure SOLVE length of a level or stripe divided between two chains
  wire term_start = (state_reg == ST_TERM) || (state_reg == ST_PAIR);
  wire term_busy;
  wire [31:0] term;
  wire [11:0] term_width = (state_reg == ST_PAIR) ? window_read_width : this_width_reg;
  wire [11:0] term_lo = (state_reg == ST_PAIR) ? window_core_lo : 12'd0;
  wire [11:0] term_hi = (state_reg == ST_PAIR) ? window_core_hi : this_width_reg - 12'd1;

  generate
    if (CHAINS == 2) begin : g_term
      rtm_seq_term #(
          .STAGES(STAGES)
      ) u_term (
          .clk    (clk),
          .rst_n  (rst_n),
          .cancel (start),
          .start  (term_start),
          .width  (term_width),
          .core_lo(term_lo),
          .core_hi(term_hi),
          .height (this_height_reg),
          .busy   (term_busy),
          .term   (term)
      );
    end else begin : g_no_term
      assign term_busy = 1'b0;
      assign term = 32'd0;
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_term = &{1'b0, term_start, term_width, term_lo, term_hi};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Step through the levels, one multiply or add at a time
  wire mul_ready = ~issue_reg & ~mul_busy;
  // A two-chain build whose stripes do not fit never stripes. The descriptor
  // check refuses its wider levels, so their terms need not be walked.
  localparam STRIPE_FITS = (CORE_RAW > 0) && (CORE_RAW % 8 == 0) && (STAGES % 8 == 0);
  localparam STRIPE_BUILD = (CHAINS == 1) || STRIPE_FITS;
  wire level_wide = STRIPE_BUILD && (this_width_reg > STRIPE_LINE);
  wire two_chains = (CHAINS == 2);

  // A two-chain level wider than 8 columns is divided, because its cut always
  // leaves both chains a core column. SOLVE0 then pays chain 1's skew.
  wire level_divided = two_chains && (this_width_reg > DIVIDE_MIN);
  wire last_level = (index_reg == LEVELS[1:0] - 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      issue_reg <= 1'b0;
      index_reg <= 2'd0;
    end else begin
      issue_reg <= 1'b0;
      case (state_reg)
        ST_IDLE, ST_DONE: ;
        ST_SPAD_A: state_reg <= ST_SPAD_B;
        ST_SPAD_B: state_reg <= ST_SPAD_C;
        ST_SPAD_C: state_reg <= ST_SPAD_D;
        ST_SPAD_D: state_reg <= ST_IMAGE;
        ST_IMAGE: state_reg <= ST_COPY;
        ST_COPY: state_reg <= ST_RESERVE;
        ST_RESERVE: state_reg <= ST_DONE;
        ST_SIZE: begin
          state_reg <= ST_PYR;
          issue_reg <= 1'b1;
        end
        ST_PYR, ST_GRAD, ST_FLOW, ST_PIX, ST_LIMIT, ST_FILL: begin
          if (mul_ready) begin
            state_reg <= state_reg + 5'd1;
            issue_reg <= (state_reg != ST_FILL);
          end
        end
        ST_NOM: state_reg <= ST_SUM;
        ST_SUM, ST_SNOM, ST_TERM_WAIT, ST_PAIR_NOM: begin
          if (state_reg == ST_SUM && level_wide) begin
            state_reg <= two_chains ? ST_PAIR : ST_STRIPE;
          end else if (state_reg == ST_SUM && two_chains) begin
            state_reg <= ST_TERM;
          end else if (state_reg == ST_TERM_WAIT && term_busy) begin
            state_reg <= ST_TERM_WAIT;
          end else if (last_level) begin
            state_reg <= ST_SPAD_A;
          end else begin
            state_reg <= ST_SIZE;
            index_reg <= index_reg + 2'd1;
          end
        end

        // Walk the stripes of a wide level, one a clock
        ST_STRIPE: begin
          if (window_last) begin
            state_reg <= ST_SPIX;
            issue_reg <= 1'b1;
          end
        end
        ST_SPIX: begin
          if (mul_ready) begin
            state_reg <= ST_SFILL;
            issue_reg <= 1'b1;
          end
        end
        ST_SFILL: begin
          if (mul_ready) begin
            state_reg <= ST_SNOM;
          end
        end

        // Sum the two-chain lengths of the stripes, one stripe at a time
        ST_TERM: state_reg <= ST_TERM_WAIT;
        ST_PAIR: state_reg <= ST_PAIR_WAIT;
        ST_PAIR_WAIT: begin
          if (!term_busy) begin
            state_reg <= window_last ? ST_PAIR_NOM : ST_PAIR;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase

      // Restart on every job, also over a run cut short by an abort
      if (start) begin
        state_reg <= ST_SIZE;
        issue_reg <= 1'b0;
        index_reg <= 2'd0;
      end
    end
  end

  // Commit each step
  always @(posedge clk) begin
    case (state_reg)
      ST_SIZE: begin
        width_reg[index_reg]       <= half_width;
        height_reg[index_reg]      <= half_height;
        luma_stride_reg[index_reg] <= luma_round;
        flow_stride_reg[index_reg] <= flow_round;
        grad_stride_reg[index_reg] <= grad_round;
        pyr_offset_reg[index_reg]  <= next_pyr_reg;
        grad_offset_reg[index_reg] <= next_grad_reg;
        zero_below_reg[index_reg]  <= next_zero_reg;
        this_width_reg             <= half_width;
        this_height_reg            <= half_height;
        this_luma_stride_reg       <= luma_round;
        this_flow_stride_reg       <= flow_round;
        this_grad_stride_reg       <= grad_round;
      end
      ST_PYR: begin
        row_fixed_reg <= ({6'd0, this_height_reg} << ROW_SHIFT) + PASS_FIXED[17:0];
        if (mul_ready) begin
          next_pyr_reg <= next_pyr_reg + mul_product[31:0];
        end
      end
      ST_GRAD: begin
        if (mul_ready) begin
          du_offset_reg[index_reg] <= next_grad_reg + mul_product[31:0];
          this_du_offset_reg       <= next_grad_reg + mul_product[31:0];
          if (index_reg[1]) begin
            grad_bytes_reg[index_reg[0]] <= mul_product[31:0];
          end
        end
      end
      ST_FLOW: begin
        if (mul_ready) begin
          next_grad_reg <= this_du_offset_reg + {mul_product[30:0], 1'b0};
          du2_offset_reg[index_reg] <= this_du_offset_reg + mul_product[31:0];
          if (index_reg[1]) begin
            flow_bytes_reg[index_reg[0]] <= mul_product[31:0];
          end
        end
      end
      ST_PIX: begin
        if (mul_ready) begin
          pixels_reg <= mul_product[31:0];
        end
      end
      ST_LIMIT: begin
        if (mul_ready) begin
          stop_limit_reg[index_reg] <= mul_product;
        end
      end

      // Add two rows and the skew of chain 1 to the warp wait of SOLVE0
      ST_FILL: begin
        solve0_extra_reg <= {2'd0, warp_fill} + {7'd0, fill_pairs, 1'b0} +
            (level_divided ? SKEW_FILL : 20'd0);
        if (mul_ready) begin
          fill_reg <= mul_product[31:0];
        end
      end
      ST_NOM: begin
        this_other_reg               <= pixels_reg + {14'd0, row_fixed_reg};
        other_nominal_reg[index_reg] <= pixels_reg + {14'd0, row_fixed_reg};
        solve0_fill_reg              <= fill_reg + {12'd0, solve0_extra_reg};
      end
      ST_SUM: begin
        solve0_nominal_reg[index_reg] <= this_other_reg + solve0_fill_reg;
        final_nominal_reg[index_reg]  <= this_other_reg + fill_reg;
        grad_nominal_reg[index_reg]   <= this_other_reg + {14'd0, warp_fill};
        next_zero_reg                 <= next_zero_reg + this_other_reg;
        striped_reg[index_reg]        <= level_wide;
        solve_nominal_reg[index_reg]  <= this_other_reg + fill_reg;
        stripe_start_reg              <= 12'd0;
        term_sum_reg                  <= 32'd0;
        stripe_sum_reg                <= 16'd0;
        stripe_count_reg              <= 10'd0;
      end

      // Sum read widths and count stripes
      ST_STRIPE: begin
        stripe_start_reg <= stripe_start_reg + CORE_STEP;
        stripe_sum_reg   <= stripe_sum_reg + {4'd0, window_read_width};
        stripe_count_reg <= stripe_count_reg + 10'd1;
      end

      // Give every stripe its own fixed fill
      ST_SPIX: begin
        if (mul_ready) begin
          stripe_pix_reg <= mul_product[31:0] + {12'd0, stripe_count_reg, 10'd0};
        end
      end
      ST_SFILL: begin
        if (mul_ready) begin
          fill_reg <= mul_product[31:0];
        end
      end
      ST_SNOM: begin
        stripe_nominal_reg[index_reg] <= stripe_pix_reg + fill_reg;
      end

      // Add a fixed fill to the two-chain term of a level or of every stripe
      ST_TERM_WAIT: begin
        if (!term_busy) begin
          solve_nominal_reg[index_reg] <= term + PASS_FIXED;
        end
      end
      ST_PAIR_WAIT: begin
        if (!term_busy) begin
          term_sum_reg     <= term_sum_reg + term;
          stripe_start_reg <= stripe_start_reg + CORE_STEP;
          stripe_count_reg <= stripe_count_reg + 10'd1;
        end
      end
      ST_PAIR_NOM: begin
        stripe_nominal_reg[index_reg] <= term_sum_reg + {12'd0, stripe_count_reg, 10'd0};
        solve_nominal_reg[index_reg]  <= term_sum_reg + {12'd0, stripe_count_reg, 10'd0};
      end

      // Place level 4 G, level 4 du, level 3 G and level 3 du back to back
      ST_SPAD_A: begin
        spad_du4_reg   <= grad_bytes_reg[1];
        spad_grad3_reg <= grad_bytes_reg[1] + flow_bytes_reg[1];
      end
      ST_SPAD_B: spad_du3_reg <= spad_grad3_reg + grad_bytes_reg[0];
      ST_SPAD_C: spad_end_reg <= spad_du3_reg + flow_bytes_reg[0];
      ST_SPAD_D: spad_fit_reg <= (SPAD_EN != 0) && (spad_end_reg <= SPAD_BYTES);

      // Size the scratchpad images of the job
      ST_IMAGE: begin
        image_beats_reg[0] <= has_four ? block_beats[1] : 16'd0;
        image_beats_reg[1] <= has_three ? block_beats[0] + (has_four ? flow_beats[1] : 16'd0) :
                              16'd0;
        image_beats_reg[2] <= has_three ? flow_beats[0] : 16'd0;
        image_beats_reg[3] <= has_four ? flow_beats[1] : 16'd0;
        image_beats_reg[4] <= has_three ? flow_beats[0] : 16'd0;
      end
      ST_COPY: begin
        for (image = 0; image < 5; image = image + 1) begin
          copy_cycles_reg[image] <= copy_cycles(image_beats_reg[image]);
        end
      end

      // Reserve two copies of every image the pass and the write-out leave
      ST_RESERVE: begin
        reserve_run_reg[0] <= 32'd0;
        reserve_end_reg[0] <= 32'd0;
        reserve_top_reg[0] <= 32'd0;
        reserve_run_reg[1] <= {copy_cycles_reg[2][30:0], 1'b0};
        reserve_end_reg[1] <= 32'd0;
        reserve_top_reg[1] <= {copy_cycles_reg[2][30:0], 1'b0};
        reserve_run_reg[2] <= {copy_cycles_reg[1][30:0] + copy_cycles_reg[4][30:0], 1'b0};
        reserve_end_reg[2] <= {copy_cycles_reg[4][30:0], 1'b0};
        reserve_top_reg[2] <= {copy_cycles_reg[1][30:0], 1'b0};
        reserve_run_reg[3] <= {
          copy_cycles_reg[0][30:0] + copy_cycles_reg[3][30:0] + copy_cycles_reg[4][30:0], 1'b0
        };
        reserve_end_reg[3] <= {copy_cycles_reg[3][30:0] + copy_cycles_reg[4][30:0], 1'b0};
        reserve_top_reg[3] <= {copy_cycles_reg[0][30:0], 1'b0};
      end
      default: ;
    endcase

    if (start) begin
      this_width_reg  <= width;
      this_height_reg <= height;
      next_pyr_reg    <= 32'd0;
      next_grad_reg   <= 32'd0;
      next_zero_reg   <= 32'd0;
    end
  end

  assign done = (state_reg == ST_DONE);
  assign level_striped = striped_reg;
  assign spad_grad_offset = {32'd0, spad_grad3_reg};
  assign spad_du_offset = {spad_du4_reg, spad_du3_reg};
  assign spad_fit = spad_fit_reg;

  // Flatten the level arrays
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      assign level_width[level*12+:12]    = width_reg[level];
      assign level_height[level*12+:12]   = height_reg[level];
      assign luma_stride[level*16+:16]    = luma_stride_reg[level];
      assign flow_stride[level*16+:16]    = flow_stride_reg[level];
      assign grad_stride[level*16+:16]    = grad_stride_reg[level];
      assign pyr_offset[level*32+:32]     = pyr_offset_reg[level];
      assign grad_offset[level*32+:32]    = grad_offset_reg[level];
      assign du_offset[level*32+:32]      = du_offset_reg[level];
      assign du2_offset[level*32+:32]     = du2_offset_reg[level];
      assign stripe_nominal[level*32+:32] = stripe_nominal_reg[level];
      assign stop_limit[level*48+:48]     = stop_limit_reg[level];
      assign solve0_nominal[level*32+:32] = solve0_nominal_reg[level];
      assign final_nominal[level*32+:32]  = final_nominal_reg[level];
      assign solve_nominal[level*32+:32]  = solve_nominal_reg[level];
      assign other_nominal[level*32+:32]  = other_nominal_reg[level];
      assign grad_nominal[level*32+:32]   = grad_nominal_reg[level];
      assign zero_below[level*32+:32]     = zero_below_reg[level];
      assign reserve_run[level*32+:32]    = reserve_run_reg[level];
      assign reserve_end[level*32+:32]    = reserve_end_reg[level];
      assign reserve_top[level*32+:32]    = reserve_top_reg[level];
    end
  endgenerate

endmodule
