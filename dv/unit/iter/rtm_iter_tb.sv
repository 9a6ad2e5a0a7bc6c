// Solver chain unit testbench

module rtm_iter_tb;

  import rtm_iter_tb_cases::*;

  localparam int SIZES = 5;

  reg [SIZES-1:0] go;
  wire [SIZES-1:0] done;
  int passed[SIZES];
  int failed[SIZES];

  // Build the chain at 1, 2, 3 and 32 stages, each with its own line length
  rtm_iter_tb_run #(
      .STAGES (1),
      .CHAIN_W(64)
  ) u_stages1 (
      .go    (go[0]),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  rtm_iter_tb_run #(
      .STAGES (2),
      .CHAIN_W(24)
  ) u_stages2 (
      .go    (go[1]),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  rtm_iter_tb_run #(
      .STAGES (3),
      .CHAIN_W(100)
  ) u_stages3 (
      .go    (go[2]),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  rtm_iter_tb_run #(
      .STAGES (32),
      .CHAIN_W(960)
  ) u_stages32 (
      .go    (go[3]),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  // Cut wide levels into stripes on a short chain
  rtm_iter_tb_run #(
      .STAGES (8),
      .CHAIN_W(40),
      .STRIPES(1'b1)
  ) u_stripes (
      .go    (go[4]),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  // Run the sizes one after another and add up the cases
  initial begin
    int total_passed;
    int total_failed;
    go = '0;
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < SIZES; i++) begin
      go[i] = 1'b1;
      wait (done[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    total_failed += unmatched_cases();
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "rtm_iter_tb: %0d cases failed", total_failed);
    $finish;
  end

endmodule
