# Toile-FEC lint, elaboration, tests and unit synthesis

SHELL := bash
.SHELLFLAGS := -o pipefail -c

# tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERIBLE_FORMAT ?= verible-verilog-format

# Shipped builds. Each has its file list rtl/<build>.f, which holds only its
# own files, so every unit build reads rtl/common.f first. The top module is
# tf_<build> (tf_top for the tf_top build) unless TOPS_<build> lists others.
BUILDS := common dma qm rr map eng sch out enc dmp tf_top
TOPS_common := tf_fifo tf_ram_1rw tf_ram_1r1w tf_rst_sync tf_qpp_check
TOPS_dmp := tf_dmp tf_dmp_arb tf_dmp_job
TOPS_map := tf_map tf_map_tail tf_maxstar
TOPS_eng := tf_eng tf_ilv tf_itc
TOPS_out := tf_out tf_out_stats
build_lists = $(if $(filter common tf_top,$(1)),-f rtl/$(1).f,-f rtl/common.f -f rtl/$(1).f)
build_tops = $(or $(TOPS_$(1)),$(if $(filter tf_%,$(1)),$(1),tf_$(1)))

INCLUDE_DIR := rtl/include
BUILD_DIR := build

VERILATOR_LINT_FLAGS := --lint-only -Wall +incdir+$(INCLUDE_DIR) rtl/lint/verilator.vlt
SLANG_FLAGS := -q -Wextra -Werror +incdir+$(INCLUDE_DIR)

# Elaboration fails on a latch, a combinational loop, an undriven net or a
# net with several drivers. The checks run again after flattening to catch
# loops that pass through module ports.
ELAB_LATCHES := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
ELAB_SCRIPT = read_slang +incdir+$(INCLUDE_DIR) $(call build_lists,$(1)) --top $(2); \
	hierarchy -check -top $(2); proc; select -assert-none $(ELAB_LATCHES); \
	check -assert; flatten; check -assert

# Parallelism follows the core count. A test is mostly one simulation
# thread, and a mutant row builds with two threads and then simulates with
# one, so rows run on about two thirds of the cores. Under make -jN (as in
# ci) the test and mutant runners take a token of make's job server for
# every job beyond their first instead.
NPROC := $(shell nproc 2>/dev/null || echo 2)
TEST_JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 2400
TESTS ?=
# COVERAGE=1 builds every simulation with line, branch and cover-point
# counters and keeps each test's data in build/coverage/data
COVERAGE ?= 0

# Every Verilator build compiles through ccache when it is installed, with
# the cache under build/. A mutant's copy of a testbench then compiles only
# the generated files that its change touches.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD_DIR)/ccache
endif

.PHONY: all lint elab test coverage coverage-report ci ci-checks format synth synth-unit elab-macros mutants accuracy pnr gate
all: ci

# The checks run side by side on CI_JOBS cores. -k runs every check to its
# end, so one failure does not hide another.
CI_JOBS ?= $(NPROC)
ci:
	@echo "ci: $(CI_JOBS) jobs, started $$(date +%T)"
	+$(MAKE) -k -j$(CI_JOBS) ci-checks FORMAL_JOBS=1
	@echo "ci: ended $$(date +%T)"
	@if [ -n "$(OBJCACHE)" ]; then ccache --show-stats | grep -E -i 'hits|misses' | head -4; fi

# The runners start first, so the long top-level build and tests get going
# before lint and elaboration fill the other cores.
ci-checks: test mutants formal lint elab

