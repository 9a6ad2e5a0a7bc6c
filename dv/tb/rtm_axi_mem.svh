// AXI4 memory model

// Receives the port events that the memory takes, in the order it takes them
class rtm_axi_observer;
  virtual function void on_request(bit write, bit [4:0] id, bit [31:0] addr, int beats);
  endfunction

  virtual function void on_write_beat(bit [4:0] id, bit [31:0] addr, bit [31:0] strb);
  endfunction

  // R beats and B responses of an open burst, strays left out
  virtual function void on_response(bit write, bit [4:0] id);
  endfunction
endclass

class rtm_axi_mem;
  typedef struct {
    bit [4:0]    id;
    bit [31:0]   addr;
    int unsigned len;
    int unsigned beat;
    longint      ready_at;
    bit          err;
    int unsigned err_beat;
    bit [1:0]    err_resp;
  } burst_t;

  typedef struct {
    bit [4:0] id;
    bit [1:0] resp;
    longint   ready_at;
  } bresp_t;

  virtual rtm_axi_if vif;

  // Timing knobs
  int unsigned lat_min = 1;
  int unsigned lat_max = 40;
  int unsigned stall_pct = 20;
  int unsigned stray_pct = 0;

  // Share of read beats that may switch to another ID mid-burst
  int unsigned interleave_pct = 100;

  // Expected AxCACHE and AxPROT of the running job of each context
  bit          check_attr[2] = '{0, 0};
  bit [15:0]   attr[2] = '{16'h0303, 16'h0303};

  // Stray responses drawn at random carry the IDs of contexts 0 to this one
  int unsigned stray_ctx_max = 0;

  // Requests of one context while the other has bursts outstanding fail
  bit          check_one_context = 1;
  rtm_axi_observer observers[$];

  // Error injection: beat addresses answered with SLVERR
  bit          err_rd_addr[bit [31:0]];
  bit          err_wr_addr[bit [31:0]];

  // Error injection: one burst of a channel, after skipping some of its bursts
  int          err_id = -1;
  int unsigned err_skip = 0;
  bit [1:0]    err_resp = 2'b10;
  bit          err_fired = 0;
  bit [31:0]   err_fired_addr;

  // Traffic counters
  longint      now = 0;
  longint      rd_bytes = 0;
  longint      wr_bytes = 0;
  longint      ctx_rd_bytes[2] = '{0, 0};
  longint      ctx_wr_bytes[2] = '{0, 0};
  longint      last_b_cycle = 0;
  longint      ctx_b_responses[2] = '{0, 0};
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned err_responses = 0;
  int unsigned stray_sent = 0;

  bit          in_reset = 0;
  longint      released_at = -1;

  // Outstanding work
  burst_t      rd_q[32][$];
  burst_t      aw_q[$];
  bresp_t      b_q[32][$];

  // Channel state
  bit          ar_ready_q = 0;
  bit          aw_ready_q = 0;
  bit          w_ready_q = 0;
  bit          r_active = 0;
  bit          r_stray = 0;
  bit [4:0]    r_id;
  int          r_last_id = -1;
  bit          b_active = 0;
  bit          b_stray = 0;
  bit [4:0]    b_id;
  int          stray_r_id = -1;
  int          stray_b_id = -1;

  // Previous-edge samples for the stability checks
  bit          ar_wait = 0;
  bit [63:0]   ar_prev;
  bit          aw_wait = 0;
  bit [63:0]   aw_prev;
  bit          w_wait = 0;
  bit [288:0]  w_prev;

  function new(virtual rtm_axi_if bus);
    vif = bus;
  endfunction

  function void clear_queues();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    r_active = 0;
    b_active = 0;
    r_stray = 0;
    b_stray = 0;
    stray_r_id = -1;
    stray_b_id = -1;
    r_last_id = -1;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_ready_q = 0;
    aw_ready_q = 0;
    w_ready_q = 0;
  endfunction

  // Drop every outstanding transaction, as an interconnect reset does
  function void reset();
    clear_queues();
    drive();
  endfunction

  function void set_reset(bit active);
    in_reset = active;
    if (active) reset();
    else released_at = longint'($time);
  endfunction

  function bit stall();
    return $urandom_range(0, 99) < stall_pct;
  endfunction

  function longint latency();
    return now + longint'($urandom_range(lat_min, lat_max));
  endfunction

  // IDs with nothing outstanding may carry stray responses
  function bit read_idle(int id);
    return rd_q[id].size() == 0 && !(vif.arvalid && vif.arid == id[4:0]);
  endfunction

  function bit write_idle(int id);
    foreach (aw_q[i]) if (aw_q[i].id == id[4:0]) return 0;
    return b_q[id].size() == 0 && !(vif.awvalid && vif.awid == id[4:0]);
  endfunction

  // Answer one later burst of a channel with an error response
  function void arm_error(int id, int unsigned skip, bit [1:0] resp);
    err_id = id;
    err_skip = skip;
    err_resp = resp;
    err_fired = 0;
  endfunction

  function void disarm_error();
    err_id = -1;
  endfunction

  // Decide whether the burst just accepted carries the armed error
  function bit take_error(bit [4:0] id, bit [31:0] addr);
    if (err_id != int'(id)) return 0;
    if (err_skip != 0) begin
      err_skip--;
      return 0;
    end
    err_id = -1;
    err_fired = 1;
    err_fired_addr = addr;
    return 1;
  endfunction

  function void inject_stray_r(int id);
    stray_r_id = id;
  endfunction

  function void inject_stray_b(int id);
    stray_b_id = id;
  endfunction

  function int outstanding();
    int count = aw_q.size();
    foreach (rd_q[i]) count += rd_q[i].size();
    foreach (b_q[i]) count += b_q[i].size();
    return count;
  endfunction

  // Bursts of one context: reads and writes from the request to the last
  // R beat or the B response
  function int ctx_outstanding(int ctx);
    int count = 0;
    foreach (aw_q[i]) if (aw_q[i].id[RTM_AXI_ID_CTX_BIT] == ctx[0]) count++;
    for (int ch = 0; ch < 16; ch++) begin
      count += rd_q[16*ctx+ch].size();
      count += b_q[16*ctx+ch].size();
    end
    return count;
  endfunction

  function int reads_outstanding();
    int count = 0;
    foreach (rd_q[i]) count += rd_q[i].size();
    return count;
  endfunction

  // WR4 carries the second chain's du in a two-chain build only
  function bit [3:0] last_write_channel();
    return rtm_build::chains == 2 ? RTM_CH_WR4 : RTM_CH_WR3;
  endfunction

  // Check an address request against the interface rules
  function void check_request(string kind, bit [4:0] id, bit [31:0] addr, bit [7:0] len,
                              bit [2:0] size, bit [1:0] burst, bit lock, bit [3:0] cache,
                              bit [2:0] prot, bit [3:0] qos, bit write);
    string what = $sformatf("%s id %0d addr 0x%08h len %0d", kind, id, addr, len);
    int unsigned bytes = (int'(len) + 1) * RTM_BEAT_BYTES;
    bit [3:0] channel = id[RTM_CH_W-1:0];
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    if (size != 3'd5) rtm_report::fail($sformatf("%s: AxSIZE %0d, expected 5", what, size));
    if (burst != 2'b01) rtm_report::fail($sformatf("%s: AxBURST %0d, expected INCR", what, burst));
    if (len >= RTM_MAX_BURST) rtm_report::fail($sformatf("%s: burst over 16 beats", what));
    if (addr[4:0] != 0) rtm_report::fail($sformatf("%s: address not 32-byte aligned", what));
    if ((addr & 32'hFFF) + bytes > 4096) rtm_report::fail($sformatf("%s: crosses 4 KiB", what));
    if (lock || qos != 0) rtm_report::fail($sformatf("%s: AxLOCK or AxQOS not zero", what));
    if (write ? (channel < RTM_CH_WR0 || channel > last_write_channel()) : (channel > RTM_CH_RD5))
      rtm_report::fail($sformatf("%s: ID is not a channel of this direction", what));
    if (check_one_context && ctx_outstanding(1 - ctx) > 0)
      rtm_report::fail($sformatf("%s: context %0d requests while context %0d has %0d bursts outstanding",
                                 what, ctx, 1 - ctx, ctx_outstanding(1 - ctx)));
    if (check_attr[ctx]) begin
      bit [3:0] want_cache = write ? attr[ctx][RTM_ATTR_AWCACHE_LSB+:4] : attr[ctx][RTM_ATTR_ARCACHE_LSB+:4];
      bit [2:0] want_prot = write ? attr[ctx][RTM_ATTR_AWPROT_LSB+:3] : attr[ctx][RTM_ATTR_ARPROT_LSB+:3];
      if (cache != want_cache || prot != want_prot)
        rtm_report::fail($sformatf("%s: cache %h prot %h, expected %h %h from AXI_ATTR", what,
                                   cache, prot, want_cache, want_prot));
    end
  endfunction

  function bit burst_has_error(bit [31:0] addr, int unsigned len);
    for (int unsigned beat = 0; beat <= len; beat++)
      if (err_wr_addr.exists(addr + beat * RTM_BEAT_BYTES)) return 1;
    return 0;
  endfunction

  // Pick a random ID among those with a response due
  function int pick_read();
    int ready_ids[$];
    foreach (rd_q[i]) if (rd_q[i].size() > 0 && rd_q[i][0].ready_at <= now) ready_ids.push_back(i);
    if (ready_ids.size() == 0) return -1;

    // Finish the burst in progress unless this beat may interleave
    if (r_last_id >= 0 && rd_q[r_last_id].size() > 0 && rd_q[r_last_id][0].beat != 0 &&
        rd_q[r_last_id][0].ready_at <= now && $urandom_range(0, 99) >= interleave_pct)
      return r_last_id;
    return ready_ids[$urandom_range(0, ready_ids.size() - 1)];
  endfunction

  function int pick_bresp();
    int ready_ids[$];
    foreach (b_q[i]) if (b_q[i].size() > 0 && b_q[i][0].ready_at <= now) ready_ids.push_back(i);
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(0, ready_ids.size() - 1)];
  endfunction

  function bit strobe_is_prefix(bit [31:0] strb);
    bit [32:0] plus_one = {1'b0, strb} + 33'd1;
    return (plus_one & {1'b0, strb}) == 0;
  endfunction

  // Drive the outputs from the channel state
  function void drive();
    bit [255:0] data;
    vif.arready <= ar_ready_q & !in_reset;
    vif.awready <= aw_ready_q & !in_reset;
    vif.wready  <= w_ready_q & !in_reset;

    if (r_active && !in_reset) begin
      if (r_stray) begin
        vif.rid   <= r_id;
        vif.rdata <= {8{32'hDEAD_BEEF}};
        vif.rresp <= 2'b00;
        vif.rlast <= 1'b1;
      end else begin
        burst_t head = rd_q[r_id][0];
        bit [31:0] addr = head.addr + head.beat * RTM_BEAT_BYTES;
        rtm_dpi_mem_read_beat(addr, data);
        vif.rid   <= r_id;
        vif.rdata <= data;
        if (head.err && head.beat == head.err_beat) vif.rresp <= head.err_resp;
        else vif.rresp <= err_rd_addr.exists(addr) ? 2'b10 : 2'b00;
        vif.rlast <= head.beat == head.len;
      end
      vif.rvalid <= 1'b1;
    end else begin
      vif.rvalid <= 1'b0;
      vif.rid    <= '0;
      vif.rdata  <= '0;
      vif.rresp  <= '0;
      vif.rlast  <= 1'b0;
    end

    if (b_active && !in_reset) begin
      vif.bid    <= b_id;
      vif.bresp  <= b_stray ? 2'b00 : b_q[b_id][0].resp;
      vif.bvalid <= 1'b1;
    end else begin
      vif.bvalid <= 1'b0;
      vif.bid    <= '0;
      vif.bresp  <= '0;
    end
  endfunction

  // One clock edge of the memory
  function void step();
    bit ar_fire, aw_fire, w_fire, r_fire, b_fire;
    now++;

    // Treat the edge at which the reset is released as a reset edge, whether
    // set_reset runs before or after this step. Otherwise a reset of one clock
    // leaves the state from before the reset as the previous-edge sample.
    if (in_reset || longint'($time) == released_at) begin
      drive();
      return;
    end

    // Sample the handshakes of this edge
    ar_fire = vif.arvalid === 1'b1 && ar_ready_q;
    aw_fire = vif.awvalid === 1'b1 && aw_ready_q;
    w_fire  = vif.wvalid === 1'b1 && w_ready_q;
    r_fire  = r_active && vif.rready === 1'b1;
    b_fire  = b_active && vif.bready === 1'b1;

    // Check that pending requests hold still
    if (ar_wait && (vif.arvalid !== 1'b1 || {vif.arid, vif.araddr, vif.arlen} !== ar_prev[44:0]))
      rtm_report::fail("ARVALID dropped or AR payload changed before ARREADY");
    if (aw_wait && (vif.awvalid !== 1'b1 || {vif.awid, vif.awaddr, vif.awlen} !== aw_prev[44:0]))
      rtm_report::fail("AWVALID dropped or AW payload changed before AWREADY");
    if (w_wait && (vif.wvalid !== 1'b1 || {vif.wdata, vif.wstrb, vif.wlast} !== w_prev))
      rtm_report::fail("WVALID dropped or W payload changed before WREADY");
    ar_wait = vif.arvalid === 1'b1 && !ar_fire;
    ar_prev = {19'd0, vif.arid, vif.araddr, vif.arlen};
    aw_wait = vif.awvalid === 1'b1 && !aw_fire;
    aw_prev = {19'd0, vif.awid, vif.awaddr, vif.awlen};
    w_wait  = vif.wvalid === 1'b1 && !w_fire;
    w_prev  = {vif.wdata, vif.wstrb, vif.wlast};

    // Accept read requests
    if (ar_fire) begin
      burst_t burst;
      check_request("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock,
                    vif.arcache, vif.arprot, vif.arqos, 0);
      burst.id       = vif.arid;
      burst.addr     = vif.araddr;
      burst.len      = vif.arlen;
      burst.beat     = 0;
      burst.ready_at = latency();
      burst.err      = take_error(vif.arid, vif.araddr);
      burst.err_beat = $urandom_range(0, int'(vif.arlen));
      burst.err_resp = err_resp;
      rd_q[vif.arid].push_back(burst);
      ar_count++;
      foreach (observers[i]) observers[i].on_request(0, vif.arid, vif.araddr, int'(vif.arlen) + 1);
    end

    // Retire the read beat taken at this edge
    if (r_fire) begin
      if (r_stray) begin
        r_stray = 0;
        stray_sent++;
      end else begin
        rd_bytes += RTM_BEAT_BYTES;
        ctx_rd_bytes[r_id[RTM_AXI_ID_CTX_BIT]] += RTM_BEAT_BYTES;
        foreach (observers[i]) observers[i].on_response(0, r_id);
        if (vif.rresp != 2'b00) err_responses++;
        if (rd_q[r_id][0].beat == rd_q[r_id][0].len) void'(rd_q[r_id].pop_front());
        else rd_q[r_id][0].beat++;
      end
      r_active = 0;
    end

    // Accept write requests
    if (aw_fire) begin
      burst_t burst;
      check_request("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock,
                    vif.awcache, vif.awprot, vif.awqos, 1);
      burst.id   = vif.awid;
      burst.addr = vif.awaddr;
      burst.len  = vif.awlen;
      burst.beat = 0;
      burst.err_resp = 2'b10;
      if (take_error(vif.awid, vif.awaddr)) begin
        burst.err = 1;
        burst.err_resp = err_resp;
      end else begin
        burst.err = burst_has_error(vif.awaddr, vif.awlen);
      end
      aw_q.push_back(burst);
      aw_count++;
      foreach (observers[i]) observers[i].on_request(1, vif.awid, vif.awaddr, int'(vif.awlen) + 1);
    end

    // Store write data in AW order
    if (w_fire) begin
      if (aw_q.size() == 0) begin
        rtm_report::fail("W beat accepted with no write burst open");
      end else begin
        bit [31:0] addr = aw_q[0].addr + aw_q[0].beat * RTM_BEAT_BYTES;
        bit is_last = aw_q[0].beat == aw_q[0].len;
        if (vif.wlast !== is_last)
          rtm_report::fail($sformatf("WLAST %0b on beat %0d of a %0d-beat burst at 0x%08h",
                                     vif.wlast, aw_q[0].beat, aw_q[0].len + 1, aw_q[0].addr));
        if (!strobe_is_prefix(vif.wstrb))
          rtm_report::fail($sformatf("WSTRB 0x%08h at 0x%08h is not a run from lane 0",
                                     vif.wstrb, addr));
        foreach (observers[i]) observers[i].on_write_beat(aw_q[0].id, addr, vif.wstrb);
        rtm_dpi_mem_write_beat_ctx(addr, vif.wdata, vif.wstrb, int'(aw_q[0].id[RTM_AXI_ID_CTX_BIT]));
        wr_bytes += $countones(vif.wstrb);
        ctx_wr_bytes[aw_q[0].id[RTM_AXI_ID_CTX_BIT]] += $countones(vif.wstrb);
        if (is_last) begin
          bresp_t response;
          response.id       = aw_q[0].id;
          response.resp     = aw_q[0].err ? aw_q[0].err_resp : 2'b00;
          response.ready_at = latency();
          b_q[aw_q[0].id].push_back(response);
          void'(aw_q.pop_front());
        end else begin
          aw_q[0].beat++;
        end
      end
    end

    // Retire the write response taken at this edge
    if (b_fire) begin
      if (b_stray) begin
        b_stray = 0;
        stray_sent++;
      end else begin
        if (b_q[b_id][0].resp != 2'b00) err_responses++;
        foreach (observers[i]) observers[i].on_response(1, b_id);
        void'(b_q[b_id].pop_front());
        last_b_cycle = now;
        ctx_b_responses[b_id[RTM_AXI_ID_CTX_BIT]]++;
      end
      b_active = 0;
    end

    // Random stray responses on idle IDs
    if (stray_pct != 0 && $urandom_range(0, 999) < stray_pct) begin
      int id = $urandom_range(0, 16 * (stray_ctx_max + 1) - 1);
      if ($urandom_range(0, 1) && read_idle(id) && stray_r_id < 0) stray_r_id = id;
      else if (write_idle(id) && stray_b_id < 0) stray_b_id = id;
    end

    // Choose the next read beat, interleaving across IDs
    if (!r_active) begin
      if (stray_r_id >= 0 && read_idle(stray_r_id)) begin
        r_active = 1;
        r_stray = 1;
        r_id = 5'(stray_r_id);
        stray_r_id = -1;
      end else if (!stall()) begin
        int id = pick_read();
        if (id >= 0) begin
          r_active = 1;
          r_id = 5'(id);
          r_last_id = id;
        end
      end
    end

    // Choose the next write response, out of order across IDs
    if (!b_active) begin
      if (stray_b_id >= 0 && write_idle(stray_b_id)) begin
        b_active = 1;
        b_stray = 1;
        b_id = 5'(stray_b_id);
        stray_b_id = -1;
      end else if (!stall()) begin
        int id = pick_bresp();
        if (id >= 0) begin
          b_active = 1;
          b_id = 5'(id);
        end
      end
    end

    // Hold AR and AW while a stray is shown, so no request meets it in one cycle
    ar_ready_q = !stall() && !r_stray;
    aw_ready_q = !stall() && !b_stray;
    w_ready_q  = (aw_q.size() > 0) && !stall();
    drive();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
