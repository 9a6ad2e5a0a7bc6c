// Job settings and their descriptor image

class rtm_job;
  bit [31:0] tag;
  bit [1:0]  flags;
  bit [31:0] in_base;
  bit [31:0] in_stride;
  bit [31:0] pyr_base;
  bit [31:0] prev_base;
  bit [31:0] prev2_base;
  bit [31:0] work_base;
  bit [31:0] flow_base;
  bit [31:0] flow_stride;
  bit [31:0] conf_base;
  bit [31:0] conf_stride;
  int        width = 1920;
  int        height = 1080;
  int        levels = 4;
  bit        three_frame = 0;
  bit [7:0]  caps[4] = '{8'd4, 8'd8, 8'd16, 8'd16};
  bit [15:0] thresh = 0;
  bit [31:0] budget = 0;
  bit [15:0] alpha2 = 16'd1600;
  bit [8:0]  k0 = 9'd102;
  bit [7:0]  k1 = 8'd63;
  bit [7:0]  k2 = 8'd14;
  bit [15:0] p0 = 16'd9014;
  bit [15:0] p1 = 16'd3685;
  bit [15:0] d1 = 16'd7395;
  bit [15:0] gain = 16'd2048;
  bit [15:0] attr = 16'h0303;

  // Label for messages
  string     name = "job";

  function new(string label = "job");
    name = label;
  endfunction

  function rtm_job copy();
    rtm_job other = new(name);
    other.tag = tag;
    other.flags = flags;
    other.in_base = in_base;
    other.in_stride = in_stride;
    other.pyr_base = pyr_base;
    other.prev_base = prev_base;
    other.prev2_base = prev2_base;
    other.work_base = work_base;
    other.flow_base = flow_base;
    other.flow_stride = flow_stride;
    other.conf_base = conf_base;
    other.conf_stride = conf_stride;
    other.width = width;
    other.height = height;
    other.levels = levels;
    other.three_frame = three_frame;
    other.caps = caps;
    other.thresh = thresh;
    other.budget = budget;
    other.alpha2 = alpha2;
    other.k0 = k0;
    other.k1 = k1;
    other.k2 = k2;
    other.p0 = p0;
    other.p1 = p1;
    other.d1 = d1;
    other.gain = gain;
    other.attr = attr;
    return other;
  endfunction

  // Register images
  function bit [31:0] size_reg();
    return {4'd0, 12'(height), 4'd0, 12'(width)};
  endfunction

  function bit [31:0] mode_reg();
    bit [31:0] value = 0;
    value[RTM_MODE_LEVELS_LSB+:RTM_LEVEL_W] = RTM_LEVEL_W'(levels);
    value[RTM_MODE_TRI_BIT] = three_frame;
    return value;
  endfunction

  function bit [31:0] caps_reg();
    return {caps[3], caps[2], caps[1], caps[0]};
  endfunction

  function bit [31:0] kernel_reg();
    return {k2, k1, 7'd0, k0};
  endfunction

  function bit [31:0] prefilter_reg();
    return {p1, p0};
  endfunction

  // Queue entry image, laid out as the shared definitions give it
  function bit [RTM_DESC_W-1:0] desc();
    bit [RTM_DESC_W-1:0] value = '0;
    value[RTM_DESC_TAG_LSB+:32]         = tag;
    value[RTM_DESC_FLAGS_LSB+:2]        = flags;
    value[RTM_DESC_IN_BASE_LSB+:32]     = in_base;
    value[RTM_DESC_IN_STRIDE_LSB+:32]   = in_stride;
    value[RTM_DESC_PYR_BASE_LSB+:32]    = pyr_base;
    value[RTM_DESC_PREV_BASE_LSB+:32]   = prev_base;
    value[RTM_DESC_PREV2_BASE_LSB+:32]  = prev2_base;
    value[RTM_DESC_WORK_BASE_LSB+:32]   = work_base;
    value[RTM_DESC_FLOW_BASE_LSB+:32]   = flow_base;
    value[RTM_DESC_FLOW_STRIDE_LSB+:32] = flow_stride;
    value[RTM_DESC_CONF_BASE_LSB+:32]   = conf_base;
    value[RTM_DESC_CONF_STRIDE_LSB+:32] = conf_stride;
    value[RTM_DESC_WIDTH_LSB+:12]       = 12'(width);
    value[RTM_DESC_HEIGHT_LSB+:12]      = 12'(height);
    value[RTM_DESC_LEVELS_LSB+:3]       = 3'(levels);
    value[RTM_DESC_TRI_BIT]             = three_frame;
    value[RTM_DESC_CAPS_LSB+:32]        = caps_reg();
    value[RTM_DESC_THRESH_LSB+:16]      = thresh;
    value[RTM_DESC_BUDGET_LSB+:32]      = budget;
    value[RTM_DESC_ALPHA2_LSB+:16]      = alpha2;
    value[RTM_DESC_K0_LSB+:9]           = k0;
    value[RTM_DESC_K1_LSB+:8]           = k1;
    value[RTM_DESC_K2_LSB+:8]           = k2;
    value[RTM_DESC_P0_LSB+:16]          = p0;
    value[RTM_DESC_P1_LSB+:16]          = p1;
    value[RTM_DESC_D1_LSB+:16]          = d1;
    value[RTM_DESC_GAIN_LSB+:16]        = gain;
    value[RTM_DESC_ATTR_LSB+:16]        = attr;
    return value;
  endfunction

  // Write every descriptor and configuration register of a context's page
  task write_registers(rtm_apb_agent apb, int ctx = 0);
    bit [11:0] page = 12'(ctx) * RTM_PAGE_STRIDE;
    apb.write(page + RTM_REG_DESC_TAG, tag);
    apb.write(page + RTM_REG_DESC_FLAGS, {30'd0, flags});
    apb.write(page + RTM_REG_IN_BASE, in_base);
    apb.write(page + RTM_REG_IN_STRIDE, in_stride);
    apb.write(page + RTM_REG_PYR_BASE, pyr_base);
    apb.write(page + RTM_REG_PREV_BASE, prev_base);
    apb.write(page + RTM_REG_PREV2_BASE, prev2_base);
    apb.write(page + RTM_REG_WORK_BASE, work_base);
    apb.write(page + RTM_REG_FLOW_BASE, flow_base);
    apb.write(page + RTM_REG_FLOW_STRIDE, flow_stride);
    apb.write(page + RTM_REG_CONF_BASE, conf_base);
    apb.write(page + RTM_REG_CONF_STRIDE, conf_stride);
    apb.write(page + RTM_REG_SIZE, size_reg());
    apb.write(page + RTM_REG_MODE, mode_reg());
    apb.write(page + RTM_REG_CAPS, caps_reg());
    apb.write(page + RTM_REG_THRESH, {16'd0, thresh});
    apb.write(page + RTM_REG_BUDGET, budget);
    apb.write(page + RTM_REG_ALPHA2, {16'd0, alpha2});
    apb.write(page + RTM_REG_PYR_KERNEL, kernel_reg());
    apb.write(page + RTM_REG_PREFILTER, prefilter_reg());
    apb.write(page + RTM_REG_DERIV, {16'd0, d1});
    apb.write(page + RTM_REG_CONF_MAP, {16'd0, gain});
    apb.write(page + RTM_REG_AXI_ATTR, {16'd0, attr});
  endtask

  function string describe();
    return $sformatf("%s tag 0x%0h %0dx%0d levels %0d caps %0d/%0d/%0d/%0d flags %b", name, tag,
                     width, height, levels, caps[0], caps[1], caps[2], caps[3], flags);
  endfunction
endclass
