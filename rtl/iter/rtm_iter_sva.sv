// Stream, divider and joiner checker of the solver

`include "rtm_widths.vh"

module rtm_iter_sva #(
    parameter integer CHAINS  = 1,
    parameter integer STAGES  = 32,
    parameter integer CHAIN_W = 960
) (
    input wire         clk,
    input wire         rst_n,
    input wire         clear,
    input wire         pass_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only kind, size, the stripe and the split fields are checked here
    input wire [`RTM_PCFG_W-1:0] pcfg,
    // verilator lint_on UNUSEDSIGNAL

    input wire         s_du_valid,
    input wire         s_du_ready,
    input wire [ 63:0] s_du_data,
    input wire         s_du_two,
    input wire         s_du_eol,
    input wire         s_du_eof,
    input wire         s_grad_valid,
    input wire         s_grad_ready,
    input wire [127:0] s_grad_data,
    input wire         s_grad_two,
    input wire         s_grad_eol,
    input wire         s_grad_eof,
    input wire         m_rec_valid,
    input wire         m_rec_ready,
    input wire [ 95:0] m_rec_data,
    input wire         m_rec_eol,
    input wire         m_rec_eof,
    input wire         m_rec1_valid,
    input wire         m_rec1_ready,
    input wire [ 31:0] m_rec1_data,
    input wire         m_rec1_eol,
    input wire         m_rec1_eof,
    input wire         acc_valid,

    input wire       chain_rst_n,
    input wire       chain_clear,
    input wire       chain_restart,
    input wire       chain_hold,
    input wire       start0,
    input wire       start1,
    input wire       join_valid,
    input wire       join_ready,
    input wire       join_eol,
    input wire       c1_s_valid,
    input wire [1:0] mode_reg,
    input wire       read_du_reg,
    input wire       read_g_reg,
    input wire       split_reg,
    input wire       join_reg,
    input wire       join_sel_reg,
    input wire       take,
    input wire       two,
    input wire       take_col_last,
    input wire       c0_s_valid,
    input wire       c0_s_ready,
    input wire       c0_m_valid,
    input wire       c0_m_ready,
    input wire       c1_m_valid,
    input wire       c1_m_ready,
    input wire       bypass_valid,
    input wire       bypass_ready,
    input wire       busy0,
    input wire       busy1,
    input wire [1:0] push0,
    input wire [1:0] push1,
    input wire [1:0] room0,
    input wire [1:0] room1
);

  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_SETUP = 2'd1;
  localparam [1:0] MODE_ITER = 2'd2;
  localparam [1:0] MODE_BYPASS = 2'd3;
  localparam integer DIM_W = RTM_DIM_W;
  localparam integer PAIR_W = 2 * (((CHAIN_W - STAGES) / 8) * 8);

  wire [DIM_W-1:0] cfg_width = pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_height = pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire [31:0] width_int = {{(32 - DIM_W) {1'b0}}, cfg_width};
  wire [31:0] height_int = {{(32 - DIM_W) {1'b0}}, cfg_height};
  wire [2:0] cfg_kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire cfg_iterate = (cfg_kind == RTM_PASS_SOLVE0) || (cfg_kind == RTM_PASS_SOLVE) ||
      (cfg_kind == RTM_PASS_FINAL);
  wire cfg_bypass = (cfg_kind == RTM_PASS_PROP) || (cfg_kind == RTM_PASS_GRAD);
  wire cfg_striped = pcfg[RTM_PCFG_STRIPED_BIT];
  wire [DIM_W-1:0] cfg_sw = pcfg[RTM_PCFG_SW_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_core_lo = pcfg[RTM_PCFG_CORE_LO_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_core_hi = pcfg[RTM_PCFG_CORE_HI_LSB+:DIM_W];
  wire cfg_split = pcfg[RTM_PCFG_SPLIT_BIT];
  wire [DIM_W-1:0] cfg_cut = pcfg[RTM_PCFG_CUT_LSB+:DIM_W];
  wire [31:0] cut_int = {{(32 - DIM_W) {1'b0}}, cfg_cut};

  // Work out the ranges and cores of D2 in plain integers
  wire striped_pass = cfg_striped && cfg_iterate;
  wire [31:0] core_lo_int = striped_pass ? {{(32 - DIM_W) {1'b0}}, cfg_core_lo} : 32'd0;
  wire [31:0] core_hi_int = striped_pass ? {{(32 - DIM_W) {1'b0}}, cfg_core_hi} : width_int - 1;
  wire [31:0] end0_int = (cut_int + STAGES < width_int) ? cut_int + STAGES : width_int;
  wire [31:0] begin1_int = (cut_int > STAGES) ? cut_int - STAGES : 32'd0;
  wire [31:0] core0_hi_int = (core_hi_int < cut_int - 1) ? core_hi_int : cut_int - 1;
  wire [31:0] core1_lo_int = (core_lo_int > cut_int) ? core_lo_int : cut_int;
  // verilator lint_off UNUSEDSIGNAL
  // Counts fit the dimension width
  wire [31:0] core_items = core_hi_int - core_lo_int + 1;
  wire [31:0] core0_items = core0_hi_int - core_lo_int + 1;
  wire [31:0] core1_items = core_hi_int - core1_lo_int + 1;
  // verilator lint_on UNUSEDSIGNAL
  wire split_pass = cfg_split && cfg_iterate;
  wire lane_pass = split_pass && (cfg_kind == RTM_PASS_SOLVE);
  wire [DIM_W-1:0] rec_items = cfg_bypass ? cfg_width :
      lane_pass ? core0_items[DIM_W-1:0] : core_items[DIM_W-1:0];
  wire [DIM_W-1:0] rec1_items = core1_items[DIM_W-1:0];

  // Check protocol on every port, and the input frame shape where a
  // transfer is one pixel. The divider checks below count pixels.
  generate
    if (CHAINS == 1) begin : g_one_pixel
      rtm_stream_sva #(
          .DATA_W    (65),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_du_sva (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (s_du_valid),
          .ready    (s_du_ready),
          .data     ({s_du_two, s_du_data}),
          .eol      (s_du_eol),
          .eof      (s_du_eof),
          .row_items(cfg_width),
          .rows     (cfg_height)
      );

      rtm_stream_sva #(
          .DATA_W    (129),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_grad_sva (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (s_grad_valid),
          .ready    (s_grad_ready),
          .data     ({s_grad_two, s_grad_data}),
          .eol      (s_grad_eol),
          .eof      (s_grad_eof),
          .row_items(cfg_width),
          .rows     (cfg_height)
      );
    end else begin : g_two_pixel
      a_du_held :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          s_du_valid && !s_du_ready |=> s_du_valid && $stable(s_du_data) && $stable(s_du_two) &&
          $stable(s_du_eol) && $stable(s_du_eof));
      a_grad_held :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          s_grad_valid && !s_grad_ready |=> s_grad_valid && $stable(s_grad_data) &&
          $stable(s_grad_two) && $stable(s_grad_eol) && $stable(s_grad_eof));
      a_du_eof_eol :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          s_du_valid && s_du_eof |-> s_du_eol);
      a_grad_eof_eol :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          s_grad_valid && s_grad_eof |-> s_grad_eol);
    end
  endgenerate

  rtm_stream_sva #(
      .DATA_W    (96),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_rec_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_rec_valid),
      .ready    (m_rec_ready),
      .data     (m_rec_data),
      .eol      (m_rec_eol),
      .eof      (m_rec_eof),
      .row_items(rec_items),
      .rows     (cfg_height)
  );

  rtm_stream_sva #(
      .DATA_W    (32),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_rec1_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_rec1_valid),
      .ready    (m_rec1_ready),
      .data     (m_rec1_data),
      .eol      (m_rec1_eol),
      .eof      (m_rec1_eof),
      .row_items(rec1_items),
      .rows     (cfg_height)
  );

  // Check an iterating pass fits the chain, or the pair when split. Bypass
  // passes can be wider.
  a_pass_size :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && (cfg_iterate || cfg_bypass) |-> (width_int >= RTM_MIN_LEVEL_DIM) &&
      (height_int >= RTM_MIN_LEVEL_DIM) &&
      (!cfg_iterate || (split_pass ? width_int <= PAIR_W : width_int <= CHAIN_W)));

  // Check the stripe fields of a striped SOLVE pass
  a_stripe_kind :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && cfg_striped |-> cfg_kind == RTM_PASS_SOLVE);
  a_stripe_core :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && cfg_striped |-> (cfg_core_lo <= cfg_core_hi) && (cfg_core_hi < cfg_width) &&
      (cfg_sw == cfg_core_hi - cfg_core_lo + 1'b1));

  // Check the split fields: only in iterating passes of a two-chain build
  // wider than 8, cut on a beat, both cores non-empty
  a_split_pass :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && cfg_split |-> (CHAINS == 2) && cfg_iterate && (width_int > 8));
  a_split_cut :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && split_pass |-> (cfg_cut[2:0] == 3'd0) && (core_lo_int < cut_int) &&
      (cut_int <= core_hi_int));

  // Check the two flags: equal when both planes are read, never in a
  // one-chain build, and a pair never crosses the row end
  reg [DIM_W-1:0] in_col_reg;
  reg [DIM_W-1:0] in_row_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      in_col_reg <= {DIM_W{1'b0}};
      in_row_reg <= {DIM_W{1'b0}};
    end else if (take) begin
      if (take_col_last) begin
        in_col_reg <= {DIM_W{1'b0}};
        in_row_reg <= in_row_reg + 1'b1;
      end else begin
        in_col_reg <= in_col_reg + {{(DIM_W - 2) {1'b0}}, two, ~two};
      end
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      width_reg  <= cfg_width;
      height_reg <= cfg_height;
    end
  end

  a_two_same :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && read_du_reg && read_g_reg |-> s_du_two == s_grad_two);
  a_two_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n || clear) take |-> (CHAINS == 2) || !two);
  a_two_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && two |-> {1'b0, in_col_reg} + {{(DIM_W - 1) {1'b0}}, 2'd2} <= {1'b0, width_reg});
  a_take_row_end :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take |-> take_col_last == ({1'b0, in_col_reg} + {{(DIM_W - 1) {1'b0}}, two, ~two} ==
                                {1'b0, width_reg}));
  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear) take |-> in_row_reg < height_reg);
  a_du_eol :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && read_du_reg |-> s_du_eol == take_col_last);
  a_grad_eol :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && read_g_reg |-> s_grad_eol == take_col_last);
  a_du_eof :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && read_du_reg |-> s_du_eof == (take_col_last && in_row_reg == height_reg - 1'b1));
  a_grad_eof :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      take && read_g_reg |-> s_grad_eof == (take_col_last && in_row_reg == height_reg - 1'b1));

  // Count the pixels the divider writes into each chain a row and match them
  // with the ranges of D2
  reg [31:0] end0_reg;
  reg [31:0] begin1_reg;
  reg [31:0] core0_items_reg;
  reg [DIM_W:0] sent0_reg;
  reg [DIM_W:0] sent1_reg;

  always @(posedge clk) begin
    if (pass_start) begin
      end0_reg <= split_pass ? end0_int : width_int;
      begin1_reg <= split_pass ? begin1_int : width_int;
      core0_items_reg <= core0_items;
    end
  end

  wire [DIM_W:0] sent0_now = sent0_reg + {{(DIM_W - 1) {1'b0}}, push0[1] & push0[0], push0[0] ^ push0[1]};
  wire [DIM_W:0] sent1_now = sent1_reg + {{(DIM_W - 1) {1'b0}}, push1[1] & push1[0], push1[0] ^ push1[1]};
  wire row_end = take && take_col_last;

  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      sent0_reg <= {(DIM_W + 1) {1'b0}};
      sent1_reg <= {(DIM_W + 1) {1'b0}};
    end else if (take) begin
      sent0_reg <= row_end ? {(DIM_W + 1) {1'b0}} : sent0_now;
      sent1_reg <= row_end ? {(DIM_W + 1) {1'b0}} : sent1_now;
    end
  end

  a_second_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(push0[1] && !push0[0]) && !(push1[1] && !push1[0]));
  a_push_with_take :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (push0 != 2'd0) || (push1 != 2'd0) |-> take);
  a_room0 :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (!push0[0] || room0[0]) && (!push0[1] || room0[1]));
  a_room1 :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (!push1[0] || room1[0]) && (!push1[1] || room1[1]));
  a_divide_rows :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      row_end && (mode_reg != MODE_BYPASS) && (CHAINS == 2) |->
      ({{(31 - DIM_W) {1'b0}}, sent0_now} == end0_reg) &&
      ({{(31 - DIM_W) {1'b0}}, sent1_now} == width_int - begin1_reg));
  a_one_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (CHAINS == 1) && c0_s_valid |-> c0_s_ready);

  // Check the joiner takes each row's chain 0 core, then chain 1's, and that
  // chain 1's lane runs only in a split SOLVE pass
  reg [31:0] join_col_reg;

  wire join_xfer = join_valid & join_ready;

  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      join_col_reg <= 32'd0;
    end else if (join_xfer && join_reg) begin
      join_col_reg <= join_eol ? 32'd0 : join_col_reg + 1;
    end
  end

  a_join_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      join_xfer && join_reg |-> join_sel_reg == (join_col_reg >= core0_items_reg));
  a_join_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !(c0_m_valid && c0_m_ready && c1_m_valid && c1_m_ready && join_reg));
  a_join_split :
  assert property (@(posedge clk) disable iff (!rst_n || clear) join_reg |-> split_reg);
  a_lane1_split :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_rec1_valid |-> split_reg && !join_reg);
  // A chain still shows its busy from before in its hold clock
  a_chain1_split :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      busy1 && !chain_hold |-> split_reg);

  // Keep the chains still in bypass
  a_bypass_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_BYPASS |-> !busy0 && !busy1 && !c0_m_valid && !c1_m_valid);
  a_bypass_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      bypass_valid && bypass_ready |-> mode_reg == MODE_BYPASS);

  // Keep unused inputs unread
  a_idle_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (mode_reg == MODE_IDLE) || (mode_reg == MODE_SETUP) |-> !s_du_ready && !s_grad_ready);
  a_du_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !read_du_reg |-> !s_du_ready);
  a_grad_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !read_g_reg |-> !s_grad_ready);

  // Report no change sum in bypass, and a split sum only when both chains
  // have finished
  a_bypass_no_acc :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_BYPASS |-> !acc_valid);
  a_acc_after_chains :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      acc_valid |-> !busy0 && !busy1);

  // Note whether a chain has started since the last pass start, and whether
  // the unit has been cleared or reset since
  reg started_reg;
  reg cleared_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      started_reg <= 1'b0;
    end else if (start0 || start1) begin
      started_reg <= 1'b1;
    end else if (pass_start) begin
      started_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cleared_reg <= 1'b1;
    end else if (pass_start) begin
      cleared_reg <= 1'b0;
    end
  end

  // Raise the sum once a pass, after its chains have started, and hold it
  // until the next restart
  a_acc_started :
  assert property (@(posedge clk) disable iff (!rst_n || clear) acc_valid |-> started_reg);
  a_acc_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      acc_valid && !pass_start |=> acc_valid);

  // Start each pass with empty outputs, and send nothing between a clear and
  // the next pass start
  a_out_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start |-> !m_rec_valid && !m_rec1_valid);
  a_out_empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      cleared_reg |-> !m_rec_valid && !m_rec1_valid);

  // Check the chain pins. A two-chain build gives the chains registered
  // copies, one build the ports themselves.
  generate
    if (CHAINS == 2) begin : g_two_pins
      a_chain_pins :
      assert property (@(posedge clk) disable iff (!rst_n) chain_rst_n == $past(rst_n) &&
          chain_clear == $past(clear) && chain_restart == $past(clear || pass_start));
      a_hold :
      assert property (@(posedge clk) chain_hold == (!chain_rst_n || chain_restart));
      // A start must follow the restart the chains see for its own pass
      a_start_after_restart :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          start0 || start1 |-> $past(chain_restart, 3) && !$past(chain_restart, 2) &&
          !$past(chain_restart) && !chain_restart);
    end else begin : g_one_pins
      a_chain_pins :
      assert property (@(posedge clk) chain_rst_n == rst_n && chain_clear == clear &&
          chain_restart == (clear || pass_start) && !chain_hold);
      a_start_with_restart :
      assert property (@(posedge clk) disable iff (!rst_n || clear) start0 |-> chain_restart);
    end
  endgenerate

  // Leave the chains alone in their hold clock: no record is taken from
  // them, no pixel is written into them and no mode waits on their busy
  a_hold_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_hold |-> !c0_m_ready && !c1_m_ready);
  a_hold_no_feed :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_hold |-> !c0_s_valid && !c1_s_valid);
  a_hold_not_iter :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_hold |-> mode_reg != MODE_ITER);

endmodule

bind rtm_iter rtm_iter_sva #(
    .CHAINS (CHAINS),
    .STAGES (STAGES),
    .CHAIN_W(CHAIN_W)
) u_iter_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .pass_start   (pass_start),
    .pcfg         (pcfg),
    .s_du_valid   (s_du_valid),
    .s_du_ready   (s_du_ready),
    .s_du_data    (s_du_data),
    .s_du_two     (s_du_two),
    .s_du_eol     (s_du_eol),
    .s_du_eof     (s_du_eof),
    .s_grad_valid (s_grad_valid),
    .s_grad_ready (s_grad_ready),
    .s_grad_data  (s_grad_data),
    .s_grad_two   (s_grad_two),
    .s_grad_eol   (s_grad_eol),
    .s_grad_eof   (s_grad_eof),
    .m_rec_valid  (m_rec_valid),
    .m_rec_ready  (m_rec_ready),
    .m_rec_data   (m_rec_data),
    .m_rec_eol    (m_rec_eol),
    .m_rec_eof    (m_rec_eof),
    .m_rec1_valid (m_rec1_valid),
    .m_rec1_ready (m_rec1_ready),
    .m_rec1_data  (m_rec1_data),
    .m_rec1_eol   (m_rec1_eol),
    .m_rec1_eof   (m_rec1_eof),
    .acc_valid    (acc_valid),
    .chain_rst_n  (chain_rst_n),
    .chain_clear  (chain_clear),
    .chain_restart(chain_restart),
    .chain_hold   (chain_hold),
    .start0       (start0),
    .start1       (start1),
    .join_valid   (join_valid),
    .join_ready   (join_ready),
    .join_eol     (join_eol),
    .c1_s_valid   (c1_s_valid),
    .mode_reg     (mode_reg),
    .read_du_reg  (read_du_reg),
    .read_g_reg   (read_g_reg),
    .split_reg    (split_reg),
    .join_reg     (join_reg),
    .join_sel_reg (join_sel_reg),
    .take         (take),
    .two          (two),
    .take_col_last(take_col_last),
    .c0_s_valid   (c0_s_valid),
    .c0_s_ready   (c0_s_ready),
    .c0_m_valid   (c0_m_valid),
    .c0_m_ready   (c0_m_ready),
    .c1_m_valid   (c1_m_valid),
    .c1_m_ready   (c1_m_ready),
    .bypass_valid (bypass_valid),
    .bypass_ready (bypass_ready),
    .busy0        (busy0),
    .busy1        (busy1),
    .push0        (push0),
    .push1        (push1),
    .room0        (room0),
    .room1        (room1)
);
