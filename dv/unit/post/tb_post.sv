// Output stage testbench, propagation and post-processing together

module tb_post #(
    parameter int POST_EN = 1,
    parameter int LINE_W  = 960
);

  import "DPI-C" function int unsigned post_model_prop(
    int unsigned up,
    int unsigned du
  );
  import "DPI-C" function byte unsigned post_model_conf(
    int unsigned du,
    longint unsigned g,
    int unsigned gain
  );
  import "DPI-C" function void post_model_median_size(
    int width,
    int height
  );
  import "DPI-C" function void post_model_median_put(
    int index,
    int unsigned word
  );
  import "DPI-C" function void post_model_median_run(
    int width,
    int height
  );
  import "DPI-C" function int unsigned post_model_median_get(int index);

  localparam int BEAT_W = 256;
  localparam int PCFG_W = 205;
  localparam int NCH = 4;

  localparam bit [2:0] KIND_PYR = 3'd0;
  localparam bit [2:0] KIND_SOLVE0 = 3'd1;
  localparam bit [2:0] KIND_SOLVE = 3'd2;
  localparam bit [2:0] KIND_FINAL = 3'd3;
  localparam bit [2:0] KIND_PROP = 3'd4;
  localparam bit [2:0] KIND_ZERO = 3'd5;
  localparam bit [2:0] KIND_GRAD = 3'd6;
  localparam bit [2:0] KIND_UNUSED = 3'd7;

  // Columns of a stripe's read window either side of its core
  localparam int HALO = 8;

  typedef bit [BEAT_W+1:0] beat_t;  // eof, eol, data

  bit                      clk;
  bit                      rst_n = 1'b0;
  bit                      clear = 1'b0;
  bit                      pass_start = 1'b0;
  bit     [    PCFG_W-1:0] pcfg = '0;

  logic                    rec_valid = 1'b0;
  logic                    rec_ready;
  logic   [          95:0] rec_data = '0;
  logic                    rec_eol = 1'b0;
  logic                    rec_eof = 1'b0;
  logic                    up_valid = 1'b0;
  logic                    up_ready;
  logic   [          31:0] up_data = '0;
  logic                    up_eol = 1'b0;
  logic                    up_eof = 1'b0;
  logic                    prec_valid;
  logic                    prec_ready;
  logic   [         127:0] prec_data;
  logic                    prec_eol;
  logic                    prec_eof;
  logic   [       NCH-1:0] lvl_valid;
  logic   [       NCH-1:0] lvl_ready;
  logic   [NCH*BEAT_W-1:0] lvl_data;
  logic   [       NCH-1:0] lvl_eol;
  logic   [       NCH-1:0] lvl_eof;
  // One variable per level driver, so no two processes write one vector
  logic                    lvl_v               [NCH];
  logic   [    BEAT_W-1:0] lvl_d               [NCH];
  logic                    lvl_l               [NCH];
  logic                    lvl_f               [NCH];
  logic   [       NCH-1:0] wr_valid;
  logic   [       NCH-1:0] wr_ready = '0;
  logic   [NCH*BEAT_W-1:0] wr_data;
  logic   [       NCH-1:0] wr_eol;
  logic   [       NCH-1:0] wr_eof;

  // Stimulus and expected beats of the current case
  bit     [          95:0] rec_q               [  $];
  bit     [          31:0] up_q                [  $];
  beat_t                   lvl_q               [NCH]    [$];
  beat_t                   exp_q               [NCH]    [$];
  int                      stall_pct = 0;
  int                      gap_pct = 0;
  int                      width = 0;
  int                      height = 0;
  bit                      checking = 1'b0;
  int                      tb_errors;
  int                      mon_errors          [NCH];
  int                      passed = 0;
  int                      failed = 0;
  longint                  cycle;
  int                      rec_stalls;
  bit                      count_stalls = 1'b0;
  string                   wanted              [  $];
  bit                      seen                [string];

  // Read the case names of +CASES=a,b, none to run every case
  function automatic void parse_cases();
    string list;
    string name;
    if (!$value$plusargs("CASES=%s", list)) return;
    name = "";
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (name.len() != 0) wanted.push_back(name);
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    if (name.len() != 0) wanted.push_back(name);
  endfunction

  // Tell whether a case runs and remember the names that matched
  function automatic bit case_selected(string name);
    if (wanted.size() == 0) return 1'b1;
    foreach (wanted[i]) begin
      if (wanted[i] == name) begin
        seen[name] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always #1 clk = ~clk;

  for (genvar ch = 0; ch < NCH; ch++) begin : g_lvl
    assign lvl_valid[ch] = lvl_v[ch];
    assign lvl_data[ch*BEAT_W+:BEAT_W] = lvl_d[ch];
    assign lvl_eol[ch] = lvl_l[ch];
    assign lvl_eof[ch] = lvl_f[ch];
  end

  rtm_prop u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .pass_start (pass_start),
      .pcfg       (pcfg),
      .s_rec_valid(rec_valid),
      .s_rec_ready(rec_ready),
      .s_rec_data (rec_data),
      .s_rec_eol  (rec_eol),
      .s_rec_eof  (rec_eof),
      .s_up_valid (up_valid),
      .s_up_ready (up_ready),
      .s_up_data  (up_data),
      .s_up_eol   (up_eol),
      .s_up_eof   (up_eof),
      .m_rec_valid(prec_valid),
      .m_rec_ready(prec_ready),
      .m_rec_data (prec_data),
      .m_rec_eol  (prec_eol),
      .m_rec_eof  (prec_eof)
  );

  rtm_post #(
      .LINE_W (LINE_W),
      .POST_EN(POST_EN)
  ) u_post (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .pass_start (pass_start),
      .pcfg       (pcfg),
      .s_rec_valid(prec_valid),
      .s_rec_ready(prec_ready),
      .s_rec_data (prec_data),
      .s_rec_eol  (prec_eol),
      .s_rec_eof  (prec_eof),
      .s_lvl_valid(lvl_valid),
      .s_lvl_ready(lvl_ready),
      .s_lvl_data (lvl_data),
      .s_lvl_eol  (lvl_eol),
      .s_lvl_eof  (lvl_eof),
      .m_wr_valid (wr_valid),
      .m_wr_ready (wr_ready),
      .m_wr_data  (wr_data),
      .m_wr_eol   (wr_eol),
      .m_wr_eof   (wr_eof)
  );

  // Count cycles and input stalls. Inputs change on the falling edge and
  // handshakes are sampled shortly after it, once the logic has settled.
  always @(negedge clk) begin
    #0.2;
    cycle <= rst_n ? cycle + 1 : 0;
    if (!count_stalls) begin
      rec_stalls <= 0;
    end else if ((rec_valid || up_valid) && !(rec_ready || up_ready)) begin
      rec_stalls <= rec_stalls + 1;
    end
  end

  // Sum of the errors seen so far
  function automatic int errors();
    int total;
    total = tb_errors;
    for (int ch = 0; ch < NCH; ch++) total += mon_errors[ch];
    return total;
  endfunction

  // Check every write beat against the expected queue
  for (genvar ch = 0; ch < NCH; ch++) begin : g_mon
    always @(negedge clk) begin
      wr_ready[ch] <= ($urandom_range(99) >= stall_pct);
      #0.2;
      if (!rst_n) begin
        mon_errors[ch] <= 0;
      end else if (wr_valid[ch] && wr_ready[ch]) begin
        beat_t got;
        got = {wr_eof[ch], wr_eol[ch], wr_data[ch*BEAT_W+:BEAT_W]};
        if (!checking) begin
          // Beats after a clear are discarded
        end else if (exp_q[ch].size() == 0) begin
          mon_errors[ch] <= mon_errors[ch] + 1;
          $display("ERROR: WR%0d unexpected beat %h", ch, got);
        end else begin
          beat_t want;
          want = exp_q[ch].pop_front();
          if (got !== want) begin
            mon_errors[ch] <= mon_errors[ch] + 1;
            $display("ERROR: WR%0d beat mismatch, %0d left\n  got  %h\n  want %h", ch,
                     exp_q[ch].size(), got, want);
          end
        end
      end
    end
  end

  // Wait for the transfer of the item on offer
  task automatic wait_ready(ref logic ready);
    #0.1;
    while (!ready) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
  endtask

  // Idle for a random number of cycles
  task automatic random_gap(ref logic valid);
    while ($urandom_range(
        99
    ) < gap_pct) begin
      valid = 1'b0;
      @(negedge clk);
    end
  endtask

  // Send records, one per pixel
  task automatic drive_rec();
    int index;
    index = 0;
    while (rec_q.size() > 0) begin
      bit [95:0] word;
      word = rec_q.pop_front();
      random_gap(rec_valid);
      rec_valid = 1'b1;
      rec_data  = word;
      rec_eol   = (index % width) == width - 1;
      rec_eof   = index == width * height - 1;
      wait_ready(rec_ready);
      index++;
    end
    rec_valid = 1'b0;
  endtask

  // Send upsampled flow, one per pixel
  task automatic drive_up();
    int index;
    index = 0;
    while (up_q.size() > 0) begin
      bit [31:0] word;
      word = up_q.pop_front();
      random_gap(up_valid);
      up_valid = 1'b1;
      up_data  = word;
      up_eol   = (index % width) == width - 1;
      up_eof   = index == width * height - 1;
      wait_ready(up_ready);
      index++;
    end
    up_valid = 1'b0;
  endtask

  // Send the beats of one pyramid level
  task automatic drive_lvl(bit [1:0] ch);
    while (lvl_q[ch].size() > 0) begin
      beat_t beat;
      beat = lvl_q[ch].pop_front();
      while ($urandom_range(
          99
      ) < gap_pct) begin
        lvl_v[ch] = 1'b0;
        @(negedge clk);
      end
      lvl_v[ch] = 1'b1;
      lvl_d[ch] = beat[BEAT_W-1:0];
      lvl_l[ch] = beat[BEAT_W];
      lvl_f[ch] = beat[BEAT_W+1];
      #0.1;
      while (!lvl_ready[ch]) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
    end
    lvl_v[ch] = 1'b0;
  endtask

  // Pack a plane of pixels into expected beats, rows start a new beat
  task automatic expect_plane(bit [1:0] ch, int pix_w, ref bit [63:0] pix[$]);
    int per_beat;
    per_beat = BEAT_W / pix_w;
    for (int y = 0; y < height; y++) begin
      for (int x0 = 0; x0 < width; x0 += per_beat) begin
        beat_t beat;
        beat = '0;
        for (int lane = 0; lane < per_beat && x0 + lane < width; lane++) begin
          bit [63:0] value;
          value = pix[y*width+x0+lane];
          for (int b = 0; b < pix_w; b++) beat[lane*pix_w+b] = value[b];
        end
        beat[BEAT_W]   = (x0 + per_beat >= width);
        beat[BEAT_W+1] = (x0 + per_beat >= width) && (y == height - 1);
        exp_q[ch].push_back(beat);
      end
    end
  endtask

  // Random 16-bit component, full range or small
  function automatic bit [15:0] rand_comp(int small_pct, int small_range);
    if ($urandom_range(99) < small_pct) begin
      return 16'($signed($urandom_range(2 * small_range)) - small_range);
    end
    return 16'($urandom);
  endfunction

  // Drive one pass and check every write beat
  task automatic run_case(string name, bit [2:0] kind, bit level_one, int w, int h, int gaps,
                          int stalls, int small_pct, int small_range, int gain, bit measure = 1'b0,
                          bit striped = 1'b0);
    bit [63:0] g_plane[$];
    bit [63:0] du_plane[$];
    bit [63:0] f_plane[$];
    bit [63:0] med_plane[$];
    bit [63:0] conf_plane[$];
    int errors_before;
    longint limit;
    bit timeout;
    bit uses_rec;
    bit uses_up;
    bit flow_kind;
    string note;

    if (!case_selected(name)) return;
    note = striped ? ", striped" : "";
    width = w;
    height = h;
    gap_pct = gaps;
    stall_pct = stalls;
    errors_before = errors();
    flow_kind = (kind == KIND_FINAL) || (kind == KIND_PROP) || (kind == KIND_ZERO);
    uses_rec = (kind == KIND_SOLVE0) || (kind == KIND_SOLVE) || (kind == KIND_FINAL) ||
               (kind == KIND_PROP) || (kind == KIND_GRAD);
    uses_up = flow_kind;
    $display("case %s: kind %0d level_one %0d size %0dx%0d gaps %0d%% stalls %0d%%%s", name, kind,
             level_one, w, h, gaps, stalls, note);

    // Stimulus and model values
    if (flow_kind && level_one && POST_EN != 0) post_model_median_size(w, h);
    for (int i = 0; i < w * h; i++) begin
      bit [31:0] du;
      bit [31:0] up;
      bit [63:0] g;
      bit [31:0] f;
      du = {rand_comp(small_pct, small_range), rand_comp(small_pct, small_range)};
      g = {
        16'($urandom),
        rand_comp(small_pct, 4 * small_range),
        rand_comp(small_pct, 2 * small_range),
        rand_comp(small_pct, 2 * small_range)
      };
      up = {rand_comp(small_pct, 8 * small_range), rand_comp(small_pct, 8 * small_range)};
      if (kind == KIND_ZERO) begin
        du = '0;
        g  = '0;
      end
      if (kind == KIND_GRAD) du = '0;
      if (uses_rec) rec_q.push_back({g, du});
      if (uses_up) up_q.push_back(up);
      f = flow_kind ? post_model_prop(up, du) : du;
      g_plane.push_back(g);
      du_plane.push_back({32'd0, du});
      f_plane.push_back({32'd0, f});
      if (flow_kind && level_one && POST_EN != 0) begin
        post_model_median_put(i, f);
        conf_plane.push_back((kind == KIND_ZERO) ? 64'd0 : 64'(post_model_conf(du, g, gain)));
      end
    end
    if (flow_kind && level_one && POST_EN != 0) begin
      post_model_median_run(w, h);
      for (int i = 0; i < w * h; i++) med_plane.push_back({32'd0, post_model_median_get(i)});
    end

    // Expected writes by pass kind
    case (kind)
      KIND_SOLVE0: begin
        expect_plane(0, 64, g_plane);
        expect_plane(1, 32, du_plane);
      end
      KIND_SOLVE: expect_plane(1, 32, du_plane);
      KIND_GRAD: expect_plane(0, 64, g_plane);
      KIND_FINAL, KIND_PROP, KIND_ZERO: begin
        if (!level_one) expect_plane(1, 32, f_plane);
        else if (POST_EN != 0) begin
          expect_plane(2, 32, med_plane);
          expect_plane(3, 8, conf_plane);
        end else expect_plane(2, 32, f_plane);
      end
      default: ;
    endcase

    // Program the pass
    pcfg = '0;
    pcfg[2:0] = kind;
    pcfg[5:3] = level_one ? 3'd1 : 3'd2;
    pcfg[17:6] = 12'(w);
    pcfg[29:18] = 12'(h);
    pcfg[32:30] = 3'd4;
    pcfg[35] = level_one;
    pcfg[142:127] = 16'(gain);

    // Widen the pass by a halo each side and keep w core columns
    if (striped) begin
      pcfg[17:6] = 12'(w + 2 * HALO);
      pcfg[143] = 1'b1;
      pcfg[155:144] = 12'(w);
      pcfg[167:156] = 12'(w);
      pcfg[179:168] = 12'(HALO);
      pcfg[191:180] = 12'(HALO + w - 1);
    end
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    checking = 1'b1;
    count_stalls = measure;

    // Run until every expected beat arrived or the watchdog fires
    limit = cycle + 64 * longint'(w * h) + 64 * w + 4000;
    timeout = 1'b0;
    fork
      drive_rec();
      drive_up();
    join_none
    while (!timeout && (rec_q.size() + up_q.size() + exp_q[0].size() + exp_q[1].size() +
                        exp_q[2].size() + exp_q[3].size()) != 0) begin
      @(negedge clk);
      if (cycle > limit) timeout = 1'b1;
    end
    disable fork;
    rec_valid = 1'b0;
    up_valid  = 1'b0;
    for (int ch = 0; ch < NCH; ch++) lvl_v[ch] = 1'b0;
    repeat (40) @(negedge clk);
    count_stalls = 1'b0;
    finish_case(name, timeout, errors_before);
    if (measure) begin
      $display("case %s: %0d input stall cycles at full rate", name, rec_stalls);
    end
  endtask

  // Close a case and recover the unit with a clear on failure
  task automatic finish_case(string name, bit timeout, int errors_before);
    bit bad;
    bad = timeout || (errors() != errors_before);
    for (int ch = 0; ch < NCH; ch++) begin
      if (exp_q[ch].size() != 0) begin
        $display("ERROR: case %s WR%0d missing %0d beats", name, ch, exp_q[ch].size());
        bad = 1'b1;
      end
    end
    if (timeout) $display("ERROR: case %s watchdog expired", name);
    if (bad) begin
      failed++;
      $display("case %s: FAIL", name);
      do_clear();
    end else begin
      passed++;
      $display("case %s: pass", name);
    end
  endtask

  // Clear the units and drop leftovers
  task automatic do_clear();
    @(negedge clk);
    rec_valid = 1'b0;
    up_valid  = 1'b0;
    for (int ch = 0; ch < NCH; ch++) lvl_v[ch] = 1'b0;
    checking = 1'b0;
    clear    = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    rec_q.delete();
    up_q.delete();
    for (int ch = 0; ch < NCH; ch++) begin
      exp_q[ch].delete();
      lvl_q[ch].delete();
    end
  endtask

  // Reset the units in mid-traffic and drop leftovers
  task automatic do_reset();
    @(negedge clk);
    rec_valid = 1'b0;
    up_valid  = 1'b0;
    for (int ch = 0; ch < NCH; ch++) lvl_v[ch] = 1'b0;
    checking = 1'b0;
    rst_n    = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    rec_q.delete();
    up_q.delete();
    for (int ch = 0; ch < NCH; ch++) begin
      exp_q[ch].delete();
      lvl_q[ch].delete();
    end
  endtask

  // Forward pyramid levels unchanged
  task automatic run_pyr(string name, int w0, int h0, int levels, int gaps, int stalls);
    int errors_before;
    longint limit;
    bit timeout;
    if (!case_selected(name)) return;
    errors_before = errors();
    gap_pct = gaps;
    stall_pct = stalls;
    $display("case %s: PYR level 0 %0dx%0d levels %0d", name, w0, h0, levels);
    for (int l = 1; l <= levels; l++) begin
      int lw;
      int lh;
      int beats;
      lw = (w0 + (1 << l) - 1) >> l;
      lh = (h0 + (1 << l) - 1) >> l;
      beats = (lw + 15) / 16;
      for (int y = 0; y < lh; y++) begin
        for (int b = 0; b < beats; b++) begin
          beat_t beat;
          for (int k = 0; k < BEAT_W / 32; k++) beat[k*32+:32] = $urandom;
          beat[BEAT_W]   = (b == beats - 1);
          beat[BEAT_W+1] = (b == beats - 1) && (y == lh - 1);
          lvl_q[l-1].push_back(beat);
          exp_q[l-1].push_back(beat);
        end
      end
    end
    pcfg = '0;
    pcfg[2:0] = KIND_PYR;
    pcfg[17:6] = 12'(w0);
    pcfg[29:18] = 12'(h0);
    pcfg[32:30] = 3'(levels);
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    checking = 1'b1;
    limit = cycle + 64 * longint'(w0 * h0 / 16) + 4000;
    timeout = 1'b0;
    fork
      drive_lvl(0);
      drive_lvl(1);
      drive_lvl(2);
      drive_lvl(3);
    join_none
    while (!timeout && (exp_q[0].size() + exp_q[1].size() + exp_q[2].size() +
                        exp_q[3].size()) != 0) begin
      @(negedge clk);
      if (cycle > limit) timeout = 1'b1;
    end
    disable fork;
    rec_valid = 1'b0;
    up_valid  = 1'b0;
    for (int ch = 0; ch < NCH; ch++) lvl_v[ch] = 1'b0;
    repeat (40) @(negedge clk);
    finish_case(name, timeout, errors_before);
  endtask

  // Abandon a pass halfway, clear, and expect a clean next pass
  task automatic run_clear_midway(int w, int h, bit use_reset = 1'b0);
    if (!case_selected(use_reset ? "reset_midway" : "clear_midway")) return;
    $display("case %s_midway: FINAL level_one size %0dx%0d cut halfway",
             use_reset ? "reset" : "clear", w, h);
    pcfg = '0;
    pcfg[2:0] = KIND_FINAL;
    pcfg[17:6] = 12'(w);
    pcfg[29:18] = 12'(h);
    pcfg[35] = 1'b1;
    pcfg[142:127] = 16'd2048;
    width = w;
    height = h;
    gap_pct = 0;
    stall_pct = 30;
    for (int i = 0; i < w * h / 2; i++) begin
      rec_q.push_back({$urandom, $urandom, $urandom});
      up_q.push_back($urandom);
    end
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    checking   = 1'b0;
    fork
      drive_rec();
      drive_up();
    join
    repeat (5) @(negedge clk);
    if (use_reset) do_reset();
    else do_clear();
  endtask

  // Offer records in a kind the units ignore and expect no transfer
  task automatic run_idle(string name, bit [2:0] kind);
    int errors_before;
    int taken;
    if (!case_selected(name)) return;
    errors_before = errors();
    taken = 0;
    $display("case %s: kind %0d offered records", name, kind);
    pcfg = '0;
    pcfg[2:0] = kind;
    pcfg[17:6] = 12'd8;
    pcfg[29:18] = 12'd2;
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    checking = 1'b1;
    stall_pct = 0;
    rec_valid = 1'b1;
    rec_data = {$urandom, $urandom, $urandom};
    up_valid = 1'b1;
    up_data = $urandom;
    repeat (64) begin
      #0.1;
      if (rec_ready || up_ready || (kind != KIND_PYR && lvl_ready != '0)) taken++;
      @(negedge clk);
    end
    // Withdraw the offer under a clear, as the sequencer does after an abort
    do_clear();
    if (taken != 0) begin
      $display("ERROR: case %s inputs ready in %0d cycles", name, taken);
      tb_errors++;
    end
    finish_case(name, 1'b0, errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    parse_cases();
    void'($urandom(seed));
    tb_errors = 0;
    for (int ch = 0; ch < NCH; ch++) begin
      lvl_v[ch] = 1'b0;
      lvl_d[ch] = '0;
      lvl_l[ch] = 1'b0;
      lvl_f[ch] = 1'b0;
    end
    $display("tb_post: POST_EN %0d LINE_W %0d seed %0d", POST_EN, LINE_W, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_case("solve0_small", KIND_SOLVE0, 1'b0, 13, 5, 20, 20, 50, 200, 2048);
    run_case("solve0_wide", KIND_SOLVE0, 1'b0, 37, 9, 0, 40, 50, 200, 2048);
    run_case("solve", KIND_SOLVE, 1'b0, 24, 7, 30, 30, 50, 200, 2048);
    run_case("final_l2", KIND_FINAL, 1'b0, 31, 6, 20, 20, 50, 200, 2048);
    run_case("prop_l2_sat", KIND_PROP, 1'b0, 16, 4, 10, 10, 0, 0, 2048);
    run_case("zero_l2", KIND_ZERO, 1'b0, 9, 3, 20, 30, 50, 200, 2048);
    run_case("final_l1", KIND_FINAL, 1'b1, 37, 11, 20, 30, 80, 64, 2048);
    run_case("final_l1_ties", KIND_FINAL, 1'b1, 23, 9, 10, 50, 100, 2, 2048);
    run_case("prop_l1", KIND_PROP, 1'b1, 64, 8, 30, 30, 80, 128, $urandom_range(65535));
    run_case("zero_l1", KIND_ZERO, 1'b1, 33, 6, 10, 10, 50, 200, 2048);
    run_case("final_l1_1x1", KIND_FINAL, 1'b1, 1, 1, 0, 0, 80, 64, 2048);
    run_case("final_l1_1x5", KIND_FINAL, 1'b1, 1, 5, 20, 20, 80, 64, 2048);
    run_case("final_l1_6x1", KIND_FINAL, 1'b1, 6, 1, 20, 20, 80, 64, 2048);
    run_case("final_l1_2x2", KIND_FINAL, 1'b1, 2, 2, 20, 20, 80, 64, 2048);
    run_case("final_l1_full_line", KIND_FINAL, 1'b1, LINE_W, 3, 10, 20, 80, 64, 2048);
    run_case("final_l1_gain", KIND_FINAL, 1'b1, 20, 5, 0, 0, 60, 1000, 65535);
    run_case("final_l1_gain_zero", KIND_FINAL, 1'b1, 20, 3, 0, 0, 60, 1000, 0);
    run_case("final_l1_rate", KIND_FINAL, 1'b1, 96, 12, 0, 0, 80, 64, 2048, 1'b1);
    if (case_selected("final_l1_rate") && rec_stalls > 16) begin
      $display("ERROR: %0d input stall cycles at full rate, at most 16 expected", rec_stalls);
      failed++;
    end
    run_case("solve0_rate", KIND_SOLVE0, 1'b0, 96, 12, 0, 0, 50, 200, 2048, 1'b1);
    if (case_selected("solve0_rate") && rec_stalls > 16) begin
      $display("ERROR: %0d input stall cycles at full rate, at most 16 expected", rec_stalls);
      failed++;
    end
    run_pyr("pyr_forward", 270, 135, 4, 20, 30);
    run_pyr("pyr_forward_2", 64, 48, 2, 0, 0);
    run_clear_midway(40, 10);
    run_case("final_l1_after_clear", KIND_FINAL, 1'b1, 40, 10, 20, 20, 80, 64, 2048);
    run_clear_midway(40, 10, 1'b1);
    run_case("solve0_after_reset", KIND_SOLVE0, 1'b0, 21, 6, 0, 0, 50, 200, 2048);
    run_clear_midway(40, 10, 1'b1);
    run_case("final_l1_after_reset", KIND_FINAL, 1'b1, 19, 7, 0, 0, 80, 64, 2048);
    run_idle("unused_kind_idle", KIND_UNUSED);
    run_idle("pyr_kind_records", KIND_PYR);

    // Write G alone in GRAD, at the full line too
    run_case("grad", KIND_GRAD, 1'b0, 29, 6, 20, 30, 50, 200, 2048);
    run_case("grad_full_line", KIND_GRAD, 1'b0, LINE_W, 3, 10, 20, 50, 200, 2048);
    run_case("grad_level_one", KIND_GRAD, 1'b1, 17, 4, 0, 0, 50, 200, 2048);

    // Write sw core columns a row on WR1 in a striped SOLVE
    run_case("stripe_solve", KIND_SOLVE, 1'b0, 24, 7, 20, 30, 50, 200, 2048, 1'b0, 1'b1);
    run_case("stripe_solve_one_column", KIND_SOLVE, 1'b0, 1, 5, 20, 20, 50, 200, 2048, 1'b0, 1'b1);
    run_case("stripe_solve_odd", KIND_SOLVE, 1'b0, 13, 4, 0, 0, 50, 200, 2048, 1'b0, 1'b1);

    foreach (wanted[i]) begin
      if (!seen.exists(wanted[i])) begin
        $display("ERROR: no case is named %s", wanted[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
