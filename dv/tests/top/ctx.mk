# Two camera contexts: preemption at every kind of pass boundary, random jobs
# on both contexts in every scheduling mode, and a full-size run outside CI

CTX_RANDOM_SEEDS ?= 1 2
CTX_RANDOM_TESTS := $(addprefix ctx_random_,$(CTX_RANDOM_SEEDS))

# Level 1 of the boundary job is striped in the striped build
TOP_TESTS_default += ctx_preempt_boundaries $(CTX_RANDOM_TESTS)
TOP_TESTS_striped += ctx_preempt_boundaries
TOP_TESTS_no_spad += ctx_random_1

# The random runs draw the pictures of the single-context random runs. This
# fragment is read before random.mk, so the folder is named in full.
CTX_RANDOM_RUNS := $(addprefix $(TOP_DIR)/default/,$(addsuffix .run,$(CTX_RANDOM_TESTS))) \
  $(TOP_DIR)/no_spad/ctx_random_1.run
$(CTX_RANDOM_RUNS): $(TOP_DIR)/cases/random/.done
$(CTX_RANDOM_RUNS): TOP_RUN_ARGS += +TIMEOUT=6000000
$(TOP_DIR)/default/ctx_preempt_boundaries.run $(TOP_DIR)/striped/ctx_preempt_boundaries.run: \
  TOP_RUN_ARGS += +TIMEOUT=8000000

# Directed tests of the design review findings
TOP_TESTS_default += ctx_high_halted ctx_high_flood ctx_abort ctx_abort_spill ctx_global_abort \
  ctx_deadline ctx_deadline_no_flow ctx_traffic_tri ctx_traffic_tri_level3

# Saved planes: a second SPILL at one level copies only the planes written since
TOP_TESTS_default += ctx_traffic_level3 ctx_saved_level2 ctx_saved_new_level ctx_saved_level_start \
  ctx_saved_abort
TOP_TESTS_no_spad += ctx_high_flood

# Level 3 of the job is striped in the striped build and held in its scratchpad
TOP_TESTS_striped += ctx_saved_striped
$(TOP_DIR)/striped/ctx_saved_striped.run: $(TOP_DIR)/cases/.directed

# A low job whose coarsest level is striped, preempted at the boundary after
# its GRAD and then ended without flow by the deadline check. In the second
# test that level is held in the scratchpad, so A(l) is spilled and restored.
TOP_TESTS_striped += ctx_deadline_after_grad ctx_deadline_after_grad_spad
$(TOP_DIR)/striped/ctx_deadline_after_grad.run $(TOP_DIR)/striped/ctx_deadline_after_grad_spad.run: \
  $(TOP_DIR)/cases/.directed

# Boundary cycles of a preemption, against B_sw and W_h
TOP_TESTS_default += ctx_bsw

# A new job of the high context after its abort during a batch
TOP_TESTS_default += ctx_abort_batch

# Aborts of the high context swept over the cycles after each low pass end
TOP_TESTS_default += ctx_abort_race

# Two default jobs at full size, one at a time, outside CI
TARGET_TWO_CAMERA_TIMEOUT ?= 14400

.PHONY: target-two-camera

target-two-camera: $(TOP_DIR)/default/obj/Vrtm_tb $(TOP_DIR)/cases/.full
	$(MAKE) --no-print-directory TOP_TIMEOUT=$(TARGET_TWO_CAMERA_TIMEOUT) \
	  TOP_RUN_ARGS=+TIMEOUT=30000000 $(TOP_DIR)/default/target_two_camera.run
	@tail -n 30 $(TOP_DIR)/default/target_two_camera.log
	@[ "$$(cat $(TOP_DIR)/default/target_two_camera.result)" = pass ]
