BUILD ?= r
BUILDS := r c
FILE_LIST = rtl/gzws_$(1).f
JOBS ?= $(shell nproc)
SIM_JOBS ?= $(JOBS)
TEST_TIMEOUT ?= 900

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

WAIVERS := rtl/gzws_lint.vlt
RTL_FILES := $(wildcard rtl/*.sv rtl/*.f rtl/*.vlt)
DV_FILES := $(shell find dv -type f -not -path 'dv/mutants/*' 2>/dev/null)

# tests.list holds a name per line, then optional seed (default 1) and build (default r).
# A name listed more than once is told apart by its seed, and by its build when that is not r.
UNIT_TESTS := $(sort scoreboard reconv operand \
	$(notdir $(patsubst %/,%,$(wildcard dv/units/*/))))
TOP_ENTRIES := $(shell awk '/^[[:space:]]*(\#|$$)/ { next } \
	NR == FNR { count[$$1]++; next } \
	{ seed = ($$2 == "" ? 1 : $$2); build = ($$3 == "" ? "r" : $$3); \
	  key = $$1; \
	  if (count[$$1] > 1) key = key "-" seed (build == "r" ? "" : "-" build); \
	  print key ":" $$1 ":" seed ":" build }' \
	dv/tests/tests.list dv/tests/tests.list 2>/dev/null)
# kernels.list holds a kernel name per line, then an optional seed and build
KERNEL_ENTRIES := $(shell awk '/^[[:space:]]*(\#|$$)/ { next } \
	{ seed = ($$2 == "" ? 1 : $$2); build = ($$3 == "" ? "r" : $$3); \
	  key = $$1 (build == "r" ? "" : "-" build); \
	  print key ":kernel/" $$1 ":" seed ":" build }' \
	dv/tests/kernels.list 2>/dev/null)
TOP_ENTRIES += $(KERNEL_ENTRIES)
entry_field = $(word $(2),$(subst :, ,$(1)))
TOP_TESTS := $(foreach entry,$(TOP_ENTRIES),$(call entry_field,$(entry),1))
TESTS := $(UNIT_TESTS) $(if $(TOP_TESTS),$(TOP_TESTS),top-level)
RESULTS := $(addprefix build/test/,$(addsuffix .result,$(TESTS)))

.PHONY: all lint elab test test-results coverage coverage-results formal synth pnr gate mutants mutants-ci clean FORCE

