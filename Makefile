# Umangite-LL build, lint and test targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

PYTHON ?= python3
PDK_ROOT ?= /opt/pdk
FILELIST ?= rtl/um_link.f
# Library wrappers that no unit instantiates yet are linted from their own list
LIB_FILELIST := rtl/um_ram_ecc.f
LIB_TOPS := um_ram_1p_ecc um_ram_2p_ecc
# The crossing FIFO, linted at the ingress and egress bank shapes, with and without the
# synchronizers' random delay of the simulation build
ASYNC_FIFO_SOURCES := rtl/lib/um_sync.sv rtl/lib/um_async_fifo.sv
ASYNC_FIFO_SHAPES := "8 307" "4 296"
# The port flush, which no unit instantiates yet, linted as its own top in both builds
PORT_FLUSH_SOURCES := rtl/lib/um_sync.sv rtl/lib/um_port_flush.sv
# The port crossings, which no unit instantiates yet, each from its own list. Alone they use only
# part of the shared packages, so unused parameters are not reported for them.
PORT_CROSSINGS := ingress egress
# The eight crossings as the unit that make pnr lays out. Alone, its core-side interfaces sit at
# the top with nothing on their far side, which its own waivers cover.
PORT_UNIT_FILELIST := rtl/ports/um_port_crossings.f
PORT_UNIT_WAIVERS := syn/port_crossings_waivers.vlt
EGRESS_FILELIST := rtl/ports/um_egress.f
TOP ?= um_link
# pytest workers: one a core, at most one per 2.4 GB of memory, and at least two
JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); \
	  m=$$(awk '/^MemTotal:/ {print int($$2 / 2400000)}' /proc/meminfo 2>/dev/null || echo 2); \
	  [ "$$m" -lt "$$n" ] && n=$$m; [ "$$n" -lt 2 ] && n=2; echo $$n)
# Rows of make mutants run side by side, by default as many as cores and memory allow
MUTANT_JOBS ?=
# make test UM_COVERAGE=1 runs the suite on the coverage builds and keeps the counts for make
# coverage. The variable reaches the tests through the environment, as when set there.
UM_COVERAGE ?= 0

BUILD := build
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_STAMP := $(COVERAGE_DIR)/suite.digest
# Everything a coverage test run depends on, so its counts are reused only for the same inputs
SUITE_DIGEST := { find rtl dv Makefile -type f ! -name '*.pyc' -print0 | sort -z | xargs -0 sha256sum; \
	  verilator --version; env | grep '^UM_' | grep -v '^UM_COVERAGE=' | sort || true; } \
	  | sha256sum | cut -d' ' -f1
