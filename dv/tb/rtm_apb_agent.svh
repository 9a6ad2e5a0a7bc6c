// APB4 requester

class rtm_apb_agent;
  virtual rtm_apb_if vif;
  int unsigned max_wait = 1000;

  // Serialises accesses from concurrent test threads
  semaphore    lock = new(1);

  function new(virtual rtm_apb_if bus);
    vif = bus;
  endfunction

  // Drive the idle bus, without waiting for a clock edge
  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // Start the setup phase now; the caller is just past a clock edge
  function void setup(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? data : $urandom();
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom_range(0, 7));
  endfunction

  // Finish an access whose setup phase was driven before the last edge
  task finish(output bit [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > max_wait) begin
        rtm_report::fail($sformatf("APB access to 0x%03h got no PREADY in %0d cycles", vif.paddr,
                                   max_wait));
        break;
      end
    end while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    idle();
  endtask

  task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
              output bit slverr);
    lock.get(1);
    @(posedge vif.clk);
    setup(write, addr, wdata, strb);
    @(posedge vif.clk);
    finish(rdata, slverr);
    lock.put(1);
  endtask

  // Write and check PSLVERR against the expectation
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit expect_err = 0);
    bit [31:0] unused;
    bit slverr;
    access(1'b1, addr, data, strb, unused, slverr);
    if (slverr !== expect_err)
      rtm_report::fail($sformatf("APB write 0x%03h = 0x%08h strb %h: PSLVERR %0b, expected %0b",
                                 addr, data, strb, slverr, expect_err));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit slverr;
    access(1'b0, addr, 0, 4'h0, data, slverr);
    if (slverr !== expect_err)
      rtm_report::fail($sformatf("APB read 0x%03h: PSLVERR %0b, expected %0b", addr, slverr,
                                 expect_err));
  endtask

  // Read and count a check of the value
  task read_check(bit [11:0] addr, bit [31:0] expected, string what, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    rtm_report::check((data & mask) === (expected & mask),
                      $sformatf("%s (0x%03h): read 0x%08h, expected 0x%08h under mask 0x%08h", what,
                                addr, data, expected, mask));
  endtask
endclass
