BUILD ?= r
BUILDS := r c
FILE_LIST := rtl/gzws.f
LSU_FILE_LIST := rtl/gzws_lsu.f
include rtl/gzws_params.mk
JOBS ?= $(shell nproc)
SIM_JOBS ?= $(JOBS)
TEST_TIMEOUT ?= 1800

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

WAIVERS := rtl/gzws_lint.vlt
# bound by the slang runs of lint, which then fail when the parameters that the Makefile or
# the layout flow gives a shipped build differ from its set in gzws_pkg
BUILD_CHECKER := dv/elab/gzws_build_checker.sv
RTL_FILES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/*.mk rtl/*.vlt)
# only the compiled testbench sources; kernels, lists and exclusions are read at run time
DV_FILES := $(shell find dv/checkers dv/model dv/tb dv/units -type f 2>/dev/null)

# tests.list and kernels.list hold a name per line, then an optional seed (default 1) and
# build (default r, else c, two or a build of dv/tests/builds.list). Build two runs the test
# on a build R and a build C instance in one simulation. The key of an entry is its name,
# followed by -SEED when the name is listed more than once on one build, and by -BUILD on
# any build but r (-c on build C).
list_entries = awk '/^[[:space:]]*(\#|$$)/ { next } \
	{ seed = ($$2 == "" ? 1 : $$2); build = ($$3 == "" ? "r" : $$3) } \
	NR == FNR { count[$$1 " " build]++; next } \
	{ key = $$1 (count[$$1 " " build] > 1 ? "-" seed : "") (build == "r" ? "" : "-" build); \
	  print key ":$(2)" $$1 ":" seed ":" build }' $(1) $(1) 2>/dev/null
TOP_ENTRIES := $(shell $(call list_entries,dv/tests/tests.list,)) \
	$(shell $(call list_entries,dv/tests/kernels.list,kernel/))
entry_field = $(word $(2),$(subst :, ,$(1)))
TOP_TESTS := $(foreach entry,$(TOP_ENTRIES),$(call entry_field,$(entry),1))

# A build named in dv/tests/builds.list is a shipped build with some parameters replaced, and
# its binary is build/sim/top-BASE-NAME. The coverage merge takes the shipped builds only.
BUILD_LINES := $(shell awk '!/^[[:space:]]*(\#|$$)/ { line = $$1; \
	for (field = 2; field <= NF; field++) line = line ":" $$field; print line }' \
	dv/tests/builds.list 2>/dev/null)
NAMED_BUILDS := $(foreach line,$(BUILD_LINES),$(call entry_field,$(line),1))
build_line = $(filter $(1):%,$(BUILD_LINES))
build_base = $(call entry_field,$(call build_line,$(1)),2)
build_params = $(call gzws_merge_params,$(GZWS_PARAMS_$(call build_base,$(1))),\
	$(wordlist 3,$(words $(subst :, ,$(call build_line,$(1)))),$(subst :, ,$(call build_line,$(1)))))
sim_dir = build/sim/top-$(if $(filter $(1),$(NAMED_BUILDS)),$(call build_base,$(1))-$(1),$(1))
SHIPPED_TOP_TESTS := $(foreach entry,$(TOP_ENTRIES),\
	$(if $(filter r c,$(call entry_field,$(entry),4)),$(call entry_field,$(entry),1)))

# unit testbenches run on build R, and those named in UNIT_NAMES_C also on build C as NAME_c
UNIT_NAMES := $(sort scoreboard reconv operand $(notdir $(patsubst %/,%,$(wildcard dv/units/*/))))
UNIT_NAMES_C := operand
UNIT_TESTS := $(UNIT_NAMES) $(addsuffix _c,$(UNIT_NAMES_C))

TESTS := $(UNIT_TESTS) $(if $(TOP_TESTS),$(TOP_TESTS),top-level)
COVERAGE_TESTS := $(UNIT_TESTS) $(if $(TOP_TESTS),$(SHIPPED_TOP_TESTS),top-level)
RESULTS := $(addprefix build/test/,$(addsuffix .result,$(TESTS)))

.PHONY: all lint elab $(addprefix elab-,$(BUILDS) two lsu cluster) test test-results coverage formal synth pnr cells gate equiv mutants clean FORCE

all: lint test elab

