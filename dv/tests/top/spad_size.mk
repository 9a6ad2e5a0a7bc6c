# Scratchpad of the layout build: 32 KiB, 8 stages, 240-pixel lines

TOP_VARIANTS += spad32
TOP_PARAMS_spad32 := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=240 -GSPAD_EN=1 -GSPAD_KIB=32 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_spad32 := spad_fit gls_one_job
$(TOP_DIR)/spad32/spad_fit.run $(TOP_DIR)/spad32/gls_one_job.run: $(TOP_DIR)/cases/.directed
