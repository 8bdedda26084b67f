# Slope-HN checks. Tool command lines are in tools/tools.mk.

BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)
TESTS     ?=
TEST_LIST ?= dv/tests/list.txt
PDK_ROOT  ?= /opt/pdk

include tools/tools.mk
include syn/settings.mk

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

# Shipped builds and their tops
BUILDS   := hn pool
TOP_hn   := slh_hn_top
TOP_pool := slh_pool_top

PRESENT_BUILDS := $(foreach build,$(BUILDS),$(if $(wildcard rtl/$(build).f),$(build)))
MISSING_BUILDS := $(filter-out $(PRESENT_BUILDS),$(BUILDS))

# Common primitives, each linted on its own with default parameters
COMMON_TOPS := $(basename $(notdir $(wildcard rtl/common/*.sv)))

LINT_WAIVERS := rtl/lint/waivers.vlt
# A default item under unique case is kept on purpose, so that the unused
# encodings still give known values in synthesis
SLANG_FLAGS  := -q -Wextra -Wno-case-redundant-default -Werror

# Single-port and two-port macro models of the kit, for the synthesis lint
# with macros
SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS    := $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v) \
                  $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_*x*_bm_bist.v) \
                  $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v) \
                  $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_2P_core_behavioral_ideal.v) \
                  $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_2P_*x*_c2*.v)

MODELS       := $(wildcard model/*.m)
# Unpacked queue entries, no scalarset permutation tracking and -O3 about
# halve the checker's CPU time. Traces then show permuted cluster, line and
# entry names, so set MODEL_RUMUR_FLAGS empty to read a counterexample.
MODEL_RUMUR_FLAGS ?= --pack-state off --scalarset-schedules off --set-capacity 67108864
MODEL_CFLAGS := -std=gnu11 -O3 -mcx16
MODEL_LIMIT  := 300
MODEL_THREADS ?= 2

.PHONY: all lint lint-common elab elab-common elab-check-models test model tool-versions mutants
.PHONY: eq eq-synth netsim
all: lint elab test

# Fail when a file list names a file that does not exist
define check_list
for file in $$(sed -e 's@//.*@@' -e 's@#.*@@' $(1) | grep -vE '^\s*([-+]|$$)'); do \
  if [ ! -f "$$file" ]; then echo "ERROR: $(1) lists $$file, which does not exist"; exit 1; fi; \
done
endef

define note_missing_builds
$(foreach build,$(MISSING_BUILDS),echo "NOTE: rtl/$(build).f does not exist yet, so $(1) skipped the $(build) build";)
endef

# Lint: Verilator and slang on each build and on the common primitives
lint: $(addprefix lint-,$(PRESENT_BUILDS)) lint-common
	@$(call note_missing_builds,lint)

lint-%:
	@$(call check_list,rtl/$*.f)
	verilator --lint-only -Wall --quiet $(LINT_WAIVERS) -f rtl/$*.f --top-module $(TOP_$*)
	slang $(SLANG_FLAGS) -f rtl/$*.f --top $(TOP_$*)

lint-common:
	@$(call check_list,rtl/common.f)
	@for top in $(COMMON_TOPS); do \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall --quiet $(LINT_WAIVERS) -f rtl/common.f --top-module $$top; \
	  slang $(SLANG_FLAGS) -f rtl/common.f --top $$top; \
	done

# Elaboration: synthesis reads each build with the macro tiling on
elab: $(addprefix elab-,$(PRESENT_BUILDS)) elab-common
	@$(call note_missing_builds,elab)

elab-check-models:
	@if [ -z "$(SRAM_MODELS)" ]; then echo "ERROR: no macro models in $(SRAM_MODEL_DIR)"; exit 1; fi

# $(call elab_one,TOP,FILE_LIST,OUT_DIR) keeps the full log in OUT_DIR and
# shows its warnings, or all of it when the check fails
define elab_one
mkdir -p $(3); \
if $(call synth_lint,$(1),+define+SLH_IHP_SRAM -f $(2),$(SRAM_MODELS),$(3)/) > $(3)/elab.log 2>&1; then \
  grep -iE '(warning|error)' $(3)/elab.log || true; echo "elab $(1): clean"; \
else \
  cat $(3)/elab.log; echo "ERROR: elab $(1) failed"; exit 1; \
fi
endef

elab-%: elab-check-models
	@$(call check_list,rtl/$*.f)
	@$(call elab_one,$(TOP_$*),rtl/$*.f,$(BUILD_DIR)/elab/$*)

elab-common: elab-check-models
	@$(call check_list,rtl/common.f)
	@for top in $(COMMON_TOPS); do \
	  $(call elab_one,$$top,rtl/common.f,$(BUILD_DIR)/elab/common/$$top); \
	done

# Tests: every line of the test list, or TESTS=name,name
test:
	$(PYTHON) dv/run_test.py --list $(TEST_LIST) --build-dir $(BUILD_DIR)/test \
	  --jobs $(JOBS) $(if $(TESTS),--tests $(TESTS)) \
	  --sim-sv '$(SIM_SV_CMD)' --sim-cocotb '$(SIM_COCOTB_CMD)' \
	  --random-init '$(SIM_RANDOM_INIT)'

# Coverage: the top-level tests of tb_hn again under Verilator, or TESTS=name,name,
# with line and branch counts of the RTL in $(BUILD_DIR)/coverage/summary.txt
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --list $(TEST_LIST) --build-dir $(BUILD_DIR)/coverage \
	  --jobs $(JOBS) $(if $(TESTS),--tests $(TESTS))

# Formal proofs: every task of every formal/*/*.sby, $(JOBS) at a time, each in
# $(BUILD_DIR)/formal/<file>_<task>. A task other than PASS fails the target. TMPDIR
# is kept short because ABC can hang on a long one.
.PHONY: formal
formal:
	@mkdir -p $(BUILD_DIR)/formal
	@for file in formal/*/*.sby; do \
	  sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;s/[ :].*//;p}' $$file | sed "s@^@$$file @"; \
	done > $(BUILD_DIR)/formal/tasks.txt
	@out=$(abspath $(BUILD_DIR))/formal; \
	TMPDIR=/tmp xargs -P $(JOBS) -L 1 sh -c \
	  'name=$$(basename $$0 .sby)_$$1; cd $$(dirname $$0) && \
	   sby -f -d '$$out'/$$name $$(basename $$0) $$1 > '$$out'/$$name.log 2>&1; true' \
	  < $(BUILD_DIR)/formal/tasks.txt
	@failed=0; \
	while read file task; do \
	  name=$$(basename $$file .sby)_$$task; dir=$(BUILD_DIR)/formal/$$name; \
	  status=ERROR; code=; seconds=?; \
	  [ -f $$dir/status ] && read status code seconds < $$dir/status; \
	  mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	  depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	  case "$$mode" in \
	    bmc) kind="bounded to depth $${depth:-20}";; \
	    cover) kind="cover, depth $${depth:-20}";; \
	    *) kind=unbounded;; \
	  esac; \
	  echo "formal $$name: $$status ($$kind, $$seconds s), log in $$dir.log"; \
	  grep -E 'failed assertion|unreached cover|ERROR' $$dir.log | sed 's/^.*summary: */  /' | sort -u || true; \
	  [ "$$status" = PASS ] || failed=1; \
	done < $(BUILD_DIR)/formal/tasks.txt; \
	exit $$failed