lint:
	@set -e; $(foreach build,$(BUILDS), \
	  echo "verilator lint, build $(build)"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -f $(FILE_LIST) --top-module gzws_top \
	    $(call gzws_verilator_params,$(GZWS_PARAMS_$(build))); \
	  echo "slang, build $(build)"; \
	  $(SLANG) -q -f $(FILE_LIST) $(BUILD_CHECKER) --top gzws_top -Werror \
	    $(call gzws_slang_params,$(GZWS_PARAMS_$(build)));)
	@set -e; for build in $(BUILDS); do \
	  echo "slang, build $$build with the parameters of syn/config.mk"; \
	  parameters=$$($(MAKE) -s --no-print-directory -f syn/config.mk GZWS_BUILD=$$build \
	    --eval 'parameters: ; @echo $$(VERILOG_TOP_PARAMS)' parameters); \
	  test -n "$$parameters"; \
	  $(SLANG) -q -f $(FILE_LIST) $(BUILD_CHECKER) --top gzws_top -Werror \
	    $$(printf -- '-G%s=%s ' $$parameters); \
	done
	@echo "verilator lint, load-store unit"
	@$(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -f $(LSU_FILE_LIST) --top-module gzws_lsu
	@echo "slang, load-store unit"
	@$(SLANG) -q -f $(LSU_FILE_LIST) --top gzws_lsu -Werror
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
# Build two is one netlist with a build R and a build C instance of gzws_top.
# The load-store unit is read alone (lsu) and wired to build R of the issue stage (cluster).
ELAB_BUILDS := $(BUILDS) two lsu cluster
elab_tops := two:gzws_two_builds lsu:gzws_lsu cluster:gzws_cluster
elab_top = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(elab_tops))),gzws_top)
elab_sources = $(if $(filter lsu,$(1)),-f $(LSU_FILE_LIST),-f $(FILE_LIST)) \
	$(if $(filter two,$(1)),dv/elab/gzws_two_builds.sv) \
	$(if $(filter cluster,$(1)),-f $(LSU_FILE_LIST) dv/elab/gzws_cluster.sv) \
	$(if $(filter $(BUILDS),$(1)),$(call gzws_slang_params,$(GZWS_PARAMS_$(1))))

elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	@mkdir -p build/elab
	@echo "yosys elaboration, build $*"
	@$(YOSYS) -q -l build/elab/$*.log -p " \
	    read_slang $(call elab_sources,$*) --top $(call elab_top,$*); \
	    hierarchy -check -top $(call elab_top,$*); \
	    proc; \
	    memory_collect; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert; \
	    select -assert-any t:\$$mem_v2" \
	  || { echo "elab failed for build $*, see build/elab/$*.log"; exit 1; }

# Testbench binaries, one per unit testbench and build and one per shipped build. They
# carry line and user coverage, so every test run also leaves its coverage data. The
# builds of dv/tests/builds.list, the two-build testbench and perf-groups leave coverage
# out, because no merge reads their runs.
$(foreach unit,$(UNIT_NAMES),$(eval \
  build/sim/unit-$(unit)/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh ; \
	@SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh unit $(unit) r))

$(foreach unit,$(UNIT_NAMES_C),$(eval \
  build/sim/unit-$(unit)_c/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh ; \
	@SIM_PARAMS="$(GZWS_PARAMS_c)" SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh unit $(unit) c))

build/sim/top-%/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh
	@SIM_PARAMS="$(GZWS_PARAMS_$*)" SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh top $*

# the two-build testbench, which sets the parameters of both instances itself
build/sim/top-two/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh
	@SIM_TOP=tb_gzws_two_builds SIM_NAME=two SIM_COVERAGE=0 SIM_JOBS=$(SIM_JOBS) \
	  scripts/sim_build.sh top r

$(foreach build,$(NAMED_BUILDS),$(eval \
  $(call sim_dir,$(build))/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh dv/tests/builds.list ; \
	@SIM_PARAMS="$(call build_params,$(build))" SIM_NAME=$(build) SIM_COVERAGE=0 \
	  SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh top $(call build_base,$(build))))

# A result is only remade when its binary changes, so coverage reuses the runs of test.
$(foreach unit,$(UNIT_TESTS),$(eval \
  build/test/$(unit).result: build/sim/unit-$(unit)/built ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(unit) $(unit) build/sim/unit-$(unit) 1))

