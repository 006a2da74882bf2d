# Gongga-ATS build and test targets. Tool commands live in tools/flow.mk.
include tools/flow.mk

BUILD ?= build
FILELIST := rtl/gg.f
TOP := gg_top
MIN_PARAMS := EN_SGATE=0 EN_CBS=0 EN_TAS=0
BUILDS := full min
params_full :=
params_min := $(MIN_PARAMS)

.PHONY: all check lint elab test clean

all: check

check: lint elab test

lint:
	@for b in $(BUILDS); do \
	  p="$(params_full)"; [ $$b = min ] && p="$(params_min)"; \
	  echo "lint: $$b build"; \
	  verilator --lint-only -Wall -Wpedantic -f $(FILELIST) --top-module $(TOP) \
	    $$(for x in $$p; do echo -G$$x; done) rtl/lint.vlt || exit 1; \
	  slang -q -f $(FILELIST) --top $(TOP) $$(for x in $$p; do echo -G $$x; done) || exit 1; \
	done

elab:
	@for b in $(BUILDS); do \
	  p="$(params_full)"; [ $$b = min ] && p="$(params_min)"; \
	  echo "elab: $$b build"; \
	  $(ELAB_CMD) $(ELAB_TOP_OPT) $(TOP) -f $(FILELIST) \
	    $$(for x in $$p; do echo $(ELAB_PARAM_OPT)$$x; done) || exit 1; \
	done

test:
	python3 dv/run_tests.py --build $(BUILD)/test $(TESTS)

clean:
	rm -rf $(BUILD)