# Mutant check: every row of dv/mutants/table.tsv, or MUTANTS=id,id, each on
# its own copy of the RTL under $(BUILD_DIR)/mutants (MUTANTS_COMMIT=rev copies
# a commit instead of the work tree)
mutants:
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  $(if $(MUTANTS),--ids $(MUTANTS)) $(if $(MUTANTS_COMMIT),--commit $(MUTANTS_COMMIT)) \
	  $(if $(MUTANTS_TABLE),--table $(MUTANTS_TABLE)) \
	  --sim-sv '$(SIM_SV_CMD)' --sim-cocotb '$(SIM_COCOTB_CMD)' \
	  --random-init '$(SIM_RANDOM_INIT)'

# Protocol models: rumur, then the checker it writes, each within the limit
model:
	@if [ -z "$(MODELS)" ]; then echo "ERROR: no model/*.m"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/model
	@failed=0; \
	for source in $(MODELS); do \
	  name=$$(basename $$source .m); out=$(BUILD_DIR)/model/$$name; \
	  echo "model $$name: log in $$out.log"; \
	  if ! rumur --threads $(MODEL_THREADS) $(MODEL_RUMUR_FLAGS) --output $$out.c $$source || ! gcc $(MODEL_CFLAGS) -o $$out $$out.c -lpthread; then \
	    echo "ERROR: model $$name does not build"; failed=1; continue; \
	  fi; \
	  start=$$SECONDS; status=0; \
	  timeout $(MODEL_LIMIT) stdbuf -oL $$out > $$out.log 2>&1 || status=$$?; \
	  tail -n 12 $$out.log; \
	  if [ $$status -eq 124 ]; then echo "ERROR: model $$name ran past $(MODEL_LIMIT) s"; failed=1; \
	  elif [ $$status -ne 0 ]; then echo "ERROR: model $$name failed (exit $$status)"; failed=1; \
	  else echo "model $$name: passed in $$((SECONDS - start)) s"; fi; \
	done; \
	exit $$failed