$(foreach entry,$(TOP_ENTRIES),$(eval \
  build/test/$(call entry_field,$(entry),1).result: $(call sim_dir,$(call entry_field,$(entry),4))/built ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(call entry_field,$(entry),1) \
	  $(call entry_field,$(entry),2) $(call sim_dir,$(call entry_field,$(entry),4)) \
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

# line, branch and cover-point coverage of both shipped builds, merged from the data of
# every test on them
coverage: test-results
	@scripts/coverage_report.sh $(COVERAGE_TESTS)

# Every task of every .sby file must pass, so a failed, undecided or broken task fails the
# target, unless dv/tests/known_failing.list names the file (NAME.sby) and each task that
# failed, and no task of the file ended undecided or broken. The
# files run one after another in name order, even under make -j, and sby runs at most
# FORMAL_JOBS processes of a file at once, so the proofs leave the rest of the machine to the
# simulation stages.
FORMAL_RUNS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_RUNS)))
FORMAL_RESULTS := $(addprefix build/formal/,$(addsuffix .result,$(FORMAL_NAMES)))
FORMAL_JOBS ?= 2

$(foreach index,$(wordlist 2,$(words $(FORMAL_RESULTS)),$(shell seq $(words $(FORMAL_RESULTS)))), \
  $(eval $(word $(index),$(FORMAL_RESULTS)): | $(word $(shell expr $(index) - 1),$(FORMAL_RESULTS))))

formal: $(FORMAL_RESULTS)
	@test -n "$(FORMAL_RUNS)" || { echo "no .sby files in dv/formal"; exit 1; }
	@. scripts/run_results.sh; status=0; total=0; for name in $(FORMAL_NAMES); do \
	  read -r wall cpu < build/formal/$$name.seconds; \
	  case $$cpu in ''|*[!0-9]*) status=1 ;; *) total=$$((total + cpu)) ;; esac; \
	  echo "sby $$name, $$wall s, processor time $$cpu s"; \
	  count_run $$name.sby build/formal/$$name; \
	  if [ "$$counted" = passed ]; then \
	    grep -E 'summary|DONE' build/formal/$$name.log | grep -v 'Elapsed process time' | sed 's/^.*\] /  /'; \
	    if [ -n "$$listed" ]; then echo "  passes, listed as known failing"; fi; \
	  elif [ "$$counted" = known ]; then \
	    echo "  known failing: $$note, see build/formal/$$name.log"; \
	  else \
	    echo "formal failed for $$name: $$note, see build/formal/$$name.log"; status=1; \
	  fi; \
	done; echo "processor time of every file: $$total s"; exit $$status

# The wall and processor time of each file, SymbiYosys, Yosys and the solvers included, go
# to build/formal/NAME.seconds. The process time that SymbiYosys prints for a task also
# counts the tasks that ran beside it, so the summary leaves it out.
build/formal/%.result: dv/formal/%.sby FORCE
	@mkdir -p $(@D)
	@. scripts/run_results.sh; start=$$(date +%s); \
	if sby -f -j $(FORMAL_JOBS) --prefix build/formal/$* $< > build/formal/$*.log 2>&1 && \
	    ! grep -Eq 'DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)' build/formal/$*.log; then \
	  echo pass > $@; else echo fail > $@; fi; \
	formal_missed build/formal/$*.log build/formal/$* $* > build/formal/$*.missed || rm -f build/formal/$*.missed; \
	times > build/formal/$*.times; \
	cpu=$$(children_seconds build/formal/$*.times) || \
	  { cpu=unknown; echo fail > $@; echo "unreadable times output in build/formal/$*.times" >> build/formal/$*.log; }; \
	echo "$$(($$(date +%s) - start)) $$cpu" > build/formal/$*.seconds

# build C at each fetch-group size, with the issue rate and the group figures of each kernel
GROUP_SIZES ?= 1 2 4 16
GROUP_KERNELS := perf_issue_full perf_issue_row perf_issue_scattered perf_group_move

