# commands of the synthesis and simulation tools; everything else in the
# Makefile speaks of them only through these variables

SIM_RUN := tools/sim.sh

# design-rule read of the whole design: latches, loops, undriven and
# multiply driven nets are refused
ELAB_CMD = gatesyn lint --top imc_top --rules chip --no-latches -f rtl/imc.f

TOOL_VERSIONS = gatesyn --version; laypnr -version 2>/dev/null | head -1; poppy --version 2>/dev/null | head -1; eqcheck --version 2>/dev/null | head -1

# synthesis on ASAP7 of the whole block (make synth) or of one unit
# (make synth-unit UNIT=imc_alloc); netlists and logs go to SYN_BUILD
include syn/asap7.mk
SYN_BUILD ?= $(BUILD)/syn
SYN_THREADS ?= $(JOBS)
SYN_STAGES ?=
SYN_CMD = SYN_STAGES="$(SYN_STAGES)" SYN_CELL_LIBS="$(SYN_CELL_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(SYN_THREADS) gatesyn tools/synth.tcl

include tools/pnr.mk

# the targets below must not take over the Makefile's default
.DEFAULT_GOAL := all

.PHONY: synth synth-unit synth-units

synth:
	$(MAKE) synth-unit UNIT=imc_top

synth-unit:
	@test -n "$(UNIT)" || (echo "UNIT= names the module to synthesize"; exit 1)
	mkdir -p $(SYN_BUILD)/$(UNIT)
	$(SYN_CMD) $(UNIT) rtl/imc.f $(SYN_SDC) $(SYN_BUILD)/$(UNIT) > $(SYN_BUILD)/$(UNIT)/synth.log 2>&1 \
	  || (tail -40 $(SYN_BUILD)/$(UNIT)/synth.log; exit 1)
	grep -E '^Note: \[FLOW-04[0-6]\]|^wns|^tns' $(SYN_BUILD)/$(UNIT)/synth.log

synth-units:
	for unit in $(SYN_UNITS); do $(MAKE) synth-unit UNIT=$$unit || exit 1; done

# equivalence of a netlist with the RTL of one unit, macros compared at their pins
EQ_WALL_S ?= 3600
EQ_THREADS ?= 2
EQ_RUN = EQ_CELL_LIBS="$(SYN_CELL_LIBS)" EQ_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
  EQ_WALL_S=$(EQ_WALL_S) EQ_THREADS=$(EQ_THREADS) tools/eq.sh

# gate-level runs of a netlist on the kit's cell models, without delays
GATE_SIM_RUN := tools/gate_sim.sh
