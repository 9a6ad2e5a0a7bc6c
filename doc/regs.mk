# Register header check

PYTHON ?= python3

UNIT_TESTS += check-regs

.PHONY: check-regs

check-regs:
	$(PYTHON) scripts/check_regs.py --defs rtl/rtm_defs.vh --top rtl/rtm_top.v --header include/rtm_regs.h
