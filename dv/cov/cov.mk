# Line and branch coverage of the RTL under Verilator
BUILD ?= build
COV_JOBS ?= 3
COV_TESTS ?=
COV_SKIP ?=

.PHONY: coverage

coverage:
	python3 dv/cov/run_cov.py --build $(BUILD)/cov --jobs $(COV_JOBS) --default-build \
	  $(foreach name,$(COV_SKIP),--skip $(name)) $(COV_TESTS)
