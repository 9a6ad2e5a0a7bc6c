// Buffer layout of a job

function automatic int rtm_level_width(int width0, int level);
  int width = width0;
  for (int l = 0; l < level; l++) width = (width + 1) >> 1;
  return width;
endfunction

function automatic int rtm_level_height(int height0, int level);
  int height = height0;
  for (int l = 0; l < level; l++) height = (height + 1) >> 1;
  return height;
endfunction

function automatic int unsigned rtm_round_up32(int unsigned bytes);
  return (bytes + 31) & ~32'd31;
endfunction

function automatic int unsigned rtm_luma_stride(int width);
  return rtm_round_up32(2 * width);
endfunction

function automatic int unsigned rtm_flow_stride(int width);
  return rtm_round_up32(4 * width);
endfunction

function automatic int unsigned rtm_grad_stride(int width);
  return rtm_round_up32(8 * width);
endfunction

// Pyramid levels 1 to n back to back
function automatic int unsigned rtm_pyramid_level_offset(int width0, int height0, int level);
  int unsigned offset = 0;
  for (int l = 1; l < level; l++)
    offset += rtm_luma_stride(rtm_level_width(width0, l)) * rtm_level_height(height0, l);
  return offset;
endfunction

function automatic int unsigned rtm_pyramid_bytes(int width0, int height0, int levels);
  return rtm_pyramid_level_offset(width0, height0, levels + 1);
endfunction

// Work buffer: G, du and second du plane per level
function automatic int unsigned rtm_work_block(int width0, int height0, int level);
  int width = rtm_level_width(width0, level);
  int height = rtm_level_height(height0, level);
  return height * (rtm_grad_stride(width) + 2 * rtm_flow_stride(width));
endfunction

function automatic int unsigned rtm_work_grad_offset(int width0, int height0, int level);
  int unsigned offset = 0;
  for (int l = 1; l < level; l++) offset += rtm_work_block(width0, height0, l);
  return offset;
endfunction

function automatic int unsigned rtm_work_du_offset(int width0, int height0, int level);
  return rtm_work_grad_offset(width0, height0, level) +
      rtm_level_height(height0, level) * rtm_grad_stride(rtm_level_width(width0, level));
endfunction

function automatic int unsigned rtm_work_bytes(int width0, int height0, int levels);
  return rtm_work_grad_offset(width0, height0, levels + 1);
endfunction

// Scratchpad planes of levels 4 and 3 from offset 0: G(4), du(4), G(3), du(3)
function automatic int unsigned rtm_spad_grad_offset(int width0, int height0, int level);
  int unsigned offset = 0;
  for (int l = 4; l > level; l--) begin
    int width = rtm_level_width(width0, l);
    offset += rtm_level_height(height0, l) * (rtm_grad_stride(width) + rtm_flow_stride(width));
  end
  return offset;
endfunction

function automatic int unsigned rtm_spad_du_offset(int width0, int height0, int level);
  return rtm_spad_grad_offset(width0, height0, level) +
      rtm_level_height(height0, level) * rtm_grad_stride(rtm_level_width(width0, level));
endfunction

function automatic bit rtm_spad_fits(int width0, int height0, int spad_kib);
  longint last = longint'(rtm_spad_du_offset(width0, height0, 3)) +
      longint'(rtm_level_height(height0, 3)) * rtm_flow_stride(rtm_level_width(width0, 3));
  return last <= longint'(spad_kib) * 1024;
endfunction

// Image segments: A(l) holds G and du of a level, B(l) its du plane alone
function automatic int unsigned rtm_image_block_bytes(int width0, int height0, int level);
  int width = rtm_level_width(width0, level);
  return rtm_level_height(height0, level) * (rtm_grad_stride(width) + rtm_flow_stride(width));
endfunction

function automatic int unsigned rtm_image_flow_bytes(int width0, int height0, int level);
  return rtm_level_height(height0, level) * rtm_flow_stride(rtm_level_width(width0, level));
endfunction