.PHONY: perf-groups
perf-groups:
	@set -e; for size in $(GROUP_SIZES); do \
	  echo "build C, fetch groups of $$size"; \
	  SIM_PARAMS="$(call gzws_merge_params,$(GZWS_PARAMS_c),GROUP_SIZE=$$size)" SIM_NAME=g$$size SIM_COVERAGE=0 \
	    SIM_JOBS=$(SIM_JOBS) scripts/sim_build.sh top c; \
	done
	@. scripts/run_results.sh; status=0; for size in $(GROUP_SIZES); do \
	  for kernel in $(GROUP_KERNELS); do \
	    key=$$kernel-c-g$$size; log=build/test/$$key.log; \
	    TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $$key kernel/$$kernel build/sim/top-c-g$$size 28; \
	    result=$$(cat build/test/$$key.result); \
	    rate=$$(sed -n 's/^FIGURE issue_rate=\([0-9.]*\).*/\1/p' $$log); \
	    wait=$$(sed -n 's/^FIGURE group_wait=\([0-9]*\).*/\1/p' $$log); \
	    idle=$$(sed -n 's/^fetch groups of [0-9]*: \([0-9]*\) cycles without a pick.*/\1/p' $$log); \
	    count_run $$key; known=; [ "$$counted" = known ] && known=1; \
	    printf 'group size %-3s %-21s %-6s issue rate %-6s idle with a pickable warp %-6s longest outside wait %s%s\n' \
	      $$size $$kernel $$result "$${rate:-missing}" "$${idle:-missing}" "$${wait:-none}" \
	      "$${known:+, listed as known failing}"; \
	    [ -n "$$known" ] || { [ "$$result" = pass ] && [ -n "$$rate" ] && [ -n "$$idle" ]; } || status=1; \
	  done; \
	done; exit $$status

# Ten seeds of each issue-rate stream on build R, build C and build C at four collectors,
# outside CI. A run that a list also names keeps the list's key, and the others are keyed
# as a list entry of that name, seed and build would be. Every run checks the issue rate
# and the collect latency, and the target prints the lowest, median and highest figure of
# each stream and build.
PERF_KERNELS ?= perf_seeds_full perf_seeds_row perf_seeds_scattered
PERF_BUILDS ?= r c c4
PERF_SEEDS ?= 32 33 34 35 36 37 38 39 40 41
perf_list_key = $(firstword $(foreach entry,$(TOP_ENTRIES),$(if $(and \
	$(filter kernel/$(1),$(call entry_field,$(entry),2)),$(filter $(2),$(call entry_field,$(entry),3)),\
	$(filter $(3),$(call entry_field,$(entry),4))),$(call entry_field,$(entry),1))))
perf_key = $(or $(call perf_list_key,$(1),$(2),$(3)),$(1)-$(2)$(if $(filter r,$(3)),,-$(3)))
perf_keys = $(foreach seed,$(PERF_SEEDS),$(call perf_key,$(1),$(seed),$(2)))

$(foreach build,$(PERF_BUILDS),$(foreach kernel,$(PERF_KERNELS),$(foreach seed,$(PERF_SEEDS),\
  $(if $(call perf_list_key,$(kernel),$(seed),$(build)),,$(eval \
  build/test/$(call perf_key,$(kernel),$(seed),$(build)).result: $(call sim_dir,$(build))/built ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh $(call perf_key,$(kernel),$(seed),$(build)) \
	  kernel/$(kernel) $(call sim_dir,$(build)) $(seed))))))

.PHONY: perf-seeds
perf-seeds: $(foreach build,$(PERF_BUILDS),$(foreach kernel,$(PERF_KERNELS),\
	$(addprefix build/test/,$(addsuffix .result,$(call perf_keys,$(kernel),$(build))))))
	@status=0; $(foreach build,$(PERF_BUILDS),$(foreach kernel,$(PERF_KERNELS),\
	  scripts/perf_summary.sh $(kernel) $(build) $(call perf_keys,$(kernel),$(build)) || status=1;)) \
	exit $$status

# every point of dv/tests/sweep.list on its variants, outside CI; SWEEP_POINTS and SWEEP_TESTS
# pick points and tests
SWEEP_JOBS ?= 2

.PHONY: sweep
sweep:
	@SIM_JOBS=$(SWEEP_JOBS) SWEEP_POINTS="$(SWEEP_POINTS)" SWEEP_TESTS="$(SWEEP_TESTS)" scripts/sweep.sh dv/tests/sweep.list

# synthesis and layout, outside CI
flow_make = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/build/$(1)
flow_area = $(foreach dir,logs reports results objects,build/$(1)/$(dir)/asap7/$(2)/base)
flow_results = build/$(1)/results/asap7/$(2)/base
FLOW_MAKE = $(call flow_make,syn)

# Every flow run starts from an empty work area and writes the stamp of syn/stamp.sh into it
# first, so no report or netlist of an earlier run is read and each can be tied to its RTL,
# settings and parameters. The stamp ends in flow complete only when every flow step passed
# and no input changed during the run, and only then are the reports checked.

