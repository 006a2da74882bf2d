# Gongga-ATS build and test targets. Tool commands live in tools/flow.mk.
include tools/flow.mk
include syn/asap7.mk
FORMAL_BUILD = $(BUILD)/formal
include formal/formal.mk
include dv/cov/cov.mk

.DEFAULT_GOAL := check
FLOW_HOME ?= /opt/orfs/flow
NPROC := $(shell nproc)

BUILD ?= build
FILELIST := rtl/gg.f
TOP := gg_top
MIN_PARAMS := EN_SGATE=0 EN_CBS=0 EN_TAS=0 EN_FRER=0 EN_PREEMPT=0 EN_CUT=0
BUILDS := full min
params_full :=
params_min := $(MIN_PARAMS)

.PHONY: all check check-rest regress lint elab test mutants synth synth-units synth-run pnr pnr-synth pnr-unit pnr-unit-synth \
  pnr-part-top pnr-layout pnr-signoff pnr-equivalence pnr-gate-list pnr-gate-test pnr-gate-reset pnr-summary clean

all: check

# The per-landing checks, sized from the cores present. nproc counts the cores
# of the affinity mask, so a run under taskset gets job counts that fit.
# The proofs start at once, at normal priority, with FORMAL_JOBS tasks: the
# queue order proof needs a core of its own to stay under half of its limit.
# Lint and elaboration come next, side by side. Then coverage and the tests run
# at the same time, each with a job per core: coverage has the longest chain
# (the top-level build), so it runs at a higher priority than the tests, which
# fill the cores it leaves. The mutants follow the tests, whose times order
# them. The check fails if any part fails, and it waits for the proofs before
# it ends.
CORES := $(shell nproc)
FORMAL_JOBS ?= $(if $(filter 1 2 3,$(CORES)),1,$(if $(filter 4 5,$(CORES)),2,3))
TEST_JOBS ?= $(CORES)
MUTANT_JOBS ?= $(CORES)
CHECK_COV_JOBS ?= $(CORES)

check:
	@echo "check: $(CORES) cores, $(FORMAL_JOBS) proof tasks at a time"
	@python3 formal/run.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS) & proofs=$$!; \
	  nice -n 5 $(MAKE) --no-print-directory check-rest; status=$$?; \
	  wait $$proofs || status=1; exit $$status

check-rest:
	@$(MAKE) --no-print-directory -j2 lint elab
	@$(MAKE) --no-print-directory coverage COV_JOBS=$(CHECK_COV_JOBS) & coverage=$$!; \
	  nice -n 5 $(MAKE) --no-print-directory test; status=$$?; \
	  nice -n 5 $(MAKE) --no-print-directory mutants || status=1; \
	  wait $$coverage || status=1; exit $$status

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

# Without TESTS every test runs but those of group regress
test:
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(TEST_JOBS) \
	  $(if $(TESTS),$(TESTS),--skip regress)

# The release regression: the tests of group regress (the long tests and the
# random and release tests at the parameter corners), and coverage of every
# test with the corner builds beside them, each with a job per core.
regress:
	@echo "regress: $(CORES) cores"
	@$(MAKE) --no-print-directory coverage-regress COV_JOBS=$(CHECK_COV_JOBS) & coverage=$$!; \
	  nice -n 5 python3 dv/run_tests.py --build $(BUILD)/regress/test --jobs $(TEST_JOBS) regress; \
	  status=$$?; wait $$coverage || status=1; exit $$status

# The times of the last make test put the longest mutants first
mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --times $(BUILD)/test/times.txt

# Full-size synthesis and timing at the slow corner
JOBS ?= 4
SYNTH_COMMON = SYNTH_LIBS='$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
  SYNTH_SDC=syn/constraints.sdc SYNTH_DONT_USE='$(ASAP7_DONT_USE)' SYNTH_THREADS=$(JOBS)

synth: SYNTH_TOP = $(TOP)
synth: SYNTH_DIR = $(BUILD)/synth
synth: SYNTH_FILELIST = $(BUILD)/synth/design.f
synth:
	mkdir -p $(SYNTH_DIR)
	python3 syn/filelist.py $(FILELIST) > $(SYNTH_FILELIST)
	$(MAKE) --no-print-directory synth-run $(SYNTH_COMMON) SYNTH_TOP=$(SYNTH_TOP) \
	  SYNTH_DIR=$(SYNTH_DIR) SYNTH_FILELIST=$(SYNTH_FILELIST)
	python3 syn/timing_summary.py $(SYNTH_DIR)
	$(MAKE) --no-print-directory synth-units

# The same build with every unit kept whole, for cells, area and registers by unit
synth-units:
	mkdir -p $(BUILD)/synth/units
	python3 syn/filelist.py $(FILELIST) > $(BUILD)/synth/units/design.f
	$(MAKE) --no-print-directory synth-run $(SYNTH_COMMON) SYNTH_TOP=$(TOP) \
	  SYNTH_DIR=$(BUILD)/synth/units SYNTH_FILELIST=$(BUILD)/synth/units/design.f \
	  SYNTH_KEEP_MODULES='$(PNR_UNITS)'
	python3 syn/unit_report.py $(BUILD)/synth/units

