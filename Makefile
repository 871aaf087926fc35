# Juterbog-BF build flow

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
# Keep a BUILD given on the command line absolute, because the flow runs in $FLOW_HOME
override BUILD := $(abspath $(BUILD))
TOP := jbf_top

# Builds: one file list, and the top parameters of each build
BUILDS := full pnr formal
RTL_LIST := rtl/jbf.f
PARAMS_full := Lanes=8 Channels=16 Beams=4
PARAMS_pnr := Lanes=2 Channels=16 Beams=4
PARAMS_formal := Lanes=2 Channels=2 Beams=2

# Source files of a list, and the same without checkers for synthesis
sources = $(shell sed -e 's://.*$$::' $(1))
synth_sources = $(filter-out %_checker.sv,$(call sources,$(1)))

# Blanket lint waivers, each with its reason
# SYNCASYNCNET: bound checkers use the asynchronous reset in disable iff, by design
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS)
SLANG_LINT := slang -q -Werror --top $(TOP)

# Synthesis in the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
export TMPDIR := /tmp
UNITS := regs seq tx afe demod delay apod echo sum post out
SYNTH_UNIT ?= jbf_top
SYNTH_WORK := $(BUILD)/synth/$(SYNTH_UNIT)_full
SYNTH_JOBS ?= 3
# Longest first, by the measured run times, to shorten the parallel runs
SYNTH_ORDER := delay tx apod sum afe post demod echo regs out seq
$(if $(filter-out $(SYNTH_ORDER),$(UNITS)),$(error SYNTH_ORDER misses a unit))
SYNTH_UNIT_HOME ?= $(BUILD)/synth
ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk JBF_ROOT=$(ROOT) \
  JBF_UNITS="$(addprefix jbf_,$(UNITS))"
unit_work = $(SYNTH_UNIT_HOME)/jbf_$(1)_full
unit_netlist = $(call unit_work,$(1))/results/asap7/jbf_$(1)_full/base/1_2_yosys.v
TOP_RESULTS := $(BUILD)/synth/$(TOP)_full/results/asap7/$(TOP)_full/base

UNIT ?=
TEST ?=
# Cores for tests, coverage and mutants; by default the cores make may run on
JOBS ?=
RUN_OPTIONS = $(if $(UNIT),--unit $(UNIT)) $(if $(JOBS),--jobs $(JOBS))

.PHONY: all lint lint-lists check-names elab test test-long coverage coverage-report formal formal-ci synth synth-top synth-stitch synth-unit pnr pnr-child pnr-unit pnr-children pnr-macro pnr-report gate mutants clean help \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

help:
	@echo "make lint      Verilator -Wall and slang on the full, pnr and formal builds"
	@echo "make check-names  the tests named by the review table, test plan, README and lists exist"
	@echo "make elab      Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test      unit and top-level tests (UNIT=afe for one directory, TEST=glob)"
	@echo "make test-long long top-level runs outside CI (dv/*/long*.txt)"
	@echo "make coverage  the suite with coverage builds, against 90% of lines and branches"
	@echo "make formal    SymbiYosys proofs of the sample path and their simulation"
	@echo "make synth     ASAP7 synthesis of the full build and its reports (SYNTH_UNIT=jbf_regs for one unit)"
	@echo "make pnr       ASAP7 layout of the two-lane build, block by block (PNR_UNITS=seq for one)"
	@echo "make pnr-unit  one block (PNR_UNIT=apod, or a submodule such as recip), its PNR_MACROS_* children first"
	@echo "make gate      unit netlists against their RTL in Icarus, outside CI"
	@echo "make mutants   run the mutant table against its tests"

# Lint every build with both tools, after checking that the list names every source
lint: lint-lists $(addprefix lint-,$(BUILDS))

