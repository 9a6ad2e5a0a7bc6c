// Warp checker

module rtm_warp_sva #(
    parameter integer LINE_W    = 960,
    parameter integer DIM_W     = 12,
    parameter integer OUT_DEPTH = 32,
    parameter integer CNT_W     = 6,
    parameter integer FLIGHT_W  = 5
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire             pass_start,
    input wire [DIM_W-1:0] cfg_width,
    input wire             cfg_sample,
    input wire             cfg_up_only,
    input wire             solve_reg,
    input wire             up_only_reg,
    input wire             tri_reg,
    input wire [DIM_W-1:0] width_max_reg,
    input wire [DIM_W-1:0] height_max_reg,

    input wire         s_i0_valid,
    input wire         s_i0_ready,
    input wire [255:0] s_i0_data,
    input wire         s_i0_eol,
    input wire         s_i0_eof,
    input wire         s_ip_valid,
    input wire         s_ip_ready,
    input wire [255:0] s_ip_data,
    input wire         s_ip_eol,
    input wire         s_ip_eof,
    input wire         s_im_valid,
    input wire         s_im_ready,
    input wire [255:0] s_im_data,
    input wire         s_im_eol,
    input wire         s_im_eof,
    input wire         s_flow_valid,
    input wire         s_flow_ready,
    input wire [255:0] s_flow_data,
    input wire         s_flow_eol,
    input wire         s_flow_eof,
    input wire         m_luma_valid,
    input wire         m_luma_ready,
    input wire [ 47:0] m_luma_data,
    input wire         m_luma_eol,
    input wire         m_luma_eof,
    input wire         m_up_valid,
    input wire         m_up_ready,
    input wire [ 31:0] m_up_data,
    input wire         m_up_eol,
    input wire         m_up_eof,

    input wire                issue,
    input wire                x_last,
    input wire                y_last,
    input wire                i0_eol,
    input wire                i0_eof,
    input wire                up_eol,
    input wire                up_eof,
    input wire                sample_valid,
    input wire                out_fifo_ready,
    input wire [   CNT_W-1:0] out_count,
    input wire [FLIGHT_W-1:0] flight_reg,
    input wire                head_valid,
    input wire                head_ready,
    input wire [        49:0] head_data
);

  wire [DIM_W-1:0] width = width_max_reg + 1'b1;
  wire [DIM_W-1:0] height = height_max_reg + 1'b1;
  wire [DIM_W-1:0] luma_beats = (width + DIM_W'(15)) >> 4;
  wire [DIM_W-1:0] coarse_w = (width + 1'b1) >> 1;
  wire [DIM_W-1:0] coarse_h = (height + 1'b1) >> 1;
  wire [DIM_W-1:0] flow_beats = (coarse_w + DIM_W'(7)) >> 3;

  // Check the protocol and the frame size on every port
  rtm_stream_sva #(
      .DATA_W(256),
      .DIM_W (DIM_W)
  ) u_i0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_i0_valid),
      .ready    (s_i0_ready),
      .data     (s_i0_data),
      .eol      (s_i0_eol),
      .eof      (s_i0_eof),
      .row_items(luma_beats),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W(256),
      .DIM_W (DIM_W)
  ) u_ip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_ip_valid),
      .ready    (s_ip_ready),
      .data     (s_ip_data),
      .eol      (s_ip_eol),
      .eof      (s_ip_eof),
      .row_items(luma_beats),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W(256),
      .DIM_W (DIM_W)
  ) u_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_im_valid),
      .ready    (s_im_ready),
      .data     (s_im_data),
      .eol      (s_im_eol),
      .eof      (s_im_eof),
      .row_items(luma_beats),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W(256),
      .DIM_W (DIM_W)
  ) u_flow (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_flow_valid),
      .ready    (s_flow_ready),
      .data     (s_flow_data),
      .eol      (s_flow_eol),
      .eof      (s_flow_eof),
      .row_items(flow_beats),
      .rows     (coarse_h)
  );

  rtm_stream_sva #(
      .DATA_W(48),
      .DIM_W (DIM_W)
  ) u_luma (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_luma_valid),
      .ready    (m_luma_ready),
      .data     (m_luma_data),
      .eol      (m_luma_eol),
      .eof      (m_luma_eof),
      .row_items(width),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W(32),
      .DIM_W (DIM_W)
  ) u_up (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_up_valid),
      .ready    (m_up_ready),
      .data     (m_up_data),
      .eol      (m_up_eol),
      .eof      (m_up_eof),
      .row_items(width),
      .rows     (height)
  );

  // Fit every level row into the line buffers
  a_width_fits :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && (cfg_sample || cfg_up_only) |-> cfg_width <= LINE_W[DIM_W-1:0] &&
      cfg_width >= DIM_W'(4));

  // Read nothing outside the passes that use each stream
  a_idle_luma_inputs :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !solve_reg |-> !s_i0_ready && !s_ip_ready && !s_im_ready && !m_luma_valid);
  a_idle_flow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !solve_reg && !up_only_reg |-> !s_flow_ready);
  a_idle_second_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !tri_reg |-> !s_im_ready);
  a_idle_up :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !up_only_reg |-> !m_up_valid);
  a_issue_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> solve_reg);

  // Join U and the unwarped pixel on the same position
  a_join_i0 :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      issue |-> i0_eol == x_last && i0_eof == (x_last && y_last));
  a_join_up :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      issue |-> up_eol == x_last && up_eof == (x_last && y_last));

  // Keep the output FIFO from overflowing and the flight count from wrapping
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) sample_valid |-> out_fifo_ready);
  a_out_budget :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      {1'b0, out_count} + {{(CNT_W + 1 - FLIGHT_W) {1'b0}}, flight_reg} <= OUT_DEPTH[CNT_W:0]);
  a_flight_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      sample_valid |-> flight_reg != {FLIGHT_W{1'b0}});

  // Model the output register and its skid entry as a queue of two tuples
  wire head_pop = head_valid & head_ready;
  wire luma_taken = m_luma_valid & m_luma_ready;
  reg [49:0] stage_mem[0:1];
  reg stage_head;
  integer stage_held;
  wire stage_tail = stage_head ^ (stage_held == 1);
  wire [49:0] stage_head_word /* verilator public_flat_rd */ = stage_mem[stage_head];

  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      stage_head <= 1'b0;
      stage_held <= 0;
    end else begin
      if (head_pop) begin
        stage_mem[stage_tail] <= head_data;
      end
      if (luma_taken) begin
        stage_head <= ~stage_head;
      end
      stage_held <= stage_held + (head_pop ? 1 : 0) - (luma_taken ? 1 : 0);
    end
  end

  // Hold at most two tuples, take none while full and pass them on once each and in order
  a_stage_depth :
  assert property (@(posedge clk) disable iff (!rst_n || clear) stage_held >= 0 && stage_held <= 2);
  a_stage_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_luma_valid == (stage_held != 0));
  a_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear) head_ready == (stage_held != 2));
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      luma_taken |-> {m_luma_eof, m_luma_eol, m_luma_data} == stage_head_word);

  // A gradient unit that keeps ready high never finds the stage full
  a_stage_rate :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_luma_ready |=> head_ready);

