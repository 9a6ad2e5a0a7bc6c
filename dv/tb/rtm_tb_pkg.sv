// Top-level testbench classes

package rtm_tb_pkg;

  `include "rtm_defs.vh"

  // Reference model and its memory
  import "DPI-C" function void rtm_dpi_build(
    input int stages,
    input int line_w,
    input int chain_w,
    input int spad_en,
    input int spad_kib,
    input int post_en,
    input int tri_en
  );
  import "DPI-C" function void rtm_dpi_build_chains(input int chains);
  import "DPI-C" function void rtm_dpi_engine_reset();
  import "DPI-C" function void rtm_dpi_context(input int ctx);
  import "DPI-C" function void rtm_dpi_mem_clear();
  import "DPI-C" function void rtm_dpi_mem_read_beat(
    input int unsigned addr,
    output bit [255:0] data
  );
  import "DPI-C" function void rtm_dpi_mem_write_beat(
    input int unsigned addr,
    input bit [255:0] data,
    input int unsigned strb
  );
  import "DPI-C" function void rtm_dpi_mem_write_beat_ctx(
    input int unsigned addr,
    input bit [255:0] data,
    input int unsigned strb,
    input int ctx
  );
  import "DPI-C" function void rtm_dpi_log_mark(input int ctx);
  import "DPI-C" function void rtm_dpi_log_restore(input int ctx);
  import "DPI-C" function int rtm_dpi_spill_count();
  import "DPI-C" function int rtm_dpi_spill_kept(input int index);
  import "DPI-C" function void rtm_dpi_spill_info(
    input int index,
    output int boundary,
    output int kind,
    output int level,
    output int next_level,
    output int segments,
    output int bytes
  );
  import "DPI-C" function int rtm_dpi_spill_written(input int index);
  import "DPI-C" function int rtm_dpi_mem_load_file(
    input string path,
    input int unsigned base
  );
  import "DPI-C" function int rtm_dpi_case_frame(
    input string path,
    input int unsigned base,
    input int unsigned stride,
    input int width,
    input int height
  );
  import "DPI-C" function int rtm_dpi_case_pyramid(
    input int unsigned level0_base,
    input int unsigned level0_stride,
    input int width,
    input int height,
    input int levels,
    input int unsigned pyr_base
  );
  import "DPI-C" function int rtm_dpi_job_check(
    input bit [RTM_DESC_W-1:0] desc,
    input bit [RTM_CMPL_W-1:0] cmpl,
    input int verbose
  );
  import "DPI-C" function int rtm_dpi_job_check_at(
    input bit [RTM_DESC_W-1:0] desc,
    input bit [RTM_CMPL_W-1:0] cmpl,
    input int refuse,
    input int verbose
  );

  // Pass list of the model for a job, refused at one deadline check
  import "DPI-C" function int rtm_dpi_job_plan(
    input bit [RTM_DESC_W-1:0] desc,
    input int refuse
  );
  import "DPI-C" function void rtm_dpi_plan_info(
    output int checks,
    output int write_out,
    output int deadline,
    output int dl_level,
    output int dl_pass
  );
  import "DPI-C" function void rtm_dpi_plan_bytes(
    output int unsigned rd_bytes,
    output int unsigned wr_bytes
  );
  import "DPI-C" function void rtm_dpi_plan_pass(
    input int index,
    output int kind,
    output int level,
    output int rd_beats,
    output int wr_beats,
    output int spad_beats
  );

  `include "rtm_report.svh"
  `include "rtm_layout.svh"
  `include "rtm_build.svh"
  `include "rtm_apb_agent.svh"
  `include "rtm_axi_mem.svh"
  `include "rtm_job.svh"
  `include "rtm_plan.svh"
  `include "rtm_pass_log.svh"
  `include "rtm_job_random.svh"
  `include "rtm_coverage.svh"
  `include "rtm_scoreboard.svh"
  `include "rtm_ctx_monitor.svh"
  `include "rtm_chain_monitor.svh"
  `include "rtm_env.svh"

endpackage