lint-lists:
	@for file in rtl/*.sv; do \
	  grep -qx "$$file" $(RTL_LIST) || { echo "error: $$file is missing from $(RTL_LIST)"; exit 1; }; \
	done

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "== lint $* ($(PARAMS_$*))"
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(RTL_LIST)
	$(SLANG_LINT) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST)
	@echo "== lint $* clean"

# Check that the documents and lists name tests that exist
check-names:
	python3 dv/check_names.py

# Elaborate every build in Yosys and check it before anything is optimized
# away. The slang frontend flattens the design, so loops through ports show up.
elab_script = \
  read_slang -D SYNTHESIS --top $(TOP) $(addprefix -G ,$(PARAMS_$(1))) $(call synth_sources,$(RTL_LIST)); \
  hierarchy -check -top $(TOP); \
  proc; \
  write_rtlil $(BUILD)/infra/elab/$(1).il; \
  check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH* t:$$_SR_*; \
  tee -q -o $(BUILD)/infra/elab/$(1).stat stat

# The slang frontend drives a variable that nothing assigns with x through a
# buffer, which check does not report, so look for those buffers.
UNDRIVEN_AWK := '/^  cell \$$buf /{cell=1; a=""; y=""} \
  cell && /connect \\A /{a=$$0} \
  cell && /connect \\Y /{y=$$3} \
  /^  end$$/{if (cell && a ~ /[0-9]+\047[01]*x/) {print "undriven net " y; bad=1}; cell=0} \
  END{exit bad}'

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "== elab $* ($(PARAMS_$*))"
	@mkdir -p $(BUILD)/infra/elab
	yosys -q -l $(BUILD)/infra/elab/$*.log -p '$(call elab_script,$*)'
	@awk $(UNDRIVEN_AWK) $(BUILD)/infra/elab/$*.il
	@echo "== elab $* clean"

# Run the suite. COVERAGE=1 builds with line, branch and cover-point coverage
# in build/coverage and drops the counts and logs of earlier runs first, so
# that the report names only the runs of this pass.
COVERAGE ?= 0
COVERAGE_BUILD := $(BUILD)/coverage
test:
ifeq ($(COVERAGE),1)
	@mkdir -p $(COVERAGE_BUILD)
	find $(COVERAGE_BUILD) -name '*.dat' ! -name '*__verFiles.dat' -delete
	find $(COVERAGE_BUILD) -name '*.log' ! -name build.log -delete
	python3 dv/run_tests.py --coverage --build $(COVERAGE_BUILD) $(RUN_OPTIONS) $(if $(TEST),--test '$(TEST)')
else
	python3 dv/run_tests.py $(RUN_OPTIONS) $(if $(TEST),--test '$(TEST)')
endif

# Long top-level runs, outside CI
test-long:
	python3 dv/run_tests.py --long $(RUN_OPTIONS) $(if $(TEST),--test '$(TEST)')

# Run the suite with coverage builds, then sum lines, branches and cover points.
# Report the coverage even when a test fails, and fail if either falls short.
coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	python3 scripts/coverage.py $(COVERAGE_BUILD)

# Prove the sample path in SymbiYosys, then run the same properties in simulation
formal:
	bash dv/formal/run.sh

# CI runs the same proofs and simulation as make formal
formal-ci:
	bash dv/formal/run.sh ci

# Synthesize the full build as one netlist, or SYNTH_UNIT alone
synth: synth-$(if $(filter $(TOP),$(SYNTH_UNIT)),top,unit)

# Synthesize each unit to its own netlist, a few at a time because of memory,
# then stitch them under the top level and time the whole
synth-top:
	@start=$$(date +%s); \
	printf '%s\n' $(SYNTH_ORDER) | xargs -P $(SYNTH_JOBS) -n 1 bash -c \
	  'unit=$$0; mkdir -p $(call unit_work,$${unit}) && echo "== synth jbf_$${unit}" && \
	   $(ORFS) WORK_HOME=$(call unit_work,$${unit}) JBF_BUILD=full JBF_UNIT=jbf_$${unit} \
	     $(call unit_netlist,$${unit}) > $(call unit_work,$${unit})/synth.log 2>&1 || \
	   { echo "error: jbf_$${unit} failed, see $(call unit_work,$${unit})/synth.log"; exit 255; }'; \
	$(MAKE) --no-print-directory synth-stitch; \
	echo "== synth took $$(( $$(date +%s) - start )) s"

# Stitch the unit netlists that are in SYNTH_UNIT_HOME, time and report them
synth-stitch:
	@mkdir -p $(SYNTH_WORK)
	@echo "== synth top-level glue"
	$(ORFS) WORK_HOME=$(SYNTH_WORK) JBF_BUILD=full JBF_UNIT=$(TOP) $(TOP_RESULTS)/1_2_yosys.v > $(SYNTH_WORK)/synth.log 2>&1
	python3 syn/stitch.py --glue $(TOP_RESULTS)/1_2_yosys.v --output $(TOP_RESULTS)/$(TOP)_stitched.v \
	  $(foreach unit,$(UNITS),jbf_$(unit)=$(call unit_netlist,$(unit)))
	@echo "== time the stitched netlist"
	$(ORFS) WORK_HOME=$(SYNTH_WORK) JBF_BUILD=full JBF_UNIT=$(TOP) RUN_SCRIPT=$(ROOT)/syn/sta.tcl \
	  JBF_STA_DESIGN=$(TOP)_stitched.v JBF_STA_SDC=1_2_yosys.sdc run > $(SYNTH_WORK)/sta.log
	python3 syn/report.py --sta $(SYNTH_WORK)/sta.log $(SYNTH_WORK) \
	  $(foreach unit,$(UNITS),$(call unit_work,$(unit))) | tee $(SYNTH_WORK)/summary.txt

# Synthesize and time one unit
synth-unit:
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) WORK_HOME=$(SYNTH_WORK) JBF_BUILD=full JBF_UNIT=$(SYNTH_UNIT) synth
	$(ORFS) WORK_HOME=$(SYNTH_WORK) JBF_BUILD=full JBF_UNIT=$(SYNTH_UNIT) \
	  RUN_SCRIPT=$(ROOT)/syn/sta.tcl JBF_STA_DESIGN=1_synth.odb JBF_STA_SDC=1_synth.sdc run > $(SYNTH_WORK)/sta.log
	python3 syn/report.py --sta $(SYNTH_WORK)/sta.log $(SYNTH_WORK) | tee $(SYNTH_WORK)/summary.txt

# Lay out the two-lane build block by block: the shared units whole and the
# per-lane units as one-lane slices, two blocks at a time
PNR_SHARED := seq out regs afe post tx
PNR_SLICES := demod echo delay apod sum
PNR_UNITS ?= $(PNR_SHARED) $(PNR_SLICES)
PNR_HOME ?= $(abspath $(BUILD))/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 2
PNR_UNIT ?= seq

# Children that a block places as macros, by module name without jbf_. Each
# child is laid out on its own first. A block may name a grandchild directly,
# so that a child that is only wiring (the demodulator lane) or thin glue (the
# sum lane, the scan registers, the transmit preparation) is flattened into
# the block. A child routes on M2 to M6 and leaves M7 to the block, whose power
# grid reaches the child's M6 grid from M7.
PNR_MACROS_apod := apod_lane recip
PNR_MACROS_tx := sincos tx_order tx_mul tx_pulse_group
PNR_MACROS_delay := sincos delay_beam delay_bound_slot delay_bound_feed delay_share delay_load delay_nudge
PNR_MACROS_demod := demod_trim demod_mix demod_hb1 demod_hb2_line demod_hb2_mac
PNR_MACROS_sum := sum_coef sum_interp sum_rotate sum_term recip
PNR_MACROS_post := post_beam post_mac post_gain
PNR_MACROS_regs := regs_position regs_gain regs_channel regs_table regs_setting
PNR_CHILDREN := $(sort $(foreach unit,$(PNR_SHARED) $(PNR_SLICES),$(PNR_MACROS_$(unit))))

# A submodule takes the parameters of its instances in the two-lane build (in
# a slice, of its one lane). A child whose instances differ across the build is
# laid out per parent, as apod.recip.
PNR_PARAMS = python3 syn/pnr_params.py --list $(RTL_LIST) --config syn/config.mk --units $(PNR_SHARED) $(PNR_SLICES) \
  --slices $(PNR_SLICES) --cache $(PNR_HOME)/params.json

pnr_work = $(PNR_HOME)/$(1)
pnr_module = jbf_$(lastword $(subst ., ,$(1)))
pnr_macros = $(PNR_MACROS_$(lastword $(subst ., ,$(1))))
pnr_lanes = $(if $(filter $(1),$(PNR_SLICES)),1,2)
pnr_child = $(if $(filter $(lastword $(subst ., ,$(1))),$(PNR_CHILDREN)),1,0)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(call pnr_module,$(1))_pnr/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/$(call pnr_module,$(1))_pnr/base
pnr_logs = $(call pnr_work,$(1))/logs/asap7/$(call pnr_module,$(1))_pnr/base
pnr_flow = $(ORFS) WORK_HOME=$(call pnr_work,$(1)) JBF_BUILD=pnr JBF_LANES=$(call pnr_lanes,$(1)) \
  JBF_UNIT=$(call pnr_module,$(1)) NUM_CORES=$(PNR_CORES) \
  JBF_CHILD=$(call pnr_child,$(1)) \
  JBF_PARAMS="$$(paste -sd " " $(call pnr_work,$(1))/params.txt 2>/dev/null)" \
  JBF_MACROS="$$(paste -sd " " $(call pnr_work,$(1))/macros.txt 2>/dev/null)"

# Key of a child's abstract: the RTL, the layout configuration, the child's
# parameters, the flow version, the core count, whether the child is kept off
# M7 and the keys of its own macros.
# The flow version is the commit of a git checkout of the flow, else the
# versions of its OpenROAD and Yosys. The parts are joined with && so that a
# part that fails fails the key.
pnr_key = $$({ cat $(call synth_sources,$(RTL_LIST)) syn/config.mk syn/constraint.sdc syn/block_size.py \
  $(call pnr_work,$(1))/params.txt && \
  { git -C $(FLOW_HOME) rev-parse HEAD 2>/dev/null || \
    { $(or $(OPENROAD_EXE),$(FLOW_HOME)/../tools/install/OpenROAD/bin/openroad) -version && \
      $(or $(YOSYS_EXE),$(FLOW_HOME)/../tools/install/yosys/bin/yosys) -V; }; } && \
  echo "cores $(PNR_CORES) child $(call pnr_child,$(1))" && \
  for stem in $$(cat $(call pnr_work,$(1))/macros.txt); do \
    echo "$${stem}" && cat "$${stem%/results/*}/abstract.key" || exit 1; \
  done; } | sha1sum | cut -d ' ' -f 1)

# Lay out every child first, then the blocks. A block whose child another job
# is still laying out waits on the child's lock and then reuses its abstract.
# PNR_RUN names the run, so that a child that failed in it is not tried again.
PNR_PAIRS = $(foreach unit,$(PNR_UNITS),$(addprefix $(unit):,$(PNR_MACROS_$(unit))))
PNR_RUN ?=

pnr:
	@run=$$(date +%s.%N); \
	printf '%s\n' $(PNR_PAIRS) | xargs -P $(PNR_JOBS) -I '{}' \
	  $(MAKE) --no-print-directory pnr-child PNR_PAIR='{}' PNR_RUN=$${run} || true; \
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I '{}' \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT='{}' PNR_RUN=$${run} || true
	$(MAKE) --no-print-directory pnr-report

# Lay out one child of a block, given as block:child
pnr-child:
	@mkdir -p $(PNR_HOME)
	@name=$$($(PNR_PARAMS) $(lastword $(subst :, ,$(PNR_PAIR))) --parent $(firstword $(subst :, ,$(PNR_PAIR)))) && \
	  flock $(PNR_HOME)/$${name}.lock $(MAKE) --no-print-directory pnr-macro PNR_UNIT=$${name}

# Lay out the block's macros, then synthesize the block with them as black
# boxes, size its die by its pins, cells and macros, lay it out to the final
# report and time it at both corners with the extracted parasitics. The
# parameters of each macro instance are dropped from the netlist before the
# flow reads it into OpenROAD.
pnr-unit: pnr-children
	@echo "== pnr $(call pnr_module,$(PNR_UNIT)) ($(if $(filter $(PNR_UNIT),$(PNR_SHARED) $(PNR_SLICES)),$(call \
	  pnr_lanes,$(PNR_UNIT)) lanes,$$(cat $(call pnr_work,$(PNR_UNIT))/params.txt))$(if $(call \
	  pnr_macros,$(PNR_UNIT)), with macros $(call pnr_macros,$(PNR_UNIT)))), log $(call pnr_work,$(PNR_UNIT))/flow.log"
	@echo "== $$(date)" >> $(call pnr_work,$(PNR_UNIT))/flow.log
	$(call pnr_flow,$(PNR_UNIT)) $(call pnr_results,$(PNR_UNIT))/1_2_yosys.v >> $(call pnr_work,$(PNR_UNIT))/flow.log 2>&1
	python3 syn/blackbox.py $(call pnr_results,$(PNR_UNIT))/1_2_yosys.v \
	  $$(sed -e 's:.*/::' $(call pnr_work,$(PNR_UNIT))/macros.txt) >> $(call pnr_work,$(PNR_UNIT))/flow.log
	$(call pnr_flow,$(PNR_UNIT)) synth >> $(call pnr_work,$(PNR_UNIT))/flow.log 2>&1
	size=$$(python3 syn/block_size.py $(call pnr_results,$(PNR_UNIT))/1_2_yosys.v \
	  $(call pnr_reports,$(PNR_UNIT))/synth_stat.txt $(call pnr_module,$(PNR_UNIT)) \
	  $$(sed -e 's/$$/.lef/' $(call pnr_work,$(PNR_UNIT))/macros.txt)); \
	echo "== pnr $(call pnr_module,$(PNR_UNIT)) $${size}"; \
	echo "$${size}" > $(call pnr_work,$(PNR_UNIT))/size.txt; \
	$(call pnr_flow,$(PNR_UNIT)) $${size} $(call pnr_logs,$(PNR_UNIT))/6_report.log \
	  $(call pnr_results,$(PNR_UNIT))/6_final.sdc >> $(call pnr_work,$(PNR_UNIT))/flow.log 2>&1
	$(call pnr_flow,$(PNR_UNIT)) $$(cat $(call pnr_work,$(PNR_UNIT))/size.txt) \
	  RUN_SCRIPT=$(ROOT)/syn/sta.tcl JBF_STA_DESIGN=6_final.odb \
	  JBF_STA_SDC=6_final.sdc JBF_STA_SPEF=$(call pnr_results,$(PNR_UNIT))/6_final.spef \
	  run > $(call pnr_work,$(PNR_UNIT))/sta.log
	@echo "== pnr $(call pnr_module,$(PNR_UNIT)) done"