SYN_REUSE ?= 0
GATE_NETLIST ?= $(BUILD)/syn/results/ihp-sg13g2/$(TOP)/base/1_2_yosys.v
GATE_JOBS ?= 3
WAIVERS := syn/lint_waivers.vlt
SRAM_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS := \
	$(SRAM_VERILOG)/RM_IHPSG13_1P_256x64_c2_bm_bist.v \
	$(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	$(SRAM_VERILOG)/RM_IHPSG13_2P_256x32_c2_bm_bist.v \
	$(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

# The synthesis build reads the macros' FUNCTIONAL branch, which has no
# specify block, and slang ignores style warnings inside the PDK files.
SYNTH_DEFINES := UM_SRAM_MACROS FUNCTIONAL
VERILATOR_LINT := verilator --lint-only -Wall -Mdir $(BUILD)/lint/verilator $(WAIVERS)
SLANG_LINT := slang -Wextra -Werror --suppress-warnings $(SRAM_VERILOG)

require_tools = for tool in $(1); do \
	  command -v $$tool >/dev/null || { echo "ERROR: $$tool not found on PATH" >&2; exit 1; }; \
	done
require_files = for file in $(1); do \
	  [ -f $$file ] || { echo "ERROR: $$file not found" >&2; exit 1; }; \
	done

.PHONY: ci lint test elab model mutants coverage formal equiv synth pnr perf clean egress-timing \
	port-timing

# The suite runs once, on the coverage builds: its verdicts are the test step's, and the
# coverage step reports the counts it left
ci:
	$(MAKE) lint
	$(MAKE) test UM_COVERAGE=1
	$(MAKE) elab
	$(MAKE) formal
	$(MAKE) coverage
	$(MAKE) mutants

lint:
	@$(call require_tools,verilator slang)
	@$(call require_files,$(FILELIST) $(LIB_FILELIST) $(ASYNC_FIFO_SOURCES) $(PORT_FLUSH_SOURCES) $(PORT_CROSSINGS:%=rtl/ports/um_%.f) $(PORT_UNIT_FILELIST) $(PORT_UNIT_WAIVERS) $(WAIVERS) $(SRAM_MODELS))
	mkdir -p $(BUILD)/lint/verilator
	@echo "lint: verilator, simulation build"
	$(VERILATOR_LINT) -F $(FILELIST) --top-module $(TOP)
	@echo "lint: verilator, synthesis build"
	$(VERILATOR_LINT) $(addprefix +define+,$(SYNTH_DEFINES)) -F $(FILELIST) \
	  $(addprefix -v ,$(SRAM_MODELS)) --top-module $(TOP)
	@echo "lint: slang, simulation build"
	$(SLANG_LINT) -q -F $(FILELIST) --top $(TOP)
	@echo "lint: slang, synthesis build"
	$(SLANG_LINT) -q $(addprefix -D ,$(SYNTH_DEFINES)) -F $(FILELIST) \
	  $(addprefix -v ,$(SRAM_MODELS)) --top $(TOP)
	@echo "lint: library wrappers, read stage 0 with padded check bits and read stage 1"
	for top in $(LIB_TOPS); do \
	  for shape in "0 64" "1 512"; do \
	    set -- $$shape; \
	    params="READ_STAGE=$$1 WIDTH=$$2"; \
	    $(VERILATOR_LINT) $$(printf -- '-G%s ' $$params) -F $(LIB_FILELIST) --top-module $$top; \
	    $(VERILATOR_LINT) $$(printf -- '-G%s ' $$params) $(addprefix +define+,$(SYNTH_DEFINES)) \
	      -F $(LIB_FILELIST) $(addprefix -v ,$(SRAM_MODELS)) --top-module $$top; \
	    $(SLANG_LINT) -q $$(printf -- '-G %s ' $$params) -F $(LIB_FILELIST) --top $$top; \
	    $(SLANG_LINT) -q $$(printf -- '-G %s ' $$params) $(addprefix -D ,$(SYNTH_DEFINES)) \
	      -F $(LIB_FILELIST) $(addprefix -v ,$(SRAM_MODELS)) --top $$top; \
	  done; \
	done
	@echo "lint: crossing FIFO, depth 8 by 307 bits and depth 4 by 296 bits"
	for shape in $(ASYNC_FIFO_SHAPES); do \
	  set -- $$shape; \
	  $(VERILATOR_LINT) -GDEPTH=$$1 -GWIDTH=$$2 $(ASYNC_FIFO_SOURCES) --top-module um_async_fifo; \
	  $(VERILATOR_LINT) -GDEPTH=$$1 -GWIDTH=$$2 +define+UM_SYNC_RANDOM_DELAY $(ASYNC_FIFO_SOURCES) \
	    --top-module um_async_fifo; \
	  $(SLANG_LINT) -q -G DEPTH=$$1 -G WIDTH=$$2 $(ASYNC_FIFO_SOURCES) --top um_async_fifo; \
	  $(SLANG_LINT) -q -G DEPTH=$$1 -G WIDTH=$$2 -D UM_SYNC_RANDOM_DELAY $(ASYNC_FIFO_SOURCES) \
	    --top um_async_fifo; \
	done
	@echo "lint: port flush, with and without the synchronizers' random delay"
	$(VERILATOR_LINT) $(PORT_FLUSH_SOURCES) --top-module um_port_flush
	$(VERILATOR_LINT) +define+UM_SYNC_RANDOM_DELAY $(PORT_FLUSH_SOURCES) --top-module um_port_flush
	$(SLANG_LINT) -q $(PORT_FLUSH_SOURCES) --top um_port_flush
	$(SLANG_LINT) -q -D UM_SYNC_RANDOM_DELAY $(PORT_FLUSH_SOURCES) --top um_port_flush
	@echo "lint: port crossings, with and without the synchronizers' random delay"
	for crossing in $(PORT_CROSSINGS); do \
	  for defines in "" "UM_SYNC_RANDOM_DELAY"; do \
	    $(VERILATOR_LINT) -Wno-UNUSEDPARAM $${defines:+"+define+$$defines"} \
	      -F rtl/ports/um_$$crossing.f --top-module um_$${crossing}_crossing || exit 1; \
	    $(SLANG_LINT) -q $${defines:+-D "$$defines"} -F rtl/ports/um_$$crossing.f \
	      --top um_$${crossing}_crossing || exit 1; \
	  done; \
	done
	@echo "lint: port crossings unit, with and without the synchronizers' random delay"
	for defines in "" "UM_SYNC_RANDOM_DELAY"; do \
	  $(VERILATOR_LINT) $(PORT_UNIT_WAIVERS) -Wno-UNUSEDPARAM $${defines:+"+define+$$defines"} \
	    -F $(PORT_UNIT_FILELIST) --top-module um_port_crossings || exit 1; \
	  $(SLANG_LINT) -q --allow-toplevel-iface-ports $${defines:+-D "$$defines"} \
	    -F $(PORT_UNIT_FILELIST) --top um_port_crossings || exit 1; \
	done
	@echo "lint: clean"

test:
	@$(call require_tools,verilator $(PYTHON))
ifeq ($(UM_COVERAGE),1)
	@$(call require_tools,verilator_coverage)
	mkdir -p $(COVERAGE_DIR)
	rm -f $(COVERAGE_STAMP)
	find $(COVERAGE_DIR) -maxdepth 1 -name '*.dat' -delete
	find $(COVERAGE_DIR) -name coverage.dat -delete
	digest=$$($(SUITE_DIGEST)); \
	UM_COVERAGE=1 $(PYTHON) -m pytest -n $(JOBS) --dist worksteal --durations=15 dv/tests; \
	echo "$$digest" > $(COVERAGE_STAMP)
else
	$(PYTHON) -m pytest -n $(JOBS) --dist worksteal --durations=15 dv/tests
endif

elab:
	@$(call require_tools,yosys)
	@$(call require_files,$(FILELIST) syn/elab.tcl $(SRAM_MODELS))
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp UM_FILELIST=$(FILELIST) UM_TOP=$(TOP) UM_SRAM_VERILOG=$(SRAM_VERILOG) \
	  UM_ELAB_DIR=$(BUILD)/elab timeout 600 yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl \
	  || { grep -E '^(ERROR|Warning)' $(BUILD)/elab/elab.log | head -20 >&2; exit 1; }
	@grep '^ELAB PASS' $(BUILD)/elab/elab.log
	@for crossing in $(PORT_CROSSINGS); do \
	  mkdir -p $(BUILD)/elab/$$crossing; \
	  TMPDIR=/tmp UM_FILELIST=rtl/ports/um_$$crossing.f UM_TOP=um_$${crossing}_crossing \
	    UM_SRAM_VERILOG=$(SRAM_VERILOG) UM_ELAB_DIR=$(BUILD)/elab/$$crossing timeout 600 \
	    yosys -q -l $(BUILD)/elab/$$crossing/elab.log -c syn/elab.tcl \
	    || { grep -E '^(ERROR|Warning)' $(BUILD)/elab/$$crossing/elab.log | head -20 >&2; exit 1; }; \
	  grep '^ELAB PASS' $(BUILD)/elab/$$crossing/elab.log || exit 1; \
	done
	mkdir -p $(BUILD)/elab/port_crossings
	TMPDIR=/tmp UM_FILELIST=$(PORT_UNIT_FILELIST) UM_TOP=um_port_crossings \
	  UM_SRAM_VERILOG=$(SRAM_VERILOG) UM_ELAB_DIR=$(BUILD)/elab/port_crossings timeout 600 \
	  yosys -q -l $(BUILD)/elab/port_crossings/elab.log -c syn/elab.tcl \
	  || { grep -E '^(ERROR|Warning)' $(BUILD)/elab/port_crossings/elab.log | head -20 >&2; exit 1; }
	@grep '^ELAB PASS' $(BUILD)/elab/port_crossings/elab.log

# Long bit error rate run outside CI, its report in build/perf/report.txt
perf:
	@$(call require_tools,verilator $(PYTHON))
	mkdir -p $(BUILD)/perf
	rm -f $(BUILD)/perf/report.txt
	UM_PERF=1 UM_PERF_REPORT=$(CURDIR)/$(BUILD)/perf/report.txt \
	  $(PYTHON) -m pytest dv/tests/top/test_top.py -k test_perf -s 2>&1 | tee $(BUILD)/perf/run.log
	@cat $(BUILD)/perf/report.txt

model:
	@$(call require_files,model/run.sh)
	bash model/run.sh

mutants:
	@$(call require_tools,verilator $(PYTHON))
	@$(call require_files,dv/mutants/run.py dv/mutants/mutants.csv)
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Reports the counts of the last make test UM_COVERAGE=1 while the digest of its inputs matches,
# or runs the suite with coverage first. A failing test fails the target after the report.
COVERAGE_FRESH = $(shell [ -f $(COVERAGE_STAMP) ] && \
	  [ "$$(cat $(COVERAGE_STAMP))" = "$$($(SUITE_DIGEST))" ] && echo yes)

coverage:
	@$(call require_tools,verilator verilator_coverage $(PYTHON))
	@$(call require_files,dv/cover/report.py dv/cover/um_cover_points.sv dv/cover/exclusions.txt)
	$(if $(COVERAGE_FRESH),@echo "coverage: counts of the last make test UM_COVERAGE=1 on these inputs",-$(MAKE) test UM_COVERAGE=1)
	rm -f $(COVERAGE_DIR)/baseline.dat
	$(PYTHON) dv/cover/report.py
	@[ -f $(COVERAGE_STAMP) ] || { echo "coverage: FAIL, a test failed in the coverage run" >&2; exit 1; }

formal:
	@$(call require_tools,sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla verilator $(PYTHON))
	@$(call require_files,formal/run.py formal/twins.py formal/replay.sby formal/hold.sby)
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp $(PYTHON) formal/run.py --jobs 2 --build $(BUILD)/formal

# Outside CI: the waived packer mutant against the arbiter as built (unbounded, abc pdr)
equiv:
	@$(call require_tools,sby yosys yosys-abc $(PYTHON))
	@$(call require_files,formal/equiv.py formal/patch.sby formal/patch.f formal/um_packer_patch_miter.sv dv/mutants/mutants.csv)
	TMPDIR=/tmp $(PYTHON) formal/equiv.py M001

synth:
	@$(call require_tools,yosys openroad iverilog vvp)
	@$(call require_files,$(FILELIST) syn/config.mk syn/constraint.sdc $(SRAM_MODELS))
	UM_FILELIST=$(FILELIST) UM_SYN_BUILD=$(CURDIR)/$(BUILD)/syn PDK_ROOT=$(PDK_ROOT) \
	  UM_SYN_REUSE=$(SYN_REUSE) bash syn/run_synth.sh

# Outside CI: synthesis-only timing of the egress crossing, its report in build/egress_timing/sta.txt
egress-timing:
	@$(call require_tools,yosys sta)
	@$(call require_files,$(EGRESS_FILELIST) syn/egress_timing.tcl syn/egress_sta.tcl)
	mkdir -p $(BUILD)/egress_timing
	TMPDIR=/tmp UM_EGRESS_FILELIST=$(EGRESS_FILELIST) UM_TIMING_DIR=$(BUILD)/egress_timing \
	  FLOW_HOME=$${FLOW_HOME:-/opt/orfs/flow} timeout 1800 yosys -q -l $(BUILD)/egress_timing/yosys.log \
	  -c syn/egress_timing.tcl
	UM_TIMING_DIR=$(BUILD)/egress_timing FLOW_HOME=$${FLOW_HOME:-/opt/orfs/flow} \
	  timeout 600 sta -no_splash -exit syn/egress_sta.tcl > $(BUILD)/egress_timing/sta.txt
	grep -E '^(====|Startpoint|Endpoint|worst)|slack \(|\((MET|VIOLATED)\)' $(BUILD)/egress_timing/sta.txt

# Outside CI: the port crossings unit through the flow's synthesis, then its slow-corner timing
# and the crossing audit on that netlist, reported in build/port_timing/sta.txt
PORT_TIMING_DIR := $(BUILD)/port_timing
PORT_NETLIST := $(PORT_TIMING_DIR)/results/ihp-sg13g2/um_port_crossings/base/1_2_yosys.v
port-timing:
	@$(call require_tools,yosys openroad)
	@$(call require_files,$(PORT_UNIT_FILELIST) syn/config.mk syn/port_clocks.sdc syn/port_audit.tcl)
	mkdir -p $(PORT_TIMING_DIR)
	TMPDIR=/tmp timeout 5400 make -f $${FLOW_HOME:-/opt/orfs/flow}/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PORT_TIMING_DIR) \
	  UM_FILELIST=$(CURDIR)/$(PORT_UNIT_FILELIST) UM_UNIT=um_port_crossings PDK_ROOT=$(PDK_ROOT) \
	  synth > $(PORT_TIMING_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PORT_TIMING_DIR)/flow.log >&2; echo "ERROR: flow synthesis failed" >&2; exit 1; }
	platform=$${FLOW_HOME:-/opt/orfs/flow}/platforms/ihp-sg13g2; \
	UM_NETLIST=$(PORT_NETLIST) UM_SDC=syn/port_clocks.sdc UM_AUDIT_DIR=$(PORT_TIMING_DIR) \
	  UM_LEF="$$platform/lef/sg13g2_tech.lef $$platform/lef/sg13g2_stdcell.lef" \
	  UM_SLOW_LIB=$$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
	  timeout 1800 openroad -no_splash -threads 2 -exit syn/port_audit.tcl \
	  > $(PORT_TIMING_DIR)/sta.txt 2>&1 \
	  || { tail -30 $(PORT_TIMING_DIR)/sta.txt >&2; echo "ERROR: timing run failed" >&2; exit 1; }
	sed -n '/^==== worst slack per capturing clock/,/^$$/p' $(PORT_TIMING_DIR)/sta.txt
	grep -E '^(AUDIT|clock pairs)' $(PORT_TIMING_DIR)/sta.txt
	grep -q '^AUDIT PASS' $(PORT_TIMING_DIR)/sta.txt

.PHONY: gate
gate:
	@$(call require_tools,verilator yosys $(PYTHON))
	@$(call require_files,$(GATE_NETLIST) syn/gate_sim/test_gate.py dv/tb/um_loop_tb.sv $(SRAM_MODELS))
	UM_GATE_NETLIST=$(GATE_NETLIST) UM_GATE_BUILD=$(CURDIR)/$(BUILD)/gate UM_GATE_JOBS=$(GATE_JOBS) \
	  PDK_ROOT=$(PDK_ROOT) TMPDIR=/tmp timeout 3600 $(PYTHON) -m pytest -p no:cacheprovider -s syn/gate_sim/test_gate.py

pnr:
	@$(call require_tools,yosys openroad)
	@$(call require_files,$(FILELIST) syn/config.mk syn/constraint.sdc syn/pdn.tcl)
	UM_FILELIST=$(FILELIST) UM_PNR_BUILD=$(CURDIR)/$(BUILD)/pnr PDK_ROOT=$(PDK_ROOT) \
	  bash syn/run_pnr.sh

clean:
	rm -rf $(BUILD)
