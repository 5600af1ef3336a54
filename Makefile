# Albufeira-PCU build: lint, elab, formal, mutants, coverage and test run in CI; synth and pnr outside it.

RTL_SIM_FILES := rtl/alb_pcu_sim.f
RTL_SYN_FILES := rtl/alb_pcu_syn.f
TOP           := alb_pcu
FORMAL_JOBS   ?= 4
MUTANT_JOBS   ?= $(shell nproc)

include tools/tools.mk

.PHONY: all lint test elab formal coverage mutants synth pnr check-tools clean

all: lint test elab

# slang waivers: unused-but-set-variable fires on assertion-only shadow registers, and
# implicit-conv on the width-matched struct assignments of the configuration copies
lint:
	mkdir -p build/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_SIM_FILES)
	slang --top $(TOP) -f $(RTL_SIM_FILES) --error-limit=0 -Weverything \
	  -Wno-unused-but-set-variable -Wno-implicit-conv > build/lint/slang.log 2>&1; \
	  status=$$?; cat build/lint/slang.log; test $$status -eq 0 && ! grep -q "warning:" build/lint/slang.log

test:
	$(tool_test)

elab:
	$(tool_elab)

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash scripts/formal.sh

mutants:
	$(tool_mutants)

coverage:
	$(tool_coverage)

synth:
	$(tool_synth)

pnr:
	$(tool_pnr)

check-tools:
	$(tool_check)

clean:
	rm -rf build
