// Top-level test programs

package rtm_top_tests_pkg;
  import rtm_tb_pkg::*;

  `include "rtm_test.svh"
  `include "rtm_test_regs.svh"
  `include "rtm_test_queue.svh"
  `include "rtm_test_validate.svh"
  `include "rtm_test_one_level.svh"
  `include "rtm_test_reset_mid_pass.svh"
  `include "rtm_test_abort.svh"
  `include "rtm_test_axi_error.svh"
  `include "rtm_test_stray.svh"
  `include "rtm_test_rewrite.svh"
  `include "rtm_test_four_levels.svh"
  `include "rtm_test_target.svh"
  `include "rtm_test_seq_start.svh"
  `include "rtm_test_pyramid_record.svh"
  `include "rtm_test_three_frame.svh"
  `include "rtm_test_deadline_reset.svh"
  `include "rtm_test_early_stop.svh"
  `include "rtm_test_random.svh"
  `include "rtm_test_directed.svh"
  `include "rtm_test_zero_gradient.svh"
  `include "rtm_test_flow_off_image.svh"
  `include "rtm_test_level_135_rows.svh"
  `include "rtm_test_tri_corners.svh"
  `include "rtm_test_stripes.svh"
  `include "rtm_test_spad.svh"
  `include "rtm_test_targets.svh"
  `include "rtm_test_pass_lengths.svh"
  `include "rtm_test_spad_fit.svh"
  `include "rtm_test_cover.svh"
  `include "rtm_test_gls.svh"
  `include "rtm_test_ctx.svh"
  `include "rtm_test_ctx_boundaries.svh"
  `include "rtm_test_ctx_random.svh"
  `include "rtm_test_ctx_target.svh"
  `include "rtm_test_ctx_base.svh"
  `include "rtm_test_ctx_high_halted.svh"
  `include "rtm_test_ctx_high_flood.svh"
  `include "rtm_test_ctx_abort.svh"
  `include "rtm_test_ctx_global_abort.svh"
  `include "rtm_test_ctx_deadline.svh"
  `include "rtm_test_ctx_deadline_after_grad.svh"
  `include "rtm_test_ctx_traffic_tri.svh"
  `include "rtm_test_ctx_saved.svh"
  `include "rtm_test_ctx_saved_striped.svh"
  `include "rtm_test_ctx_bsw.svh"
  `include "rtm_test_ctx_abort_batch.svh"
  `include "rtm_test_ctx_abort_race.svh"
  `include "rtm_test_chains.svh"
  `include "rtm_test_reset_one_cycle.svh"
  `include "rtm_test_tall_pyramid.svh"
  `include "rtm_test_no_flow_cycles.svh"

  // Select a test by name
  function automatic rtm_test create_test(string name, rtm_env env);
    case (name)
      "regs": begin
        rtm_test_regs test = new(env);
        return test;
      end
      "queue": begin
        rtm_test_queue test = new(env);
        return test;
      end
      "validate": begin
        rtm_test_validate test = new(env);
        return test;
      end
      "one_level_one_pass": begin
        rtm_test_one_level test = new(env, 1);
        return test;
      end
      "one_level_three_passes": begin
        rtm_test_one_level test = new(env, 3);
        return test;
      end
      "gls_one_job": begin
        rtm_test_gls test = new(env);
        return test;
      end
      "reset_mid_pass": begin
        rtm_test_reset_mid_pass test = new(env);
        return test;
      end
      "abort": begin
        rtm_test_abort test = new(env);
        return test;
      end
      "axi_error": begin
        rtm_test_axi_error test = new(env);
        return test;
      end
      "stray": begin
        rtm_test_stray test = new(env);
        return test;
      end
      "rewrite_between_pushes": begin
        rtm_test_rewrite test = new(env);
        return test;
      end
      "four_levels": begin
        rtm_test_four_levels test = new(env);
        return test;
      end
      "target_default": begin
        rtm_test_target test = new(env);
        return test;
      end
      "seq_start": begin
        rtm_test_seq_start test = new(env);
        return test;
      end
      "pyramid_record": begin
        rtm_test_pyramid_record test = new(env);
        return test;
      end
      "three_frame": begin
        rtm_test_three_frame test = new(env);
        return test;
      end
      "deadline_reset": begin
        rtm_test_deadline_reset test = new(env);
        return test;
      end
      "early_stop_first_pass": begin
        rtm_test_early_stop test = new(env);
        return test;
      end
      rtm_test_random::match(name): begin
        rtm_test_random test = new(env, name);
        return test;
      end
      "zero_gradient": begin
        rtm_test_zero_gradient test = new(env);
        return test;
      end
      "flow_off_image": begin
        rtm_test_flow_off_image test = new(env);
        return test;
      end
      "level_135_rows": begin
        rtm_test_level_135_rows test = new(env);
        return test;
      end
      "tri_early_stop_first_pass": begin
        rtm_test_tri_early_stop test = new(env);
        return test;
      end
      "tri_abort": begin
        rtm_test_tri_abort test = new(env);
        return test;
      end
      "tri_reset_mid_pass": begin
        rtm_test_tri_reset_mid_pass test = new(env);
        return test;
      end
      "stripe_levels": begin
        rtm_test_stripe_levels test = new(env);
        return test;
      end
      "stripe_early_stop": begin
        rtm_test_stripe_early_stop test = new(env);
        return test;
      end
      "stripe_deadline": begin
        rtm_test_stripe_deadline test = new(env);
        return test;
      end
      "stripe_abort_reset": begin
        rtm_test_stripe_abort_reset test = new(env);
        return test;
      end
      "stripe_vs_unstriped": begin
        rtm_test_stripe_vs_unstriped test = new(env);
        return test;
      end
      "spad_regions": begin
        rtm_test_spad_regions test = new(env);
        return test;
      end
      "stripe_spad": begin
        rtm_test_stripe_spad test = new(env);
        return test;
      end
      "target_three_frame": begin
        rtm_test_target_three_frame test = new(env);
        return test;
      end
      "target_deadline": begin
        rtm_test_target_deadline test = new(env, 0);
        return test;
      end
      "target_deadline_slow": begin
        rtm_test_target_deadline test = new(env, 1);
        return test;
      end
      "target_stripe_spad": begin
        rtm_test_target_stripe_spad test = new(env);
        return test;
      end
      "pass_lengths": begin
        rtm_test_pass_lengths test = new(env);
        return test;
      end
      "spad_fit": begin
        rtm_test_spad_fit test = new(env);
        return test;
      end
      "cover_axi_errors": begin
        rtm_test_cover_axi_errors test = new(env);
        return test;
      end
      "cover_deadline_final": begin
        rtm_test_cover_deadline test = new(env, 3);
        return test;
      end
      "cover_deadline_prop": begin
        rtm_test_cover_deadline test = new(env, 1);
        return test;
      end
      "cover_deadline_zero": begin
        rtm_test_cover_deadline test = new(env, 0);
        return test;
      end
      "ctx_preempt_boundaries": begin
        rtm_test_ctx_boundaries test = new(env);
        return test;
      end
      rtm_test_ctx_random::match_ctx(name): begin
        rtm_test_ctx_random test = new(env, name);
        return test;
      end
      "target_two_camera": begin
        rtm_test_target_two_camera test = new(env);
        return test;
      end
      "ctx_high_halted": begin
        rtm_test_ctx_high_halted test = new(env);
        return test;
      end
      "ctx_high_flood": begin
        rtm_test_ctx_high_flood test = new(env);
        return test;
      end
      "ctx_abort": begin
        rtm_test_ctx_abort test = new(env, 0);
        return test;
      end
      "ctx_abort_spill": begin
        rtm_test_ctx_abort test = new(env, 1);
        return test;
      end
      "ctx_global_abort": begin
        rtm_test_ctx_global_abort test = new(env);
        return test;
      end
      "ctx_deadline": begin
        rtm_test_ctx_deadline test = new(env, 0);
        return test;
      end
      "ctx_deadline_no_flow": begin
        rtm_test_ctx_deadline test = new(env, 1);
        return test;
      end
      "ctx_deadline_after_grad": begin
        rtm_test_ctx_deadline_after_grad test = new(env);
        return test;
      end
      "ctx_deadline_after_grad_spad": begin
        rtm_test_ctx_deadline_after_grad test = new(env, 1);
        return test;
      end
      "ctx_traffic_tri": begin
        rtm_test_ctx_traffic_tri test = new(env, 4);
        return test;
      end
      "ctx_traffic_tri_level3": begin
        rtm_test_ctx_traffic_tri test = new(env, 3);
        return test;
      end
      "ctx_traffic_level3": begin
        rtm_test_ctx_traffic_tri test = new(env, 3, 0);
        return test;
      end
      "ctx_saved_level2", "ctx_saved_new_level", "ctx_saved_level_start", "ctx_saved_abort": begin
        rtm_test_ctx_saved test = new(env, name);
        return test;
      end
      "ctx_saved_striped": begin
        rtm_test_ctx_saved_striped test = new(env);
        return test;
      end
      "ctx_bsw": begin
        rtm_test_ctx_bsw test = new(env);
        return test;
      end
      "ctx_abort_batch": begin
        rtm_test_ctx_abort_batch test = new(env);
        return test;
      end
      "ctx_abort_race": begin
        rtm_test_ctx_abort_race test = new(env);
        return test;
      end
      "pair_preempt_boundaries": begin
        rtm_test_ctx_boundaries test = new(env, 200);
        return test;
      end
      "pair_final_lag": begin
        rtm_test_pair_final_lag test = new(env);
        return test;
      end
      "pair_reset_abort": begin
        rtm_test_pair_reset_abort test = new(env);
        return test;
      end
      "pair_deadline": begin
        rtm_test_pair_deadline test = new(env);
        return test;
      end
      "pair_limit": begin
        rtm_test_pair_limit test = new(env);
        return test;
      end
      "chain_stripe_vs_unstriped": begin
        rtm_test_chain_stripe_vs_unstriped test = new(env);
        return test;
      end
      "chain_stripe_levels": begin
        rtm_test_chain_stripe_levels test = new(env);
        return test;
      end
      "reset_one_cycle_1", "reset_one_cycle_2": begin
        rtm_test_reset_one_cycle test = new(env, name);
        return test;
      end
      "pyr_4095_rows": begin
        rtm_test_tall_pyramid test = new(env);
        return test;
      end
      "deadline_no_flow_cycles": begin
        rtm_test_no_flow_cycles test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
