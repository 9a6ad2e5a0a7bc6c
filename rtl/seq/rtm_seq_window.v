// Column stripe window

module rtm_seq_window #(
    parameter integer STAGES  = 32,
    parameter integer STRIPE_W = 960
) (
    input  wire [11:0] width,
    input  wire [11:0] core_start,
    output wire        last,
    output wire [11:0] read_start,
    output wire [11:0] read_width,
    output wire [11:0] core_width,
    output wire [11:0] core_lo,
    output wire [11:0] core_hi
);

  // Core columns a stripe owns. A build that never stripes gets a core of
  // one column, so that the arithmetic below stays well defined.
  localparam integer CORE_RAW = STRIPE_W - 2 * STAGES;
  localparam integer CORE = (CORE_RAW > 0) ? CORE_RAW : 1;
  localparam [12:0] CORE_W13 = CORE[12:0];
  localparam [12:0] HALO_W13 = STAGES[12:0];
  localparam [12:0] SPAN_W13 = CORE_W13 + HALO_W13;

  wire [12:0] width_wide = {1'b0, width};
  wire [12:0] start_wide = {1'b0, core_start};

  // Clip the core and the halo at the right edge
  wire [12:0] core_end_raw = start_wide + CORE_W13;
  wire [12:0] read_end_raw = start_wide + SPAN_W13;
  wire [11:0] core_end = (core_end_raw >= width_wide) ? width : core_end_raw[11:0];
  wire [11:0] read_end = (read_end_raw >= width_wide) ? width : read_end_raw[11:0];

  // Clip the halo at the left edge
  wire [11:0] read_begin = (start_wide >= HALO_W13) ? core_start - HALO_W13[11:0] : 12'd0;

  // Every clipped column index is below the level width, so 12 bits hold it
  assign last       = (core_end_raw >= width_wide);
  assign read_start = read_begin;
  assign read_width = read_end - read_begin;
  assign core_width = core_end - core_start;
  assign core_lo    = core_start - read_begin;
  assign core_hi    = core_end - 12'd1 - read_begin;

endmodule