# lint and elab, one rule per build and top
define build_checks
.PHONY: lint-$(1)-$(2) elab-$(1)-$(2)
lint-$(1)-$(2):
	@mkdir -p $(BUILD_DIR)/lint/$(1)
	@log=$(BUILD_DIR)/lint/$(1)/$(2).verilator.log; \
	if $(VERILATOR) $(VERILATOR_LINT_FLAGS) $(call build_lists,$(1)) --top-module $(2) > $$$$log 2>&1; \
	then echo "lint verilator $(1) $(2): ok"; \
	else cat $$$$log; echo "lint verilator $(1) $(2): failed"; exit 1; fi
	@log=$(BUILD_DIR)/lint/$(1)/$(2).slang.log; \
	if $(SLANG) $(SLANG_FLAGS) $(call build_lists,$(1)) --top $(2) > $$$$log 2>&1; \
	then echo "lint slang $(1) $(2): ok"; \
	else cat $$$$log; echo "lint slang $(1) $(2): failed"; exit 1; fi

elab-$(1)-$(2):
	@mkdir -p $(BUILD_DIR)/elab/$(1)
	@log=$(BUILD_DIR)/elab/$(1)/$(2).log; \
	if $(YOSYS) -q -l $$$$log -p '$$(call ELAB_SCRIPT,$(1),$(2))' > /dev/null 2>&1 && \
	  ! grep -q 'Latch inferred' $$$$log; \
	then echo "elab $(1) $(2): ok"; \
	else grep -E -B2 -A12 'ERROR|Warning' $$$$log | head -60; echo "elab $(1) $(2): failed"; exit 1; fi
endef
$(foreach build,$(BUILDS),$(foreach top,$(call build_tops,$(build)),$(eval $(call build_checks,$(build),$(top)))))

lint: $(foreach build,$(BUILDS),$(foreach top,$(call build_tops,$(build)),lint-$(build)-$(top)))

elab: $(foreach build,$(BUILDS),$(foreach top,$(call build_tops,$(build)),elab-$(build)-$(top)))

# The top-level testbench build is on the critical path of the tests, so it
# gets half of the cores.
TB_BUILD_JOBS ?= $(shell echo $$(( $(NPROC) > 3 ? $(NPROC) / 2 : 2 )))
test:
	+$(PYTHON) dv/run_tests.py -j $(TEST_JOBS) --build-jobs $(TB_BUILD_JOBS) \
		--timeout $(TEST_TIMEOUT) $(if $(filter 1,$(COVERAGE)),--coverage) $(TESTS)

# Line and branch coverage of rtl/ and the cover points, from the data of the
# last COVERAGE=1 run of the whole test list. The report also runs after a
# failed test step, and then fails itself on every test that did not pass.
# Coverage counters slow the top-level tests about 3.2 times, so the wall
# clock limit of a test is raised to keep top_fairness_1000_long inside it.
COVERAGE_TIMEOUT ?= 9000
coverage:
	$(MAKE) test COVERAGE=1 TEST_TIMEOUT=$(COVERAGE_TIMEOUT) || failed=1; \
	  $(MAKE) coverage-report && test -z "$$failed"

coverage-report:
	$(PYTHON) dv/coverage_report.py --out $(BUILD_DIR)/coverage

