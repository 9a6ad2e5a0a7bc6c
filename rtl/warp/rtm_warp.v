// Warp unit

`include "rtm_widths.vh"

module rtm_warp #(
    parameter integer LINE_W    = 960,
    parameter integer TRI_EN    = 1,
    parameter integer OUT_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire         pass_start,
    // Only the kind, size and mode fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RTM_PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire         s_i0_valid,
    output wire         s_i0_ready,
    input  wire [255:0] s_i0_data,
    input  wire         s_i0_eol,
    input  wire         s_i0_eof,

    input  wire         s_ip_valid,
    output wire         s_ip_ready,
    input  wire [255:0] s_ip_data,
    input  wire         s_ip_eol,
    input  wire         s_ip_eof,

    input  wire         s_im_valid,
    output wire         s_im_ready,
    input  wire [255:0] s_im_data,
    input  wire         s_im_eol,
    input  wire         s_im_eof,

    input  wire         s_flow_valid,
    output wire         s_flow_ready,
    input  wire [255:0] s_flow_data,
    input  wire         s_flow_eol,
    input  wire         s_flow_eof,

    output wire        m_luma_valid,
    input  wire        m_luma_ready,
    output wire [47:0] m_luma_data,
    output wire        m_luma_eol,
    output wire        m_luma_eof,

    output wire        m_up_valid,
    input  wire        m_up_ready,
    output wire [31:0] m_up_data,
    output wire        m_up_eol,
    output wire        m_up_eof,

    output wire [31:0] clamped
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIM_W = RTM_DIM_W;
  localparam integer ROWS = RTM_WARP_ROWS;
  localparam integer SLOT_W = $clog2(ROWS);
  localparam integer PITCH = (LINE_W + 1) / 2;
  localparam integer DEPTH = (ROWS / 2) * PITCH;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PIX_W = RTM_PIX_LUMA_W;
  localparam integer TAG_W = PIX_W + 2;
  localparam integer OUT_W = RTM_TUPLE_W + 2;
  localparam integer CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FLIGHT_W = 5;

  // Pass configuration fields
  wire [2:0] cfg_kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire [DIM_W-1:0] cfg_width = pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_height = pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire cfg_tri = pcfg[RTM_PCFG_TRI_BIT] && (TRI_EN != 0);
  wire cfg_coarsest = pcfg[RTM_PCFG_COARSEST_BIT];
  wire cfg_sample = (cfg_kind == RTM_PASS_SOLVE0) || (cfg_kind == RTM_PASS_GRAD);
  wire               cfg_up_only = (cfg_kind == RTM_PASS_FINAL) || (cfg_kind == RTM_PASS_PROP) ||
                                   (cfg_kind == RTM_PASS_ZERO);

  reg solve_reg;
  reg up_only_reg;
  reg tri_reg;
  reg [DIM_W-1:0] width_max_reg;
  reg [DIM_W-1:0] height_max_reg;
  reg [31:0] clamped_reg;

  // Sampler issue state
  reg issue_active_reg;
  reg [DIM_W-1:0] x_reg;
  reg [DIM_W-1:0] y_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [DIM_W-1:0] read_row_reg;
  reg [DIM_W-1:0] need_row_reg;
  reg [FLIGHT_W-1:0] flight_reg;

  wire issue;
  wire s_i0_ready_raw;
  wire up_valid;
  wire up_ready;
  wire [31:0] up_data;
  wire up_eol;
  wire up_eof;

  wire i0_valid;
  wire [PIX_W-1:0] i0_data;
  // Row and frame ends of the joined streams are checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire i0_eol;
  wire i0_eof;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [DIM_W-1:0] ip_loaded;
  wire im_rows_ready;
  wire [3:0] ip_rd_en;
  wire [4*ADDR_W-1:0] ip_rd_addr;
  wire [4*16-1:0] ip_rd_data;
  wire ip_row_done;
  wire ip_clamp;
  wire im_clamp;
  wire sample_valid;
  wire [15:0] ip_sample;
  wire [15:0] im_sample;
  wire [TAG_W-1:0] sample_tag;
  wire [CNT_W-1:0] out_count;
  // The issue credit keeps the output FIFO from filling, as the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_valid;
  wire head_ready;
  wire [OUT_W-1:0] head_data;

  // Output register and its skid entry
  reg luma_valid_reg;
  reg skid_valid_reg;
  reg [OUT_W-1:0] luma_data_reg;
  reg [OUT_W-1:0] skid_data_reg;

  // Latch the pass
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      solve_reg      <= 1'b0;
      up_only_reg    <= 1'b0;
      tri_reg        <= 1'b0;
      width_max_reg  <= {DIM_W{1'b0}};
      height_max_reg <= {DIM_W{1'b0}};
    end else if (pass_start) begin
      solve_reg      <= cfg_sample;
      up_only_reg    <= cfg_up_only;
      tri_reg        <= cfg_tri;
      width_max_reg  <= cfg_width - 1'b1;
      height_max_reg <= cfg_height - 1'b1;
    end
  end

  // Upsampler
  rtm_warp_up #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W)
  ) u_up (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (pass_start && (cfg_sample || cfg_up_only)),
      .cfg_coarsest(cfg_coarsest),
      .cfg_width   (cfg_width),
      .cfg_height  (cfg_height),
      .s_flow_valid(s_flow_valid),
      .s_flow_ready(s_flow_ready),
      .s_flow_data (s_flow_data),
      .s_flow_eol  (s_flow_eol),
      .s_flow_eof  (s_flow_eof),
      .m_up_valid  (up_valid),
      .m_up_ready  (up_ready),
      .m_up_data   (up_data),
      .m_up_eol    (up_eol),
      .m_up_eof    (up_eof)
  );

  // U leaves directly in the passes that only propagate
  assign m_up_valid = up_valid && up_only_reg;
  assign m_up_data  = up_data;
  assign m_up_eol   = up_eol;
  assign m_up_eof   = up_eof;

  // Unwarped pixels, one a transfer
  // verilator lint_off UNUSEDSIGNAL
  wire i0_two;
  // verilator lint_on UNUSEDSIGNAL

  rtm_unpack #(
      .PIX_W(PIX_W),
      .DIM_W(DIM_W)
  ) u_i0_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear || pass_start),
      .row_pixels  (width_max_reg + 1'b1),
      .s_beat_valid(s_i0_valid && issue_active_reg),
      .s_beat_ready(s_i0_ready_raw),
      .s_beat_data (s_i0_data),
      .s_beat_eol  (s_i0_eol),
      .s_beat_eof  (s_i0_eof),
      .m_pix_valid (i0_valid),
      .m_pix_ready (issue),
      .m_pix_data  (i0_data),
      .m_pix_two   (i0_two),
      .m_pix_eol   (i0_eol),
      .m_pix_eof   (i0_eof)
  );

  assign s_i0_ready = s_i0_ready_raw && issue_active_reg;

  // Line caches
  rtm_warp_cache #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W),
      .ROWS  (ROWS),
      .ABOVE (RTM_WARP_ABOVE)
  ) u_cache_ip (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (pass_start),
      .cfg_enable  (cfg_sample),
      .cfg_width   (cfg_width),
      .cfg_height  (cfg_height),
      .s_beat_valid(s_ip_valid),
      .s_beat_ready(s_ip_ready),
      .s_beat_data (s_ip_data),
      .s_beat_eol  (s_ip_eol),
      .s_beat_eof  (s_ip_eof),
      .read_row    (read_row_reg),
      .loaded      (ip_loaded),
      .rd_en       (ip_rd_en),
      .rd_addr     (ip_rd_addr),
      .rd_data     (ip_rd_data)
  );

  // Issue a pixel once U, I0, the cache rows and output room are all there
  wire rows_ready = (ip_loaded > need_row_reg) && im_rows_ready;
  wire credit = ({1'b0, out_count} + {{(CNT_W + 1 - FLIGHT_W) {1'b0}}, flight_reg}) <
                OUT_DEPTH[CNT_W:0];
  assign issue = issue_active_reg && up_valid && i0_valid && rows_ready && credit;
  wire x_last = (x_reg == width_max_reg);
  wire y_last = (y_reg == height_max_reg);

  generate
    if (TRI_EN != 0) begin : g_tri
      wire [   DIM_W-1:0] im_loaded;
      wire [         3:0] im_rd_en;
      wire [4*ADDR_W-1:0] im_rd_addr;
      wire [    4*16-1:0] im_rd_data;

      assign im_rows_ready = !tri_reg || (im_loaded > need_row_reg);

      rtm_warp_cache #(
          .LINE_W(LINE_W),
          .DIM_W (DIM_W),
          .ROWS  (ROWS),
          .ABOVE (RTM_WARP_ABOVE)
      ) u_cache_im (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .start       (pass_start),
          .cfg_enable  (cfg_sample && cfg_tri),
          .cfg_width   (cfg_width),
          .cfg_height  (cfg_height),
          .s_beat_valid(s_im_valid),
          .s_beat_ready(s_im_ready),
          .s_beat_data (s_im_data),
          .s_beat_eol  (s_im_eol),
          .s_beat_eof  (s_im_eof),
          .read_row    (read_row_reg),
          .loaded      (im_loaded),
          .rd_en       (im_rd_en),
          .rd_addr     (im_rd_addr),
          .rd_data     (im_rd_data)
      );

      // The second sampler runs in lockstep, so its tag and row ends are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire im_row_done;
      wire im_valid;
      wire im_tag;
      /* verilator lint_on UNUSEDSIGNAL */

      rtm_warp_sample #(
          .LINE_W(LINE_W),
          .DIM_W (DIM_W),
          .ROWS  (ROWS),
          .ABOVE (RTM_WARP_ABOVE),
          .BELOW (RTM_WARP_BELOW),
          .NEGATE(1),
          .TAG_W (1)
      ) u_sample_im (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (clear),
          .cfg_width_max (width_max_reg),
          .cfg_height_max(height_max_reg),
          .in_valid      (issue && tri_reg),
          .in_x          (x_reg),
          .in_y          (y_reg),
          .in_slot       (slot_reg),
          .in_u          (up_data[RTM_FLOW_U_LSB+:16]),
          .in_v          (up_data[RTM_FLOW_V_LSB+:16]),
          .in_eol        (1'b0),
          .in_tag        (1'b0),
          .rd_en         (im_rd_en),
          .rd_addr       (im_rd_addr),
          .rd_data       (im_rd_data),
          .rd_row_done   (im_row_done),
          .clamp_pulse   (im_clamp),
          .out_valid     (im_valid),
          .out_sample    (im_sample),
          .out_tag       (im_tag)
      );
    end else begin : g_no_tri
      // The second warped frame is never read in this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire im_unused = s_im_valid ^ s_im_eol ^ s_im_eof ^ (^s_im_data);
      /* verilator lint_on UNUSEDSIGNAL */

      assign s_im_ready    = 1'b0;
      assign im_rows_ready = 1'b1;
      assign im_clamp      = 1'b0;
      assign im_sample     = 16'd0;
    end
  endgenerate

  assign up_ready = solve_reg ? issue : (m_up_ready && up_only_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_active_reg <= 1'b0;
      x_reg            <= {DIM_W{1'b0}};
      y_reg            <= {DIM_W{1'b0}};
      slot_reg         <= {SLOT_W{1'b0}};
    end else if (pass_start) begin
      issue_active_reg <= cfg_sample;
      x_reg            <= {DIM_W{1'b0}};
      y_reg            <= {DIM_W{1'b0}};
      slot_reg         <= {SLOT_W{1'b0}};
    end else if (issue) begin
      x_reg <= x_last ? {DIM_W{1'b0}} : x_reg + 1'b1;
      if (x_last) begin
        y_reg    <= y_reg + 1'b1;
        slot_reg <= (slot_reg == ROWS[SLOT_W-1:0] - 1'b1) ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
        if (y_last) begin
          issue_active_reg <= 1'b0;
        end
      end
    end
  end

  // Keep the last cache row the current output row needs, min(H - 1, y + 33)
  wire [DIM_W-1:0] cfg_height_max = cfg_height - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      need_row_reg <= {DIM_W{1'b0}};
    end else if (pass_start) begin
      need_row_reg <= (cfg_height_max > RTM_WARP_BELOW[DIM_W-1:0]) ? RTM_WARP_BELOW[DIM_W-1:0] :
                      cfg_height_max;
    end else if (issue && x_last && (need_row_reg != height_max_reg)) begin
      need_row_reg <= need_row_reg + 1'b1;
    end
  end

  // Track the row at the cache read stage, which frees slots for loading
  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      read_row_reg <= {DIM_W{1'b0}};
    end else if (ip_row_done) begin
      read_row_reg <= read_row_reg + 1'b1;
    end
  end

  // Sampler for the frame warped at x + U
  rtm_warp_sample #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W),
      .ROWS  (ROWS),
      .ABOVE (RTM_WARP_ABOVE),
      .BELOW (RTM_WARP_BELOW),
      .NEGATE(0),
      .TAG_W (TAG_W)
  ) u_sample_ip (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .cfg_width_max (width_max_reg),
      .cfg_height_max(height_max_reg),
      .in_valid      (issue),
      .in_x          (x_reg),
      .in_y          (y_reg),
      .in_slot       (slot_reg),
      .in_u          (up_data[RTM_FLOW_U_LSB+:16]),
      .in_v          (up_data[RTM_FLOW_V_LSB+:16]),
      .in_eol        (x_last),
      .in_tag        ({x_last && y_last, x_last, i0_data}),
      .rd_en         (ip_rd_en),
      .rd_addr       (ip_rd_addr),
      .rd_data       (ip_rd_data),
      .rd_row_done   (ip_row_done),
      .clamp_pulse   (ip_clamp),
      .out_valid     (sample_valid),
      .out_sample    (ip_sample),
      .out_tag       (sample_tag)
  );

  // Count pixels between issue and the output FIFO
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} -
                    {{(FLIGHT_W - 1) {1'b0}}, sample_valid};
    end
  end

  // Join the tuple
  wire [RTM_TUPLE_W-1:0] tuple;
  assign tuple[RTM_TUPLE_I0_LSB+:PIX_W] = sample_tag[PIX_W-1:0];
  assign tuple[RTM_TUPLE_IP_LSB+:PIX_W] = ip_sample;
  assign tuple[RTM_TUPLE_IM_LSB+:PIX_W] = tri_reg ? im_sample : {PIX_W{1'b0}};

  rtm_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear || pass_start),
      .s_valid(sample_valid),
      .s_ready(out_fifo_ready),
      .s_data ({sample_tag[PIX_W+1], sample_tag[PIX_W], tuple}),
      .m_valid(head_valid),
      .m_ready(head_ready),
      .m_data (head_data),
      .count  (out_count)
  );

  // Register the luma stream. The gradient unit then sees the data and valid straight from
  // flops, and its ready reaches only this stage and never the FIFO read select.
  wire luma_push = head_valid & ~skid_valid_reg;
  wire luma_advance = m_luma_ready | ~luma_valid_reg;

  assign head_ready = ~skid_valid_reg;
  assign m_luma_valid = luma_valid_reg;
  assign {m_luma_eof, m_luma_eol, m_luma_data} = luma_data_reg;

  // Track occupancy
  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      luma_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (luma_advance) begin
      luma_valid_reg <= skid_valid_reg | luma_push;
      skid_valid_reg <= 1'b0;
    end else if (luma_push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // Move the tuple
  always @(posedge clk) begin
    if (luma_advance) begin
      luma_data_reg <= skid_valid_reg ? skid_data_reg : head_data;
    end
    if (!luma_advance && luma_push) begin
      skid_data_reg <= head_data;
    end
  end

  // Count samples moved into the cached rows
  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      clamped_reg <= 32'd0;
    end else if (ip_clamp || im_clamp) begin
      clamped_reg <= clamped_reg + {31'd0, ip_clamp} + {31'd0, im_clamp};
    end
  end

  assign clamped = clamped_reg;

endmodule
