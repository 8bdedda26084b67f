# Command lines of the simulator (Poppy) and synthesis (gatesyn)

# Simulator. dv/run_test.py fills in the words in braces: {sources} are the
# file lists and files, {init} the start-state options below (or nothing) and
# {args} the test's own extra words. Poppy keeps assertions on by default and
# exits 1 on $error or a failed assertion.
SIM_FLAGS       := --timescale 1ns/1ps
SIM_SV_CMD      := poppy sim $(SIM_FLAGS) {sources} --top {top} --seed {seed} {init} {args}
SIM_COCOTB_CMD   = poppy sim $(SIM_FLAGS) -vpi $(COCOTB_VPI) {sources} --top {top} --seed {seed} {init} {args}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Poppy loads cocotb's VPI library built for Icarus Verilog
COCOTB_VPI = $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)

# Synthesis lint: $(call synth_lint,TOP,SOURCES,TRUSTED_FILES,LIST_PREFIX)
# refuses latches, combinational loops and undriven or multiply driven nets.
# TRUSTED_FILES are read first and not judged (the kit's macro models), and
# the tool writes its lists of registers and gates under LIST_PREFIX.
define synth_lint
gatesyn lint --top $(1) --rules chip --no-latches $(foreach file,$(3),--ours $(file)) --lists $(4) $(2)
endef

# Synthesis: $(call synth_run,TOP,FILE_LIST,OUT_DIR,NAME=VALUE ..) writes
# OUT_DIR/TOP.v. Libraries, LEF, barred cells and the SDC come from the
# layout variables that syn/settings.mk exports.
define synth_run
gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)
endef

# Versions, as each tool prints them
TOOL_VERSIONS_CMD := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Router: the stock flow runs laypnr in place of openroad
LAYOUT_EXE := $(shell command -v laypnr)

# Equivalence: $(call equivalence,TOP,FILE_LIST,NETLIST,HINTS,WORK_DIR,BUDGET_S,CLOCKS,NAME=VALUE ..)
# writes the RTL as gatesyn's reference and proves NETLIST equal to it with
# eqcheck in WORK_DIR. HINTS is the stage folder of the synthesis that wrote
# NETLIST, or - for none. Only eqcheck's exit 0 passes.
define equivalence
tools/equivalence.sh $(1) $(2) $(3) $(4) $(5) $(6) $(7) $(8)
endef

# Netlist simulation: $(call sim_netlist_args,NAME=VALUE ..) are the words of
# a run on a netlist. The kit's cell models run without their specify blocks,
# and the testbench takes the sizes the netlist was synthesized at.
sim_netlist_args = -nospecify +define+SLH_NETLIST $(foreach param,$(1),-G $(param))
