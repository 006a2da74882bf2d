# Line and branch coverage of the RTL under Verilator
BUILD ?= build
# Job slots, by default one per core this make may run on
COV_JOBS ?=
COV_TESTS ?=
# Tests or groups left out of coverage
COV_SKIP ?= regress
COV_PARAM_BUILDS ?= none
COV_LEFT_OUT ?= dv/cov/left_out.list

.PHONY: coverage coverage-regress

# The default builds of every testbench, with the tests of make check
coverage:
	python3 dv/cov/run_cov.py --build $(BUILD)/cov $(if $(COV_JOBS),--jobs $(COV_JOBS)) --param-builds $(COV_PARAM_BUILDS) \
	  --left-out "$(COV_LEFT_OUT)" \
	  $(foreach name,$(COV_SKIP),--skip $(name)) $(COV_TESTS)

# Every test, with the top-level corner builds of dv/cov/corners.txt
coverage-regress:
	python3 dv/cov/run_cov.py --build $(BUILD)/regress/cov $(if $(COV_JOBS),--jobs $(COV_JOBS)) --param-builds top \
	  --left-out "" $(COV_TESTS)
