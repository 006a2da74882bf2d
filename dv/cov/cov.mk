# Line and branch coverage of the RTL under Verilator
BUILD ?= build
COV_JOBS ?= 3
COV_TESTS ?= top unit_ats lkp csr tx ram_wrappers
COV_SKIP ?= corners top_line_rate top_flood_oversubscribed

.PHONY: coverage

coverage:
	python3 dv/cov/run_cov.py --build $(BUILD)/cov --jobs $(COV_JOBS) \
	  $(foreach name,$(COV_SKIP),--skip $(name)) $(COV_TESTS)
