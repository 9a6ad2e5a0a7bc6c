// DMA testbench classes

// Class members are used through handles, which the usage check does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// The package holds several small classes
/* verilator lint_off DECLFILENAME */
// Bus fields widen to int on purpose in the model's arithmetic
/* verilator lint_off WIDTHEXPAND */

package rtm_dma_tb_pkg;

  localparam int NUM_RD = 6;
  localparam int NUM_WR = 5;
  localparam int NUM_CH = 11;
  localparam int FIRST_WR = 6;
  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_REPORTS = 40;
  localparam int SPAD_BYTES = 512 * 1024;
  localparam int SPAD_RD_LAT = 4;
  localparam int SPAD_RD_MAX_LAT = 24;
  localparam int SPAD_RD_OUT = 5;
  localparam int COPY_BLOCK_RD = 5;
  localparam int COPY_BLOCK_WR = 6;
  localparam int COPY_FLOW_RD = 4;
  localparam int COPY_FLOW_WR = 7;
  localparam int CH_WR4 = 10;

  typedef bit [255:0] beat_t;

  int fail_count = 0;

  // Count a failure and print the first few
  function automatic void fail(string msg);
    fail_count++;
    if (fail_count <= MAX_REPORTS) $display("ERROR: %s", msg);
  endfunction

  // Default memory contents, a hash of the beat address
  function automatic beat_t init_beat(bit [31:0] beat_addr);
    beat_t beat;
    bit [31:0] x;
    for (int i = 0; i < 8; i++) begin
      x = beat_addr * 32'h9E3779B1 + i * 32'h85EBCA77 + 32'h01234567;
      x = x ^ (x >> 15);
      x = x * 32'h2C1B3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A2D39;
      x = x ^ (x >> 15);
      beat[i*32+:32] = x;
    end
    return beat;
  endfunction

  // Byte lanes below the row end on the last beat of a row
  function automatic bit [31:0] tail_strobe(int tail_bytes);
    bit [31:0] strobe = '0;
    for (int i = 0; i < BEAT_BYTES; i++) strobe[i] = (i < tail_bytes);
    return strobe;
  endfunction

  function automatic beat_t strobe_mask(bit [31:0] strobe);
    beat_t mask;
    for (int i = 0; i < BEAT_BYTES; i++) mask[i*8+:8] = {8{strobe[i]}};
    return mask;
  endfunction

  function automatic int popcount32(bit [31:0] value);
    int n = 0;
    for (int i = 0; i < 32; i++) n += value[i];
    return n;
  endfunction

  // Xorshift generator, one per user so that seeds stay fixed
  class rtm_dma_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E3779B97F4A7C15;
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction

    function beat_t beat();
      beat_t b;
      for (int i = 0; i < 8; i++) b[i*32+:32] = next();
      return b;
    endfunction
  endclass

  // Two-dimensional transfer
  class rtm_dma_desc;
    int channel;
    bit target;
    bit copy;
    rtm_dma_desc source;
    bit [31:0] base;
    int row_bytes;
    int rows;
    bit [31:0] stride;

    function int beats_per_row();
      return (row_bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function int total_beats();
      return beats_per_row() * rows;
    endfunction

    function int tail_bytes();
      return row_bytes - (beats_per_row() - 1) * BEAT_BYTES;
    endfunction

    function bit [31:0] beat_addr(int row, int beat);
      return base + row * stride + beat * BEAT_BYTES;
    endfunction

    function string image();
      return $sformatf(
          "ch%0d %s%s base=%h row_bytes=%0d rows=%0d stride=%0d",
          channel,
          copy ? "copy " : "",
          target ? "spad" : "axi",
          base,
          row_bytes,
          rows,
          stride
      );
    endfunction
  endclass

  // One AXI burst inside the memory model
  class rtm_dma_burst;
    int id;
    bit ctx;
    bit [31:0] addr;
    int len;
    int beat;
    longint due;
    int err_beat;
    bit [1:0] err_resp;
    bit stray;
    bit row_end;
    int tail_bytes;
    bit held;
  endclass

  // AXI4 subordinate with sparse memory, random latency, stalls and errors
  class rtm_dma_mem;
    // Configuration
    int min_latency = 1;
    int max_latency = 12;
    int ar_stall = 20;
    int aw_stall = 20;
    int w_stall = 20;
    int r_stall = 20;
    int b_stall = 20;
    bit allow_zero_strobe = 0;
    bit run_ctx;
    bit [NUM_CH-1:0] later_errors = '0;
    bit [NUM_CH-1:0] later_hit = '0;
    bit [15:0] attr;
    rtm_dma_rng rng;
    longint now;

    // Storage and the bytes the testbench expects to be written
    beat_t data[bit [31:0]];
    bit [7:0] written[bit [31:0]];
    bit [7:0] expected[bit [31:0]];

    // Transfers and issue cursors
    rtm_dma_desc desc[NUM_CH];
    int cursor_row[NUM_CH];
    int cursor_beat[NUM_CH];
    int bursts_seen[NUM_CH];
    int write_open[NUM_WR];
    longint write_done_cycle[NUM_WR];

    // Burst queues
    rtm_dma_burst read_q[$];
    rtm_dma_burst aw_q[$];
    rtm_dma_burst b_q[$];
    rtm_dma_burst r_cur;
    rtm_dma_burst b_cur;
    int w_beat;

    // Stray B presented in the cycle of an AW handshake that leaves one burst of its ID open
    bit [NUM_CH-1:0] stray_b_on_aw = '0;
    int stray_b_placed;
    rtm_dma_burst b_next;

    // Error injection: the first burst of an ID at or after index nth
    int inject_rd_id = -1;
    int inject_rd_nth;
    bit inject_rd_row_end;
    int inject_rd_beat;
    bit [1:0] inject_rd_resp;
    int inject_wr_id = -1;
    int inject_wr_nth;
    bit inject_wr_row_end;
    bit [1:0] inject_wr_resp;
    bit inject_rd_hit;
    bit inject_wr_hit;
    int first_err_id;
    bit [31:0] first_err_addr;
    bit [1:0] first_err_resp;

    // Statistics
    longint r_beats;
    longint w_bytes;
    longint stray_fired;
    longint stray_cycles;
    longint stray_cycles_ctx[2];
    longint stray_on_open;
    longint err_fired_cycle;
    longint ar_fires;
    longint aw_fires;
    longint w_fires;
    longint first_r;
    longint r_offers;
    longint r_offers_first;
    longint r_offers_last;
    longint first_r_id[NUM_CH];
    longint r_beats_id[NUM_CH];
    longint r_beats_at_error[NUM_CH];
    longint last_r;
    longint first_w;
    longint last_w;

    // Manager outputs, copied in before each step
    bit ar_valid;
    bit [4:0] ar_id;
    bit [31:0] ar_addr;
    bit [7:0] ar_len;
    bit [2:0] ar_size;
    bit [1:0] ar_burst;
    bit ar_lock;
    bit [3:0] ar_cache;
    bit [2:0] ar_prot;
    bit [3:0] ar_qos;
    bit aw_valid;
    bit [4:0] aw_id;
    bit [31:0] aw_addr;
    bit [7:0] aw_len;
    bit [2:0] aw_size;
    bit [1:0] aw_burst;
    bit aw_lock;
    bit [3:0] aw_cache;
    bit [2:0] aw_prot;
    bit [3:0] aw_qos;
    bit w_valid;
    beat_t w_data;
    bit [31:0] w_strb;
    bit w_last;
    bit r_ready;
    bit b_ready;

    // Subordinate outputs, driven after each step
    bit ar_ready;
    bit aw_ready;
    bit w_ready;
    bit r_valid;
    bit [4:0] r_id;
    beat_t r_data;
    bit [1:0] r_resp;
    bit r_last;
    bit b_valid;
    bit [4:0] b_id;
    bit [1:0] b_resp;

    function new(bit [63:0] seed);
      rng = new(seed);
      clear_memory();
      reset();
    endfunction

    function void clear_memory();
      data.delete();
      written.delete();
      expected.delete();
    endfunction

    // Drop every burst in flight, as the interconnect does on reset
    function void reset();
      read_q.delete();
      aw_q.delete();
      b_q.delete();
      r_cur  = null;
      b_cur  = null;
      w_beat = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        desc[c] = null;
        bursts_seen[c] = 0;
      end
      for (int w = 0; w < NUM_WR; w++) begin
        write_open[w] = 0;
        write_done_cycle[w] = -1;
      end
      inject_rd_id = -1;
      inject_wr_id = -1;
      stray_b_on_aw = '0;
      stray_b_placed = 0;
      b_next = null;
      inject_rd_hit = 0;
      inject_wr_hit = 0;
      later_errors = '0;
      later_hit = '0;
      first_err_id = -1;
      ar_ready = 0;
      aw_ready = 0;
      w_ready = 0;
      r_valid = 0;
      r_id = 0;
      r_data = '0;
      r_resp = 0;
      r_last = 0;
      b_valid = 0;
      b_id = 0;
      b_resp = 0;
      clear_stats();
    endfunction

    function void clear_stats();
      r_beats = 0;
      w_bytes = 0;
      stray_fired = 0;
      stray_cycles = 0;
      stray_cycles_ctx = '{0, 0};
      stray_on_open = 0;
      err_fired_cycle = -1;
      ar_fires = 0;
      aw_fires = 0;
      w_fires = 0;
      first_r = -1;
      r_offers = 0;
      r_offers_first = 0;
      r_offers_last = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        first_r_id[c] = -1;
        r_beats_id[c] = 0;
        r_beats_at_error[c] = -1;
      end
      last_r  = -1;
      first_w = -1;
      last_w  = -1;
    endfunction

    function beat_t read_image(bit [31:0] beat_addr);
      if (data.exists(beat_addr)) return data[beat_addr];
      return init_beat(beat_addr);
    endfunction

    function void start(rtm_dma_desc d);
      desc[d.channel] = d;
      cursor_row[d.channel] = 0;
      cursor_beat[d.channel] = 0;
      bursts_seen[d.channel] = 0;
      if (d.channel >= FIRST_WR) write_done_cycle[d.channel-FIRST_WR] = -1;
    endfunction

    function bit quiet();
      foreach (read_q[i]) if (!read_q[i].stray) return 0;
      return (aw_q.size() == 0) && (b_q.size() == 0);
    endfunction

    // Stray responses take a whole ID, the context in bit 4
    function void inject_stray_r(int id, int beats);
      rtm_dma_burst b = new;
      b.id = id % 16;
      b.ctx = id[4];
      b.addr = 32'h0;
      b.len = beats - 1;
      b.beat = 0;
      b.due = now;
      b.err_beat = -1;
      b.stray = 1;
      b.held = 0;
      read_q.push_back(b);
    endfunction

    function void inject_stray_b(int id);
      rtm_dma_burst b = new;
      b.id = id % 16;
      b.ctx = id[4];
      b.due = now;
      b.err_beat = -1;
      b.stray = 1;
      b.held = 0;
      b_q.push_back(b);
    endfunction

    // Check a request against the testbench's own walk of the transfer
    function bit follow(int id, bit [31:0] addr, int len, string kind, output bit row_end,
                        output int tail);
      rtm_dma_desc d = desc[id];
      int left;
      row_end = 0;
      tail = BEAT_BYTES;
      if (d == null || cursor_row[id] >= d.rows) begin
        fail($sformatf("%s id %0d addr %h with no transfer left", kind, id, addr));
        return 0;
      end
      if (addr != d.beat_addr(cursor_row[id], cursor_beat[id])) begin
        fail($sformatf(
             "%s id %0d addr %h, expected %h",
             kind,
             id,
             addr,
             d.beat_addr(
                 cursor_row[id], cursor_beat[id]
             )
             ));
      end
      left = d.beats_per_row() - cursor_beat[id];
      if (len + 1 > left) begin
        fail($sformatf(
             "%s id %0d addr %h len %0d runs past the row (%0d beats left)",
             kind,
             id,
             addr,
             len,
             left
             ));
      end
      cursor_beat[id] += len + 1;
      if (cursor_beat[id] >= d.beats_per_row()) begin
        cursor_beat[id] = 0;
        cursor_row[id]++;
        row_end = 1;
        tail = d.tail_bytes();
      end
      return 1;
    endfunction

    function void check_shape(string kind, bit [31:0] addr, bit [7:0] len, bit [2:0] size,
                              bit [1:0] burst, bit lock, bit [3:0] cache, bit [2:0] prot,
                              bit [3:0] qos, bit [3:0] cache_exp, bit [2:0] prot_exp);
      if (len > 15) fail($sformatf("%s len %0d over 15", kind, len));
      if (size != 3'd5) fail($sformatf("%s size %0d", kind, size));
      if (burst != 2'b01) fail($sformatf("%s burst type %0d", kind, burst));
      if (lock != 0 || qos != 0) fail($sformatf("%s lock or qos set", kind));
      if (cache != cache_exp || prot != prot_exp)
        fail($sformatf("%s cache %h prot %h, expected %h %h", kind, cache, prot, cache_exp, prot_exp
             ));
      if (addr[4:0] != 0) fail($sformatf("%s addr %h not aligned", kind, addr));
      if ((addr % PAGE_BYTES) + (len + 1) * BEAT_BYTES > PAGE_BYTES)
        fail($sformatf("%s addr %h len %0d crosses 4 KiB", kind, addr, len));
    endfunction

    function int latency();
      return rng.range(min_latency, max_latency);
    endfunction

    // Pick the oldest burst of a random ID among those that are due
    function int pick(ref rtm_dma_burst q[$], input bit hold_errors);
      bit [31:0] seen = '0;
      int candidates[$];
      foreach (q[i]) begin
        int full_id = q[i].id + 16 * int'(q[i].ctx);
        if (!seen[full_id]) begin
          seen[full_id] = 1;
          if (q[i].due <= now && !(hold_errors && q[i].held)) candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return -1;
      return candidates[rng.range(0, candidates.size()-1)];
    endfunction

    // One clock: choose ready and valid levels and account for the transfers they make
    function void step();
      bit row_end;
      int tail;
      int index;
      bit stray_now = 0;
      bit [1:0] stray_ctx = '0;

      // Read address
      ar_ready = !rng.chance(ar_stall);
      if (ar_valid && ar_ready) begin
        rtm_dma_burst b = new;
        int ar_ch = int'(ar_id[3:0]);
        ar_fires++;
        if (ar_id[4] != run_ctx)
          fail($sformatf(
               "AR id %0d carries context %0d, the pass runs context %0d", ar_id, ar_id[4], run_ctx
               ));
        check_shape("AR", ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
                    attr[3:0], attr[6:4]);
        if (ar_ch >= NUM_RD) fail($sformatf("AR with write id %0d", ar_ch));
        else void'(follow(ar_ch, ar_addr, ar_len, "AR", row_end, tail));
        b.id = ar_ch;
        b.ctx = ar_id[4];
        b.addr = ar_addr;
        b.len = ar_len;
        b.beat = 0;
        b.due = now + latency();
        b.err_beat = -1;
        b.stray = 0;
        b.row_end = row_end;
        b.held = 0;
        if (ar_ch < NUM_CH && later_errors[ar_ch] && !later_hit[ar_ch]) begin
          b.err_beat = 0;
          b.err_resp = 2'd3;
          b.held = 1;
          later_hit[ar_ch] = 1;
        end
        if (inject_rd_id == ar_ch && !inject_rd_hit && bursts_seen[ar_ch] >= inject_rd_nth &&
            (!inject_rd_row_end || row_end)) begin
          b.err_beat = (inject_rd_beat < 0) ? b.len : ((inject_rd_beat > b.len) ? b.len :
                                                        inject_rd_beat);
          b.err_resp = inject_rd_resp;
          inject_rd_hit = 1;
        end
        if (ar_ch < NUM_CH) bursts_seen[ar_ch]++;
        read_q.push_back(b);
      end

      // Write address
      aw_ready = !rng.chance(aw_stall);
      if (aw_valid && aw_ready) begin
        rtm_dma_burst b = new;
        int aw_ch = int'(aw_id[3:0]);
        aw_fires++;
        if (aw_id[4] != run_ctx)
          fail($sformatf(
               "AW id %0d carries context %0d, the pass runs context %0d", aw_id, aw_id[4], run_ctx
               ));
        check_shape("AW", aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
                    attr[11:8], attr[14:12]);
        row_end = 0;
        tail = BEAT_BYTES;
        if (aw_ch < FIRST_WR || aw_ch >= NUM_CH) fail($sformatf("AW with read id %0d", aw_ch));
        else begin
          void'(follow(aw_ch, aw_addr, aw_len, "AW", row_end, tail));
          write_open[aw_ch-FIRST_WR]++;
        end
        b.id = aw_ch;
        b.ctx = aw_id[4];
        b.addr = aw_addr;
        b.len = aw_len;
        b.beat = 0;
        b.err_beat = -1;
        b.err_resp = 0;
        b.stray = 0;
        b.row_end = row_end;
        b.tail_bytes = tail;
        b.held = 0;
        if (aw_ch < NUM_CH && later_errors[aw_ch] && !later_hit[aw_ch]) begin
          b.err_resp = 2'd3;
          b.held = 1;
          later_hit[aw_ch] = 1;
        end
        if (inject_wr_id == aw_ch && !inject_wr_hit && bursts_seen[aw_ch] >= inject_wr_nth &&
            (!inject_wr_row_end || row_end)) begin
          b.err_beat = 0;
          b.err_resp = inject_wr_resp;
          inject_wr_hit = 1;
        end
        if (aw_ch < NUM_CH) bursts_seen[aw_ch]++;
        aw_q.push_back(b);
        if (aw_ch >= FIRST_WR && aw_ch < NUM_CH && stray_b_on_aw[aw_ch] &&
            write_open[aw_ch-FIRST_WR] == 1) begin
          rtm_dma_burst sb = new;
          sb.id = aw_ch;
          sb.ctx = aw_id[4];
          b.ctx = aw_id[4];
          sb.due = now;
          sb.err_beat = -1;
          sb.err_resp = 0;
          sb.stray = 1;
          sb.held = 0;
          if (b_cur != null || b_next != null)
            fail($sformatf("stray B for AW id %0d not placed, a response is already held", aw_ch));
          else begin
            b_next = sb;
            stray_b_placed++;
          end
        end
      end

      // Write data, accepted only behind an address
      w_ready = (aw_q.size() != 0) && !rng.chance(w_stall);
      if (w_valid && w_ready) begin
        rtm_dma_burst b = aw_q[0];
        bit [31:0] beat_addr = (b.addr >> 5) + w_beat;
        bit [31:0] want = (w_beat == b.len && b.row_end) ? tail_strobe(b.tail_bytes) : '1;
        beat_t merged = read_image(beat_addr);
        w_fires++;
        if (first_w < 0) first_w = now;
        last_w = now;
        if (w_strb != want && !(allow_zero_strobe && w_strb == 0))
          fail($sformatf("W id %0d beat %0d strobe %h, expected %h", b.id, w_beat, w_strb, want));
        if (w_last != (w_beat == b.len))
          fail($sformatf("W id %0d beat %0d of len %0d has last=%0d", b.id, w_beat, b.len, w_last));
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (w_strb[i]) begin
            written[{beat_addr[26:0], 5'd0}+i] = w_data[i*8+:8];
            merged[i*8+:8] = w_data[i*8+:8];
          end
        end
        data[beat_addr] = merged;
        w_bytes += popcount32(w_strb);
        if (w_beat == b.len) begin
          w_beat = 0;
          b.due  = now + latency();
          b_q.push_back(b);
          void'(aw_q.pop_front());
        end else begin
          w_beat++;
        end
      end else if (w_valid && aw_q.size() == 0 && !allow_zero_strobe) begin
        // W ahead of AW is legal AXI, but this manager promises not to do it
        fail("W valid with no accepted AW");
      end

      // Read data, interleaved across IDs
      if (r_cur == null && !rng.chance(r_stall)) begin
        r_offers++;
        index = pick(read_q, err_fired_cycle < 0);
        if (index >= 0) r_cur = read_q[index];
      end
      r_valid = (r_cur != null);
      if (r_cur != null) begin
        r_id   = {r_cur.ctx, r_cur.id[3:0]};
        r_last = (r_cur.beat == r_cur.len);
        r_resp = (r_cur.beat == r_cur.err_beat) ? r_cur.err_resp : 2'd0;
        r_data = r_cur.stray ? rng.beat() : read_image((r_cur.addr >> 5) + r_cur.beat);
        if (r_ready) begin
          if (r_resp != 0 && err_fired_cycle < 0) begin
            err_fired_cycle = now;
            r_beats_at_error = r_beats_id;
            first_err_id = r_cur.id;
            first_err_addr = r_cur.addr;
            first_err_resp = r_resp;
          end
          if (r_cur.stray) begin
            stray_fired++;
            stray_now = 1;
            stray_ctx[r_cur.ctx] = 1;
            foreach (read_q[i]) begin
              if (!read_q[i].stray && read_q[i].id == r_cur.id) begin
                stray_on_open++;
                break;
              end
            end
          end else begin
            r_beats++;
            if (r_cur.id < NUM_CH) begin
              if (first_r_id[r_cur.id] < 0) first_r_id[r_cur.id] = now;
              r_beats_id[r_cur.id]++;
            end
            if (first_r < 0) begin
              first_r = now;
              r_offers_first = r_offers;
            end
            last_r = now;
            r_offers_last = r_offers;
          end
          if (r_cur.beat == r_cur.len) begin
            foreach (read_q[i]) begin
              if (read_q[i] == r_cur) begin
                read_q.delete(i);
                break;
              end
            end
          end else begin
            r_cur.beat++;
          end
          r_cur = null;
        end
      end

      // Write responses, out of order across IDs
      if (b_next != null) begin
        b_cur  = b_next;
        b_next = null;
      end else if (b_cur == null && !rng.chance(b_stall)) begin
        index = pick(b_q, err_fired_cycle < 0);
        if (index >= 0) b_cur = b_q[index];
      end
      b_valid = (b_cur != null);
      if (b_cur != null) begin
        b_id   = {b_cur.ctx, b_cur.id[3:0]};
        b_resp = b_cur.err_resp;
        if (b_ready) begin
          if (b_resp != 0 && err_fired_cycle < 0) begin
            err_fired_cycle = now;
            r_beats_at_error = r_beats_id;
            first_err_id = b_cur.id;
            first_err_addr = b_cur.addr;
            first_err_resp = b_resp;
          end
          if (b_cur.stray) begin
            stray_fired++;
            stray_now = 1;
            stray_ctx[b_cur.ctx] = 1;
            if (b_cur.id >= FIRST_WR && b_cur.id < NUM_CH && write_open[b_cur.id-FIRST_WR] != 0)
              stray_on_open++;
          end else if (b_cur.id >= FIRST_WR && b_cur.id < NUM_CH) begin
            int w = b_cur.id - FIRST_WR;
            write_open[w]--;
            if (write_open[w] == 0 && desc[b_cur.id] != null &&
                cursor_row[b_cur.id] >= desc[b_cur.id].rows)
              write_done_cycle[w] = now;
          end
          foreach (b_q[i]) begin
            if (b_q[i] == b_cur) begin
              b_q.delete(i);
              break;
            end
          end
          b_cur = null;
        end
      end
      if (stray_now) stray_cycles++;
      for (int k = 0; k < 2; k++) if (stray_ctx[k]) stray_cycles_ctx[k]++;
    endfunction

    // Written bytes against the producers' record
    function void check_writes(bit complete);
      int bad = 0;
      foreach (written[a]) begin
        if (!expected.exists(a)) begin
          if (bad++ < 5) fail($sformatf("byte %h written outside every row", a));
        end else if (expected[a] != written[a]) begin
          if (bad++ < 5)
            fail($sformatf("byte %h written %h, expected %h", a, written[a], expected[a]));
        end
      end
      if (complete) begin
        foreach (expected[a]) begin
          if (!written.exists(a)) begin
            if (bad++ < 5) fail($sformatf("byte %h never written", a));
          end
        end
      end
    endfunction
  endclass

  // One scratchpad read between its handshake and its response
  class rtm_dma_spad_read;
    int channel;
    longint accepted;
    longint due;
    beat_t data;
  endclass

  // Scratchpad with random ready per channel. Reads return in order, from SPAD_RD_LAT cycles
  // after the handshake up to extra_latency cycles later, with at most SPAD_RD_OUT in flight.
  class rtm_dma_spad;
    int ready_percent = 100;
    int extra_latency = 0;
    rtm_dma_rng rng;
    longint now;

    // Storage, whole beats by beat address
    beat_t data[int];
    beat_t written[int];
    beat_t expected[int];

    // Transfers and request cursors
    rtm_dma_desc desc[NUM_CH];
    int cursor_row[NUM_CH];
    int cursor_beat[NUM_CH];
    longint write_done_cycle[NUM_WR];
    rtm_dma_spad_read reads[$];
    longint last_due[NUM_RD];

    // Statistics
    longint fires[NUM_CH];
    longint first_fire[NUM_CH];
    longint last_fire[NUM_CH];
    longint responses[NUM_RD];

    // Manager outputs, copied in before each step
    bit [NUM_RD-1:0] rd_valid;
    bit [13:0] rd_addr[NUM_RD];
    bit [NUM_WR-1:0] wr_valid;
    bit [13:0] wr_addr[NUM_WR];
    beat_t wr_data[NUM_WR];

    // Scratchpad outputs, driven after each step
    bit [NUM_RD-1:0] rd_ready;
    bit [NUM_RD-1:0] rd_resp;
    beat_t rd_data[NUM_RD];
    bit [NUM_WR-1:0] wr_ready;

    function new(bit [63:0] seed);
      rng = new(seed);
      data.delete();
      reset();
    endfunction

    // Drop requests in flight and transfers, keep the contents
    function void reset();
      reads.delete();
      written.delete();
      expected.delete();
      for (int c = 0; c < NUM_CH; c++) begin
        desc[c] = null;
        fires[c] = 0;
        first_fire[c] = -1;
        last_fire[c] = -1;
      end
      for (int c = 0; c < NUM_RD; c++) begin
        responses[c] = 0;
        last_due[c]  = -1;
      end
      for (int w = 0; w < NUM_WR; w++) write_done_cycle[w] = -1;
      rd_ready = '0;
      rd_resp  = '0;
      wr_ready = '0;
      for (int c = 0; c < NUM_RD; c++) rd_data[c] = '0;
    endfunction

    function beat_t read_image(int beat_addr);
      if (data.exists(beat_addr)) return data[beat_addr];
      return init_beat(32'(beat_addr) ^ 32'h5350_0000);
    endfunction

    function void start(rtm_dma_desc d);
      desc[d.channel] = d;
      cursor_row[d.channel] = 0;
      cursor_beat[d.channel] = 0;
      if (d.channel >= FIRST_WR) write_done_cycle[d.channel-FIRST_WR] = -1;
    endfunction

    // Reads accepted before the given cycle and not yet answered
    function int in_flight_before(longint cycle);
      int n = 0;
      foreach (reads[i]) if (reads[i].accepted < cycle) n++;
      return n;
    endfunction

    // Check a request address against the testbench's walk, return 1 on the last beat
    function bit follow(int channel, bit [13:0] addr, string kind);
      rtm_dma_desc d = desc[channel];
      bit [31:0] want;
      if (d == null || cursor_row[channel] >= d.rows) begin
        fail($sformatf("scratchpad %s ch%0d addr %h with no transfer left", kind, channel, addr));
        return 0;
      end
      want = d.beat_addr(cursor_row[channel], cursor_beat[channel]) >> 5;
      if (32'(addr) != want)
        fail($sformatf(
             "scratchpad %s ch%0d addr %h, expected %h (row %0d beat %0d)",
             kind,
             channel,
             addr,
             want,
             cursor_row[channel],
             cursor_beat[channel]
             ));
      fires[channel]++;
      if (first_fire[channel] < 0) first_fire[channel] = now;
      last_fire[channel] = now;
      cursor_beat[channel]++;
      if (cursor_beat[channel] == d.beats_per_row()) begin
        cursor_beat[channel] = 0;
        cursor_row[channel]++;
      end
      return cursor_row[channel] == d.rows;
    endfunction

    // One clock: writes, then responses due, then new read requests
    function void step();
      for (int w = 0; w < NUM_WR; w++) begin
        wr_ready[w] = rng.chance(ready_percent);
        if (wr_valid[w] && wr_ready[w]) begin
          int a = int'(wr_addr[w]);
          if (follow(FIRST_WR + w, wr_addr[w], "write")) write_done_cycle[w] = now;
          data[a] = wr_data[w];
          written[a] = wr_data[w];
        end
      end

      rd_resp = '0;
      for (int c = 0; c < NUM_RD; c++) rd_data[c] = rng.beat();
      for (int i = 0; i < reads.size();) begin
        if (reads[i].due == now) begin
          rd_resp[reads[i].channel] = 1;
          rd_data[reads[i].channel] = reads[i].data;
          responses[reads[i].channel]++;
          reads.delete(i);
        end else begin
          i++;
        end
      end

      for (int c = 0; c < NUM_RD; c++) begin
        int waiting = 0;
        foreach (reads[i]) if (reads[i].channel == c) waiting++;
        rd_ready[c] = rng.chance(ready_percent) && waiting < SPAD_RD_OUT;
        if (rd_valid[c] && rd_ready[c]) begin
          rtm_dma_spad_read r = new;
          void'(follow(c, rd_addr[c], "read"));
          r.channel = c;
          r.accepted = now;
          r.due = now + SPAD_RD_LAT;
          if (extra_latency > 0) r.due += rng.range(0, extra_latency);
          if (r.due <= last_due[c]) r.due = last_due[c] + 1;
          last_due[c] = r.due;
          r.data = read_image(int'(rd_addr[c]));
          reads.push_back(r);
        end
      end
    endfunction

    // Written beats against the producers' record
    function void check_writes(bit complete);
      int bad = 0;
      foreach (written[a]) begin
        if (!expected.exists(a)) begin
          if (bad++ < 5) fail($sformatf("scratchpad beat %h written outside every row", a));
        end else if (expected[a] != written[a]) begin
          if (bad++ < 5)
            fail($sformatf("scratchpad beat %h written %h, expected %h", a, written[a], expected[a]
                 ));
        end
      end
      if (complete) begin
        foreach (expected[a]) begin
          if (!written.exists(a)) begin
            if (bad++ < 5) fail($sformatf("scratchpad beat %h never written", a));
          end
        end
      end
    endfunction
  endclass

  // Random consumer of one read stream, checks every beat
  class rtm_dma_consumer;
    int channel;
    int ready_percent = 70;
    rtm_dma_rng rng;
    rtm_dma_mem mem;
    rtm_dma_spad spad;
    rtm_dma_desc desc;
    int row;
    int beat;
    bit active;
    bit done;
    bit ready;
    bit hold;
    longint beats;
    longint first_cycle;
    longint eof_cycle;

    function new(int channel_index, rtm_dma_mem memory, bit [63:0] seed);
      channel = channel_index;
      mem = memory;
      rng = new(seed);
      reset();
    endfunction

    function void reset();
      desc = null;
      active = 0;
      done = 0;
      ready = 0;
      hold = 0;
      beats = 0;
      first_cycle = -1;
      eof_cycle = -1;
    endfunction

    function void start(rtm_dma_desc d);
      desc = d;
      row = 0;
      beat = 0;
      active = 1;
      done = 0;
      beats = 0;
      first_cycle = -1;
      eof_cycle = -1;
    endfunction

    function void step(bit valid, beat_t data, bit eol, bit eof, longint now);
      beat_t want;
      bit want_eol;
      bit want_eof;
      ready = !hold && rng.chance(ready_percent);
      if (!(valid && ready)) return;
      if (!active || done) begin
        fail($sformatf("read stream %0d delivered a beat with no transfer", channel));
        return;
      end
      if (desc.target) want = spad.read_image(int'(desc.beat_addr(row, beat) >> 5));
      else want = mem.read_image(desc.beat_addr(row, beat) >> 5);
      want_eol = (beat == desc.beats_per_row() - 1);
      want_eof = want_eol && (row == desc.rows - 1);
      if (want_eol) want &= strobe_mask(tail_strobe(desc.tail_bytes()));
      if (data != want)
        fail($sformatf(
             "read stream %0d row %0d beat %0d data mismatch (%s)", channel, row, beat, desc.image()
             ));
      if (eol != want_eol || eof != want_eof)
        fail($sformatf(
             "read stream %0d row %0d beat %0d eol/eof %0d%0d, expected %0d%0d",
             channel,
             row,
             beat,
             eol,
             eof,
             want_eol,
             want_eof
             ));
      if (beats == 0) first_cycle = now;
      beats++;
      if (want_eol) begin
        beat = 0;
        row++;
      end else begin
        beat++;
      end
      if (want_eof) begin
        done = 1;
        eof_cycle = now;
      end
    endfunction
  endclass

  // Random producer of one write stream, records the bytes it expects in memory
  class rtm_dma_producer;
    int channel;
    int valid_percent = 70;
    rtm_dma_rng rng;
    rtm_dma_mem mem;
    rtm_dma_spad spad;
    rtm_dma_desc desc;
    int row;
    int beat;
    bit active;
    bit done;
    bit held;
    beat_t beat_data;
    bit valid;
    beat_t data;
    bit eol;
    bit eof;

    function new(int channel_index, rtm_dma_mem memory, bit [63:0] seed);
      channel = channel_index;
      mem = memory;
      rng = new(seed);
      reset();
    endfunction

    function void reset();
      desc = null;
      active = 0;
      done = 0;
      held = 0;
      valid = 0;
      data = '0;
      eol = 0;
      eof = 0;
    endfunction

    function void start(rtm_dma_desc d);
      desc = d;
      row = 0;
      beat = 0;
      active = 1;
      done = 0;
      held = 0;
    endfunction

    function void step(bit ready);
      bit last_of_row;
      if (active && !done && !held && rng.chance(valid_percent)) begin
        held = 1;
        beat_data = rng.beat();
        if (beat == desc.beats_per_row() - 1)
          beat_data &= strobe_mask(tail_strobe(desc.tail_bytes()));
      end
      last_of_row = active && (beat == desc.beats_per_row() - 1);
      valid = held;
      data = held ? beat_data : '0;
      eol = held && last_of_row;
      eof = held && last_of_row && (row == desc.rows - 1);
      if (held && ready) begin
        bit [31:0] addr = desc.beat_addr(row, beat);
        int bytes = last_of_row ? desc.tail_bytes() : BEAT_BYTES;
        if (desc.target) spad.expected[int'(addr>>5)] = beat_data;
        else for (int i = 0; i < bytes; i++) mem.expected[addr+i] = beat_data[i*8+:8];
        held = 0;
        if (last_of_row) begin
          beat = 0;
          row++;
          if (row == desc.rows) done = 1;
        end else begin
          beat++;
        end
      end
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
