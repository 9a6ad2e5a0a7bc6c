# Formal proofs

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 2

# Proofs and covers, as proof:task of formal/<proof>/<proof>.sby, the
# longest first so that the parallel runs finish together. The tasks of
# FORMAL_LONG_RUNS take 5 to 25 minutes each, or vary by more than ten times
# between runs, and run in make formal-long, outside make ci, to keep CI on
# two cores within its time. iter_pair:final and iter_pair:solve, the solver
# pair under free stalls, take 13 to 23 minutes each and are among them, and
# the pair's covers, routing checks, stage stream checks and passes at each
# width, and the stage hand-off at the pair's widest chain range, about 12
# CPU-minutes together, run there too to keep CI on two cores within its
# limit. So do the larger sizes of the stage and chain control proofs
# (iter_stage:w6h3 and w5h4, iter_chain:w8h2), because make formal proves the
# same properties at 4 x 2 and 4 x 3 pixels. spad:prove_full and
# spad:cover_full, the request order at the eleven channels of the design, do not
# finish within FORMAL_TIMEOUT and are left out.
FORMAL_RUNS := \
  sched:bug_spill \
  dma:copy_cover dma:copy_restore dma:copy_spill \
  dma:limit_cover dma:route dma:window dma:window_wr4 iter_stage:centre \
  dma:copy_axi dma:limit_context_cover dma:limit_context dma:copy_drain dma:copy_hidden \
  dma:cover seq:windows_nopost seq:windows csr:fields csr:queues csr:fields_ctx1 csr:queues_ctx1 \
  pack:prove pack:bmc_wide dma:write dma:write_wr4 dma:read dma:walk_wr_long dma:read_legal \
  dma:walk_rd dma:walk_wr dma:walk_wr4 dma:write_legal dma:ready \
  iter_chain:w8h3 iter_chain:w4h3 iter_chain:w4h2 \
  iter_chain:cover iter_chain:bug_count \
  iter_pair:final_tall iter_pair:solve_skew iter_pair:final_skew iter_pair:solve_tall \
  iter_pair:bug_depth iter_pair:start_final iter_pair:chain_feed iter_pair:start_solve \
  iter_pair:bug_lead iter_pair:bug_feed iter_pair:hold iter_pair:bug_hold \
  dma:drain iter_hold:chain dma:walk_wr_long_cover dma:walk_wr_cover dma:walk_wr4_cover dma:ids_cover dma:ids \
  dma:limit_prove dma:walk_cover spad:prove spad:cover \
  iter_stage:w4h3 iter_stage:w4h2 iter_stage:cover pack:cover pack:two_wide \
  pack:two_prove pack:two_prove8 pack:two_cover \
  iter_hold:stage iter_hold:bug_s_reg fifo:flop fifo:ram fifo:cover_flop fifo:cover_ram \
  csr:cover seq:cover spad:resp spad:resp_cover iter_hold:bug_new_reg equiv:grad_bug \
  slice:prove slice:cover slice:bug_ready slice:bug_entry \
  sched:bug_count sched:bug_allow sched:bug_close sched:bug_prefer sched:switch sched:bug_take sched:bug_boundary \
  dma:bug_copy_order dma:bug_copy_drain dma:bug_copy_axi dma:bug_copy_hidden dma:bug_limit_context

FORMAL_LONG_RUNS := sched:image sched:restore sched:cover_image \
  sched:cover sched:bug_restore sched:batch sched:return \
  iter_chain:stall iter_chain:stall_cover iter_chain:bug_shift dma:copy_switch_cover \
  iter_pair:final iter_pair:solve iter_pair:cover iter_pair:route_final iter_pair:route_solve \
  iter_pair:final_w16 iter_pair:final_w15 iter_pair:final_w13 iter_pair:final_w12 \
  iter_pair:final_w11 iter_pair:final_w10 iter_pair:stages_final iter_pair:stages_solve \
  iter_chain:w10h3 iter_stage:w6h3 iter_stage:w5h4 iter_chain:w8h2

# Start each task as a make job of its own, in the order of the list. Under
# make -j the tasks take job slots like every other job of the build, so
# FORMAL_JOBS only sets the tasks at once of a make without -j.
formal_jobs = $(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS))

.PHONY: formal formal-long
formal: formal_list = $(FORMAL_RUNS)
formal-long: formal_list = $(FORMAL_LONG_RUNS)
formal formal-long:
	@rm -f $(foreach run,$(formal_list),$(FORMAL_DIR)/$(subst :,-,$(run)).result)
	@$(MAKE) --no-print-directory -k $(formal_jobs) $(addprefix formal-task/,$(subst :,/,$(formal_list))) || true
	@bash formal/run_formal.sh summary $(FORMAL_DIR) $(formal_list)

formal-task/%:
	@bash formal/run_formal.sh task $(FORMAL_DIR) $(FORMAL_TIMEOUT) $(subst /,:,$*)