synth-run:
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -30 $(SYNTH_DIR)/synth.log; exit 1; }

# Reduced build: the whole top is synthesized and run at gate level. It is far
# past what one layout run takes, so each unit is laid out and proved alone.
PNR_PARAMS := NUM_PORTS=4 NUM_INST=64 NUM_CELLS=1024 EN_SGATE=0 EN_CBS=0 EN_TAS=0 EN_FRER=0 EN_PREEMPT=0 EN_CUT=0
PNR_DIR = $(BUILD)/pnr
PNR_NETLIST = $(CURDIR)/$(PNR_DIR)/synth/$(TOP).v
PNR_KEEP_NETS := rst_n_sync ats_qm_item*
# The testbench leaves out its probes into the design's internals at gate level
GATE_SIM_OPTS = $(foreach p,$(PNR_PARAMS),$(SIM_PARAM_OPT)$(p)) $(SIM_DEFINE_OPT)GG_GATE_LEVEL \
  $(GATE_SIM_FLAGS)

PNR_UNITS := gg_qm gg_psfp gg_lkp gg_txsel gg_bm gg_ats gg_csr gg_frer gg_tb gg_tx gg_rx
unit_params_gg_rx := PORT_ID=1
unit_params_gg_tx := PORT_ID=0
unit_params_gg_txsel := PORT_ID=1 EN_CBS=1 EN_TAS=1 PMAC=1 PMAC_SRC=4 NUM_SRC=5
unit_params_gg_bm := NUM_PORTS=4 NUM_SRC=5 PMAC_PORTS=2 NUM_CELLS=1024
unit_params_gg_tb := NUM_PORTS=4 NUM_SRC=5 PMAC_PORTS=2
unit_params_gg_csr := NUM_PORTS=4 NUM_INST=64 NUM_CELLS=1024 PMAC_PORTS=2
unit_params_gg_ats := NUM_PORTS=4 NUM_INST=64
unit_params_gg_lkp := NUM_PORTS=4 NUM_INST=64
unit_params_gg_psfp := NUM_PORTS=4 NUM_SRC=5 PMAC_PORTS=2 NUM_INST=64 EN_SGATE=1
unit_params_gg_frer := NUM_INST=64 EN_FRER=1
unit_params_gg_qm := NUM_PORTS=4 NUM_SRC=5 PMAC_PORTS=2 NUM_CELLS=1024

UNIT ?= gg_bm
UNIT_DIR = $(PNR_DIR)/units/$(UNIT)
UNIT_NETLIST = $(CURDIR)/$(UNIT_DIR)/synth/$(UNIT).v
# The stock flow runs its stages one at a time, also under make -j, because it
# would otherwise start the GDS merge and the final report on one layout at once.
ORFS = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT) \
  WORK_HOME=$(CURDIR)/$(UNIT_DIR)/orfs NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(UNIT_NETLIST) $(LAYOUT_VARS)
ORFS_RESULTS = $(UNIT_DIR)/orfs/results/asap7/$(UNIT)/base
ORFS_REPORTS = $(UNIT_DIR)/orfs/reports/asap7/$(UNIT)/base

# The release check. Every part writes its own log and exit status, so a
# failing unit never stops the others, and the summary fails the target when
# any status is missing or not zero. Units run side by side under make -j,
# longest first (make -j3 pnr JOBS=2).
PNR_UNIT_PARTS := $(addprefix pnr-part-,$(PNR_UNITS))
.PHONY: $(PNR_UNIT_PARTS)
run_part = $(MAKE) --no-print-directory $(1) > $(2).log 2>&1; echo $$? > $(2).status

pnr: pnr-part-top $(PNR_UNIT_PARTS)
	$(MAKE) --no-print-directory pnr-summary

pnr-part-top:
	rm -rf $(PNR_DIR)/synth $(PNR_DIR)/gate $(PNR_DIR)/pnr-synth.* $(PNR_DIR)/pnr-gate-*
	mkdir -p $(PNR_DIR)
	$(call run_part,pnr-synth,$(PNR_DIR)/pnr-synth)
	if [ "$$(cat $(PNR_DIR)/pnr-synth.status)" = 0 ]; then \
	  $(call run_part,pnr-gate-test,$(PNR_DIR)/pnr-gate-test); \
	  $(call run_part,pnr-gate-reset,$(PNR_DIR)/pnr-gate-reset); \
	fi
	@echo "pnr: reduced top done"

$(PNR_UNIT_PARTS): pnr-part-%:
	rm -rf $(PNR_DIR)/units/$*
	mkdir -p $(PNR_DIR)/units/$*
	$(call run_part,pnr-unit UNIT=$*,$(PNR_DIR)/units/$*/pnr-unit)
	@echo "pnr: $* done, exit $$(cat $(PNR_DIR)/units/$*/pnr-unit.status)"

