// Pyramid record checker

module rtm_seq_record_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       push,
    input wire       tri_mode,
    input wire [1:0] valid
);

  // Keep an older entry only behind a recent one
  a_older_behind_recent :
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] |-> valid[0]);

  // Empty the record on clear, fill the recent entry on push
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> valid == 2'b00);
  a_push_fills :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |=> valid[0]);

  // Drop the older entry on a two-frame push
  a_two_frame_push :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear && !tri_mode |=> !valid[1]);

endmodule

bind rtm_seq_record rtm_seq_record_sva u_record_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .push    (push),
    .tri_mode(tri_mode),
    .valid   (valid_reg)
);