# Synthesis of both builds at full size, then static timing of each netlist at
# the slow and fast corners. A second synthesis keeps the module levels, so
# that cells, registers and area can be summed by unit. The summary prints both
# and writes the tables by unit to $(BUILD_DIR)/synth/units.rst and units.md.
.PHONY: synth
synth: $(addprefix synth-,$(BUILDS))
	$(PYTHON) syn/read_reports.py --tables $(BUILD_DIR)/synth $(addprefix $(BUILD_DIR)/synth/,$(BUILDS))

synth-%: synth-flat-% synth-units-%
	@true

synth-flat-%:
	@$(call check_list,rtl/$*.f)
	@mkdir -p $(BUILD_DIR)/synth/$*
	@echo "synth $*: log in $(BUILD_DIR)/synth/$*/synth.log"
	@$(call synth_run,$(TOP_$*),rtl/$*.f,$(BUILD_DIR)/synth/$*,$(SYNTH_PARAMS_$*)) \
	  > $(BUILD_DIR)/synth/$*/synth.log 2>&1 || { tail -n 20 $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	@echo "sta $*: log in $(BUILD_DIR)/synth/$*/sta.log"
	@STA_NETLIST=$(BUILD_DIR)/synth/$*/$(TOP_$*).v STA_TOP=$(TOP_$*) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(BUILD_DIR)/synth/$*/sta.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/synth/$*/sta.log; exit 1; }

synth-units-%:
	@$(call check_list,rtl/$*.f)
	@mkdir -p $(BUILD_DIR)/synth/$*/units
	@echo "synth $* by unit: log in $(BUILD_DIR)/synth/$*/units/synth.log"
	@SYNTH_HIERARCHICAL=1 $(call synth_run,$(TOP_$*),rtl/$*.f,$(BUILD_DIR)/synth/$*/units,$(SYNTH_PARAMS_$*)) \
	  > $(BUILD_DIR)/synth/$*/units/synth.log 2>&1 || { tail -n 20 $(BUILD_DIR)/synth/$*/units/synth.log; exit 1; }
	@STA_NETLIST=$(BUILD_DIR)/synth/$*/units/$(TOP_$*).v STA_TOP=$(TOP_$*) \
	  sta -no_init -no_splash -exit syn/units.tcl > $(BUILD_DIR)/synth/$*/units/units.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/synth/$*/units/units.log; exit 1; }

# One module alone, with its module levels kept, at the layout sizes unless
# MODULE_PARAMS says otherwise (empty for a module without size parameters):
# make synth-module MODULE=slh_tracker. Cells, registers and area by instance
# are in $(BUILD_DIR)/synth/module/<module>/units.log.
MODULE        ?= slh_tracker
MODULE_PARAMS ?= $(SYNTH_PARAMS_layout)
MODULE_DIR     = $(BUILD_DIR)/synth/module/$(MODULE)

