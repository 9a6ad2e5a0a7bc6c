// WR4 writes of the second chain against the column division

class rtm_chain_monitor extends rtm_axi_observer;
  rtm_scoreboard sbs[2];
  rtm_coverage   cov;

  // WR4 beats and bytes seen, by level, and bytes outside the second chain's core
  longint        wr4_beats = 0;
  longint        wr4_bytes[5] = '{0, 0, 0, 0, 0};
  int unsigned   misplaced = 0;

  function new(rtm_scoreboard context0, rtm_scoreboard context1, rtm_coverage coverage);
    sbs[0] = context0;
    sbs[1] = context1;
    cov = coverage;
  endfunction

  // Core columns of the second chain in a level, from the level's first column
  static function bit chain1_column(int width, int column);
    rtm_stripe_t stripes[$];
    rtm_level_stripes(width, stripes);
    foreach (stripes[i]) begin
      rtm_split_t part = rtm_split_range(stripes[i].width, stripes[i].core_lo,
                                         stripes[i].core_hi);
      if (part.split && column >= stripes[i].sx0 + part.core1_lo &&
          column <= stripes[i].sx0 + part.core1_hi)
        return 1;
    end
    return 0;
  endfunction

  // Level of the du plane (or second du plane) that holds an address, 0 for none
  static function int du_level(rtm_job job, bit [31:0] addr, output bit [31:0] base,
                               output int stride);
    for (int l = 1; l <= job.levels; l++) begin
      int width = rtm_level_width(job.width, l);
      int height = rtm_level_height(job.height, l);
      longint low = longint'(job.work_base) + rtm_work_du_offset(job.width, job.height, l);
      longint high = low + 2 * longint'(height) * rtm_flow_stride(width);
      if (longint'(addr) >= low && longint'(addr) < high) begin
        stride = int'(rtm_flow_stride(width));
        base = 32'(low);
        return l;
      end
    end
    return 0;
  endfunction

  virtual function void on_write_beat(bit [4:0] id, bit [31:0] addr, bit [31:0] strb);
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    rtm_job job;
    bit [31:0] base;
    int stride, level, width;
    if (id[RTM_CH_W-1:0] != RTM_CH_WR4 || strb == 0) return;
    wr4_beats++;
    if (sbs[ctx].running.size() == 0) begin
      misplaced++;
      rtm_report::fail($sformatf("WR4 beat at 0x%08h of context %0d with no job running", addr, ctx));
      return;
    end
    job = sbs[ctx].running[0].job;
    level = du_level(job, addr, base, stride);
    if (level == 0) begin
      misplaced++;
      rtm_report::fail($sformatf("%s: WR4 beat at 0x%08h outside the du planes of its levels",
                                 job.describe(), addr));
      return;
    end
    width = rtm_level_width(job.width, level);

    // Every byte written lies in a core column of the second chain
    for (int lane = 0; lane < RTM_BEAT_BYTES; lane++) begin
      int column;
      if (!strb[lane]) continue;
      column = int'(((addr - base) % stride + lane) / 4);
      wr4_bytes[level]++;
      if (column >= width || !chain1_column(width, column)) begin
        misplaced++;
        rtm_report::fail($sformatf("%s: WR4 writes column %0d of level %0d (width %0d) at 0x%08h, which the second chain does not own",
                                   job.describe(), column, level, width, addr));
        return;
      end
    end
    cov.sample_wr4(level, rtm_build::striped(width));
  endfunction
endclass
