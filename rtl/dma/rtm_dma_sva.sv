// DMA protocol and invariant checker

module rtm_dma_sva #(
    parameter integer MAX_RD_OUT = 16,
    parameter integer MAX_WR_OUT = 16,
    parameter integer RD_OUT_W   = 5,
    parameter integer WR_OUT_W   = 5,
    parameter integer SPAD_EN    = 1
) (
    input wire clk,
    input wire rst_n,

    input wire        cmd_valid,
    input wire [ 3:0] cmd_channel,
    // Only the alignment bits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] cmd_base,
    input wire [15:0] cmd_row_bytes,
    input wire [11:0] cmd_rows,
    input wire [31:0] cmd_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    // Checked only in builds without the scratchpad
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        cmd_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [10:0] ch_busy,
    // Port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input wire        clear,
    input wire        copy,
    input wire        id_context,
    input wire        drained,
    input wire        halt,

    input wire [   5:0] m_rd_valid,
    // Only the channels with a register slice are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   5:0] m_rd_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   4:0] s_wr_ready,
    input wire [   5:0] rd_stream_valid,
    input wire [   5:0] rd_stream_ready,
    input wire [1535:0] rd_stream_data,
    input wire [   5:0] rd_stream_eol,
    input wire [   5:0] rd_stream_eof,
    input wire [   4:0] wr_in_valid,
    input wire [   4:0] wr_in_ready,
    input wire [1279:0] wr_in_data,
    input wire [   4:0] wr_in_eol,
    input wire [   4:0] wr_in_eof,

    input wire [  4:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire         m_axi_bready,
    input wire [  4:0] m_axi_arid,
    input wire [ 31:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire [  3:0] m_axi_arcache,
    input wire [  2:0] m_axi_arprot,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire         m_axi_rready,

    input wire [      5:0] m_spad_rd_valid,
    input wire [      5:0] m_spad_rd_ready,
    input wire [ 6*14-1:0] m_spad_rd_addr,
    input wire [      5:0] m_spad_rd_resp,
    input wire [      4:0] m_spad_wr_valid,
    input wire [      4:0] m_spad_wr_ready,
    input wire [ 5*14-1:0] m_spad_wr_addr,
    input wire [5*256-1:0] m_spad_wr_data,
    input wire [      5:0] rd_spad_push,
    input wire [      5:0] rd_spad_pending,
    input wire [      5:0] rd_spad_mode,
    input wire [      4:0] wr_spad_mode,

    input wire [RD_OUT_W-1:0] rd_out,
    input wire [WR_OUT_W-1:0] wr_out,
    input wire [         5:0] rd_push,
    input wire [         5:0] rd_push_ready,
    // Only the channels with a register slice are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         5:0] rd_pop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [         5:0] rd_ret_take,
    input wire [         5:0] rd_ret_valid,
    input wire [         4:0] wr_push,
    input wire [         4:0] wr_push_ready,
    input wire [         4:0] wr_w_pop,
    input wire [         4:0] wr_w_valid,
    input wire [         4:0] wr_ret_take,
    input wire [         4:0] wr_ret_valid,
    input wire [        71:0] rd_row_beats,
    input wire [        71:0] rd_rows,
    input wire [        59:0] wr_row_beats,
    input wire [        59:0] wr_rows
);

  localparam integer DATA_W = 256;
  localparam integer DIM_W = 12;
  localparam integer NUM_RD = 6;
  localparam integer NUM_WR = 5;
  localparam integer NUM_CH = 11;
  localparam [13:0] PAGE_END = 14'd4096;
  localparam integer QUEUE_DEPTH = 64;
  localparam integer SPAD_ADDR_W = 14;
  localparam integer SPAD_RD_MAX_LAT = 24;
  localparam integer SPAD_RD_OUT = 5;
  localparam integer SPAD_OUT_W = 3;
  localparam integer SPAD_WAIT_W = 5;
  localparam integer SLICES = 4;
  localparam [10:0] COPY_CHANNELS = 11'b000_1111_0000;
  localparam [5:0] COPY_SOURCES = 6'b11_0000;
  localparam [4:0] COPY_TARGETS = 5'b0_0011;

  // Track AW lengths in handshake order
  reg [7:0] aw_len_queue[0:QUEUE_DEPTH-1];
  integer aw_head;
  integer aw_tail;
  integer w_beat;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire aw_queued = (aw_head != aw_tail);
  wire [7:0] aw_head_len = aw_len_queue[aw_head%QUEUE_DEPTH];

  // First byte past each burst, relative to its page
  wire [13:0] ar_end = {2'b00, m_axi_araddr[11:0]} + {1'b0, m_axi_arlen, 5'd0} + 14'd32;
  wire [13:0] aw_end = {2'b00, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 5'd0} + 14'd32;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= 0;
      aw_tail <= 0;
      w_beat  <= 0;
    end else begin
      if (aw_fire) begin
        aw_len_queue[aw_tail%QUEUE_DEPTH] <= m_axi_awlen;
        aw_tail <= aw_tail + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_beat  <= 0;
          aw_head <= aw_head + 1;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  // Handshake stability
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
               m_axi_arcache, m_axi_arprot}
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
               m_axi_awcache, m_axi_awprot}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Burst shape
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_end <= PAGE_END);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_end <= PAGE_END);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[4:0] == 5'd0);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0);
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01);
  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01);

  // W beats follow accepted AW bursts in order
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_queued);
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && aw_queued |-> m_axi_wlast == (w_beat == {24'd0, aw_head_len}));

  // Outstanding limits
  a_rd_out :
  assert property (@(posedge clk) disable iff (!rst_n) {{(32 - RD_OUT_W) {1'b0}}, rd_out} <= MAX_RD_OUT);
  a_wr_out :
  assert property (@(posedge clk) disable iff (!rst_n) {{(32 - WR_OUT_W) {1'b0}}, wr_out} <= MAX_WR_OUT);

  // Reset level at the previous edge. Both start cleared, so the first edge after time zero is
  // never taken as following a reset edge or a clock of operation. A property that compares
  // with a past value is disabled while running_reg is low, because at the first edge after a
  // reset the past sample holds the state from before the reset edge.
  reg running_reg;
  reg resetting_reg;

  initial begin
    running_reg   = 1'b0;
    resetting_reg = 1'b0;
  end

  always @(posedge clk) begin
    running_reg   <= rst_n;
    resetting_reg <= !rst_n;
  end

  // Ready levels in and out of reset
  a_ready_high :
  assert property (@(posedge clk) rst_n && running_reg |-> m_axi_rready && m_axi_bready);
  // Check the port after every reset edge whatever rst_n is now, so that a reset of one clock
  // is checked as well.
  a_reset_quiet :
  assert property (@(posedge clk) resetting_reg |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  // FIFOs and return walkers
  a_rd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_push & ~rd_push_ready) == 6'd0);
  a_wr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_push & ~wr_push_ready) == 5'd0);
  a_wr_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_w_pop & ~wr_w_valid) == 5'd0);
  a_rd_return_known :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ret_take & ~rd_ret_valid) == 6'd0);
  a_wr_return_known :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ret_take & ~wr_ret_valid) == 5'd0);

  // A read channel stays busy while its stream, output register included, holds a beat
  a_rd_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (m_rd_valid & ~ch_busy[5:0]) == 6'd0);

  // Slices of RD0 to RD3
  genvar c;
  generate
    for (c = 0; c < SLICES; c = c + 1) begin : g_slice
      reg  [1:0] held_reg;
      wire       delivered = m_rd_valid[c] & m_rd_ready[c];

      // Count the beats held
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          held_reg <= 2'd0;
        end else begin
          held_reg <= held_reg + {1'b0, rd_pop[c]} - {1'b0, delivered};
        end
      end

      // The slice holds at most two beats, shows valid exactly when it holds one and takes no
      // beat from the FIFO while it is full
      a_valid :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          m_rd_valid[c] == (held_reg != 2'd0));
      a_depth :
      assert property (@(posedge clk) disable iff (!rst_n || clear) held_reg <= 2'd2);
      a_full :
      assert property (@(posedge clk) disable iff (!rst_n || clear) held_reg == 2'd2 |-> !rd_pop[c]);

      // A consumer that keeps ready high never finds the slice full, so the stream keeps one
      // beat a clock
      a_rate :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          m_rd_ready[c] |=> held_reg != 2'd2);
    end
  endgenerate

  // Sequencer obligations on commands
  a_cmd_channel :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_channel < NUM_CH[3:0]);
  a_cmd_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_channel < NUM_CH[3:0] |-> !ch_busy[cmd_channel]);
  a_cmd_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_rows != 12'd0 && cmd_row_bytes != 16'd0);
  a_cmd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_base[4:0] == 5'd0 && cmd_stride[4:0] == 5'd0);
  a_clear_drained :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> drained);

  // Scratchpad requests never reach AXI
  wire [3:0] ar_channel = m_axi_arid[3:0];
  wire [3:0] aw_channel = m_axi_awid[3:0];
  wire [7:0] ar_spad_mode = {2'b00, rd_spad_mode};
  wire [7:0] aw_spad_mode = {3'b000, wr_spad_mode};
  wire [2:0] aw_index = aw_channel[2:0] - 3'd6;

  a_spad_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && ar_channel < 4'd8 |-> !ar_spad_mode[ar_channel[2:0]]);
  a_spad_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && aw_channel >= 4'd6 && aw_channel < 4'd11 |-> !aw_spad_mode[aw_index]);

  // Every write burst carries the ID of a write channel
  a_aw_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> aw_channel >= 4'd6 && aw_channel <= 4'd10);

  // Scratchpad quiet in reset, after abort and without the scratchpad
  a_spad_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> m_spad_rd_valid == 6'd0 && m_spad_wr_valid == 5'd0);
  a_spad_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt |-> m_spad_rd_valid == 6'd0 && m_spad_wr_valid == 5'd0);
  a_spad_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && !clear |=> m_spad_rd_valid == 6'd0 && m_spad_wr_valid == 5'd0);
  a_spad_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> rd_spad_pending == 6'd0);

  // Sequencer obligations on the ID context and the copy select. Each changes only after a
  // cycle in which the channels it affects were idle and took no command, or the DMA was halted.
  reg copy_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= copy;
    end
  end

  wire cmd_copy = cmd_valid && (cmd_channel >= 4'd4) && (cmd_channel <= 4'd7);
  wire context_free = drained && (halt || (ch_busy == 11'd0 && !cmd_valid));
  wire copy_free = halt || ((ch_busy & COPY_CHANNELS) == 11'd0 && !cmd_copy);

  a_context_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg) id_context != $past(
      id_context
  ) |-> $past(
      context_free
  ));
  a_copy_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg)
      copy != $past(copy) |-> $past(copy_free));

  // Every burst carries the context of the pass in the top bit of its ID
  a_ar_context :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid[4] == id_context);
  a_aw_context :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid[4] == id_context);

  // While copy is set the datapath sees no beat on RD4 and RD5 and no ready on WR0 and WR1
  a_copy_rd_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_q || (copy && !halt) |-> (m_rd_valid & COPY_SOURCES) == 6'd0);
  a_copy_wr_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_q || (copy && !halt) |-> (s_wr_ready & COPY_TARGETS) == 5'd0);

  // Copy path: RD5 into WR0 and RD4 into WR1, in order and unchanged, through a slice of two
  // beats that keeps one beat a clock
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      localparam integer SOURCE = (c == 0) ? 5 : 4;
      localparam integer TARGET = c;

      reg [DATA_W+1:0] queue_reg[0:3];
      reg [2:0] head_reg;
      reg [2:0] tail_reg;

      wire [2:0] held = tail_reg - head_reg;
      wire take = copy_q && rd_stream_valid[SOURCE] && rd_stream_ready[SOURCE];
      wire give = copy_q && wr_in_valid[TARGET] && wr_in_ready[TARGET];
      wire [DATA_W+1:0] given = {
        wr_in_data[TARGET*DATA_W+:DATA_W], wr_in_eol[TARGET], wr_in_eof[TARGET]
      };

      // Queue the beats taken from the read channel
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          head_reg <= 3'd0;
          tail_reg <= 3'd0;
        end else begin
          if (take) begin
            queue_reg[tail_reg[1:0]] <= {
              rd_stream_data[SOURCE*DATA_W+:DATA_W], rd_stream_eol[SOURCE], rd_stream_eof[SOURCE]
            };
            tail_reg <= tail_reg + 3'd1;
          end
          if (give) begin
            head_reg <= head_reg + 3'd1;
          end
        end
      end

      a_order :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          give |-> held != 3'd0 && given == queue_reg[head_reg[1:0]]);
      a_depth :
      assert property (@(posedge clk) disable iff (!rst_n || clear) held <= 3'd2);
      a_valid :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          copy_q |-> wr_in_valid[TARGET] == (held != 3'd0));
      a_ready :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          copy_q |-> rd_stream_ready[SOURCE] == (held != 3'd2));
      a_rate :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          copy_q && copy && wr_in_ready[TARGET] |=> held != 3'd2);
      a_flushed :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          copy_q && !copy && !halt |-> held == 3'd0);
    end
  endgenerate

  // Builds without the scratchpad take no scratchpad command and drive no request
  generate
    if (SPAD_EN == 0) begin : g_no_spad
      a_cmd_no_scratchpad :
      assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !cmd_target);
      a_spad_built :
      assert property (@(posedge clk) m_spad_rd_valid == 6'd0 && m_spad_wr_valid == 5'd0);
    end
  endgenerate

  // Stream checkers on every read and write stream of a channel, the copy path included
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_spad_rd
      wire fire = m_spad_rd_valid[c] && m_spad_rd_ready[c];
      reg [SPAD_OUT_W-1:0] out_reg;
      reg [SPAD_WAIT_W-1:0] quiet_reg;

      // Count requests in flight until their response, and the cycles since the last response
      always @(posedge clk) begin
        if (!rst_n) begin
          out_reg   <= {SPAD_OUT_W{1'b0}};
          quiet_reg <= {SPAD_WAIT_W{1'b0}};
        end else begin
          out_reg <= out_reg + {{(SPAD_OUT_W - 1) {1'b0}}, fire} -
              {{(SPAD_OUT_W - 1) {1'b0}}, m_spad_rd_resp[c] && out_reg != 0};
          if (m_spad_rd_resp[c] || out_reg == {SPAD_OUT_W{1'b0}}) begin
            quiet_reg <= {SPAD_WAIT_W{1'b0}};
          end else if (quiet_reg != {SPAD_WAIT_W{1'b1}}) begin
            quiet_reg <= quiet_reg + 1'b1;
          end
        end
      end

      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_spad_rd_valid[c] && !m_spad_rd_ready[c] && !abort && !clear |=>
          m_spad_rd_valid[c] && $stable(
          m_spad_rd_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W]
      ));
      a_resp_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n) m_spad_rd_resp[c] |-> out_reg != 0);
      a_in_flight_bound :
      assert property (@(posedge clk) disable iff (!rst_n) out_reg <= SPAD_RD_OUT[SPAD_OUT_W-1:0]);
      a_resp_latency :
      assert property (@(posedge clk) disable iff (!rst_n) quiet_reg < SPAD_RD_MAX_LAT[SPAD_WAIT_W-1:0]);
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) rd_spad_push[c] |-> rd_push_ready[c]);
      a_one_source :
      assert property (@(posedge clk) disable iff (!rst_n) !(rd_spad_push[c] && rd_push[c]));
    end

    for (c = 0; c < NUM_WR; c = c + 1) begin : g_spad_wr
      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_spad_wr_valid[c] && !m_spad_wr_ready[c] && !abort && !clear |=>
          m_spad_wr_valid[c] && $stable(
          m_spad_wr_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W]
      ) && $stable(
          m_spad_wr_data[c*DATA_W+:DATA_W]
      ));
    end

    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd
      rtm_stream_sva #(
          .DATA_W    (DATA_W),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_stream (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (rd_stream_valid[c]),
          .ready    (rd_stream_ready[c]),
          .data     (rd_stream_data[c*DATA_W+:DATA_W]),
          .eol      (rd_stream_eol[c]),
          .eof      (rd_stream_eof[c]),
          .row_items(rd_row_beats[c*DIM_W+:DIM_W]),
          .rows     (rd_rows[c*DIM_W+:DIM_W])
      );
    end
    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr
      rtm_stream_sva #(
          .DATA_W    (DATA_W),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_stream (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (wr_in_valid[c]),
          .ready    (wr_in_ready[c]),
          .data     (wr_in_data[c*DATA_W+:DATA_W]),
          .eol      (wr_in_eol[c]),
          .eof      (wr_in_eof[c]),
          .row_items(wr_row_beats[c*DIM_W+:DIM_W]),
          .rows     (wr_rows[c*DIM_W+:DIM_W])
      );
    end
  endgenerate

endmodule

bind rtm_dma rtm_dma_sva #(
    .MAX_RD_OUT(MAX_RD_OUT),
    .MAX_WR_OUT(MAX_WR_OUT),
    .RD_OUT_W  (RD_OUT_W),
    .WR_OUT_W  (WR_OUT_W),
    .SPAD_EN   (SPAD_EN)
) u_dma_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (cmd_valid),
    .cmd_channel    (cmd_channel),
    .cmd_base       (cmd_base),
    .cmd_row_bytes  (cmd_row_bytes),
    .cmd_rows       (cmd_rows),
    .cmd_stride     (cmd_stride),
    .cmd_target     (cmd_target),
    .ch_busy        (ch_busy),
    .abort          (abort),
    .clear          (clear),
    .copy           (copy),
    .id_context     (id_context),
    .drained        (drained),
    .halt           (halt),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .s_wr_ready     (s_wr_ready),
    .rd_stream_valid(rd_stream_valid),
    .rd_stream_ready(rd_stream_ready),
    .rd_stream_data (rd_stream_data),
    .rd_stream_eol  (rd_stream_eol),
    .rd_stream_eof  (rd_stream_eof),
    .wr_in_valid    (wr_in_valid),
    .wr_in_ready    (wr_in_ready),
    .wr_in_data     (wr_in_data),
    .wr_in_eol      (wr_in_eol),
    .wr_in_eof      (wr_in_eof),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rready   (m_axi_rready),
    .m_spad_rd_valid(m_spad_rd_valid),
    .m_spad_rd_ready(m_spad_rd_ready),
    .m_spad_rd_addr (m_spad_rd_addr),
    .m_spad_rd_resp (m_spad_rd_resp),
    .m_spad_wr_valid(m_spad_wr_valid),
    .m_spad_wr_ready(m_spad_wr_ready),
    .m_spad_wr_addr (m_spad_wr_addr),
    .m_spad_wr_data (m_spad_wr_data),
    .rd_spad_push   (rd_spad_push),
    .rd_spad_pending(rd_spad_pending),
    .rd_spad_mode   (rd_spad_mode),
    .wr_spad_mode   (wr_spad_mode),
    .rd_out         (rd_out),
    .wr_out         (wr_out),
    .rd_push        (rd_push),
    .rd_push_ready  (rd_push_ready),
    .rd_pop         (rd_pop),
    .rd_ret_take    (rd_ret_take),
    .rd_ret_valid   (rd_ret_valid),
    .wr_push        (wr_push),
    .wr_push_ready  (wr_push_ready),
    .wr_w_pop       (wr_w_pop),
    .wr_w_valid     (wr_w_valid),
    .wr_ret_take    (wr_ret_take),
    .wr_ret_valid   (wr_ret_valid),
    .rd_row_beats   (rd_row_beats),
    .rd_rows        (rd_rows),
    .wr_row_beats   (wr_row_beats),
    .wr_rows        (wr_rows)
);
