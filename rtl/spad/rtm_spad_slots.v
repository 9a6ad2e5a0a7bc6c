// Scratchpad request slots

module rtm_spad_slots #(
    parameter integer WIDTH  = 14,
    parameter integer BANK_W = 2
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [   WIDTH-1:0] s_payload,
    input  wire                pop,
    output wire [   WIDTH-1:0] head_payload,
    output wire                head_slot,
    output wire [         1:0] slot_valid,
    output wire [         1:0] slot_load,
    output wire [2*BANK_W-1:0] slot_bank
);

  reg  [        1:0] valid_reg;
  reg                head_reg;
  reg  [2*WIDTH-1:0] payload_reg;

  wire               full = valid_reg[0] & valid_reg[1];
  wire               tail = valid_reg[head_reg] ? ~head_reg : head_reg;
  wire               push = s_valid & s_ready;
  wire [        1:0] load = {push & tail, push & ~tail};
  wire [        1:0] leave = {pop & head_reg, pop & ~head_reg};

  // Accept while a slot is free, never in reset
  assign s_ready = rst_n & ~full;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
      head_reg  <= 1'b0;
    end else begin
      valid_reg <= (valid_reg & ~leave) | load;
      if (pop) begin
        head_reg <= ~head_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (load[0]) begin
      payload_reg[0+:WIDTH] <= s_payload;
    end
    if (load[1]) begin
      payload_reg[WIDTH+:WIDTH] <= s_payload;
    end
  end

  assign head_payload = head_reg ? payload_reg[WIDTH+:WIDTH] : payload_reg[0+:WIDTH];
  assign head_slot    = head_reg;
  assign slot_valid   = valid_reg;
  assign slot_load    = load;
  assign slot_bank    = {payload_reg[WIDTH+:BANK_W], payload_reg[0+:BANK_W]};

endmodule