# both shipped builds at full size, each checked even when the other fails
synth:
	@status=0; for build in $(BUILDS); do \
	  results=$(call flow_results,syn,gzws_$$build); \
	  rm -rf $(call flow_area,syn,gzws_$$build); \
	  echo "build $$build"; \
	  if mkdir -p $$results && syn/stamp.sh $$build full > $$results/stamp && \
	    $(FLOW_MAKE) GZWS_BUILD=$$build synth && \
	    $(FLOW_MAKE) GZWS_BUILD=$$build run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	      RUN_LOG_NAME_STEM=1_3_timing > /dev/null && \
	    syn/stamp.sh $$build full $$results/stamp; then \
	    echo "flow complete" >> $$results/stamp; \
	    syn/check_reports.sh synth build/syn/logs/asap7/gzws_$$build/base \
	      build/syn/reports/asap7/gzws_$$build/base || status=1; \
	  else echo "synth failed: the flow run of build $$build did not complete"; status=1; fi; \
	done; exit $$status

# Layout of the whole top at the reduced sizes of GZWS_PARAMS_layout, in its own work area.
# PNR_UNITS can name units to lay out alone at those sizes instead, or be set to units for
# every unit of the top, smallest first. Every unit is checked even when another fails.
PNR_UNITS ?= gzws_top
LAYOUT_UNITS = gzws_csr gzws_launch gzws_former gzws_scheduler gzws_scoreboard gzws_ibuf \
	gzws_operand gzws_writeback gzws_dispatch gzws_reconv
PNR_MAKE = $(call flow_make,pnr) GZWS_BUILD=$(BUILD) GZWS_SIZE=layout

pnr:
	@status=0; for unit in $(if $(filter units,$(PNR_UNITS)),$(LAYOUT_UNITS),$(PNR_UNITS)); do \
	  suffix=_$${unit#gzws_}; [ "$$suffix" = _top ] && suffix=; \
	  design=gzws_$(BUILD)_layout$$suffix; \
	  results=$(call flow_results,pnr,$$design); \
	  rm -rf $(call flow_area,pnr,$$design); \
	  echo "unit $$unit"; \
	  if mkdir -p $$results && syn/stamp.sh $(BUILD) layout > $$results/stamp && \
	    $(PNR_MAKE) GZWS_UNIT=$$unit finish && \
	    $(PNR_MAKE) GZWS_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	      RUN_LOG_NAME_STEM=6_3_pnr_report > /dev/null && \
	    syn/stamp.sh $(BUILD) layout $$results/stamp; then \
	    echo "flow complete" >> $$results/stamp; \
	    syn/check_reports.sh pnr build/pnr/logs/asap7/$$design/base \
	      build/pnr/reports/asap7/$$design/base || status=1; \
	  else echo "pnr failed: the flow run of unit $$unit did not complete"; status=1; fi; \
	done; exit $$status

# cell, area and flop counts per module instance and per unit of the layout build (of the
# load-store unit at its default sizes with BUILD=lsu), from the flow's synthesis with every
# module kept, in its own work area, outside CI
cells_size = $(if $(filter lsu,$(BUILD)),full,layout)
cells_name = gzws_$(BUILD)$(if $(filter layout,$(cells_size)),_layout)
CELLS_RESULTS = $(call flow_results,syn-hier,$(cells_name))

cells:
	@rm -rf $(call flow_area,syn-hier,$(cells_name))
	@mkdir -p $(CELLS_RESULTS)
	@syn/stamp.sh $(BUILD) $(cells_size) > $(CELLS_RESULTS)/stamp
	@$(call flow_make,syn-hier) GZWS_BUILD=$(BUILD) GZWS_SIZE=$(cells_size) \
	  SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth
	@syn/stamp.sh $(BUILD) $(cells_size) $(CELLS_RESULTS)/stamp
	@echo "flow complete" >> $(CELLS_RESULTS)/stamp
	@awk -f syn/cells.awk build/syn-hier/reports/asap7/$(cells_name)/base/synth_stat.txt

# Gate-level check, outside CI, of the final netlist of the last make pnr, or with
# GATE_STAGE=synth of the layout build synthesized in build/syn-gate. A netlist is taken only
# when its stamp ends in flow complete and matches the current tree. Otherwise the layout
# build is synthesized again, and a final netlist fails the check.
GATE_STAGE ?= final
GATE_WORK = $(if $(filter synth,$(GATE_STAGE)),syn-gate,pnr)
GATE_RESULTS = $(call flow_results,$(GATE_WORK),gzws_$(BUILD)_layout)
GATE_NETLIST = $(GATE_RESULTS)/$(if $(filter synth,$(GATE_STAGE)),1_2_yosys.v,6_final.v)
GATE_KERNEL ?= random_sixteen
GATE_SEED ?= 1
gate_stamp_ok = syn/stamp.sh $(BUILD) layout $(GATE_RESULTS)/stamp && \
	grep -qx 'flow complete' $(GATE_RESULTS)/stamp

gate:
	@case $(GATE_STAGE) in final|synth) ;; *) echo "gate: GATE_STAGE must be final or synth"; exit 1 ;; esac
	@if [ $(GATE_STAGE) = synth ] && ! { $(gate_stamp_ok); } > /dev/null 2>&1; then \
	  rm -rf $(call flow_area,$(GATE_WORK),gzws_$(BUILD)_layout) && mkdir -p $(GATE_RESULTS) && \
	  syn/stamp.sh $(BUILD) layout > $(GATE_RESULTS)/stamp && \
	  $(call flow_make,syn-gate) GZWS_BUILD=$(BUILD) GZWS_SIZE=layout synth && \
	  syn/stamp.sh $(BUILD) layout $(GATE_RESULTS)/stamp && \
	  echo "flow complete" >> $(GATE_RESULTS)/stamp; fi
	@$(gate_stamp_ok) || { echo "gate: $(GATE_NETLIST) is not of a completed flow run on the current tree"; exit 1; }
	@syn/gate.sh $(GATE_NETLIST) $(GATE_KERNEL) $(GATE_SEED) \
	  $(call gzws_verilator_params,$(call gzws_merge_params,$(GZWS_PARAMS_$(BUILD)),$(GZWS_PARAMS_layout)))

