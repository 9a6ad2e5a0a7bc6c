// Pictures of 4094 and 4095 rows, the tallest that SIZE.HEIGHT holds, in
// noise from the directed case generator

class rtm_test_tall_pyramid extends rtm_test_directed;
  typedef struct {
    int width;
    int height;
    int levels;
  } shape_t;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "pyr_4095_rows";
    job_timeout = 1_500_000;
  endfunction

  // Required memory model (interface chapter, section AXI manager port)
  function void required_memory();
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
  endfunction

  function int pixel(bit [31:0] base, bit [31:0] stride, int x, int y);
    bit [31:0] addr = base + y * stride + 2 * x;
    bit [255:0] beat;
    rtm_dpi_mem_read_beat(addr & ~32'd31, beat);
    return int'(beat[8*addr[4:0]+:16]);
  endfunction

  static function int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  static function int rnd8(longint acc);
    return int'((acc + 128) >>> 8);
  endfunction

  // Row j of the next level from a source level of width x height, by the
  // kernel of the datapath chapter (section Pyramid), borders clamped
  function void filtered_row(bit [31:0] base, bit [31:0] stride, int width, int height,
                             bit from_level0, int j, rtm_job job, ref int row[$]);
    int taps[5] = '{int'(job.k2), int'(job.k1), int'(job.k0), int'(job.k1), int'(job.k2)};
    row.delete();
    for (int i = 0; i < (width + 1) / 2; i++) begin
      longint vertical = 0;
      for (int dy = -2; dy <= 2; dy++) begin
        int y = clamp(2 * j + dy, 0, height - 1);
        longint horizontal = 0;
        for (int dx = -2; dx <= 2; dx++) begin
          int p = pixel(base, stride, clamp(2 * i + dx, 0, width - 1), y);
          if (from_level0) p = (p & 1023) << 6;
          horizontal += longint'(taps[dx+2]) * p;
        end
        vertical += longint'(taps[dy+2]) * rnd8(horizontal);
      end
      row.push_back(rnd8(vertical));
    end
  endfunction

  // Compare the last row of a pyramid level with its own filtering of the level above
  function void check_last_row(string what, rtm_job job, bit [31:0] pyr_base, bit [31:0] in_base,
                               bit [31:0] in_stride, int level);
    int row[$];
    int source_width = rtm_level_width(job.width, level - 1);
    int source_height = rtm_level_height(job.height, level - 1);
    int last = rtm_level_height(job.height, level) - 1;
    bit [31:0] level_base = pyr_base + rtm_pyramid_level_offset(job.width, job.height, level);
    bit [31:0] level_stride = rtm_luma_stride(rtm_level_width(job.width, level));
    bit [31:0] source_base = in_base;
    bit [31:0] source_stride = in_stride;
    int wrong = 0;
    if (level > 1) begin
      source_base = pyr_base + rtm_pyramid_level_offset(job.width, job.height, level - 1);
      source_stride = rtm_luma_stride(source_width);
    end
    filtered_row(source_base, source_stride, source_width, source_height, level == 1, last, job,
                 row);
    foreach (row[i]) begin
      int seen = pixel(level_base, level_stride, i, last);
      if (seen == row[i]) continue;
      if (wrong == 0)
        rtm_report::note($sformatf("%s: row %0d of level %0d, pixel %0d is 0x%04h, the kernel gives 0x%04h",
                                   what, last, level, i, seen, row[i]));
      wrong++;
    end
    rtm_report::check(wrong == 0,
                      $sformatf("%s: row %0d of level %0d from rows %0d to %0d of level %0d, bottom row replicated: %0d of %0d pixels differ",
                                what, last, level, clamp(2 * last - 2, 0, source_height - 1),
                                source_height - 1, level - 1, wrong, row.size()));
  endfunction

  // Level sizes, buffer sizes and the model's row counts of the job, none
  // wrapped at 12 bits
  function void check_layout(rtm_job job);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    int heights[$];
    longint pyramid = 0;
    longint work = 0;
    longint beats_read = longint'(job.height) * ((2 * job.width + 31) / 32);
    longint beats_written = 0;
    heights.push_back(job.height);
    for (int l = 1; l <= job.levels; l++) begin
      int width = rtm_level_width(job.width, l);
      heights.push_back((heights[l-1] + 1) / 2);
      rtm_report::check(rtm_level_height(job.height, l) == heights[l],
                        $sformatf("%s: H(%0d) is %0d", job.describe(), l, heights[l]));
      pyramid += longint'(heights[l]) * ((2 * width + 31) / 32 * 32);
      work += longint'(heights[l]) * ((8 * width + 31) / 32 * 32 + 2 * ((4 * width + 31) / 32 * 32));
      beats_written += longint'(heights[l]) * ((2 * width + 31) / 32);
    end
    rtm_report::check(longint'(rtm_pyramid_bytes(job.width, job.height, job.levels)) == pyramid &&
                      longint'(rtm_work_bytes(job.width, job.height, job.levels)) == work,
                      $sformatf("%s: pyramid of %0d bytes and work buffer of %0d bytes", job.describe(),
                                pyramid, work));
    rtm_report::check(plan.from_model(0) && plan.passes.size() > 0 &&
                      plan.passes[0].kind == RTM_PASS_PYR &&
                      plan.passes[0].rd_beats == beats_read &&
                      plan.passes[0].wr_beats == beats_written,
                      $sformatf("%s: the model's PYR reads %0d beats and writes %0d (%0d and %0d expected)",
                                job.describe(), plan.passes.size() > 0 ? plan.passes[0].rd_beats : -1,
                                plan.passes.size() > 0 ? plan.passes[0].wr_beats : -1, beats_read,
                                beats_written));
  endfunction

  task run_shape(shape_t shape);
    bit [31:0] model_pyr;
    rtm_job job;
    string what = $sformatf("%0dx%0d, %0d level%s", shape.width, shape.height, shape.levels,
                            shape.levels > 1 ? "s" : "");
    phase(what);
    job = case_job(what, "noise", shape.width, shape.height, shape.levels, 1);
    check_layout(job);

    // Hold the model's own pyramid to the kernel at the bottom rows
    model_pyr = env.alloc(rtm_pyramid_bytes(shape.width, shape.height, shape.levels));
    env.preload_pyramid(job.in_base, job.in_stride, shape.width, shape.height, shape.levels,
                        model_pyr);
    for (int l = 1; l <= shape.levels; l++)
      check_last_row({what, ", model"}, job, model_pyr, job.in_base, job.in_stride, l);

    // Run the job against the model, then check the engine's bottom rows
    run_job(job);
    for (int l = 1; l <= shape.levels; l++)
      check_last_row({what, ", engine"}, job, job.pyr_base, job.in_base, job.in_stride, l);
    for (int l = 1; l <= shape.levels; l++)
      rtm_report::check(passes_at(l) == 1,
                        $sformatf("%s: one pass counted at level %0d (CQ_PASSES 0x%08h)",
                                  job.describe(), l, env.sb.last_record[RTM_CMPL_PASSES_LSB+:32]));
  endtask

  virtual task run();
    shape_t shapes[$];
    required_memory();
    shapes.push_back('{7, 4095, 1});
    shapes.push_back('{7, 4094, 1});
    shapes.push_back('{13, 4095, 2});
    shapes.push_back('{13, 4094, 2});
    foreach (shapes[i]) run_shape(shapes[i]);
  endtask
endclass