# Write the block's parameters, lay out or reuse each of its macros one after
# the other, and list their abstracts for the flow. Lock each child, because
# two blocks of make pnr may share one. Stop before the block when a child
# failed, because the block's flow would stop on the missing abstract.
pnr-children:
	@mkdir -p $(call pnr_work,$(PNR_UNIT))
	@$(if $(filter $(PNR_UNIT),$(PNR_SHARED) $(PNR_SLICES)),: > $(call pnr_work,$(PNR_UNIT))/params.txt, \
	  $(PNR_PARAMS) $(PNR_UNIT) > $(call pnr_work,$(PNR_UNIT))/params.txt)
	@: > $(call pnr_work,$(PNR_UNIT))/macros.txt.new; \
	failed=; \
	for child in $(call pnr_macros,$(PNR_UNIT)); do \
	  name=$$($(PNR_PARAMS) $${child} --parent $(PNR_UNIT)) || exit 1; \
	  flock $(PNR_HOME)/$${name}.lock $(MAKE) --no-print-directory pnr-macro PNR_UNIT=$${name} || \
	    failed="$${failed} $${name}"; \
	  echo "$(PNR_HOME)/$${name}/results/asap7/jbf_$${child}_pnr/base/jbf_$${child}" \
	    >> $(call pnr_work,$(PNR_UNIT))/macros.txt.new; \
	done; \
	mv $(call pnr_work,$(PNR_UNIT))/macros.txt.new $(call pnr_work,$(PNR_UNIT))/macros.txt; \
	if [ -n "$${failed}" ]; then \
	  echo "error: $(call pnr_module,$(PNR_UNIT)) not laid out, because$${failed} failed"; \
	  exit 1; \
	fi

