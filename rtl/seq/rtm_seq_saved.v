// Saved planes of the scratchpad image

module rtm_seq_saved (
    input wire clk,
    input wire rst_n,

    // Job steps
    input wire       clear,
    input wire       launch,
    input wire [2:0] kind,
    input wire       du_second,
    input wire       spill_end,

    // Live image and the copy to plan
    input  wire live_a,
    input  wire live_b,
    input  wire plan,
    input  wire restore,
    output wire spill_needed,
    output wire copy_a,
    output wire copy_a_du,
    output wire copy_b
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Flags of G(l), du(l) and the du plane of level l+1
  reg saved_grad_reg;
  reg saved_du_reg;
  reg saved_flow_reg;

  reg spill_needed_reg;
  reg copy_a_reg;
  reg copy_a_du_reg;
  reg copy_b_reg;

  // Planes of the image that a pass writes
  wire writes_grad = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_GRAD);
  wire writes_du = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_FINAL) ||
                   (kind == RTM_PASS_PROP) || (kind == RTM_PASS_ZERO) ||
                   ((kind == RTM_PASS_SOLVE) && !du_second);

  // Live segments with a plane not saved
  wire block_unsaved = live_a && !(saved_grad_reg && saved_du_reg);
  wire flow_unsaved = live_b && !saved_flow_reg;

  // Set the flags of the live planes at the end of a SPILL, clear a flag
  // when a pass starts to write its plane
  always @(posedge clk) begin
    if (!rst_n) begin
      saved_grad_reg <= 1'b0;
      saved_du_reg   <= 1'b0;
      saved_flow_reg <= 1'b0;
    end else if (clear) begin
      saved_grad_reg <= 1'b0;
      saved_du_reg   <= 1'b0;
      saved_flow_reg <= 1'b0;
    end else if (spill_end) begin
      saved_grad_reg <= saved_grad_reg || live_a;
      saved_du_reg   <= saved_du_reg || live_a;
      saved_flow_reg <= saved_flow_reg || live_b;
    end else if (launch) begin
      if (writes_grad) begin
        saved_grad_reg <= 1'b0;
      end
      if (writes_du) begin
        saved_du_reg <= 1'b0;
      end
    end
  end

  // Register the decision for the boundary and the plan of each copy. A
  // RESTORE copies the whole live image, and a SPILL only the segments with
  // a plane not saved, segment A from its du plane on once G is saved.
  always @(posedge clk) begin
    if (!rst_n) begin
      spill_needed_reg <= 1'b0;
      copy_a_reg       <= 1'b0;
      copy_a_du_reg    <= 1'b0;
      copy_b_reg       <= 1'b0;
    end else begin
      spill_needed_reg <= block_unsaved || flow_unsaved;
      if (plan) begin
        copy_a_reg    <= restore ? live_a : block_unsaved;
        copy_a_du_reg <= !restore && saved_grad_reg;
        copy_b_reg    <= restore ? live_b : flow_unsaved;
      end
    end
  end

  assign spill_needed = spill_needed_reg;
  assign copy_a = copy_a_reg;
  assign copy_a_du = copy_a_du_reg;
  assign copy_b = copy_b_reg;

endmodule