pnr-summary:
	python3 syn/pnr_summary.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

pnr-synth:
	mkdir -p $(PNR_DIR)/synth
	python3 syn/filelist.py $(FILELIST) > $(PNR_DIR)/synth/design.f
	$(MAKE) --no-print-directory synth-run $(SYNTH_COMMON) SYNTH_TOP=$(TOP) \
	  SYNTH_DIR=$(PNR_DIR)/synth SYNTH_FILELIST=$(PNR_DIR)/synth/design.f \
	  SYNTH_PARAMS='$(PNR_PARAMS)' SYNTH_KEEP_NETS='$(PNR_KEEP_NETS)'
	python3 syn/timing_summary.py $(PNR_DIR)/synth

# The steps of one unit run in order, also under make -j
pnr-unit:
	$(MAKE) --no-print-directory pnr-unit-synth
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-signoff
	$(MAKE) --no-print-directory pnr-equivalence

pnr-unit-synth:
	mkdir -p $(UNIT_DIR)/synth
	python3 syn/filelist.py $(FILELIST) > $(UNIT_DIR)/synth/design.f
	$(MAKE) --no-print-directory synth-run $(SYNTH_COMMON) SYNTH_TOP=$(UNIT) \
	  SYNTH_DIR=$(UNIT_DIR)/synth SYNTH_FILELIST=$(UNIT_DIR)/synth/design.f \
	  SYNTH_PARAMS='$(unit_params_$(UNIT))' SYNTH_STAGES=$(UNIT_DIR)/synth/stages
	python3 syn/timing_summary.py $(UNIT_DIR)/synth

pnr-layout:
	test -s $(UNIT_NETLIST)
	rm -rf $(UNIT_DIR)/orfs $(UNIT_DIR)/signoff.log $(UNIT_DIR)/equivalence.log
	$(ORFS) finish > $(UNIT_DIR)/layout.log 2>&1 || { tail -40 $(UNIT_DIR)/layout.log; exit 1; }

pnr-signoff:
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl > $(UNIT_DIR)/signoff.log 2>&1 \
	  || { tail -20 $(UNIT_DIR)/signoff.log; exit 1; }
	cat $(ORFS_REPORTS)/signoff.rpt

pnr-equivalence:
	$(EQUIV_CMD) $(UNIT_DIR)/equivalence $(UNIT) $(UNIT_DIR)/synth/design.f \
	  $(ORFS_RESULTS)/6_final.v $(UNIT_DIR)/synth/stages '$(unit_params_$(UNIT))' $(JOBS) \
	  $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) > $(UNIT_DIR)/equivalence.log 2>&1 \
	  || { tail -20 $(UNIT_DIR)/equivalence.log; exit 1; }
	tail -5 $(UNIT_DIR)/equivalence.log

# Gate-level runs of the synthesized netlist with the cell and macro models
pnr-gate-list:
	mkdir -p $(PNR_DIR)/gate
	sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $(PNR_NETLIST) > $(PNR_DIR)/gate/netlist.v
	python3 syn/gate_nets.py $(PNR_NETLIST) ats_qm_item item_bits \
	  > $(PNR_DIR)/gate/gg_top_kept_item.svh
	{ echo +incdir+$(PNR_DIR)/gate; echo rtl/gg_pkg.sv; cat rtl/models/models.f; \
	  ls $(ASAP7_CELL_MODELS); echo $(PNR_DIR)/gate/netlist.v; \
	  echo dv/gate/gg_top_gates.sv; } > $(PNR_DIR)/gate/gates.f
	{ echo -f $(PNR_DIR)/gate/gates.f; grep -v '^-f rtl/gg.f' dv/tb/tb.f; } > $(PNR_DIR)/gate/top.f
	{ echo -f $(PNR_DIR)/gate/gates.f; echo dv/gate/tb_gate_reset.sv; } > $(PNR_DIR)/gate/reset.f

pnr-gate-test: pnr-gate-list
	$(SIM_CMD) -f $(PNR_DIR)/gate/top.f $(SIM_TOP_OPT) tb_top $(SIM_SEED_OPT) 1 \
	  $(GATE_SIM_OPTS) +test=smoke > $(PNR_DIR)/gate/top_smoke.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/gate/top_smoke.log; exit 1; }
	grep -q '^TEST PASSED' $(PNR_DIR)/gate/top_smoke.log
	tail -3 $(PNR_DIR)/gate/top_smoke.log

pnr-gate-reset: pnr-gate-list
	$(SIM_CMD) -f $(PNR_DIR)/gate/reset.f $(SIM_TOP_OPT) tb_gate_reset $(SIM_SEED_OPT) 1 \
	  $(GATE_SIM_OPTS) > $(PNR_DIR)/gate/reset.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/gate/reset.log; exit 1; }
	grep -q '^TEST PASSED' $(PNR_DIR)/gate/reset.log
	tail -3 $(PNR_DIR)/gate/reset.log

clean:
	rm -rf $(BUILD)