.PHONY: synth-module
synth-module:
	@$(call check_list,rtl/hn.f)
	@mkdir -p $(MODULE_DIR)
	@echo "synth $(MODULE) alone: log in $(MODULE_DIR)/synth.log"
	@SYNTH_HIERARCHICAL=1 $(call synth_run,$(MODULE),rtl/hn.f,$(MODULE_DIR),$(MODULE_PARAMS)) \
	  > $(MODULE_DIR)/synth.log 2>&1 || { tail -n 20 $(MODULE_DIR)/synth.log; exit 1; }
	@STA_NETLIST=$(MODULE_DIR)/$(MODULE).v STA_TOP=$(MODULE) \
	  sta -no_init -no_splash -exit syn/units.tcl > $(MODULE_DIR)/units.log 2>&1 \
	  || { tail -n 20 $(MODULE_DIR)/units.log; exit 1; }

tool-versions:
	@$(TOOL_VERSIONS_CMD)
	@verilator --version
	@slang --version

# Layout, unit by unit (pnr/units.mk), in the stock flow. Each unit is
# synthesized alone and taken through the flow's stages one after the other,
# and read_layout.py then checks every unit. PNR_DIR can point outside the
# repository. PNR_PARALLEL units run at once, each with PNR_CORES threads.
# make pnr-<unit> lays out one unit.
FLOW_HOME    ?= /opt/orfs/flow
PNR_DIR      ?= $(BUILD_DIR)/pnr
PNR_PARALLEL ?= 4
PNR_CORES    ?= 2
PNR_STAGES   := synth floorplan place cts grt route finish
PNR_WORK      = $(abspath $(PNR_DIR))
RTL_FILES    := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

include pnr/units.mk

unit_module  = $(word 1,$(UNIT_$(1)))
unit_netlist = $(PNR_WORK)/$(1)/synth/$(call unit_module,$(1)).v
unit_results = $(PNR_WORK)/$(1)/results/$(PLATFORM)/$(1)/base

# The flow takes the netlist as it is. Its own synthesis outputs are marked
# old after its synth stage, or every call would start again from there, so
# a unit first hands the flow a netlist or settings that have changed since,
# which starts it again from the floorplan. The flow runs its stages one at a
# time, because under a parallel make it looks for files that an earlier step
# of the same stage has not yet written.
define layout_stage
MAKEFLAGS= $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  PNR_UNIT=$(1) WORK_HOME=$(PNR_WORK)/$(1) SYNTH_NETLIST_FILES=$(call unit_netlist,$(1)) \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) \
  $(if $(filter-out synth,$(2)),-o $(call unit_results,$(1))/1_2_yosys.v -o $(call unit_results,$(1))/1_2_yosys.sdc) $(2)
endef

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr:
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) pnr/read_layout.py $(PNR_WORK) $(PNR_UNITS) || status=1; exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@if [ -z "$(LAYOUT_EXE)" ]; then echo "ERROR: the router is not installed"; exit 1; fi
	@$(call check_list,$(word 2,$(UNIT_$*)))
	@mkdir -p $(PNR_WORK)/$*/synth
	@echo "pnr $*: logs in $(PNR_WORK)/$*"
	@start=$$SECONDS; export NUM_CORES=$(PNR_CORES); \
	if [ ! -s $(call unit_netlist,$*) ] || [ -n "$$(find $(RTL_FILES) syn/slh.sdc syn/settings.mk tools/synth.tcl pnr/units.mk -newer $(call unit_netlist,$*))" ]; then \
	  $(call synth_run,$(call unit_module,$*),$(word 2,$(UNIT_$*)),$(PNR_WORK)/$*/synth,$(wordlist 3,99,$(UNIT_$*))) \
	    > $(PNR_WORK)/$*/synth/synth.log 2>&1 \
	    || { rm -f $(call unit_netlist,$*); tail -n 20 $(PNR_WORK)/$*/synth/synth.log; echo "ERROR: pnr $* synthesis failed"; exit 1; }; \
	fi; \
	for stage in $(PNR_STAGES); do \
	  { if [ $$stage = synth ]; then \
	      cmp -s $(call unit_netlist,$*) $(call unit_results,$*)/1_2_yosys.v \
	        && [ -z "$$(find pnr/config.mk pnr/units.mk syn/settings.mk -newer $(call unit_results,$*)/1_2_yosys.v)" ] \
	        || $(call layout_stage,$*,synth); \
	    else $(call layout_stage,$*,$$stage); fi; } > $(PNR_WORK)/$*/stage-$$stage.log 2>&1 \
	    || { tail -n 30 $(PNR_WORK)/$*/stage-$$stage.log; echo "ERROR: pnr $* failed at $$stage"; exit 1; }; \
	done; \
	echo "pnr $*: done in $$((SECONDS - start)) s"