# Lay out a child and write its abstract, LEF and a Liberty model per corner.
# Reuse the abstract when its key matches, because the same child may sit
# under several blocks. Record a failed layout under its key and run, so that
# a block of the same run does not lay the child out again. A later run, or a
# layout that was killed, tries the child again.
pnr-macro: pnr-children
	@key=$(call pnr_key,$(PNR_UNIT)); \
	work=$(call pnr_work,$(PNR_UNIT)); \
	abstract=$(call pnr_results,$(PNR_UNIT))/$(call pnr_module,$(PNR_UNIT)); \
	if [ "$$(cat $${work}/abstract.key 2>/dev/null)" = "$${key}" ] && \
	  [ -f $${abstract}.lef ] && [ -f $${abstract}_WC.lib ] && [ -f $${abstract}_BC.lib ]; then \
	  echo "== pnr $(call pnr_module,$(PNR_UNIT)) reused from $${work}"; \
	  exit 0; \
	fi; \
	if [ -n "$(PNR_RUN)" ] && [ "$$(cat $${work}/failed.key 2>/dev/null)" = "$${key} $(PNR_RUN)" ]; then \
	  echo "error: $(call pnr_module,$(PNR_UNIT)) failed earlier in this run, see $${work}/flow.log"; \
	  exit 1; \
	fi; \
	rm -f $${work}/abstract.key $${work}/failed.key $${abstract}.lef $${abstract}_WC.lib $${abstract}_BC.lib; \
	echo "$${key} $(PNR_RUN)" > $${work}/failed.key; \
	$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$(PNR_UNIT) || exit 1; \
	echo "== abstract of $(call pnr_module,$(PNR_UNIT))"; \
	$(call pnr_flow,$(PNR_UNIT)) $$(cat $${work}/size.txt) \
	  do-generate_abstract >> $${work}/flow.log 2>&1; \
	for view in .lef _WC.lib _BC.lib; do \
	  [ -f $${abstract}$${view} ] || { echo "error: no $${abstract}$${view}"; exit 1; }; \
	done; \
	rm $${work}/failed.key; \
	echo "$${key}" > $${work}/abstract.key