all: lint test elab

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "verilator lint, build $$build"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -f $(call FILE_LIST,$$build) \
	    --top-module gzws_top; \
	  echo "slang, build $$build"; \
	  $(SLANG) -q -f $(call FILE_LIST,$$build) --top gzws_top -Werror; \
	done
	@echo "verilator lint, synthesis RAM wrapper"
	@set -e; for shape in 1024:32 256:128; do \
	  $(VERILATOR) --lint-only --quiet -Wall syn/fakeram7_256x32.sv syn/gzws_ram_1rw.sv \
	    --top-module gzws_ram_1rw -GDEPTH=$${shape%:*} -GWIDTH=$${shape#*:}; \
	done

# Only memory_collect of the memory passes is run, because memory_dff takes tens
# of minutes on the flattened design. A net that nothing drives is reported by
# check here when it is a wire, and by Verilator's UNDRIVEN warning in lint when it
# is a variable, because read_slang ties such bits to a constant x that check
# cannot tell from the x of an automatic loop variable.
elab:
	@mkdir -p build/elab
	@set -e; for build in $(BUILDS); do \
	  echo "yosys elaboration, build $$build"; \
	  $(YOSYS) -q -l build/elab/$$build.log -p " \
	    read_slang -f $(call FILE_LIST,$$build) --top gzws_top; \
	    hierarchy -check -top gzws_top; \
	    proc; \
	    memory_collect; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert; \
	    select -assert-any t:\$$mem_v2" \
	  || { echo "elab failed for build $$build, see build/elab/$$build.log"; exit 1; }; \
	done

# testbench binaries, one per unit and one per shipped build
build/sim/unit-%/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh
	@SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh unit $* $(BUILD)

build/sim/top-%/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh
	@SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh top $*

$(foreach unit,$(UNIT_TESTS),$(eval \
  build/test/$(unit).result: build/sim/unit-$(unit)/built FORCE ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(unit) $(unit) build/sim/unit-$(unit) 1))

$(foreach entry,$(TOP_ENTRIES),$(eval \
  build/test/$(call entry_field,$(entry),1).result: \
    build/sim/top-$(call entry_field,$(entry),4)/built FORCE ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(call entry_field,$(entry),1) \
	  $(call entry_field,$(entry),2) build/sim/top-$(call entry_field,$(entry),4) \
	  $(call entry_field,$(entry),3)))

# an empty list is a failure, not a pass
build/test/top-level.result: FORCE
	@mkdir -p $(@D)
	@echo "dv/tests/tests.list names no top-level test" > build/test/top-level.log
	@echo missing > $@

test:
	@rm -rf build/test
	@$(MAKE) --no-print-directory test-results
	@scripts/test_summary.sh $(TESTS)

test-results: $(RESULTS)

# line and branch coverage of build R, built and run apart under build/coverage
COVERAGE_ENTRIES := $(foreach entry,$(TOP_ENTRIES),$(if $(filter r,$(call entry_field,$(entry),4)),$(entry)))
COVERAGE_TESTS := $(UNIT_TESTS) $(foreach entry,$(COVERAGE_ENTRIES),$(call entry_field,$(entry),1))

build/coverage/sim/unit-%/built: $(RTL_FILES) $(DV_FILES)
	@SIM_COVERAGE=1 SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh unit $* r

build/coverage/sim/top-r/built: $(RTL_FILES) $(DV_FILES)
	@SIM_COVERAGE=1 SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh top r

$(foreach unit,$(UNIT_TESTS),$(eval \
  build/coverage/test/$(unit).result: build/coverage/sim/unit-$(unit)/built FORCE ; \
	@SIM_COVERAGE=1 TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(unit) $(unit) \
	  build/coverage/sim/unit-$(unit) 1))

$(foreach entry,$(COVERAGE_ENTRIES),$(eval \
  build/coverage/test/$(call entry_field,$(entry),1).result: build/coverage/sim/top-r/built FORCE ; \
	@SIM_COVERAGE=1 TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(call entry_field,$(entry),1) \
	  $(call entry_field,$(entry),2) build/coverage/sim/top-r $(call entry_field,$(entry),3)))

coverage:
	@rm -rf build/coverage/test build/coverage/data build/coverage/report
	@$(MAKE) --no-print-directory coverage-results
	@scripts/coverage_report.sh $(COVERAGE_TESTS)

coverage-results: $(addprefix build/coverage/test/,$(addsuffix .result,$(COVERAGE_TESTS)))

# every task of every .sby file must pass, so a failed, undecided or broken task fails the target
FORMAL_RUNS := $(sort $(wildcard dv/formal/*.sby))

formal:
	@test -n "$(FORMAL_RUNS)" || { echo "no .sby files in dv/formal"; exit 1; }
	@mkdir -p build/formal
	@set -e; for file in $(FORMAL_RUNS); do \
	  name=$$(basename $$file .sby); \
	  echo "sby $$name"; \
	  if ! sby -f --prefix build/formal/$$name $$file > build/formal/$$name.log 2>&1 || \
	      grep -Eq 'DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)' build/formal/$$name.log; then \
	    echo "formal failed for $$name, see build/formal/$$name.log"; exit 1; \
	  fi; \
	  grep -E 'summary|DONE' build/formal/$$name.log | sed 's/^.*\] /  /'; \
	done

# synthesis and layout, outside CI
FLOW_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/syn

# both shipped builds at full size, each checked even when the other fails
synth:
	@status=0; for build in $(BUILDS); do \
	  $(FLOW_MAKE) GZWS_BUILD=$$build synth && \
	  $(FLOW_MAKE) GZWS_BUILD=$$build run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	    RUN_LOG_NAME_STEM=1_3_timing > /dev/null; \
	  echo "build $$build"; \
	  syn/check_reports.sh synth build/syn/logs/asap7/gzws_$$build/base \
	    build/syn/reports/asap7/gzws_$$build/base || status=1; \
	done; exit $$status

# layout runs unit by unit at the reduced sizes of syn/gzws_layout.f, in its own work area,
# and every unit is checked even when another fails
PNR_UNITS ?= gzws_operand gzws_scheduler gzws_ibuf gzws_launch gzws_csr gzws_former
PNR_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/pnr \
	GZWS_BUILD=$(BUILD) GZWS_SIZE=layout

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  area=asap7/gzws_$(BUILD)_layout_$${unit#gzws_}/base; \
	  $(PNR_MAKE) GZWS_UNIT=$$unit finish && \
	  $(PNR_MAKE) GZWS_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=6_3_pnr_report > /dev/null; \
	  echo "unit $$unit"; \
	  syn/check_reports.sh pnr build/pnr/logs/$$area build/pnr/reports/$$area || status=1; \
	done; exit $$status

# gate-level check of the layout build's synthesized netlist, outside CI
GATE_NETLIST = build/pnr/results/asap7/gzws_$(BUILD)_layout/base/1_2_yosys.v
GATE_KERNEL ?= nodest_before_branch
GATE_SEED ?= 6

gate:
	@test -f $(GATE_NETLIST) || $(PNR_MAKE) synth
	@syn/gate.sh $(GATE_NETLIST) $(GATE_KERNEL) $(GATE_SEED) \
	  $(shell grep -h '^+define+' $(call FILE_LIST,$(BUILD)) syn/gzws_layout.f)

# mutants, each applied to its own copy of the tree
mutants:
	@scripts/mutants_run.sh

mutants-ci:
	@scripts/mutants_run.sh --ci

clean:
	rm -rf build

FORCE:
