BUILD ?= build
JOBS ?= $(shell nproc)
FORMAL_JOBS ?= $(JOBS)
COVERAGE_JOBS ?= 2

include tools/flow.mk

TOP_FILES := rtl/imc.f dv/tb/tb.f
RUN := python3 dv/run_tests.py --sim $(SIM_RUN) --jobs $(JOBS) --known dv/known_failures.list

.PHONY: all lint lint-verilator lint-slang lint-small elab test test-unit test-top perf soak model formal mutants coverage coverage-full compare ci clean

all: lint elab test

lint: lint-verilator lint-slang lint-small

# the DFG peephole pass takes minutes on the wide datapaths and reports nothing
lint-verilator:
	verilator --lint-only -Wall -fno-dfg-peephole --top-module imc_top rtl/lint.vlt -f rtl/imc.f

lint-slang:
	slang --top imc_top -f rtl/imc.f

# a reduced configuration shows widths that agree only at the reference sizes
lint-small:
	verilator --lint-only -Wall -fno-dfg-peephole --top-module imc_small_top rtl/lint.vlt -f rtl/imc.f dv/lint/imc_small_top.sv
	slang --top imc_small_top -f rtl/imc.f dv/lint/imc_small_top.sv

elab:
	$(ELAB_CMD)

test: test-unit test-top

test-unit:
	$(RUN) --list dv/unit.list --build $(BUILD)/unit

test-top:
	$(RUN) --list dv/tests.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/top

perf:
	$(RUN) --list dv/perf.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/perf
	grep -h '^PERF' $(BUILD)/perf/*.log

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

# the top-level list under both simulators, with every test whose result differs (ONLY=regex
# for some); its builds count coverage, so make coverage reuses them
compare:
	VERILATOR_COVERAGE=1 VERILATOR_BUILD=$(BUILD)/verilator python3 dv/verilator/compare.py --sim $(SIM_RUN) --list dv/tests.list --top tb_top --files $(TOP_FILES) --build $(BUILD)/compare --jobs 2 $(if $(ONLY),--only '$(ONLY)')

mutants:
	python3 dv/mutants/run.py --units --sim $(SIM_RUN) --jobs $(JOBS) --build $(BUILD)/mutants

# every check of CI side by side, each on its own share of the cores (set for eight); -k
# lets the others finish when one fails, and each prints its time
CI_TARGETS := lint elab test-unit test-top mutants formal coverage
CI_JOBS_test-unit := 2
CI_JOBS_test-top := 3
CI_JOBS_mutants := 2
CI_JOBS_formal := 3
CI_JOBS_coverage := 2

ci:
	$(MAKE) -k -j$(words $(CI_TARGETS)) --output-sync=target $(addprefix ci-,$(CI_TARGETS))

ci-%:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory $* JOBS=$(or $(CI_JOBS_$*),1) COVERAGE_JOBS=$(or $(CI_JOBS_$*),1) \
	  || status=$$?; \
	echo "ci: make $* ended with $$status after $$(( $$(date +%s) - start )) s"; exit $$status

clean:
	rm -rf $(BUILD)