# SymbiYosys proofs under dv/formal, one line each with its engine, depth and
# time. An undecided proof, a failed one or a missing tool fails the target.
.PHONY: formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900
formal:
	$(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# reports files that verible-verilog-format would change, not part of ci
format:
	$(VERIBLE_FORMAT) --verify --inplace $$(find rtl dv -name '*.v' -o -name '*.sv' | sort)

# The macro build of the RAM wrappers against the ASAP7 macro libraries.
# Needs FLOW_HOME, so it is not part of ci. RAM_SIZES lists every shape of a
# RAM wrapper instance in tf_top, as width x depth.
RAM_SIZES := 17x560 14x560 56x140 8x560 32x19 192x70 208x74 208x32 54x32 64x140 \
	64x128 20x128 44x128 256x36 256x35 257x32 257x128 288x32 512x32 744x8
MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)
MACRO_READ = $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);)
elab-macros:
	@test -n "$(MACRO_LIBS)" || { echo "elab-macros: no macro libraries under FLOW_HOME"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab/macros
	@for ram in tf_ram_1rw tf_ram_1r1w; do for size in $(RAM_SIZES); do \
	  width=$${size%x*}; depth=$${size#*x}; out=$(BUILD_DIR)/elab/macros/$$ram-$$size; \
	  script="$(MACRO_READ) read_slang -DTF_ASAP7_MACROS +incdir+$(INCLUDE_DIR) -f rtl/common.f --top $$ram"; \
	  script="$$script -GWIDTH=$$width -GDEPTH=$$depth; hierarchy -check -top $$ram; proc;"; \
	  script="$$script "'select -assert-none $(ELAB_LATCHES); check -assert; flatten; check -assert;'; \
	  script="$$script tee -o $$out.stat stat"; \
	  if $(YOSYS) -q -l $$out.log -p "$$script" > /dev/null 2>&1; then \
	    macros=$$(grep -E -o '[0-9]+ +fake[a-z0-9_]+' $$out.stat | tr -s ' ' | paste -sd, -); \
	    echo "elab-macros $$ram $$size: $${macros:-flops}"; \
	  else tail -20 $$out.log; echo "elab-macros $$ram $$size: failed"; exit 1; fi; \
	done; done
	@out=$(BUILD_DIR)/elab/macros/tf_top; \
	script="$(MACRO_READ) read_slang -DTF_ASAP7_MACROS +incdir+$(INCLUDE_DIR) -f rtl/tf_top.f --top tf_top;"; \
	script="$$script hierarchy -check -top tf_top; flatten; tee -o $$out.stat stat"; \
	if $(YOSYS) -q -l $$out.log -p "$$script" > /dev/null 2>&1; then \
	  macros=$$(grep -E -o '[0-9]+ +fake[a-z0-9_]+' $$out.stat | tr -s ' ' | paste -sd, -); \
	  total=$$(grep -E -o '[0-9]+ +fake[a-z0-9_]+' $$out.stat | awk '{n += $$1} END {print n + 0}'); \
	  echo "elab-macros tf_top: $$total macros ($$macros)"; \
	else tail -20 $$out.log; echo "elab-macros tf_top: failed"; exit 1; fi

# Synthesis and worst paths of one unit on ASAP7, for example
#   make synth-unit UNIT=tf_ram_1rw UNIT_PARAMS="WIDTH 17 DEPTH 1120"
UNIT ?=
UNIT_PARAMS ?=
# the common leaves and the unit's own file list when there is one (rtl/map.f
# for tf_map), else the whole design
UNIT_OWN_LIST = $(wildcard rtl/$(UNIT:tf_%=%).f)
UNIT_FILE_LIST ?= $(if $(filter tf_top,$(UNIT)),rtl/tf_top.f,$(if $(UNIT_OWN_LIST),rtl/common.f $(UNIT_OWN_LIST),rtl/tf_top.f))
SYN_DIR = $(BUILD_DIR)/syn/$(UNIT)
SYN_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(SYN_DIR)/flow TF_UNIT=$(UNIT) TF_ROOT=$(CURDIR) \
	TF_VERILOG_FILES="$$($(PYTHON) syn/flist.py $(UNIT_FILE_LIST))" TF_TOP_PARAMS="$(UNIT_PARAMS)"

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT to a module name"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "synth-unit: FLOW_HOME does not point to OpenROAD-flow"; exit 1; }
	@mkdir -p $(SYN_DIR)
	$(SYN_FLOW) synth > $(SYN_DIR)/synth.log 2>&1 || { tail -30 $(SYN_DIR)/synth.log; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report_timing.tcl TF_REPORT_DIR=$(CURDIR)/$(SYN_DIR) \
	  > $(SYN_DIR)/timing.log 2>&1 || { tail -30 $(SYN_DIR)/timing.log; exit 1; }
	$(PYTHON) syn/worst_paths.py $(SYN_DIR) | tee $(SYN_DIR)/worst_paths.txt
	$(PYTHON) syn/unit_stats.py $(SYN_DIR)/flow/reports/asap7/$(UNIT)/base/synth_stat.txt \
	  | tee $(SYN_DIR)/unit_stats.txt

# Layout of every unit of syn/pnr/units.tsv, or of the one row UNIT=<unit>,
# with the stock OpenROAD flow from syn/pnr/config.mk and syn/constraint.sdc,
# through routing and the final report at the WC and BC corners. Every module
# named in the table is laid out on its own and cut from the units above it.
# The target fails when a unit misses timing, routing or DRC, or did not
# finish. Outside ci, hours.
PNR_TABLE = syn/pnr/units.tsv
PNR_UNITS := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(PNR_TABLE))
PNR_MODULES := $(sort $(shell awk -F'\t' '!/^\#/ && NF {print $$2}' $(PNR_TABLE)))
pnr_field = $(strip $(shell awk -F'\t' -v unit='$(UNIT)' '$$1 == unit {print $$$(1)}' $(PNR_TABLE)))
PNR_MODULE = $(call pnr_field,2)
PNR_DESIGN_PARAMS = $(filter-out -,$(call pnr_field,3))
PNR_PARAMS = $(if $(filter =,$(call pnr_field,4)),$(PNR_DESIGN_PARAMS),$(call pnr_field,4))
PNR_DIR = $(BUILD_DIR)/pnr/$(UNIT)
PNR_JOBS ?= 3
PNR_CORES ?= 3
# The flow writes some files of a step as side effects, so the steps of one
# unit run one at a time even under make -j.
PNR_FLOW = TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow TF_UNIT=$(PNR_MODULE) TF_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) \
	TF_VERILOG_FILES="$$($(PYTHON) syn/flist.py rtl/tf_top.f)" TF_TOP_PARAMS="$(PNR_PARAMS)" \
	TF_CUT="$(filter-out $(PNR_MODULE),$(PNR_MODULES))" TF_UTILIZATION=$(call pnr_field,5)

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not point to OpenROAD-flow"; exit 1; }
ifeq ($(UNIT),)
	@mkdir -p $(BUILD_DIR)/pnr
	$(PYTHON) syn/pnr_units.py $(PNR_TABLE)
	rm -f $(foreach unit,$(PNR_UNITS),$(BUILD_DIR)/pnr/$(unit)/summary.txt)
	+-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_report.py --summary $(BUILD_DIR)/pnr $(PNR_UNITS) > $(BUILD_DIR)/pnr/summary.txt; \
	  status=$$?; cat $(BUILD_DIR)/pnr/summary.txt; exit $$status
else
	@test -n "$(PNR_MODULE)" || { echo "pnr: no row $(UNIT) in $(PNR_TABLE)"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/summary.txt
	@# a unit whose row, cuts or settings changed starts again from synthesis
	@stamp="$(PNR_MODULE) $(PNR_PARAMS) $(call pnr_field,5) $(filter-out $(PNR_MODULE),$(PNR_MODULES)) $$(cat syn/pnr/cut.tcl syn/pnr/hold_buffers.tcl syn/pnr/config.mk syn/config.mk syn/constraint.sdc | md5sum)"; \
	  if [ "$$stamp" != "$$(cat $(PNR_DIR)/stamp.txt 2>/dev/null)" ]; then rm -rf $(PNR_DIR)/flow; fi; \
	  echo "$$stamp" > $(PNR_DIR)/stamp.txt
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	$(PYTHON) syn/pnr_report.py $(PNR_DIR)/flow $(PNR_MODULE) > $(PNR_DIR)/summary.tmp; \
	  status=$$?; mv $(PNR_DIR)/summary.tmp $(PNR_DIR)/summary.txt; cat $(PNR_DIR)/summary.txt; exit $$status
endif

.PHONY: $(addprefix pnr-unit-,$(PNR_UNITS))
$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%:
	+@$(MAKE) --no-print-directory pnr UNIT=$* > /dev/null 2>&1 && echo "pnr $*: met" || echo "pnr $*: failed"

# Gate-level check of the tf_map netlist in Icarus Verilog, from unknown
# state, with the ASAP7 cell models of FLOW_HOME. Outside ci. NETLIST
# defaults to the layout's final netlist and falls back to the synthesized
# one of make pnr or make synth-unit. Two runs side by side need their own
# GATE_OUT.
NETLIST ?=
GATE_ARGS ?=
GATE_OUT ?= $(BUILD_DIR)/gate/$(UNIT)
GATE_SYNTH = $(firstword $(wildcard $(SYN_DIR)/flow/results/asap7/$(UNIT)/base/1_synth.v \
	$(SYN_DIR)/flow/results/asap7/$(UNIT)/base/1_2_yosys.v))
gate:
	@test "$(UNIT)" = tf_map || { echo "gate: only UNIT=tf_map has a gate-level testbench"; exit 1; }
	@netlist="$(NETLIST)"; \
	if [ -z "$$netlist" ]; then netlist="$(GATE_SYNTH)"; fi; \
	test -n "$$netlist" || { echo "gate: no netlist of $(UNIT), run make synth-unit UNIT=$(UNIT)"; exit 1; }; \
	mkdir -p $(GATE_OUT); \
	$(PYTHON) dv/gate/run_gate.py --netlist "$$netlist" --out $(GATE_OUT) $(GATE_ARGS) \
	  | tee $(GATE_OUT).txt

# Bottom-up synthesis of the whole design by partition, outside ci. SYNTH_ONLY
# names the partitions to run and the others are read from earlier runs, so
# SYNTH_ONLY=none only prints the tables.
SYNTH_PARTS := tf_dma tf_qm tf_qm_queue tf_rr tf_sch tf_out tf_enc tf_dmp \
	tf_dmp_metric tf_eng tf_eng_result tf_ilv tf_ilv_net tf_ilv_table tf_itc tf_map \
	tf_ram_1rw tf_ram_1r1w
SYNTH_JOBS ?= 3
SYNTH_ONLY ?=
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME does not point to OpenROAD-flow"; exit 1; }
	$(PYTHON) syn/hier_synth.py --top tf_top --files rtl/tf_top.f --parts "$(SYNTH_PARTS)" \
	  --out $(BUILD_DIR)/syn/hier --jobs $(SYNTH_JOBS) --only "$(SYNTH_ONLY)"

# Deliberate test bugs from tools/mutants/mutants.tsv, applied to copies
MUTANT_UNITS := common dma qm rr sch out eng enc dmp tf_top
MUTANT_JOBS ?= $(shell echo $$(( ($(NPROC) * 2 + 2) / 3 )))
# Rows with a top-level test build the whole top, so below eight cores they
# build one at a time. A row's time-out allows for a top-level build that
# shares two cores with the test build.
MUTANT_TOP_JOBS ?= $(shell echo $$(( $(NPROC) >= 8 ? 2 : 1 )))
mutants:
	+$(PYTHON) tools/mutants/run.py --jobs $(MUTANT_JOBS) --top-jobs $(MUTANT_TOP_JOBS) \
		--timeout 3600 --units "$(MUTANT_UNITS)"

# Eb/N0 sweep of the bit-true model against float Log-MAP at K = 1,024, rate
# 1/3, six iterations. It runs for about half an hour, so it is not part of ci.
ACCURACY_JOBS ?= $(shell nproc)
accuracy:
	@mkdir -p $(BUILD_DIR)/model
	OMP_NUM_THREADS=1 $(PYTHON) dv/model/accuracy.py --jobs $(ACCURACY_JOBS) \
		--report $(BUILD_DIR)/model/accuracy.txt