# Whole-top equivalence of the current RTL with the RTL of EQUIV_REF, outside CI. The
# reference takes its sizes from the defines of its file lists, the current RTL from top
# parameters alone, as syn/config.mk gives them to the layout flow. slang keeps the first
# definition of a macro, so the layout sizes go ahead of the build's own defines.
EQUIV_REF ?= 2b476a3
EQUIV_SIZE ?= layout
EQUIV_JOBS ?= 4
EQUIV_DIR = build/equiv/$(BUILD)-$(EQUIV_SIZE)
EQUIV_GOLD = $(EQUIV_DIR)/ref

equiv:
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_GOLD)
	@git archive -o $(EQUIV_DIR)/ref.tar $(EQUIV_REF) rtl syn && tar -xf $(EQUIV_DIR)/ref.tar -C $(EQUIV_GOLD)
	@{ echo "--dir-prefix $(CURDIR)/$(EQUIV_GOLD)/"; echo "+incdir+$(CURDIR)/$(EQUIV_GOLD)/rtl"; \
	  $(if $(filter layout,$(EQUIV_SIZE)),cat $(EQUIV_GOLD)/syn/gzws_layout.f;) \
	  cat $(EQUIV_GOLD)/rtl/gzws_$(BUILD).f; } > $(EQUIV_DIR)/gold.f
	@$(MAKE) -s --no-print-directory -f syn/config.mk GZWS_BUILD=$(BUILD) GZWS_SIZE=$(EQUIV_SIZE) \
	  --eval 'parameters: ; @echo $$(VERILOG_TOP_PARAMS)' parameters > $(EQUIV_DIR)/parameters
	@{ echo "--dir-prefix $(CURDIR)/"; echo "+incdir+$(CURDIR)/rtl"; cat $(FILE_LIST); \
	  xargs -n 2 printf -- '-G %s=%s\n' < $(EQUIV_DIR)/parameters; } > $(EQUIV_DIR)/gate.f
	@echo "eqy, build $(BUILD) at $(EQUIV_SIZE) size, $(EQUIV_REF) against the current RTL"
	@. scripts/run_results.sh; start=$$(date +%s); \
	(cd $(EQUIV_DIR) && eqy -f -j $(EQUIV_JOBS) -d work $(CURDIR)/dv/formal/gzws_top.eqy > eqy.log 2>&1); \
	status=$$?; times > $(EQUIV_DIR)/times; \
	cpu=$$(children_seconds $(EQUIV_DIR)/times) || { cpu=unknown; status=1; }; \
	echo "$$(($$(date +%s) - start)) s, processor time $$cpu s"; \
	cd $(EQUIV_DIR)/work; \
	awk '/^#/ { next } FILENAME == "matched.ids" { seen["gold " $$1 " " $$2]; seen["gate " $$1 " " $$3]; next } \
	  $$3 ~ /^w=/ { side = (FILENAME == "gold.ids" ? "gold" : "gate"); \
	    if (!((side " " $$1 " " $$2) in seen)) { print "unmatched " side " net " $$1 "." $$2; unmatched++ } } \
	  END { exit unmatched > 0 }' matched.ids gold.ids gate_recoded.ids || status=1; \
	grep -E 'Could not prove|encountered an error|DONE' ../eqy.log | sed 's/^.*\] /  /'; \
	if [ $$status -eq 0 ] && [ -f PASS ] && grep -q '^EQY .* Successfully proved designs equivalent$$' ../eqy.log; then \
	  echo "equivalent"; else echo "equiv failed, see $(EQUIV_DIR)/eqy.log"; exit 1; fi

