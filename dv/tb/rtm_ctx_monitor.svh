// Context checks on every AXI request and write beat

class rtm_ctx_monitor extends rtm_axi_observer;
  rtm_scoreboard sbs[2];
  bit            post_en = 1;
  int            stages = 32;
  int            line_w = 960;
  bit            tri_en = 1;

  // Requests and responses of each context at this edge
  bit            active[2] = '{0, 0};

  // Checks made and the first few failures printed in full
  int unsigned   requests_checked = 0;
  int unsigned   beats_checked = 0;
  int unsigned   beats_outside = 0;

  function new(rtm_scoreboard context0, rtm_scoreboard context1);
    sbs[0] = context0;
    sbs[1] = context1;
  endfunction

  function void clear_edge();
    active = '{0, 0};
  endfunction

  // The context bit of an ID names a context with a job in progress
  virtual function void on_request(bit write, bit [4:0] id, bit [31:0] addr, int beats);
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    active[ctx] = 1;
    requests_checked++;
    if (!sbs[ctx].in_progress())
      rtm_report::fail($sformatf("%s id %0d addr 0x%08h: context %0d has no job in progress",
                                 write ? "AW" : "AR", id, addr, ctx));
  endfunction

  virtual function void on_response(bit write, bit [4:0] id);
    active[id[RTM_AXI_ID_CTX_BIT]] = 1;
  endfunction

  // Every written byte lies in a buffer of the job in progress of the
  // burst's context. Strobes are a run from lane 0, which the memory checks,
  // so the first and last byte decide.
  virtual function void on_write_beat(bit [4:0] id, bit [31:0] addr, bit [31:0] strb);
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    int bytes = $countones(strb);
    rtm_job job;
    beats_checked++;
    if (!sbs[ctx].in_progress() || bytes == 0) return;
    job = sbs[ctx].running[0].job;
    if (!inside_job(job, addr, addr + bytes - 1)) begin
      beats_outside++;
      rtm_report::fail($sformatf("W beat of id %0d at 0x%08h strobe 0x%08h lies outside the buffers of context %0d's %s",
                                 id, addr, strb, ctx, job.describe()));
    end
  endfunction

  // Pyramid and work buffer whole, flow and confidence planes row by row
  rtm_job last_job;
  bit     last_valid;

  function bit inside_job(rtm_job job, bit [31:0] first, bit [31:0] last);
    int width1 = rtm_level_width(job.width, 1);
    int height1 = rtm_level_height(job.height, 1);
    if (job != last_job) begin
      last_job = job;
      last_valid = rtm_expected_error(job, stages, line_w, tri_en, post_en) == RTM_ERR_NONE;
    end
    if (!last_valid) return 0;
    if (in_linear(first, last, job.pyr_base, rtm_pyramid_bytes(job.width, job.height, job.levels)))
      return 1;
    if (in_linear(first, last, job.work_base, rtm_work_bytes(job.width, job.height, job.levels)))
      return 1;
    if (in_rows(first, last, job.flow_base, job.flow_stride, 4 * width1, height1)) return 1;
    if (post_en && in_rows(first, last, job.conf_base, job.conf_stride, width1, height1)) return 1;
    return 0;
  endfunction

  static function bit in_linear(bit [31:0] first, bit [31:0] last, bit [31:0] base, longint bytes);
    return first >= base && longint'(last) < longint'(base) + bytes;
  endfunction

  static function bit in_rows(bit [31:0] first, bit [31:0] last, bit [31:0] base,
                              bit [31:0] stride, int row_bytes, int rows);
    longint offset = longint'(first) - longint'(base);
    longint end_offset = longint'(last) - longint'(base);
    if (first < base || end_offset >= longint'(stride) * rows) return 0;
    if (offset / stride != end_offset / stride && stride != row_bytes) return 0;
    return (offset % longint'(stride)) < row_bytes && (end_offset % longint'(stride)) < row_bytes;
  endfunction
endclass