# Read every block's reports, failing on a missing one. A block with macros is
# followed by the rows of its children.
pnr-report:
	python3 syn/pnr_report.py $(PNR_HOME) $(PNR_UNITS) | tee $(PNR_HOME)/summary.txt

# Simulate unit netlists against their RTL in Icarus. The netlists are those of
# make pnr, synthesized here when the layout has not run.
GATE_UNITS := regs seq out afe
GATE_HOME ?= $(BUILD)/gate
gate_netlist = $(call pnr_results,$(1))/1_2_yosys.v

gate:
	@for unit in $(GATE_UNITS); do \
	  mkdir -p $(call pnr_work,$${unit}); \
	  echo "== gate netlist of jbf_$${unit}"; \
	  $(call pnr_flow,$${unit}) $(call gate_netlist,$${unit}) > $(call pnr_work,$${unit})/gate_synth.log 2>&1 || \
	    { echo "error: synthesis of jbf_$${unit} failed, see $(call pnr_work,$${unit})/gate_synth.log"; exit 1; }; \
	done
	python3 dv/gate/run.py --build $(GATE_HOME) --flow $(FLOW_HOME) \
	  $(foreach unit,$(GATE_UNITS),jbf_$(unit)=$(call gate_netlist,$(unit)))

mutants:
	python3 scripts/mutants.py run $(if $(JOBS),--jobs $(JOBS))

clean:
	rm -rf $(BUILD)
