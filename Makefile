# Albufeira-PCU build: lint, elab, formal, mutants, coverage and test run in CI; synth, pnr,
# release and sweep outside it.

RTL_SIM_FILES := rtl/alb_pcu_sim.f
RTL_SYN_FILES := rtl/alb_pcu_syn.f
TOP           := alb_pcu
FORMAL_JOBS   ?= 4
MUTANT_JOBS   ?= $(shell nproc)
SWEEP_JOBS    ?= 3
TEST_SET      ?= ci
UNINSTRUMENTED := harness

include tools/tools.mk

.PHONY: all lint test elab formal coverage mutants synth pnr release sweep capcases capcases-suite check-tools clean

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

# The test runs that CI leaves to the release (marks at the end of a manifest line)
release:
	FORMAL_SET=release FORMAL_JOBS=$(FORMAL_JOBS) bash scripts/formal.sh
	$(tool_release)

synth:
	$(tool_synth)

pnr:
	$(tool_pnr)

# Closed-loop cap sweep of the C++ model against the harness plants, outside CI: about 325 budgets
# across the P-state pairs at each QoS floor P2, P3 and P4, every sliding 100 us window from 300 us
# after the step (dv/harness/sweep.cpp). SWEEP_ARGS passes options, for example --floors=3.
SWEEP_SRCS := dv/harness/sweep.cpp dv/harness/reference.cpp dv/harness/spec.cpp dv/harness/regulator.cpp dv/harness/fll.cpp \
              dv/harness/thermal.cpp dv/harness/margin.cpp dv/harness/activity.cpp \
              dv/model/alb_model.cpp dv/model/alb_model_hint.cpp dv/model/alb_model_trim.cpp \
              dv/model/alb_model_visit.cpp \
              dv/model/alb_model_pred.cpp dv/model/alb_model_auth.cpp

build/sweep/sweep: $(SWEEP_SRCS) $(wildcard dv/harness/*.h dv/model/*.h sw/include/*.h)
	mkdir -p build/sweep
	g++ -std=c++17 -O2 -Wall -Isw/include -pthread -o $@ $(SWEEP_SRCS)

sweep: build/sweep/sweep
	build/sweep/sweep --jobs=$(SWEEP_JOBS) --log=build/sweep/sweep.log $(SWEEP_ARGS)

# Closed-loop cap cases of the C++ model on a counter stimulus (gaps in every window, loads that
# alternate within 10 us, load steps), outside CI (dv/harness/capcases.cpp). CAPCASE_ARGS passes options,
# and capcases-suite runs every family of scripts/capcases_suite.sh with them.
CAPCASE_SRCS := dv/harness/capcases.cpp dv/harness/regulator.cpp dv/harness/fll.cpp \
                dv/model/alb_model.cpp dv/model/alb_model_hint.cpp dv/model/alb_model_trim.cpp \
                dv/model/alb_model_visit.cpp dv/model/alb_model_pred.cpp dv/model/alb_model_auth.cpp

build/capcases/capcases: $(CAPCASE_SRCS) $(wildcard dv/harness/*.h dv/model/*.h sw/include/*.h)
	mkdir -p build/capcases
	g++ -std=c++17 -O2 -Wall -Isw/include -pthread -o $@ $(CAPCASE_SRCS)

capcases: build/capcases/capcases
	build/capcases/capcases $(CAPCASE_ARGS)

capcases-suite: build/capcases/capcases
	bash scripts/capcases_suite.sh $(CAPCASE_ARGS)

check-tools:
	$(tool_check)

clean:
	rm -rf build
