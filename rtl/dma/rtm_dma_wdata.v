// DMA write data sequencer

module rtm_dma_wdata #(
    parameter integer CHANNELS = 5,
    parameter integer MAX_OUT  = 16,
    parameter integer DATA_W   = 256,
    parameter integer LEN_W    = 4,
    parameter integer STRB_W   = DATA_W / 8,
    parameter integer BYTES_W  = $clog2(STRB_W) + 1
) (
    input wire clk,
    input wire rst_n,
    input wire count_clear,

    // Bursts issued on AW
    input  wire                      push,
    output wire                      ready,
    input  wire [      CHANNELS-1:0] issue_take,
    input  wire [CHANNELS*LEN_W-1:0] len,
    input  wire [      CHANNELS-1:0] row_end,
    input  wire                      accepted,
    output wire                      queued,

    // Channel beats
    input  wire [        CHANNELS-1:0] valid,
    input  wire [ CHANNELS*DATA_W-1:0] data,
    input  wire [ CHANNELS*STRB_W-1:0] tail_strb,
    input  wire [CHANNELS*BYTES_W-1:0] tail_bytes,
    output wire [        CHANNELS-1:0] pop,
    output wire [                31:0] bytes,

    // AXI4 write data
    output wire [DATA_W-1:0] m_data,
    output wire [STRB_W-1:0] m_strb,
    output wire              m_last,
    output wire              m_valid,
    input  wire              m_ready
);

  localparam integer IDX_W = $clog2(CHANNELS);
  localparam integer OUT_W = $clog2(MAX_OUT + 1);
  localparam integer WQ_W = IDX_W + LEN_W + 1;
  localparam integer W_W = DATA_W + STRB_W + 1 + BYTES_W;

  integer k;

  reg [LEN_W-1:0] w_beat_reg;
  reg [OUT_W-1:0] w_granted_reg;
  reg [31:0] bytes_reg;
  reg [WQ_W-1:0] wq_entry;

  // Queue issued AW bursts for the W sequencer
  wire wq_valid;
  wire [WQ_W-1:0] wq_head;
  wire [IDX_W-1:0] wq_idx = wq_head[WQ_W-1-:IDX_W];
  wire [LEN_W-1:0] wq_len = wq_head[1+:LEN_W];
  wire wq_row_end = wq_head[0];
  wire w_skid_ready;
  wire w_last = (w_beat_reg == wq_len);
  wire w_tail = w_last & wq_row_end;
  wire w_go = wq_valid && (w_granted_reg != {OUT_W{1'b0}}) && valid[wq_idx] && w_skid_ready;
  wire wq_pop = w_go & w_last;
  wire [BYTES_W-1:0] w_bytes;
  wire [BYTES_W-1:0] w_out_bytes;
  wire w_fire = m_valid & m_ready;

  // Queue output this sequencer does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    wq_entry = {WQ_W{1'b0}};
    for (k = 0; k < CHANNELS; k = k + 1) begin
      if (issue_take[k]) begin
        wq_entry = {k[IDX_W-1:0], len[k*LEN_W+:LEN_W], row_end[k]};
      end
    end
  end

  rtm_fifo #(
      .DATA_W(WQ_W),
      .DEPTH (MAX_OUT)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(push),
      .s_ready(ready),
      .s_data (wq_entry),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_head),
      .count  (wq_count)
  );

  genvar c;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_pop
      assign pop[c] = w_go && (wq_idx == c);
    end
  endgenerate

  // Send W only for bursts whose AW has been accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg    <= {LEN_W{1'b0}};
      w_granted_reg <= {OUT_W{1'b0}};
    end else begin
      if (w_go) begin
        w_beat_reg <= w_last ? {LEN_W{1'b0}} : w_beat_reg + 1'b1;
      end
      w_granted_reg <= w_granted_reg + {{(OUT_W - 1) {1'b0}}, accepted} -
          {{(OUT_W - 1) {1'b0}}, wq_pop};
    end
  end

  assign w_bytes = w_tail ? tail_bytes[wq_idx*BYTES_W+:BYTES_W] : STRB_W[BYTES_W-1:0];

  rtm_dma_skid #(
      .DATA_W(W_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(w_go),
      .s_ready(w_skid_ready),
      .s_data({
        data[wq_idx*DATA_W+:DATA_W],
        w_tail ? tail_strb[wq_idx*STRB_W+:STRB_W] : {STRB_W{1'b1}},
        w_last,
        w_bytes
      }),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data({m_data, m_strb, m_last, w_out_bytes})
  );

  // Count written bytes
  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      bytes_reg <= 32'd0;
    end else if (w_fire) begin
      bytes_reg <= bytes_reg + {{(32 - BYTES_W) {1'b0}}, w_out_bytes};
    end
  end

  assign queued = wq_valid;
  assign bytes  = bytes_reg;

endmodule
