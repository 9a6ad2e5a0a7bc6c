// Register file checker

module rtm_csr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire [ 1:0] abort_cmd,
    input wire [ 1:0] sched_mode,
    input wire        sched_write,
    input wire        sched_refused,
    input wire [ 1:0] sched_data,
    input wire        gcmd_abort,
    input wire [ 1:0] page_write,
    input wire [ 1:0] page_refused
);

  // Hold PREADY low in reset
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);

  // Answer only in the access phase
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);
  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_apb_psel && s_apb_penable && !s_apb_pwrite) |-> s_apb_prdata == 32'd0);

  // Write at most one page at a time, and answer its refused push
  a_one_page :
  assert property (@(posedge clk) disable iff (!rst_n) page_write != 2'b11);
  a_page_refused :
  assert property (@(posedge clk) disable iff (!rst_n) |page_refused |-> s_apb_pslverr);

  // Keep the mode legal, refuse the reserved one and take the others
  a_sched_legal :
  assert property (@(posedge clk) disable iff (!rst_n) sched_mode != 2'd3);
  a_sched_refused :
  assert property (@(posedge clk) disable iff (!rst_n) sched_refused |-> s_apb_pslverr);
  a_sched_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sched_refused |=> $stable(sched_mode));
  a_sched_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_write && !sched_refused |=> sched_mode == $past(
      sched_data
  ));

  // Abort both contexts in the same clock
  a_gcmd_abort :
  assert property (@(posedge clk) disable iff (!rst_n) gcmd_abort |=> abort_cmd == 2'b11);

endmodule

bind rtm_csr rtm_csr_sva u_csr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .abort_cmd    (abort_cmd),
    .sched_mode   (sched_mode),
    .sched_write  (sched_write),
    .sched_refused(sched_refused),
    .sched_data   (s_apb_pwdata[RTM_SCHED_MODE_LSB+:2]),
    .gcmd_abort   (gcmd_abort),
    .page_write   (page_write),
    .page_refused (page_refused)
);
