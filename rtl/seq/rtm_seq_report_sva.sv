// Completion record checker

module rtm_seq_report_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        err_clear_cmd,
    input wire        err_valid,
    input wire [ 7:0] err_code,
    input wire [ 3:0] err_channel,
    input wire [ 1:0] err_resp,
    input wire [31:0] err_addr
);

  // Hold the first error until software clears it
  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_clear_cmd |=> err_valid && $stable(
      {err_code, err_channel, err_resp, err_addr}
  ));

  // Keep the AXI details at zero while no error is held
  a_err_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !err_valid |-> err_channel == 4'd0 && err_resp == 2'd0 && err_addr == 32'd0);

endmodule

bind rtm_seq_report rtm_seq_report_sva u_report_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .err_clear_cmd(err_clear_cmd),
    .err_valid    (err_valid_reg),
    .err_code     (err_code_reg),
    .err_channel  (err_channel_reg),
    .err_resp     (err_resp_reg),
    .err_addr     (err_addr_reg)
);