endmodule

bind rtm_warp rtm_warp_sva #(
    .LINE_W   (LINE_W),
    .DIM_W    (DIM_W),
    .OUT_DEPTH(OUT_DEPTH),
    .CNT_W    (CNT_W),
    .FLIGHT_W (FLIGHT_W)
) u_warp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .pass_start    (pass_start),
    .cfg_width     (cfg_width),
    .cfg_sample    (cfg_sample),
    .cfg_up_only   (cfg_up_only),
    .solve_reg     (solve_reg),
    .up_only_reg   (up_only_reg),
    .tri_reg       (tri_reg),
    .width_max_reg (width_max_reg),
    .height_max_reg(height_max_reg),
    .s_i0_valid    (s_i0_valid),
    .s_i0_ready    (s_i0_ready),
    .s_i0_data     (s_i0_data),
    .s_i0_eol      (s_i0_eol),
    .s_i0_eof      (s_i0_eof),
    .s_ip_valid    (s_ip_valid),
    .s_ip_ready    (s_ip_ready),
    .s_ip_data     (s_ip_data),
    .s_ip_eol      (s_ip_eol),
    .s_ip_eof      (s_ip_eof),
    .s_im_valid    (s_im_valid),
    .s_im_ready    (s_im_ready),
    .s_im_data     (s_im_data),
    .s_im_eol      (s_im_eol),
    .s_im_eof      (s_im_eof),
    .s_flow_valid  (s_flow_valid),
    .s_flow_ready  (s_flow_ready),
    .s_flow_data   (s_flow_data),
    .s_flow_eol    (s_flow_eol),
    .s_flow_eof    (s_flow_eof),
    .m_luma_valid  (m_luma_valid),
    .m_luma_ready  (m_luma_ready),
    .m_luma_data   (m_luma_data),
    .m_luma_eol    (m_luma_eol),
    .m_luma_eof    (m_luma_eof),
    .m_up_valid    (m_up_valid),
    .m_up_ready    (m_up_ready),
    .m_up_data     (m_up_data),
    .m_up_eol      (m_up_eol),
    .m_up_eof      (m_up_eof),
    .issue         (issue),
    .x_last        (x_last),
    .y_last        (y_last),
    .i0_eol        (i0_eol),
    .i0_eof        (i0_eof),
    .up_eol        (up_eol),
    .up_eof        (up_eof),
    .sample_valid  (sample_valid),
    .out_fifo_ready(out_fifo_ready),
    .out_count     (out_count),
    .flight_reg    (flight_reg),
    .head_valid    (head_valid),
    .head_ready    (head_ready),
    .head_data     (head_data)
);
