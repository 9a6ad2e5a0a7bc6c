// RAM wrapper mapping testbench

module rtm_ram_map_tb;

  localparam int SHAPES = 18;
  localparam int WATCHDOG_CYCLES = 200000;

  // Shapes of the design arrays and one of every macro kind
  localparam int TWO_PORT[SHAPES] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0};
  localparam int DATA_W[SHAPES] = '{
      16, 64, 2048, 583, 256, 32, 40, 32, 128, 64, 64, 64, 128, 256, 39, 32, 100, 24
  };
  localparam int DEPTH[SHAPES] = '{
      16320, 960, 977, 8, 64, 480, 240, 16, 480, 480, 240, 120, 120, 2048, 4096, 512, 300, 100
  };

  logic clk;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];
  int compares[SHAPES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    rtm_ram_map_check #(
        .TWO_PORT(TWO_PORT[shape]),
        .DATA_W  (DATA_W[shape]),
        .DEPTH   (DEPTH[shape]),
        .CYCLES  (20000),
        .SEED    (shape + 1)
    ) u_check (
        .clk     (clk),
        .done    (done[shape]),
        .errors  (errors[shape]),
        .compares(compares[shape])
    );
  end

  initial begin
    int passed;
    int failed;
    int cycles;
    passed = 0;
    failed = 0;
    cycles = 0;
`ifdef RTM_ASAP7_MACROS
    $display("ram check: wrappers mapped to the macro models");
`else
    $display("ram check: behavioural wrappers");
`endif
    while (done !== {SHAPES{1'b1}} && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    for (int shape = 0; shape < SHAPES; shape++) begin
      // A shape fails on a mismatch, a time-out or too few known reads
      if (done[shape] !== 1'b1 || errors[shape] != 0 || compares[shape] < 1000) begin
        failed++;
        $display("ram check: %0s %0d x %0d FAILED, %0d errors in %0d reads%0s",
                 (TWO_PORT[shape] != 0) ? "1r1w" : "1p", DEPTH[shape], DATA_W[shape], errors[shape],
                 compares[shape], (done[shape] === 1'b1) ? "" : ", timed out");
      end else begin
        passed++;
        $display("ram check: %0s %0d x %0d passed, %0d reads compared",
                 (TWO_PORT[shape] != 0) ? "1r1w" : "1p", DEPTH[shape], DATA_W[shape], compares[shape]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ram check failed");
    end
    $finish;
  end

endmodule