# Netlist of hn at the layout sizes, for the netlist checks below
LAYOUT_NETLIST = $(abspath $(BUILD_DIR))/layout-netlist/$(TOP_hn).v

$(LAYOUT_NETLIST): $(RTL_FILES) syn/slh.sdc syn/settings.mk tools/synth.tcl
	@mkdir -p $(dir $@)
	@echo "synth hn at the layout sizes: log in $(dir $@)synth.log"
	@rm -rf $(dir $@)stages
	@SYNTH_STAGES_DIR=$(dir $@)stages $(call synth_run,$(TOP_hn),rtl/hn.f,$(dir $@),$(SYNTH_PARAMS_layout)) \
	  > $(dir $@)synth.log 2>&1 || { tail -n 20 $(dir $@)synth.log; rm -f $@; exit 1; }

# Netlist checks of hn at the layout sizes. eq-synth proves the layout's
# synthesized netlist equal to the RTL, with the synthesis stages as hints.
# make eq EQ_NETLIST=FILE checks another netlist of the same sizes, such as
# the routed one, with hints only where EQ_HINTS names a stage folder.
EQ_DIR     ?= $(BUILD_DIR)/eq/hn
EQ_BUDGET  ?= 3600
EQ_CLOCKS  := clk_i
EQ_NETLIST ?=
EQ_HINTS   ?= -

eq-synth: $(LAYOUT_NETLIST)
	@$(MAKE) --no-print-directory eq EQ_NETLIST=$(LAYOUT_NETLIST) EQ_HINTS=$(dir $(LAYOUT_NETLIST))stages

eq:
	@if [ -z "$(EQ_NETLIST)" ]; then echo "ERROR: EQ_NETLIST names no netlist"; exit 1; fi
	@$(call check_list,rtl/hn.f)
	@echo "eq hn: $(EQ_NETLIST), work in $(EQ_DIR)"
	@start=$$SECONDS; status=0; \
	$(call equivalence,$(TOP_hn),rtl/hn.f,$(EQ_NETLIST),$(EQ_HINTS),$(EQ_DIR),$(EQ_BUDGET),$(EQ_CLOCKS),$(SYNTH_PARAMS_layout)) \
	  || status=$$?; \
	echo "eq hn: $$((SECONDS - start)) s in all"; exit $$status

# Netlist simulation: the tests of dv/tests/netlist.txt on the same netlist,
# with the kit's cell and macro models and every register starting unknown.
# The testbench's probes of the RTL's inside are off in these runs. A run
# holds about 10 GB, so they go one at a time unless NETSIM_JOBS says more.
NETSIM_JOBS  ?= 1
NETSIM_DIR   := $(BUILD_DIR)/netsim
NETSIM_LIST  := dv/tests/netlist.txt
CELL_MODELS  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
                $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v
NETSIM_FILES  = $(abspath $(NETSIM_DIR))/hn_netlist.f

netsim: $(LAYOUT_NETLIST) elab-check-models
	@for file in $(CELL_MODELS); do [ -f $$file ] || { echo "ERROR: no cell model $$file"; exit 1; }; done
	@mkdir -p $(NETSIM_DIR)
	@{ echo "+incdir+$(abspath rtl/include)"; \
	   grep -E '_pkg\.sv$$' rtl/hn.f | sed 's@^@$(CURDIR)/@'; \
	   echo $(LAYOUT_NETLIST); \
	   for file in $(CELL_MODELS) $(SRAM_MODELS); do echo $$file; done; } > $(NETSIM_FILES)
	$(PYTHON) dv/run_test.py --list $(NETSIM_LIST) --build-dir $(NETSIM_DIR) \
	  --jobs $(NETSIM_JOBS) $(if $(TESTS),--tests $(TESTS)) \
	  --sim-sv '$(SIM_SV_CMD)' --sim-cocotb '$(SIM_COCOTB_CMD)' \
	  --random-init '$(SIM_RANDOM_INIT)' \
	  --netlist $(NETSIM_FILES) --netlist-args '$(call sim_netlist_args,$(SYNTH_PARAMS_layout))'