# Cluster tests: the issue stage of each shipped build with the load-store unit and the memory
# model on its LSU port. dv/tests/cluster_tests.list has the format of kernels.list, and a name
# is a kernel of dv/tests/cases when such a file exists, else a test of tb_gzws_top. Results
# are build/test/cluster-KEY.result, and make test counts them. The entries of
# dv/tests/cluster_more.list run only in make test-cluster-more, to keep CI in its processor
# time. CLUSTER_LSU_LIST can name another file list for the unit. Build small is build R with
# the smallest load-store unit of the specified ranges, so that its stalls come often.
CLUSTER_LSU_LIST ?= $(LSU_FILE_LIST)
CLUSTER_BUILDS := $(BUILDS) small
CLUSTER_PARAMS_r := $(GZWS_PARAMS_r)
CLUSTER_PARAMS_c := $(GZWS_PARAMS_c)
CLUSTER_PARAMS_small := $(GZWS_PARAMS_r) L1_SETS=16 L1_WAYS=2 NUM_MSHRS=4 MSHR_TARGETS=2 \
	NUM_SLOTS=8 MEM_QUEUE_DEPTH=2
CLUSTER_ENTRIES := $(shell $(call list_entries,dv/tests/cluster_tests.list,))
CLUSTER_MORE_ENTRIES := $(shell $(call list_entries,dv/tests/cluster_more.list,))
cluster_tests = $(foreach entry,$(1),cluster-$(call entry_field,$(entry),1))
CLUSTER_TESTS := $(call cluster_tests,$(CLUSTER_ENTRIES))
CLUSTER_MORE_TESTS := $(call cluster_tests,$(CLUSTER_MORE_ENTRIES))
CLUSTER_RESULTS := $(addprefix build/test/,$(addsuffix .result,$(CLUSTER_TESTS)))
CLUSTER_MORE_RESULTS := $(addprefix build/test/,$(addsuffix .result,$(CLUSTER_MORE_TESTS)))
cluster_run = $(if $(wildcard dv/tests/cases/$(1).s),kernel/$(1),$(1))

$(foreach build,$(CLUSTER_BUILDS),$(eval \
  build/sim/top-cluster-$(build)/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh $(CLUSTER_LSU_LIST) ; \
	@SIM_TOP=tb_gzws_cluster SIM_NAME=cluster-$(build) SIM_EXTRA_LIST=$(CLUSTER_LSU_LIST) \
	  SIM_PARAMS="$(CLUSTER_PARAMS_$(build))" SIM_COVERAGE=0 SIM_JOBS=$(SIM_JOBS) \
	  scripts/sim_build.sh top $(build)))

$(foreach entry,$(CLUSTER_ENTRIES) $(CLUSTER_MORE_ENTRIES),$(eval \
  build/test/cluster-$(call entry_field,$(entry),1).result: build/sim/top-cluster-$(call entry_field,$(entry),4)/built ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh cluster-$(call entry_field,$(entry),1) \
	  $(call cluster_run,$(call entry_field,$(entry),2)) \
	  build/sim/top-cluster-$(call entry_field,$(entry),4) $(call entry_field,$(entry),3)))

TESTS += $(CLUSTER_TESTS)
test-results: $(CLUSTER_RESULTS)

.PHONY: test-cluster test-cluster-more
test-cluster:
	@rm -f $(CLUSTER_RESULTS)
	@$(MAKE) --no-print-directory $(CLUSTER_RESULTS)
	@scripts/test_summary.sh $(CLUSTER_TESTS)

