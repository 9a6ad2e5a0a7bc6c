// Constrained-random job settings

class rtm_job_random extends rtm_job;
  // Picture sizes written by the random case generator
  static int size_widths[8] = '{7, 13, 27, 49, 66, 101, 128, 190};
  static int size_heights[8] = '{7, 15, 25, 51, 34, 75, 96, 142};

  // Build limits, set before randomize
  int               build_stages = 32;
  int               build_line_w = 960;
  bit               build_tri = 1;
  bit               build_post = 1;
  int unsigned      largest_size = 7;
  int unsigned      invalid_pct = 8;

  int unsigned      size_index;
  int unsigned      level_count;
  rand bit          tri_mode;
  rand int unsigned cap1, cap2, cap3, cap4;
  rand int unsigned thresh_kind;
  rand int unsigned budget_kind;
  rand int unsigned alpha_kind;
  rand int unsigned coef_kind;
  rand int unsigned start_kind;
  int unsigned      fault;
  int unsigned      second_fault;
  rand bit [3:0]    arcache, awcache;
  rand bit [2:0]    arprot, awprot;

  // Names for thresh_kind, budget_kind, start_kind and fault
  typedef enum int unsigned {ThreshOff, ThreshNever, ThreshFirst, ThreshMid} thresh_e;
  typedef enum int unsigned {BudgetOff, BudgetTight, BudgetGenerous} budget_e;
  typedef enum int unsigned {StartPreloaded, StartChained, StartFlagged} start_e;
  typedef enum int unsigned {
    FaultNone, FaultSize, FaultLevels, FaultAlign, FaultCap, FaultMode, FaultKernel, FaultAlpha
  } fault_e;

  int               max_cap;
  string            motion = "translate";
  string            force_motion = "";

  constraint c_mode {
    tri_mode dist {0 := 3, 1 := 1};
  }

  // Caps up to the build limit, with short caps on the larger pictures
  constraint c_caps {
    cap1 <= max_cap; cap2 <= max_cap; cap3 <= max_cap; cap4 <= max_cap;
    cap1 dist {0 := 1, 1 := 3, [2:4] :/ 4, [5:8] :/ 1, 16 := 1};
    cap2 dist {0 := 1, 1 := 3, [2:4] :/ 4, [5:16] :/ 1};
    cap3 dist {0 := 1, 1 := 3, [2:4] :/ 3, [5:16] :/ 1};
    cap4 dist {0 := 1, 1 := 3, [2:4] :/ 3, [5:16] :/ 1};
  }

  constraint c_knobs {
    thresh_kind dist {ThreshOff := 4, ThreshNever := 1, ThreshFirst := 2, ThreshMid := 2};
    budget_kind dist {BudgetOff := 4, BudgetTight := 3, BudgetGenerous := 2};
    alpha_kind dist {0 := 6, 1 := 2, 2 := 1};
    coef_kind dist {0 := 5, 1 := 3};
    start_kind dist {StartPreloaded := 5, StartChained := 3, StartFlagged := 1};
  }

  function new(string label = "random job");
    super.new(label);
  endfunction

  function void set_build(int stages, int line_w, bit tri_en, bit post_en);
    build_stages = stages;
    build_line_w = line_w;
    build_tri = tri_en;
    build_post = post_en;
    max_cap = 512 / stages;
  endfunction

  // Size and levels are drawn here, because Verilator fails a dist that meets a
  // conflicting constraint instead of choosing again
  function void draw_size();
    int unsigned weights[8] = '{2, 2, 2, 2, 2, 2, 1, 1};
    int unsigned total = 0;
    int unsigned pick;
    int most = 1;
    for (int i = 0; i <= int'(largest_size) && i < 8; i++) total += weights[i];
    pick = $urandom_range(0, total - 1);
    size_index = 0;
    for (int i = 0; i <= int'(largest_size) && i < 8; i++) begin
      if (pick < weights[i]) begin
        size_index = i;
        break;
      end
      pick -= weights[i];
    end
    // The large vertical shift clamps warp samples only on the taller pictures,
    // where three or four levels bring the flow close to it, and only in the
    // SOLVE0 passes of levels 1 and 2
    if (motion == "lift" && largest_size >= 6) size_index = 6 + $urandom_range(0, 1);

    for (int l = 1; l <= 4; l++)
      if (rtm_level_width(size_widths[size_index], l) >= 4 &&
          rtm_level_height(size_heights[size_index], l) >= 4)
        most = l;
    level_count = $urandom_range(1, most);
    if (motion == "lift" && size_index >= 6) begin
      level_count = $urandom_range(3, most);
      if (cap1 == 0) cap1 = 1;
      if (cap2 == 0) cap2 = 1;
    end

    // Short caps on the larger pictures
    if (size_index >= 6 && cap1 > 4) cap1 = $urandom_range(1, 4);
    if (size_index >= 5 && cap2 > 8) cap2 = $urandom_range(1, 8);
  endfunction

  function void post_randomize();
    case ($urandom_range(0, 3))
      0: motion = "zoom";
      1: motion = "rotate";
      2: motion = "lift";
      default: motion = "translate";
    endcase

    // Keep a forced motion free of early stops, budgets and chaining
    if (force_motion != "") begin
      motion = force_motion;
      thresh_kind = ThreshOff;
      budget_kind = BudgetOff;
      start_kind = StartPreloaded;
    end
    draw_size();
    width = size_widths[size_index];
    height = size_heights[size_index];
    levels = int'(level_count);
    three_frame = tri_mode && build_tri;
    caps = '{8'(cap1), 8'(cap2), 8'(cap3), 8'(cap4)};

    case (thresh_kind)
      ThreshOff:   thresh = 0;
      ThreshNever: thresh = 1;
      ThreshFirst: thresh = 16'hFFFF;
      default:     thresh = 16'($urandom_range(16, 4096));
    endcase

    case (alpha_kind)
      0: alpha2 = 16'd1600;
      1: alpha2 = 16'($urandom_range(1, 65535));
      default: alpha2 = 16'($urandom_range(1, 64));
    endcase

    // Coefficients that pass the kernel check
    if (coef_kind != 0) begin
      k2 = 8'($urandom_range(0, 40));
      k1 = 8'($urandom_range(0, (256 - 2 * int'(k2)) / 2));
      k0 = 9'(256 - 2 * int'(k1) - 2 * int'(k2));
      p1 = 16'($urandom_range(0, 8192));
      p0 = 16'(16384 - 2 * int'(p1));
      d1 = 16'($urandom_range(1000, 12000));
      gain = 16'($urandom_range(0, 65535));
    end

    attr = 16'(arcache) << RTM_ATTR_ARCACHE_LSB | 16'(arprot) << RTM_ATTR_ARPROT_LSB |
           16'(awcache) << RTM_ATTR_AWCACHE_LSB | 16'(awprot) << RTM_ATTR_AWPROT_LSB;
    // Invalid descriptors on a small share of jobs
    fault = FaultNone;
    if ($urandom_range(0, 99) < invalid_pct) begin
      do fault = $urandom_range(FaultSize, FaultAlpha); while (build_tri && fault == FaultMode);
    end
    second_fault = $urandom_range(0, 7);

  endfunction

  // Break the descriptor after its buffers are placed, possibly twice
  function void apply_faults();
    if (fault == FaultNone) return;
    break_check(fault);
    if (second_fault > fault && second_fault <= FaultAlpha) break_check(second_fault);
  endfunction

  function void break_check(int unsigned which);
    case (which)
      FaultSize: begin
        case ($urandom_range(0, 3))
          0: width = 0;
          1: height = 0;
          2: width = 2 * build_line_w + $urandom_range(1, 64);
          default: begin
            // A level below four pixels in one direction
            width = 4 + $urandom_range(0, 2);
            height = 40;
            levels = levels < 1 ? 1 : levels;
          end
        endcase
      end
      FaultLevels: levels = $urandom_range(0, 1) ? 0 : $urandom_range(5, 7);
      FaultAlign: begin
        case ($urandom_range(0, 6))
          0: in_base += 32'($urandom_range(1, 31));
          1: work_base += 32'($urandom_range(1, 31));
          2: flow_stride += 32'($urandom_range(1, 31));
          3: in_stride = 32'(2 * width - 32 > 0 ? rtm_round_up32(2 * width) - 32 : 0);
          4: flow_stride = rtm_round_up32(4 * rtm_level_width(width, 1)) - 32;
          5: if (build_post) conf_stride = 0; else pyr_base += 32'd8;
          default: begin
            if (three_frame) prev2_base += 32'd16;
            else prev_base += 32'd4;
          end
        endcase
      end
      FaultCap: begin
        case ($urandom_range(0, 3))
          0: caps[0] = 8'(max_cap + $urandom_range(1, 10));
          1: caps[1] = 8'(max_cap + 1);
          2: caps[3] = 8'hFF;
          default: caps[2] = 8'(max_cap + 1);
        endcase
      end
      FaultMode: three_frame = 1;
      FaultKernel: begin
        if ($urandom_range(0, 1)) k0 = 9'(int'(k0) + 2);
        else p1 = p1 + 16'd1;
      end
      FaultAlpha: alpha2 = 0;
      default: ;
    endcase
  endfunction

  function int expected_error();
    return rtm_expected_error(this, build_stages, build_line_w, build_tri, build_post);
  endfunction

  function string settings();
    return $sformatf({"%0dx%0d levels %0d%s caps %0d/%0d/%0d/%0d thresh %0d budget %0d alpha2 %0d ",
                      "kernel %0d/%0d/%0d prefilter %0d/%0d deriv %0d gain %0d attr 0x%04h flags %b ",
                      "in 0x%08h/%0d pyr 0x%08h prev 0x%08h prev2 0x%08h work 0x%08h ",
                      "flow 0x%08h/%0d conf 0x%08h/%0d motion %s"},
                     width, height, levels, three_frame ? " three-frame" : "", caps[0], caps[1],
                     caps[2], caps[3], thresh, budget, alpha2, k0, k1, k2, p0, p1, d1, gain, attr,
                     flags, in_base, in_stride, pyr_base, prev_base, prev2_base, work_base,
                     flow_base, flow_stride, conf_base, conf_stride, motion);
  endfunction
endclass
