// Request order proof harness

module rtm_spad_order_fv #(
    parameter integer REQS   = 11,
    parameter integer BANKS  = 4,
    parameter integer BANK_W = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [       REQS-1:0] req_valid,
    input wire [REQS*BANK_W-1:0] req_bank
);

  localparam integer SLOTS = 2 * REQS;
  localparam integer BOUND = 2 * REQS - 1;
  localparam integer AGE_W = 6;

  wire [        REQS-1:0] req_ready;
  wire [        REQS-1:0] head_slot;
  wire [ REQS*BANK_W-1:0] head_bank;
  wire [       SLOTS-1:0] slot_valid;
  wire [       SLOTS-1:0] slot_load;
  wire [SLOTS*BANK_W-1:0] slot_bank;
  wire [        REQS-1:0] grant;
  wire [  BANKS*REQS-1:0] bank_grant;

  genvar c;
  generate
    for (c = 0; c < REQS; c = c + 1) begin : g_slots
      rtm_spad_slots #(
          .WIDTH (BANK_W),
          .BANK_W(BANK_W)
      ) u_slots (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (req_valid[c]),
          .s_ready     (req_ready[c]),
          .s_payload   (req_bank[c*BANK_W+:BANK_W]),
          .pop         (grant[c]),
          .head_payload(head_bank[c*BANK_W+:BANK_W]),
          .head_slot   (head_slot[c]),
          .slot_valid  (slot_valid[2*c+:2]),
          .slot_load   (slot_load[2*c+:2]),
          .slot_bank   (slot_bank[2*c*BANK_W+:2*BANK_W])
      );
    end
  endgenerate

  rtm_spad_order #(
      .REQS  (REQS),
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_valid(slot_valid),
      .slot_load (slot_load),
      .slot_bank (slot_bank),
      .head_slot (head_slot),
      .grant     (grant),
      .bank_grant(bank_grant)
  );

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Count the cycles each request has waited since its handshake, and each
  // requester has been refused
  reg     [SLOTS*AGE_W-1:0] age_reg;
  reg     [      AGE_W-1:0] wait_reg[0:REQS-1];
  integer                   index;

  always @(posedge clk) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (slot_load[index]) begin
        age_reg[index*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
      end else if (slot_valid[index] && age_reg[index*AGE_W+:AGE_W] != {AGE_W{1'b1}}) begin
        age_reg[index*AGE_W+:AGE_W] <= age_reg[index*AGE_W+:AGE_W] + 1'b1;
      end
    end
    for (index = 0; index < REQS; index = index + 1) begin
      if (!rst_n || !req_valid[index] || req_ready[index]) begin
        wait_reg[index] <= {AGE_W{1'b0}};
      end else if (wait_reg[index] != {AGE_W{1'b1}}) begin
        wait_reg[index] <= wait_reg[index] + 1'b1;
      end
    end
  end

  // Order two requests by age, and requests of one age by channel
  function automatic ahead(input integer first, input integer second);
    reg [AGE_W-1:0] first_age;
    reg [AGE_W-1:0] second_age;
    begin
      first_age = age_reg[first*AGE_W+:AGE_W];
      second_age = age_reg[second*AGE_W+:AGE_W];
      ahead = first_age > second_age || (first_age == second_age && first / 2 < second / 2);
    end
  endfunction

  // The head each channel must have served: no request of another channel on
  // the same bank is ahead of it
  reg     [REQS-1:0] due;
  integer            channel;
  integer            other;
  integer            head;

  always @(*) begin
    for (channel = 0; channel < REQS; channel = channel + 1) begin
      head = 2 * channel + {31'd0, head_slot[channel]};
      due[channel] = rst_n && slot_valid[head];
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other / 2 != channel && slot_valid[other] && ahead(
                other, head
            ) && slot_bank[other*BANK_W+:BANK_W] == slot_bank[head*BANK_W+:BANK_W]) begin
          due[channel] = 1'b0;
        end
      end
    end
  end

  // Serve exactly those heads, one a bank at most
  always @(*) begin
    if (past_valid_reg) a_grant : assert (grant == due);
  end

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [REQS-1:0] picked = bank_grant[b*REQS+:REQS];
      always @(*) begin
        if (past_valid_reg) assert ((picked & (picked - 1'b1)) == {REQS{1'b0}});
      end
    end
  endgenerate

  // Serve every request within BOUND cycles of its handshake, and refuse a
  // waiting requester at most BOUND - 1 times in a row
  generate
    for (c = 0; c < SLOTS; c = c + 1) begin : g_served
      always @(*) begin
        if (past_valid_reg && rst_n && slot_valid[c]) begin
          assert ({{(32 - AGE_W) {1'b0}}, age_reg[c*AGE_W+:AGE_W]} < BOUND);
        end
      end
    end
    for (c = 0; c < REQS; c = c + 1) begin : g_fair
      always @(*) begin
        if (past_valid_reg && rst_n && req_valid[c] && !req_ready[c]) begin
          assert ({{(32 - AGE_W) {1'b0}}, wait_reg[c]} < BOUND - 1);
        end
      end
    end
  endgenerate

  // Helper invariants for the induction. A channel fills its head slot first,
  // the order register agrees with the ages, the oldest request of all is
  // served whatever its bank, and no request has more requests ahead of it
  // than cycles left of its bound. The oldest request is found along a chain
  // of wires, because a loop over a variable reads as a logic loop to Yosys.
  reg     [SLOTS-1:0] waiting_ahead[0:SLOTS-1];
  integer             slot;
  integer             older;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (older = 0; older < SLOTS; older = older + 1) begin
        waiting_ahead[slot][older] = (older != slot) && slot_valid[older] && ahead(older, slot);
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_scan
      wire [     31:0] best;
      wire [AGE_W-1:0] best_age;
      wire             found;

      if (k == 0) begin : g_first
        assign best     = 0;
        assign best_age = age_reg[0+:AGE_W];
        assign found    = slot_valid[0];
      end else begin : g_next
        wire take = slot_valid[k] &&
            (!g_scan[k-1].found || age_reg[k*AGE_W+:AGE_W] > g_scan[k-1].best_age);
        assign best     = take ? k : g_scan[k-1].best;
        assign best_age = take ? age_reg[k*AGE_W+:AGE_W] : g_scan[k-1].best_age;
        assign found    = g_scan[k-1].found || slot_valid[k];
      end
    end
  endgenerate

  wire [31:0] oldest = g_scan[SLOTS-1].best;
  wire        any_waiting = g_scan[SLOTS-1].found;

  always @(*) begin
    if (past_valid_reg && rst_n && any_waiting) begin
      assert (grant[oldest/2] && head_slot[oldest/2] == oldest[0]);
    end
  end

  generate
    for (c = 0; c < REQS; c = c + 1) begin : g_channel
      wire       head_c = head_slot[c];
      wire [1:0] valid_c = slot_valid[2*c+:2];

      always @(*) begin
        if (past_valid_reg && rst_n) begin
          assert (!valid_c[~head_c] || valid_c[head_c]);
          if (&valid_c) begin
            assert (age_reg[(2*c+head_c)*AGE_W+:AGE_W] > age_reg[(2*c+!head_c)*AGE_W+:AGE_W]);
            assert (wait_reg[c] <= age_reg[(2*c+!head_c)*AGE_W+:AGE_W]);
          end
        end
      end
    end

    for (c = 0; c < SLOTS; c = c + 1) begin : g_rank
      genvar o;
      for (o = 0; o < SLOTS; o = o + 1) begin : g_other
        if (o / 2 != c / 2) begin : g_cross
          always @(*) begin
            if (past_valid_reg && rst_n && slot_valid[c] && slot_valid[o]) begin
              assert (u_order.older_reg[o*SLOTS+c] == ahead(o, c));
            end
          end
        end
      end

      always @(*) begin
        if (past_valid_reg && rst_n && slot_valid[c]) begin
          if (c != oldest) assert (ahead(oldest, c));
          assert ({{(32 - AGE_W) {1'b0}}, age_reg[c*AGE_W+:AGE_W]} + $countones(
              waiting_ahead[c]
          ) < BOUND);
        end
      end
    end
  endgenerate

  // Reach both bounds
  always @(*) begin
    if (past_valid_reg && rst_n) begin
      c_longest :
      cover (head_slot[REQS-1] && grant[REQS-1] &&
             {{(32 - AGE_W) {1'b0}}, age_reg[(SLOTS-1)*AGE_W+:AGE_W]} == BOUND - 1);
      c_refused :
      cover (req_valid[REQS-1] && !req_ready[REQS-1] &&
             {{(32 - AGE_W) {1'b0}}, wait_reg[REQS-1]} == BOUND - 2);
    end
  end

endmodule
