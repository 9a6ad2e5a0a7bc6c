// DMA copy path checker

module rtm_dma_copy_fv #(
    parameter integer MAX_RD_OUT  = 2,
    parameter integer MAX_WR_OUT  = 2,
    parameter integer FAIR        = 0,
    parameter integer COPY_ONLY   = 0,
    parameter integer DIRECTION   = 0,
    parameter integer DRAIN_BOUND = 24
) (
    input wire clk,
    input wire rst_n,
    input wire running,

    // Sequencer side
    input wire        copy,
    input wire        cmd_valid,
    input wire [ 3:0] cmd_channel,
    input wire [15:0] cmd_row_bytes,
    input wire [11:0] cmd_rows,
    input wire [31:0] cmd_stride,
    input wire        cmd_target,
    input wire        id_context,
    input wire [10:0] ch_busy,
    input wire        halt,
    input wire        clear,
    input wire        lossy_event,

    // Beats entering the read channels of the copy, segment A (RD5) in bit 0, B (RD4) in bit 1
    input wire [ 1:0] src_arrive,
    input wire [11:0] src_seq,

    // Beats leaving the write channels of the copy, WR0 in bit 0, WR1 in bit 1
    input wire       w_fire,
    input wire [3:0] w_id,
    input wire       w_queued,
    input wire [7:0] w_tag,
    input wire [1:0] spad_wr_fire,
    input wire [15:0] spad_wr_tag,

    // Datapath side of the copy channels
    input wire [5:0] m_rd_valid,
    input wire [4:0] s_wr_ready,

    // Memory side
    input wire [4:0] rd_out,
    input wire [4:0] wr_out,
    input wire       m_axi_arvalid,
    input wire [4:0] m_axi_arid,
    input wire       m_axi_awvalid,
    input wire [4:0] m_axi_awid,
    input wire       m_axi_wvalid
);

  `include "rtm_defs.vh"

  localparam integer SEQ_W = 6;
  localparam integer AGE_W = 6;
  localparam [10:0] COPY_CHANNELS = 11'b000_1111_0000;

  // Segment A reads RD5 into WR0, segment B reads RD4 into WR1
  function automatic [3:0] read_channel(input integer segment);
    read_channel = (segment == 0) ? RTM_COPY_BLOCK_RD : RTM_COPY_FLOW_RD;
  endfunction

  function automatic [3:0] write_channel(input integer segment);
    write_channel = (segment == 0) ? RTM_COPY_BLOCK_WR : RTM_COPY_FLOW_WR;
  endfunction

  // Sequencer state seen by the DMA
  reg        copy_prev_reg;
  reg        copy_free_reg;
  reg  [1:0] rd_given_reg;
  reg  [1:0] wr_given_reg;
  reg  [11:0] rows_reg[0:1];
  reg  [15:0] bytes_reg[0:1];
  reg        spill_set_reg;
  reg        spill_reg;
  reg        cleared_reg;

  wire       cmd_copy = cmd_valid && (COPY_CHANNELS[cmd_channel] == 1'b1);
  wire       cmd_is_rd = (cmd_channel == RTM_COPY_BLOCK_RD) || (cmd_channel == RTM_COPY_FLOW_RD);
  wire       cmd_segment = (cmd_channel == RTM_COPY_FLOW_RD) || (cmd_channel == RTM_COPY_FLOW_WR);
  wire       copy_rise = copy && !copy_prev_reg;
  wire       copy_fall = !copy && copy_prev_reg;
  wire       copy_idle = (ch_busy & COPY_CHANNELS) == 11'd0;
  wire       copy_done;

  // Record the previous cycle and the plan of the running copy
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_prev_reg <= 1'b0;
      copy_free_reg <= 1'b0;
    end else begin
      copy_prev_reg <= copy;
      copy_free_reg <= halt || (copy_idle && !cmd_copy);
    end
    if (!rst_n || !copy) begin
      rd_given_reg  <= 2'b00;
      wr_given_reg  <= 2'b00;
      spill_set_reg <= 1'b0;
      cleared_reg   <= 1'b0;
    end else if (clear) begin
      cleared_reg <= 1'b1;
    end else if (cmd_valid) begin
      if (cmd_is_rd) begin
        rd_given_reg[cmd_segment] <= 1'b1;
      end else begin
        wr_given_reg[cmd_segment] <= 1'b1;
      end
      rows_reg[cmd_segment]  <= cmd_rows;
      bytes_reg[cmd_segment] <= cmd_row_bytes;
      spill_set_reg          <= 1'b1;
      spill_reg              <= cmd_is_rd ? cmd_target : !cmd_target;
    end
  end

  // Give only the channel commands of the copy, none after the clear of an abort, and change
  // copy only at a pass boundary
  wire given_here = cmd_is_rd ? rd_given_reg[cmd_segment] : wr_given_reg[cmd_segment];
  wire partner_given = cmd_is_rd ? wr_given_reg[cmd_segment] : rd_given_reg[cmd_segment];

  always @(*) begin
    if (cmd_valid) begin
      assume (cmd_copy && !clear && (copy || COPY_ONLY == 0));
    end
    if (cmd_valid && copy) begin
      assume (copy_prev_reg && !given_here && !cleared_reg);
      assume (cmd_row_bytes[4:0] == 5'd0 && cmd_stride == {16'd0, cmd_row_bytes});
      if (partner_given) begin
        assume (cmd_rows == rows_reg[cmd_segment] && cmd_row_bytes == bytes_reg[cmd_segment]);
      end
      if (spill_set_reg) begin
        assume (cmd_target == (cmd_is_rd ? spill_reg : !spill_reg));
      end
      if (DIRECTION != 0) begin
        assume (cmd_target == (cmd_is_rd == (DIRECTION == 1)));
      end
    end
    if (running && copy != copy_prev_reg) begin
      assume (copy_free_reg);
    end
    if (running && copy_fall && !halt && !cleared_reg) begin
      assume (rd_given_reg == wr_given_reg);
    end
  end

  // Losses are allowed from an abort or an error response until the clear after it
  reg lossy_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      lossy_reg <= 1'b0;
    end else if (lossy_event) begin
      lossy_reg <= 1'b1;
    end
  end

  // Hide the copy channels from the datapath
  wire hidden = copy_prev_reg || (copy && !halt);

  always @(*) begin
    if (running && hidden) begin
      a_copy_rd_hidden : assert (m_rd_valid[RTM_COPY_BLOCK_RD] == 1'b0 &&
                                 m_rd_valid[RTM_COPY_FLOW_RD] == 1'b0);
      a_copy_wr_hidden : assert (s_wr_ready[RTM_COPY_BLOCK_WR-RTM_CH_WR0] == 1'b0 &&
                                 s_wr_ready[RTM_COPY_FLOW_WR-RTM_CH_WR0] == 1'b0);
    end
  end

  // A copy has ended once every segment it started has both commands and its channels are idle
  assign copy_done = copy && copy_prev_reg && copy_idle && !cmd_valid &&
      rd_given_reg == wr_given_reg;

  // Follow each segment from its read channel to its write channel
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_segment
      localparam [3:0] SOURCE = read_channel(s);
      localparam [3:0] TARGET = write_channel(s);
      localparam [1:0] SOURCE_TAG = SOURCE[1:0];

      reg  [SEQ_W-1:0] expect_reg;
      reg  [SEQ_W-1:0] pending_reg;

      wire [SEQ_W-1:0] seq = src_seq[s*SEQ_W+:SEQ_W];
      wire             arrive = copy && src_arrive[s];
      wire             w_here = w_fire && w_queued && (w_id == TARGET);
      wire             written = copy && (w_here || spad_wr_fire[s]);
      wire [7:0] tag = spad_wr_fire[s] ? spad_wr_tag[s*8+:8] : w_tag;

      // Count the beats read and not yet written, from the start of the copy or a clear
      always @(posedge clk) begin
        if (!rst_n || copy_rise || clear) begin
          expect_reg  <= seq;
          pending_reg <= {SEQ_W{1'b0}};
        end else begin
          if (written) begin
            expect_reg <= expect_reg + 1'b1;
          end
          pending_reg <= pending_reg + {{(SEQ_W - 1) {1'b0}}, arrive} -
              {{(SEQ_W - 1) {1'b0}}, written};
        end
      end

      // Write every beat read, in order, once, and no other
      always @(*) begin
        if (running && !lossy_reg) begin
          a_copy_one_port : assert (!(w_here && spad_wr_fire[s]));
          if (written) begin
            a_copy_created : assert (pending_reg != {SEQ_W{1'b0}});
            a_copy_order : assert (tag == {SOURCE_TAG, expect_reg});
          end
          if (copy_done) begin
            a_copy_drained : assert (pending_reg == {SEQ_W{1'b0}});
          end
        end
      end
    end
  endgenerate

  // Keep the AXI rules while the copy runs, with the context of the pass on every burst
  always @(*) begin
    if (running) begin
      a_copy_rd_limit : assert (rd_out <= MAX_RD_OUT);
      a_copy_wr_limit : assert (wr_out <= MAX_WR_OUT);
      a_copy_w_after_aw : assert (!m_axi_wvalid || w_queued);
      a_copy_ar_context : assert (!m_axi_arvalid || m_axi_arid[4] == id_context);
      a_copy_aw_context : assert (!m_axi_awvalid || m_axi_awid[4] == id_context);
    end
    if (running && copy_prev_reg) begin
      a_copy_ar_id : assert (!m_axi_arvalid || m_axi_arid[3:0] == RTM_COPY_BLOCK_RD ||
                             m_axi_arid[3:0] == RTM_COPY_FLOW_RD);
      a_copy_aw_id : assert (!m_axi_awvalid || m_axi_awid[3:0] == RTM_COPY_BLOCK_WR ||
                             m_axi_awid[3:0] == RTM_COPY_FLOW_WR);
    end
  end

  // Count the cycles of a copy whose commands are all given and which has not ended
  reg [AGE_W-1:0] age_reg;
  wire            waiting = copy && rd_given_reg != 2'b00 && rd_given_reg == wr_given_reg &&
      !copy_idle;

  always @(posedge clk) begin
    if (!rst_n || !waiting) begin
      age_reg <= {AGE_W{1'b0}};
    end else if (age_reg != {AGE_W{1'b1}}) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  generate
    if (FAIR != 0) begin : g_fair
      always @(*) begin
        if (running) begin
          a_copy_progress : assert (age_reg < DRAIN_BOUND);
        end
      end
    end
  endgenerate

  // Reach the end of a SPILL of two beats in each segment and of a RESTORE of four and three
  // beats, both segments writing in one cycle, and a change of context between copies
  reg context_copy_reg;
  reg copied_reg;
  reg switched_reg;
  wire both_given = rd_given_reg == 2'b11 && wr_given_reg == 2'b11;
  wire both_spill = both_given && bytes_reg[0] == 16'd64 && bytes_reg[1] == 16'd64;
  wire both_restore = both_given && bytes_reg[0] == 16'd128 && bytes_reg[1] == 16'd96;

  always @(posedge clk) begin
    if (!rst_n) begin
      copied_reg   <= 1'b0;
      switched_reg <= 1'b0;
    end else begin
      if (copy_fall && !lossy_reg && rd_given_reg != 2'b00) begin
        copied_reg       <= 1'b1;
        context_copy_reg <= id_context;
      end
      if (copy_rise && copied_reg && id_context != context_copy_reg) begin
        switched_reg <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (running) begin
      c_spill_done : cover (copy_done && !lossy_reg && both_spill && spill_reg);
      c_restore_done : cover (copy_done && !lossy_reg && both_restore && !spill_reg);
      c_copy_switched : cover (switched_reg && copy && m_axi_awvalid);
      c_copy_both : cover (copy && g_segment[0].written && g_segment[1].written);
    end
  end

endmodule