test-cluster-more:
	@rm -f $(CLUSTER_MORE_RESULTS)
	@$(MAKE) --no-print-directory $(CLUSTER_MORE_RESULTS)
	@scripts/test_summary.sh $(CLUSTER_MORE_TESTS)

# Load-store unit tests: tb_gzws_lsu on gzws_lsu with the memory model. dv/tests/lsu_tests.list
# has the format of tests.list, where build r is the unit at its default sizes and small is the
# unit at the smallest sizes of its ranges. Results are build/test/lsu-KEY.result, and make test
# counts them.
LSU_BUILDS := r small
LSU_PARAMS_r :=
LSU_PARAMS_small := L1_SETS=16 L1_WAYS=2 NUM_MSHRS=4 MSHR_TARGETS=2 NUM_SLOTS=8 MEM_QUEUE_DEPTH=2
LSU_ENTRIES := $(shell $(call list_entries,dv/tests/lsu_tests.list,))
LSU_TESTS := $(foreach entry,$(LSU_ENTRIES),lsu-$(call entry_field,$(entry),1))
LSU_RESULTS := $(addprefix build/test/,$(addsuffix .result,$(LSU_TESTS)))
# the binaries are build/sim/top-lsu-BUILD
$(foreach build,$(LSU_BUILDS),$(eval \
  build/sim/top-lsu-$(build)/built: $(RTL_FILES) $(DV_FILES) scripts/sim_build.sh ; \
	@SIM_TOP=tb_gzws_lsu SIM_NAME=lsu-$(build) SIM_FILE_LIST=$(LSU_FILE_LIST) \
	  SIM_PARAMS="$(LSU_PARAMS_$(build))" SIM_COVERAGE=0 SIM_JOBS=$(SIM_JOBS) \
	  scripts/sim_build.sh top $(build)))

$(foreach entry,$(LSU_ENTRIES),$(eval \
  build/test/lsu-$(call entry_field,$(entry),1).result: build/sim/top-lsu-$(call entry_field,$(entry),4)/built ; \
	@TEST_TIMEOUT=$(TEST_TIMEOUT) scripts/run_test.sh lsu-$(call entry_field,$(entry),1) \
	  $(call entry_field,$(entry),2) build/sim/top-lsu-$(call entry_field,$(entry),4) \
	  $(call entry_field,$(entry),3)))

TESTS += $(LSU_TESTS)
test-results: $(LSU_RESULTS)

.PHONY: test-lsu
test-lsu:
	@rm -f $(LSU_RESULTS)
	@$(MAKE) --no-print-directory $(LSU_RESULTS)
	@scripts/test_summary.sh $(LSU_TESTS)

# Murphi protocol models of the load-store unit, outside CI, each at every way count of
# MODEL_WAYS. A model fails on any error, deadlock or unproved liveness property.
MODEL_WAYS ?= 1 2
MODEL_THREADS ?= 4

.PHONY: model
model:
	@command -v rumur > /dev/null || { echo "rumur not found, install the Debian package rumur"; exit 1; }
	@rm -rf build/model && mkdir -p build/model
	@status=0; for model in messages pipeline; do for ways in $(MODEL_WAYS); do \
	  name=$$model-$$ways-way; \
	  sed 's/^  NUM_WAYS: [0-9]*;/  NUM_WAYS: '$$ways';/' dv/murphi/gzws_lsu_$$model.m > build/model/$$name.m; \
	  start=$$(date +%s); \
	  if grep -q "^  NUM_WAYS: $$ways;" build/model/$$name.m && \
	     rumur -q --deadlock-detection stuck --threads $(MODEL_THREADS) -o build/model/$$name.c build/model/$$name.m \
	       > build/model/$$name.log 2>&1 && \
	     cc -O2 -mcx16 -o build/model/$$name build/model/$$name.c -lpthread >> build/model/$$name.log 2>&1 && \
	     build/model/$$name >> build/model/$$name.log 2>&1 && grep -q 'No error found' build/model/$$name.log; then \
	    echo "$$name: $$(grep -Eo '[0-9]+ states' build/model/$$name.log | tail -1), $$(($$(date +%s) - start)) s"; \
	  else echo "$$name failed, see build/model/$$name.log"; status=1; fi; \
	done; done; exit $$status

# mutants, each applied to its own copy of the tree and run in parallel
mutants:
	@scripts/mutants_run.sh

clean:
	rm -rf build

FORCE:
