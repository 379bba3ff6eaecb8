# layout by laypnr under the stock OpenROAD-flow-scripts, from the netlist of
# make synth-unit; settings and constraints are in pnr/
PNR_CORES ?= 4

# detailed_route writes at most this many violations to its report (help detailed_route)
PNR_DRC_CAP := 20000

PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  UNIT=$(UNIT) WORK_HOME=$(PNR_BUILD)/$(UNIT) NUM_CORES=$(PNR_CORES) \
  OPENROAD_EXE=$(shell command -v laypnr) YOSYS_EXE=$(shell command -v yosys) \
  SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD)/$(UNIT)/$(UNIT).v)

.PHONY: pnr-unit

# a fresh layout each time; the routed netlist is copied to build/pnr/UNIT/UNIT.v
pnr-unit:
	@test -n "$(UNIT)" || (echo "UNIT= names the module to lay out"; exit 1)
	$(MAKE) synth-unit UNIT=$(UNIT)
	rm -rf $(PNR_BUILD)/$(UNIT)
	mkdir -p $(PNR_BUILD)/$(UNIT)
	$(PNR_FLOW) finish > $(PNR_BUILD)/$(UNIT)/flow.log 2>&1 \
	  || (tail -40 $(PNR_BUILD)/$(UNIT)/flow.log; exit 1)
	cp $(PNR_BUILD)/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v $(PNR_BUILD)/$(UNIT)/$(UNIT).v
