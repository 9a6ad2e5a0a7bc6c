// Solver pair progress harness

module rtm_iter_pair_fv #(
    parameter integer CHAINS    = 2,
    parameter integer STAGES    = 2,
    parameter integer CHAIN_W   = 10,
    parameter integer KIND      = 3,
    parameter integer WIDTH     = 14,
    parameter integer HEIGHT    = 7,
    parameter integer CUT       = 8,
    parameter integer SPLIT     = 1,
    parameter integer PAIRS     = 1,
    parameter integer FLAGS     = 1,
    parameter integer ROUTE     = 0,
    parameter integer STALL_MAX = 1,
    parameter integer PERIODIC  = 0,
    parameter integer IN_GAP    = 0,
    parameter integer REC_GAP   = 0,
    parameter integer REC1_GAP  = 0,
    parameter integer IDLE_MAX  = 80,
    parameter integer PASS_MAX  = 400,
    parameter integer PROGRESS  = 1,
    parameter integer START     = 1,
    parameter integer ACC       = 1
) (
    input wire         clk,
    input wire         in_offer,
    input wire         rec_take,
    input wire         rec1_take,
    input wire [ 63:0] du_data,
    input wire [127:0] grad_data
);

  `include "rtm_defs.vh"

  localparam integer DIM_W = RTM_DIM_W;
  localparam integer PIXELS = WIDTH * HEIGHT;
  localparam integer STEP_W = 12;
  localparam integer WAIT_W = 4;
  localparam [2:0] PASS_KIND = KIND[2:0];
  localparam [DIM_W-1:0] PASS_WIDTH = WIDTH[DIM_W-1:0];
  localparam [DIM_W-1:0] PASS_HEIGHT = HEIGHT[DIM_W-1:0];
  localparam [DIM_W-1:0] PASS_CUT = CUT[DIM_W-1:0];
  localparam [DIM_W-1:0] CORE_HI = WIDTH - 1;

  // Split SOLVE passes give chain 1's core on its own lane
  localparam integer TWO_LANES = (SPLIT != 0) && (KIND == 2);
  localparam integer REC_W = TWO_LANES ? CUT : WIDTH;
  localparam integer REC1_W = WIDTH - CUT;

  // Count clocks from reset, the pass starting START clocks after it
  reg [STEP_W-1:0] step_reg = {STEP_W{1'b0}};
  always @(posedge clk) begin
    if (step_reg != {STEP_W{1'b1}}) begin
      step_reg <= step_reg + 1'b1;
    end
  end

  wire rst_n = (step_reg != {STEP_W{1'b0}});
  wire pass_start = (step_reg == START);
  wire live = (step_reg > START);

  // Set the pass configuration
  reg [`RTM_PCFG_W-1:0] pcfg;
  always @(*) begin
    pcfg = {`RTM_PCFG_W{1'b0}};
    pcfg[RTM_PCFG_KIND_LSB+:3] = PASS_KIND;
    pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W] = PASS_WIDTH;
    pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W] = PASS_HEIGHT;
    pcfg[RTM_PCFG_G_READ_BIT] = 1'b1;
    pcfg[RTM_PCFG_CORE_HI_LSB+:DIM_W] = CORE_HI;
    pcfg[RTM_PCFG_SPLIT_BIT] = (SPLIT != 0);
    pcfg[RTM_PCFG_CUT_LSB+:DIM_W] = PASS_CUT;
  end

  // Throttle each stream to one clock in IN_GAP + 1, REC_GAP + 1 and
  // REC1_GAP + 1 when PERIODIC is set. Such a run has no free choice, so
  // that a tall frame can be followed to its end.
  reg [WAIT_W-1:0] in_beat_reg;
  reg [WAIT_W-1:0] rec_beat_reg;
  reg [WAIT_W-1:0] rec1_beat_reg;

  always @(posedge clk) begin
    if (!live) begin
      in_beat_reg   <= {WAIT_W{1'b0}};
      rec_beat_reg  <= {WAIT_W{1'b0}};
      rec1_beat_reg <= {WAIT_W{1'b0}};
    end else begin
      in_beat_reg   <= (in_beat_reg == 0) ? IN_GAP : in_beat_reg - 1'b1;
      rec_beat_reg  <= (rec_beat_reg == 0) ? REC_GAP : rec_beat_reg - 1'b1;
      rec1_beat_reg <= (rec1_beat_reg == 0) ? REC1_GAP : rec1_beat_reg - 1'b1;
    end
  end

  wire in_give = (PERIODIC != 0) ? (in_beat_reg == 0) : in_offer;
  wire rec_give = (PERIODIC != 0) ? (rec_beat_reg == 0) : rec_take;
  wire rec1_give = (PERIODIC != 0) ? (rec1_beat_reg == 0) : rec1_take;

  // Pair pixels the same way on both inputs: never (PAIRS = 0), by a free
  // map fixed for the run (1), wherever the row allows (2), or by a fixed
  // mixed pattern (3)
  (* anyconst *) reg [PIXELS-1:0] two_map;

  // Offer du in raster order, one or two pixels a transfer, with gaps of at
  // most STALL_MAX clocks. Both inputs offer on the same clocks, because the
  // divider takes du and its gradient in one transfer.
  wire s_du_valid;
  wire s_du_ready;
  wire s_du_two;
  reg [DIM_W-1:0] du_col_reg;
  reg [DIM_W-1:0] du_row_reg;
  reg [15:0] du_index_reg;
  reg du_done_reg;
  reg du_hold_reg;
  reg [WAIT_W-1:0] du_wait_reg;

  wire du_pair_fits = ({1'b0, du_col_reg} + 2'd2 <= {1'b0, PASS_WIDTH});
  wire du_xfer = s_du_valid & s_du_ready;
  wire [DIM_W-1:0] du_step = s_du_two ? 2 : 1;
  wire du_row_end = (du_col_reg + du_step == PASS_WIDTH);
  wire du_frame_end = du_row_end && (du_row_reg == PASS_HEIGHT - 1'b1);

  assign s_du_two = du_pair_fits && ((PAIRS == 2) || ((PAIRS == 1) && two_map[du_index_reg]) ||
      ((PAIRS == 3) && (du_index_reg % 3 != 16'd2)));
  assign s_du_valid = live && !du_done_reg &&
      (in_give || du_hold_reg || du_wait_reg == STALL_MAX);

  always @(posedge clk) begin
    if (!live) begin
      du_col_reg   <= {DIM_W{1'b0}};
      du_row_reg   <= {DIM_W{1'b0}};
      du_index_reg <= 16'd0;
      du_done_reg  <= 1'b0;
      du_hold_reg  <= 1'b0;
      du_wait_reg  <= {WAIT_W{1'b0}};
    end else begin
      du_hold_reg <= s_du_valid && !s_du_ready;
      du_wait_reg <= (s_du_valid || du_done_reg) ? {WAIT_W{1'b0}} : du_wait_reg + 1'b1;
      if (du_xfer) begin
        du_index_reg <= du_index_reg + du_step;
        du_col_reg   <= du_row_end ? {DIM_W{1'b0}} : du_col_reg + du_step;
        du_row_reg   <= du_row_end ? du_row_reg + 1'b1 : du_row_reg;
        du_done_reg  <= du_frame_end;
      end
    end
  end

  // Offer gradients the same way
  wire s_grad_valid;
  wire s_grad_ready;
  wire s_grad_two;
  reg [DIM_W-1:0] grad_col_reg;
  reg [DIM_W-1:0] grad_row_reg;
  reg [15:0] grad_index_reg;
  reg grad_done_reg;
  reg grad_hold_reg;
  reg [WAIT_W-1:0] grad_wait_reg;

  wire grad_pair_fits = ({1'b0, grad_col_reg} + 2'd2 <= {1'b0, PASS_WIDTH});
  wire grad_xfer = s_grad_valid & s_grad_ready;
  wire [DIM_W-1:0] grad_step = s_grad_two ? 2 : 1;
  wire grad_row_end = (grad_col_reg + grad_step == PASS_WIDTH);
  wire grad_frame_end = grad_row_end && (grad_row_reg == PASS_HEIGHT - 1'b1);

  assign s_grad_two = grad_pair_fits && ((PAIRS == 2) || ((PAIRS == 1) && two_map[grad_index_reg]) ||
      ((PAIRS == 3) && (grad_index_reg % 3 != 16'd2)));
  assign s_grad_valid = live && !grad_done_reg &&
      (in_give || grad_hold_reg || grad_wait_reg == STALL_MAX);

  always @(posedge clk) begin
    if (!live) begin
      grad_col_reg   <= {DIM_W{1'b0}};
      grad_row_reg   <= {DIM_W{1'b0}};
      grad_index_reg <= 16'd0;
      grad_done_reg  <= 1'b0;
      grad_hold_reg  <= 1'b0;
      grad_wait_reg  <= {WAIT_W{1'b0}};
    end else begin
      grad_hold_reg <= s_grad_valid && !s_grad_ready;
      grad_wait_reg <= (s_grad_valid || grad_done_reg) ? {WAIT_W{1'b0}} : grad_wait_reg + 1'b1;
      if (grad_xfer) begin
        grad_index_reg <= grad_index_reg + grad_step;
        grad_col_reg   <= grad_row_end ? {DIM_W{1'b0}} : grad_col_reg + grad_step;
        grad_row_reg   <= grad_row_end ? grad_row_reg + 1'b1 : grad_row_reg;
        grad_done_reg  <= grad_frame_end;
      end
    end
  end

  // Name each du and gradient by its place in the low byte, row above
  // column, when the routing is checked
  function automatic [7:0] place;
    input [DIM_W-1:0] col;
    input [DIM_W-1:0] row;
    begin
      place = {row[3:0], col[3:0]};
    end
  endfunction

  wire [DIM_W-1:0] du_next_col = du_col_reg + 1'b1;
  wire [63:0] du_fed = (ROUTE != 0) ?
      {du_data[63:40], place(du_next_col, du_row_reg), du_data[31:8],
       place(du_col_reg, du_row_reg)} : du_data;
  wire [DIM_W-1:0] grad_next_col = grad_col_reg + 1'b1;
  wire [127:0] grad_fed = (ROUTE != 0) ?
      {grad_data[127:72], place(grad_next_col, grad_row_reg), grad_data[63:8],
       place(grad_col_reg, grad_row_reg)} : grad_data;

  // Take records with gaps of at most STALL_MAX clocks on each lane
  reg [WAIT_W-1:0] rec_wait_reg;
  reg [WAIT_W-1:0] rec1_wait_reg;
  wire m_rec_ready = rec_give || rec_wait_reg == STALL_MAX;
  wire m_rec1_ready = rec1_give || rec1_wait_reg == STALL_MAX;

  always @(posedge clk) begin
    if (!live) begin
      rec_wait_reg  <= {WAIT_W{1'b0}};
      rec1_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      rec_wait_reg  <= m_rec_ready ? {WAIT_W{1'b0}} : rec_wait_reg + 1'b1;
      rec1_wait_reg <= m_rec1_ready ? {WAIT_W{1'b0}} : rec1_wait_reg + 1'b1;
    end
  end

  wire        m_rec_valid;
  wire [95:0] m_rec_data;
  wire        m_rec_eol;
  wire        m_rec_eof;
  wire        m_rec1_valid;
  wire [31:0] m_rec1_data;
  wire        m_rec1_eol;
  wire        m_rec1_eof;
  wire [47:0] acc_sum;
  wire        acc_valid;

  rtm_iter #(
      .CHAINS (CHAINS),
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) u_iter (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_du_valid  (s_du_valid),
      .s_du_ready  (s_du_ready),
      .s_du_data   (du_fed),
      .s_du_two    (s_du_two),
      .s_du_eol    (du_row_end),
      .s_du_eof    (du_frame_end),
      .s_grad_valid(s_grad_valid),
      .s_grad_ready(s_grad_ready),
      .s_grad_data (grad_fed),
      .s_grad_two  (s_grad_two),
      .s_grad_eol  (grad_row_end),
      .s_grad_eof  (grad_frame_end),
      .m_rec_valid (m_rec_valid),
      .m_rec_ready (m_rec_ready),
      .m_rec_data  (m_rec_data),
      .m_rec_eol   (m_rec_eol),
      .m_rec_eof   (m_rec_eof),
      .m_rec1_valid(m_rec1_valid),
      .m_rec1_ready(m_rec1_ready),
      .m_rec1_data (m_rec1_data),
      .m_rec1_eol  (m_rec1_eol),
      .m_rec1_eof  (m_rec1_eof),
      .acc_sum     (acc_sum),
      .acc_valid   (acc_valid)
  );

  // Track the record positions on both lanes
  wire rec_xfer = m_rec_valid & m_rec_ready;
  wire rec1_xfer = m_rec1_valid & m_rec1_ready;
  reg [DIM_W-1:0] rec_col_reg;
  reg [DIM_W-1:0] rec_row_reg;
  reg rec_done_reg;
  reg [DIM_W-1:0] rec1_col_reg;
  reg [DIM_W-1:0] rec1_row_reg;
  reg rec1_done_reg;

  wire rec_col_last = (rec_col_reg == REC_W - 1);
  wire rec_row_last = (rec_row_reg == HEIGHT - 1);
  wire rec1_col_last = (rec1_col_reg == REC1_W - 1);
  wire rec1_row_last = (rec1_row_reg == HEIGHT - 1);

  always @(posedge clk) begin
    if (!live) begin
      rec_col_reg   <= {DIM_W{1'b0}};
      rec_row_reg   <= {DIM_W{1'b0}};
      rec_done_reg  <= 1'b0;
      rec1_col_reg  <= {DIM_W{1'b0}};
      rec1_row_reg  <= {DIM_W{1'b0}};
      rec1_done_reg <= !TWO_LANES;
    end else begin
      if (rec_xfer) begin
        rec_col_reg  <= rec_col_last ? {DIM_W{1'b0}} : rec_col_reg + 1'b1;
        rec_row_reg  <= rec_col_last ? rec_row_reg + 1'b1 : rec_row_reg;
        rec_done_reg <= rec_col_last && rec_row_last;
      end
      if (rec1_xfer) begin
        rec1_col_reg  <= rec1_col_last ? {DIM_W{1'b0}} : rec1_col_reg + 1'b1;
        rec1_row_reg  <= rec1_col_last ? rec1_row_reg + 1'b1 : rec1_row_reg;
        rec1_done_reg <= rec1_col_last && rec1_row_last;
      end
    end
  end

  // Check each record on the first lane carries the gradient of its own
  // place. Chain 1's core starts at the cut on a lane of its own.
  always @(*) begin
    if (ROUTE != 0 && live && rec_xfer && !rec_done_reg) begin
      a_rec_place : assert (m_rec_data[39:32] == place(rec_col_reg, rec_row_reg));
    end
  end

  // Check the unit stays quiet from its reset to the pass start, and that
  // the change sum rises only after the first record has left. The chains
  // power up in any state and take their reset a clock after the unit, so
  // these catch a record or a sum of that state. The stall tasks leave the
  // sum out (ACC = 0), because its flags more than double their run time.
  always @(*) begin
    if (rst_n && !live) begin
      a_quiet_before_start : assert (!m_rec_valid && !m_rec1_valid && (ACC == 0 || !acc_valid));
    end
  end

  reg rec_seen_reg;

  always @(posedge clk) begin
    if (!live) begin
      rec_seen_reg <= 1'b0;
    end else if (rec_xfer) begin
      rec_seen_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (ACC != 0 && live && acc_valid) begin
      a_acc_after_records : assert (rec_seen_reg);
    end
  end

  // Count clocks of the pass and clocks without any transfer
  wire pass_done = rec_done_reg && rec1_done_reg;
  wire any_xfer = du_xfer || grad_xfer || rec_xfer || rec1_xfer;
  reg [STEP_W-1:0] idle_reg;

  always @(posedge clk) begin
    if (!live || any_xfer || pass_done) begin
      idle_reg <= {STEP_W{1'b0}};
    end else if (idle_reg != {STEP_W{1'b1}}) begin
      idle_reg <= idle_reg + 1'b1;
    end
  end

  // Check the row flags and that nothing leaves after its lane's last record
  always @(*) begin
    if (FLAGS != 0 && live && rec_xfer) begin
      a_rec_once : assert (!rec_done_reg);
      a_rec_eol : assert (m_rec_eol == rec_col_last);
      a_rec_eof : assert (m_rec_eof == (rec_col_last && rec_row_last));
    end
    if (FLAGS != 0 && live && rec1_xfer) begin
      a_rec1_once : assert (!rec1_done_reg);
      a_rec1_eol : assert (m_rec1_eol == rec1_col_last);
      a_rec1_eof : assert (m_rec1_eof == (rec1_col_last && rec1_row_last));
    end
  end

  // Check the unit never waits on itself for more than IDLE_MAX clocks, and
  // has sent every record and taken every input PASS_MAX clocks after the
  // pass start. The stage stream tasks leave these out to keep the proof
  // small.
  always @(*) begin
    if (PROGRESS != 0 && live) begin
      a_no_deadlock : assert (idle_reg <= IDLE_MAX);
      if (pass_done) begin
        a_inputs_taken : assert (du_done_reg && grad_done_reg);
      end
      if (step_reg >= PASS_MAX + START) begin
        a_pass_end : assert (pass_done);
      end
    end
  end

  // Show the pass ending with stalls on every stream
  reg du_stalled_reg;
  reg rec_stalled_reg;
  always @(posedge clk) begin
    if (!live) begin
      du_stalled_reg  <= 1'b0;
      rec_stalled_reg <= 1'b0;
    end else begin
      if (du_wait_reg == STALL_MAX) du_stalled_reg <= 1'b1;
      if (m_rec_valid && !m_rec_ready) rec_stalled_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (live) begin
      c_pass_end : cover (pass_done);
      c_pass_end_stalled : cover (pass_done && du_stalled_reg && rec_stalled_reg);
    end
  end

endmodule
