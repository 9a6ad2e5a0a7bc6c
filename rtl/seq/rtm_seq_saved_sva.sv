// Saved plane checker

module rtm_seq_saved_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       busy,
    input wire [2:0] level,
    input wire       boundary,
    input wire       yield,
    input wire       cancel,
    input wire       saved,
    input wire       live_a,
    input wire       live_b,
    input wire       spill_end,
    input wire       plan,
    input wire       restore,
    input wire       spill_needed,
    input wire       saved_grad,
    input wire       saved_du,
    input wire       saved_flow,
    input wire       copy_a,
    input wire       copy_a_du,
    input wire       copy_b
);

  wire [2:0] saved_planes = {saved_grad, saved_du, saved_flow};

  // Keep the values of the cycle before
  reg [2:0] saved_planes_q;
  reg live_a_q;
  reg live_b_q;
  reg spill_end_q;
  reg plan_spill_q;
  reg plan_restore_q;
  reg [2:0] level_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      saved_planes_q <= 3'b000;
      live_a_q       <= 1'b0;
      live_b_q       <= 1'b0;
      spill_end_q    <= 1'b0;
      plan_spill_q   <= 1'b0;
      plan_restore_q <= 1'b0;
      level_q        <= 3'd0;
    end else begin
      saved_planes_q <= saved_planes;
      live_a_q       <= live_a;
      live_b_q       <= live_b;
      spill_end_q    <= spill_end;
      plan_spill_q   <= plan && !restore;
      plan_restore_q <= plan && restore;
      level_q        <= level;
    end
  end

  // Save du(l) only together with G(l)
  a_du_with_grad :
  assert property (@(posedge clk) disable iff (!rst_n) saved_du |-> saved_grad);

  // Set a flag only at the end of a SPILL
  a_set_by_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (saved_planes & ~saved_planes_q) != 3'b000 |-> spill_end_q);

  // Drop every flag at a level change and outside a job
  a_level_clear :
  assert property (@(posedge clk) disable iff (!rst_n) level != level_q |-> saved_planes == 3'b000);
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> saved_planes == 3'b000);

  // Flag only planes of the live image at a boundary
  a_flags_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary |-> (!saved_grad || live_a) && (!saved_flow || live_b));

  // Run a SPILL only for a plane not saved, and copy no saved plane in it
  a_spill_needed :
  assert property (@(posedge clk) disable iff (!rst_n) plan && !restore |-> spill_needed);
  a_spill_unsaved :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_spill_q |-> !(copy_a && !copy_a_du && saved_planes_q[2]) &&
      !(copy_a && saved_planes_q[1]) && !(copy_b && saved_planes_q[0]));

  // Copy every live plane that is not saved
  a_spill_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_spill_q |-> (copy_a || !live_a_q || saved_planes_q[1]) &&
      (copy_b || !live_b_q || saved_planes_q[0]));

  // Restore the whole live image
  a_restore_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_restore_q |-> copy_a == live_a_q && !copy_a_du && copy_b == live_b_q);

  // Give up the engine without a SPILL only with every live plane saved
  a_yield_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && yield && !cancel && !saved && !spill_needed |->
      (!live_a || (saved_grad && saved_du)) && (!live_b || saved_flow));
  a_yield_saved :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && yield && !cancel && !spill_needed |=> saved == (live_a || live_b));

endmodule

bind rtm_seq_job rtm_seq_saved_sva u_saved_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .level       (level_reg),
    .boundary    (state_reg == S_DECIDE),
    .yield       (yield_cmd),
    .cancel      (cancel),
    .saved       (saved_reg),
    .live_a      (live_a),
    .live_b      (live_b),
    .spill_end   (u_saved.spill_end),
    .plan        (u_saved.plan),
    .restore     (restore_reg),
    .spill_needed(spill_needed),
    .saved_grad  (u_saved.saved_grad_reg),
    .saved_du    (u_saved.saved_du_reg),
    .saved_flow  (u_saved.saved_flow_reg),
    .copy_a      (copy_a),
    .copy_a_du   (copy_a_du),
    .copy_b      (copy_b)
);
