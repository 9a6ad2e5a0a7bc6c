// Scratchpad request order

module rtm_spad_order #(
    parameter integer REQS   = 11,
    parameter integer BANKS  = 4,
    parameter integer BANK_W = 2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [       2*REQS-1:0] slot_valid,
    input  wire [       2*REQS-1:0] slot_load,
    input  wire [2*REQS*BANK_W-1:0] slot_bank,
    input  wire [         REQS-1:0] head_slot,
    output reg  [         REQS-1:0] grant,
    output reg  [   BANKS*REQS-1:0] bank_grant
);

  localparam integer SLOTS = 2 * REQS;

  // Bit e * SLOTS + f is set while slot e holds an older request than slot f
  reg     [SLOTS*SLOTS-1:0] older_reg;
  reg     [      SLOTS-1:0] blocked;
  integer                   head;
  integer                   e;
  integer                   f;
  integer                   c;
  integer                   b;

  // Rank a new request behind every waiting one, and same-cycle requests in channel order
  always @(posedge clk) begin
    for (e = 0; e < SLOTS; e = e + 1) begin
      for (f = 0; f < SLOTS; f = f + 1) begin
        if (!rst_n || (e / 2 == f / 2)) begin
          older_reg[e*SLOTS+f] <= 1'b0;
        end else if (slot_load[e]) begin
          older_reg[e*SLOTS+f] <= slot_load[f] && (e < f);
        end else if (slot_load[f]) begin
          older_reg[e*SLOTS+f] <= slot_valid[e];
        end
      end
    end
  end

  // Hold back a request while an older one waits for its bank
  always @(*) begin
    for (f = 0; f < SLOTS; f = f + 1) begin
      blocked[f] = 1'b0;
      for (e = 0; e < SLOTS; e = e + 1) begin
        blocked[f] = blocked[f] | (slot_valid[e] & older_reg[e*SLOTS+f] &
            (slot_bank[e*BANK_W+:BANK_W] == slot_bank[f*BANK_W+:BANK_W]));
      end
    end
  end

  // Serve the oldest request of each bank if it heads its channel
  always @(*) begin
    grant      = {REQS{1'b0}};
    bank_grant = {BANKS * REQS{1'b0}};
    for (c = 0; c < REQS; c = c + 1) begin
      head     = 2 * c + {31'd0, head_slot[c]};
      grant[c] = rst_n & slot_valid[head] & ~blocked[head];
      for (b = 0; b < BANKS; b = b + 1) begin
        bank_grant[b*REQS+c] = grant[c] & (slot_bank[head*BANK_W+:BANK_W] == b[BANK_W-1:0]);
      end
    end
  end

endmodule
