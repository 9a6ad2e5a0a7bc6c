// RAM wrapper check against a reference array

module rtm_ram_map_check #(
    parameter int TWO_PORT = 1,
    parameter int DATA_W = 64,
    parameter int DEPTH = 1024,
    parameter int CYCLES = 20000,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   compares
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RECENT = 8;

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [DATA_W-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [DATA_W-1:0] rd_data;

  logic        [DATA_W-1:0] ref_mem      [ DEPTH];
  bit                       written      [ DEPTH];
  logic        [DATA_W-1:0] expected;
  bit                       expect_known;
  int unsigned              recent_addr  [RECENT];

  if (TWO_PORT != 0) begin : g_two
    rtm_ram_1r1w #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_one
    // A one-port RAM reads only when it does not write
    rtm_ram_1p #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH)
    ) u_dut (
        .clk    (clk),
        .en     (wr_en | rd_en),
        .we     (wr_en),
        .addr   (wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W; i += 32) begin
      word = (word << 32) | DATA_W'($urandom());
    end
    return word;
  endfunction

  // Pick a recent write address often, so that reads find known words
  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(0, 99) < 60) begin
      return ADDR_W'(recent_addr[$urandom_range(0, RECENT-1)]);
    end
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    int slot;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    compares = 0;
    expect_known = 1'b0;
    slot = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    foreach (written[i]) written[i] = 1'b0;
    foreach (recent_addr[i]) recent_addr[i] = $urandom_range(0, DEPTH - 1);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive a random mix of writes, reads and collisions
      @(negedge clk);
      wr_en   = ($urandom_range(0, 99) < 50);
      wr_addr = pick_addr();
      wr_data = random_word();
      rd_en   = ($urandom_range(0, 99) < 60);
      rd_addr = ($urandom_range(0, 99) < 15) ? wr_addr : pick_addr();
      if (TWO_PORT == 0 && wr_en) begin
        rd_en = 1'b0;
      end

      // Update the reference at the clock edge, reading before writing
      @(posedge clk);
      if (rd_en) begin
        expected = ref_mem[rd_addr];
        expect_known = written[rd_addr];
      end
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
        written[wr_addr] = 1'b1;
        recent_addr[slot] = int'(wr_addr);
        slot = (slot + 1) % RECENT;
      end

      // Compare the held or new output after the edge
      #1;
      if (expect_known) begin
        compares++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ram check: %0s %0d x %0d cycle %0d got %h expected %h",
                     (TWO_PORT != 0) ? "1r1w" : "1p", DEPTH, DATA_W, cycle, rd_data, expected);
          end
        end
      end
    end
    done = 1'b1;
  end

endmodule
