# Formal proofs

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 2

# Proofs and covers, as proof:task of formal/<proof>/<proof>.sby, the
# longest first so that the parallel runs finish together
FORMAL_RUNS := \
  dma:window dma:route iter_stage:centre iter_stage:w6h3 iter_stage:w5h4 dma:cover \
  pack:prove pack:bmc_wide dma:read dma:write dma:read_legal dma:write_legal dma:ready \
  dma:drain spad:prove spad:cover \
  iter_stage:w4h3 iter_stage:w4h2 iter_stage:cover pack:cover \
  fifo:flop fifo:ram fifo:cover_flop fifo:cover_ram

.PHONY: formal
formal:
	bash formal/run_formal.sh $(FORMAL_DIR) $(FORMAL_TIMEOUT) $(FORMAL_JOBS) $(FORMAL_RUNS)
