BUILD ?= build
JOBS ?= $(shell nproc)
PNR_BUILD ?= $(abspath $(BUILD)/pnr)
PNR_UNITS ?= imc_rmw imc_capacity imc_csr imc_alloc imc_realloc imc_layout \
  imc_decomp imc_comp imc_repack imc_mem_port imc_host_port imc_meta_cache
FORMAL_JOBS ?= $(JOBS)
COVERAGE_JOBS ?= 2
COMPARE_JOBS ?= $(JOBS)

include tools/flow.mk

TOP_FILES := rtl/imc.f dv/tb/tb.f
# checkers bound into the design, read by the simulators and lint but never by synthesis
SVA_FILES := $(wildcard rtl/sva/*.sv)
RUN := python3 dv/run_tests.py --sim $(SIM_RUN) --jobs $(JOBS) --known dv/known_failures.list \
  $(if $(ONLY),--only '$(ONLY)')

.PHONY: all lint lint-verilator lint-slang lint-small elab unit-params unit-params-test test test-unit test-top perf soak model formal mutants coverage coverage-full compare compare-unit ci eq eq-units eq-synth eq-synth-units gate-sim pnr pnr-job perf-fast clean

all: lint elab unit-params test

lint: lint-verilator lint-slang lint-small

# the DFG peephole pass takes minutes on the wide datapaths and reports nothing
lint-verilator:
	verilator --lint-only -Wall -fno-dfg-peephole --top-module imc_top rtl/lint.vlt -f rtl/imc.f $(SVA_FILES)

lint-slang:
	slang --top imc_top -f rtl/imc.f $(SVA_FILES)

# a reduced configuration shows widths that agree only at the reference sizes
lint-small:
	verilator --lint-only -Wall -fno-dfg-peephole --top-module imc_small_top rtl/lint.vlt -f rtl/imc.f dv/config/imc_small_pkg.sv dv/lint/imc_small_top.sv
	slang --top imc_small_top -f rtl/imc.f dv/config/imc_small_pkg.sv dv/lint/imc_small_top.sv

elab:
	$(ELAB_CMD)

# units are synthesized, laid out and proved with their own parameter defaults, which must
# be the parameters of every instance of them in imc_top; UNIT= checks one unit, and the
# top itself has nothing to check
PARAM_UNITS = $(if $(UNIT),$(filter-out imc_top,$(UNIT)),$(PNR_UNITS) $(filter-out $(PNR_UNITS),$(EQ_UNITS)))

unit-params:
	$(if $(PARAM_UNITS),python3 syn/unit_params.py --top imc_top -f rtl/imc.f $(PARAM_UNITS),@echo "unit-params: nothing to check for $(UNIT)")

synth-unit: unit-params

# the parameter check of the flow on copies of rtl/ edited so that an instance and its unit differ
unit-params-test:
	python3 dv/flow/test_unit_params.py --build $(BUILD)/unit-params-test --units $(PNR_UNITS)

test: test-unit test-top

test-unit:
	$(RUN) --list dv/unit.list --build $(BUILD)/unit

test-top:
	$(RUN) --list dv/tests.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/top

# the 1 GiB sweep runs for hours (ONLY=regex picks tests)
perf:
	$(RUN) --list dv/perf.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/perf --timeout 28800
	grep -h '^PERF' $(BUILD)/perf/*.log

# the perf list under Verilator built for speed, with no coverage and PERF_FAST_THREADS threads
# a run (ONLY=regex picks runs); Verilator pads the MET of a PERF line to the width of MISSED,
# so runs of spaces are squeezed to print the lines as make perf does
PERF_FAST_JOBS ?= 2
PERF_FAST_THREADS ?= 2

perf-fast:
	VERILATOR_COVERAGE= VERILATOR_OPT=-O2 VERILATOR_OPTIONS='--threads $(PERF_FAST_THREADS)' \
	  VERILATOR_BUILD=$(BUILD)/verilator \
	  python3 dv/run_tests.py --sim dv/verilator/sim.py --jobs $(PERF_FAST_JOBS) \
	  --known dv/known_failures.list --list dv/perf.list --top tb_top --files $(TOP_FILES) \
	  --build $(BUILD)/perf-fast --timeout 28800 $(if $(ONLY),--only '$(ONLY)')
	grep -h '^PERF' $(BUILD)/perf-fast/*.log > $(BUILD)/perf-fast/perf.lines
	tr -s ' ' < $(BUILD)/perf-fast/perf.lines

soak:
	$(RUN) --list dv/soak.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/soak --timeout 7200

model:
	bash model/run.sh $(BUILD)/model

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh $(BUILD)/formal

# line and branch coverage of rtl/ under Verilator, from the unit list and the top-level
# tests of dv/coverage/tests.list, or from the whole top-level list
coverage:
	VERILATOR_BUILD=$(BUILD)/verilator python3 dv/coverage/run.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS)

coverage-full:
	VERILATOR_BUILD=$(BUILD)/verilator python3 dv/coverage/run.py --build $(BUILD)/coverage-full --jobs $(COVERAGE_JOBS) --tests dv/tests.list

# the top-level list under both simulators, a line for every test and whether the two agree (ONLY=regex
# for some); Verilator is built for speed as for make perf-fast, without coverage and threads
COMPARE_VERILATOR := VERILATOR_COVERAGE= VERILATOR_OPT=-O2 VERILATOR_BUILD=$(BUILD)/verilator

compare:
	$(COMPARE_VERILATOR) python3 dv/verilator/compare.py --sim $(SIM_RUN) --known dv/known_failures.list --list dv/tests.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/compare --jobs $(COMPARE_JOBS) $(if $(ONLY),--only '$(ONLY)')

# the unit list under both simulators, on the same builds as make compare
compare-unit:
	$(COMPARE_VERILATOR) python3 dv/verilator/compare.py --sim $(SIM_RUN) --known dv/known_failures.list --list dv/unit.list --build $(BUILD)/compare-unit --jobs $(COMPARE_JOBS) $(if $(ONLY),--only '$(ONLY)')

mutants:
	python3 dv/mutants/run.py --units --sim $(SIM_RUN) --jobs $(JOBS) --build $(BUILD)/mutants

# equivalence of each unit's netlist with its RTL, outside CI; eq and eq-units take the routed
# netlists of the layout (EQ_NETLIST), eq-synth and eq-synth-units synthesize the unit first
EQ_BUILD ?= $(BUILD)/eq
EQ_UNITS ?= imc_host_port imc_meta_cache imc_layout imc_comp imc_decomp imc_rmw imc_realloc \
  imc_repack imc_alloc imc_mem_port imc_capacity imc_csr
EQ_NETLIST ?= $(BUILD)/pnr/$(UNIT)/$(UNIT).v
EQ_STAGES ?= $(SYN_BUILD)/$(UNIT)/stages

eq: unit-params
	@test -n "$(UNIT)" || (echo "UNIT= names the unit to check"; exit 1)
	$(EQ_RUN) $(UNIT) $(EQ_NETLIST) $(EQ_BUILD)/$(UNIT)/routed $(EQ_STAGES)

eq-synth:
	@test -n "$(UNIT)" || (echo "UNIT= names the unit to check"; exit 1)
	$(MAKE) synth-unit UNIT=$(UNIT) SYN_BUILD=$(EQ_BUILD)/syn SYN_STAGES=$(EQ_BUILD)/syn/$(UNIT)/stages
	$(EQ_RUN) $(UNIT) $(EQ_BUILD)/syn/$(UNIT)/$(UNIT).v $(EQ_BUILD)/$(UNIT)/synth $(EQ_BUILD)/syn/$(UNIT)/stages

# every unit is tried, and the target fails if any of them is not proved
eq-units eq-synth-units:
	@failed=""; \
	for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory $(@:-units=) UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "not proved:$$failed"; exit 1; fi

# the smoke test on the synthesized imc_top (make synth), every flop started at x, outside CI;
# the netlist is synthesized again only when a source has changed
GATE_NETLIST ?= $(SYN_BUILD)/imc_top/imc_top.v
GATE_TIMEOUT ?= 21600

$(SYN_BUILD)/imc_top/imc_top.v: rtl/imc.f $(wildcard rtl/*.sv rtl/macros/*.sv) $(SYN_SDC)
	$(MAKE) synth

gate-sim: $(GATE_NETLIST)
	@test -n "$(filter-out %/empty.v,$(GATE_CELL_MODELS))" || (echo "no cell models under $(PLATFORM_DIR)"; exit 1)
	mkdir -p $(BUILD)/gate
	printf '%s\n' $(abspath $(GATE_NETLIST)) $(GATE_CELL_MODELS) > $(BUILD)/gate/netlist.f
	python3 dv/run_tests.py --sim $(GATE_SIM_RUN) --jobs 1 --list dv/gate.list --top tb_top \
	  --files dv/tb/tb_gate.f $(BUILD)/gate/netlist.f --build $(BUILD)/gate --timeout $(GATE_TIMEOUT)

# layout of every unit, a row of sign-off figures each, the equivalence of every routed netlist
# and the gate-level smoke run; every step runs, and the target fails if any of them fails
PNR_JOBS ?= 2
PNR_STEPS := summary eq-units gate-sim
PNR_SKIP ?=

# largest first, so that no long layout is left to start last
PNR_SIZE_ORDER := imc_meta_cache imc_host_port imc_mem_port imc_repack imc_comp imc_decomp \
  imc_layout imc_realloc imc_alloc imc_csr imc_capacity imc_rmw
PNR_QUEUE = $(filter $(PNR_UNITS),$(PNR_SIZE_ORDER)) $(filter-out $(PNR_SIZE_ORDER),$(PNR_UNITS))

# PNR_JOBS layouts at once, each on PNR_CORES cores; PNR_SKIP leaves out later steps by name,
# and each one left out is printed
pnr:
	@test -z "$(filter-out $(PNR_STEPS),$(PNR_SKIP))" \
	  || (echo "PNR_SKIP takes only: $(PNR_STEPS)"; exit 1)
	@status=0; \
	printf '%s\n' $(PNR_QUEUE) | xargs -P $(PNR_JOBS) -I {} \
	  $(MAKE) --no-print-directory pnr-job UNIT={} || status=1; \
	if [ -n "$(filter summary,$(PNR_SKIP))" ]; then echo "pnr: summary skipped (PNR_SKIP)"; \
	else python3 pnr/summary.py --build $(PNR_BUILD) --drc-cap $(PNR_DRC_CAP) $(PNR_UNITS) || status=1; fi; \
	if [ -n "$(filter eq-units,$(PNR_SKIP))" ]; then echo "pnr: eq-units skipped (PNR_SKIP)"; \
	else $(MAKE) --no-print-directory eq-units EQ_UNITS="$(PNR_UNITS)" || status=1; fi; \
	if [ -n "$(filter gate-sim,$(PNR_SKIP))" ]; then echo "pnr: gate-sim skipped (PNR_SKIP)"; \
	else $(MAKE) --no-print-directory gate-sim || status=1; fi; \
	exit $$status

# one layout of make pnr, its output in a log of its own so that the runs side by side do not
# mix; synthesis takes the same cores as the layout
pnr-job:
	@test -n "$(UNIT)" || (echo "UNIT= names the module to lay out"; exit 1)
	@mkdir -p $(PNR_BUILD)/logs; \
	log=$(PNR_BUILD)/logs/$(UNIT).log; start=$$(date +%s); status=0; \
	echo "pnr: $(UNIT) started"; \
	$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT) SYN_THREADS=$(PNR_CORES) > $$log 2>&1 \
	  || status=$$?; \
	[ $$status -eq 0 ] || tail -20 $$log; \
	echo "pnr: $(UNIT) ended with $$status after $$(( $$(date +%s) - start )) s ($$log)"; \
	exit $$status

# every check of CI side by side, the longest first; each takes its share of eight cores scaled to
# CI_CORES, at least one, and at most CI_CORES checks run at once; -k lets the others finish when
# one fails, and each prints its wall-clock and CPU time
CI_TARGETS := test-top coverage mutants formal test-unit lint elab unit-params unit-params-test
CI_CORES ?= $(shell nproc)
CI_LANES ?= $(shell n=$(CI_CORES); echo $$(( n < $(words $(CI_TARGETS)) ? n : $(words $(CI_TARGETS)) )))
ci_share = $(shell n=$$(( $(1) * $(CI_CORES) / 8 )); echo $$(( n > 0 ? n : 1 )))
CI_JOBS_test-unit ?= $(call ci_share,2)
# at least two, so that on a small machine the longest check takes the cores the others leave
CI_JOBS_test-top ?= $(shell n=$(call ci_share,3); echo $$(( n > 2 ? n : 2 )))
CI_JOBS_mutants ?= $(call ci_share,2)
CI_JOBS_formal ?= $(call ci_share,3)
CI_JOBS_coverage ?= $(call ci_share,2)

ci:
	$(MAKE) -k -j$(CI_LANES) --output-sync=target $(addprefix ci-,$(CI_TARGETS))

ci-%:
	@python3 dv/timed.py "ci: make $*" $(MAKE) --no-print-directory $* \
	  JOBS=$(or $(CI_JOBS_$*),1) COVERAGE_JOBS=$(or $(CI_JOBS_$*),1)

clean:
	rm -rf $(BUILD)
