# Double-precision model, test sequences, word lengths and accuracy

PYTHON ?= python3
CASES_SMALL := $(BUILD)/cases/small
CASES_FULL := $(BUILD)/cases/full

.PHONY: cases wordlength accuracy accuracy-full

cases:
	$(PYTHON) dv/tests/cases/gen_cases.py --out $(CASES_SMALL) --width 256 --height 192

wordlength: cases
	$(PYTHON) dv/pymodel/wordlength.py --cases $(CASES_SMALL) --names tr_3,tr_16,zoom --levels 4 --caps 16,16,16,16

accuracy: cases model
	$(PYTHON) dv/pymodel/accuracy.py --cases $(CASES_SMALL) --model $(BUILD)/model/rtm_model_run --levels 4

accuracy-full: model
	$(PYTHON) dv/tests/cases/gen_cases.py --out $(CASES_FULL) --width 1920 --height 1080
	$(PYTHON) dv/pymodel/accuracy.py --cases $(CASES_FULL) --model $(BUILD)/model/rtm_model_run --levels 4

.PHONY: coefficients
coefficients:
	$(PYTHON) dv/pymodel/coefficients.py
