# Team tool commands: simulation, elaboration check, synthesis and equivalence.

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= /usr/local/bin/laypnr
EQCHECK  ?= eqcheck

TEST_SIMS   ?= poppy,verilator
MUTANT_SIMS ?= poppy

# Team tools that CI calls; synth and pnr run outside it
CI_TOOLS := $(POPPY) $(GATESYN)

define tool_check
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
endef

# test: the runs of TEST_SET (ci by default) under both simulators. With REUSE_COVERAGE set, the
# results of make coverage on the same sources stand for the runs it made.
define tool_test
	python3 tools/run_tests.py --set $(TEST_SET) --sims $(TEST_SIMS) \
	  $(if $(TESTS),--filter '$(TESTS)') $(if $(REUSE_COVERAGE),--reuse-coverage)
endef

# coverage: the CI set under Verilator with coverage, the tops of UNINSTRUMENTED built plain. With
# RUN_ALL_SIMS set, every other run of the CI set is made too and kept for make test
# REUSE_COVERAGE=1.
define tool_coverage
	python3 tools/run_tests.py --coverage --set ci --plain-tops '$(UNINSTRUMENTED)' \
	  $(if $(RUN_ALL_SIMS),--sims $(TEST_SIMS) --other-sims) && python3 scripts/coverage_report.py
endef

# release: the runs that CI leaves out, and the mutant rows with an equivalence proof
define tool_release
	status=0; \
	python3 tools/run_tests.py --set release --sims $(TEST_SIMS) $(if $(TESTS),--filter '$(TESTS)') \
	  || status=1; \
	python3 scripts/mutants.py run --sims $(MUTANT_SIMS) --jobs $(MUTANT_JOBS) --proof-rows only \
	  || status=1; \
	exit $$status
endef

# mutants: each row's test under the team simulator; the rows with an equivalence proof run at
# release
define tool_mutants
	python3 scripts/mutants.py run --sims $(MUTANT_SIMS) --jobs $(MUTANT_JOBS) --proof-rows skip
endef

# elab: no latch, combinational loop, undriven or multiply driven net, and no warning that
# tools/elab_waivers.txt does not waive
define tool_elab
	mkdir -p build/elab
	$(GATESYN) lint --top alb_pcu --rules chip --no-latches \
	  --ours syn/alb_macros_bb.sv --empty-blackboxes \
	  --lists build/elab/ -f $(RTL_SYN_FILES) > build/elab/elab.log 2>&1; \
	  status=$$?; cat build/elab/elab.log; \
	  bash tools/elab_warnings.sh build/elab/elab.log tools/elab_waivers.txt || status=1; \
	  exit $$status
endef

# synth: full-size netlist at the slow corner, proved against the RTL, failing also on a negative
# or missing worst setup slack. The proof runs either way, so one run gives both results.
define tool_synth
	bash tools/synth.sh alb_pcu build/synth
	status=0; \
	bash tools/eqcheck.sh alb_pcu build/synth build/synth/alb_pcu.v || status=1; \
	bash tools/synth_slack.sh build/synth/synth.log || status=1; \
	exit $$status
endef

# pnr: unit by unit, then the full netlist at gate level
define tool_pnr
	status=0; \
	LAYPNR=$(LAYPNR) bash tools/pnr.sh || status=1; \
	bash tools/synth.sh alb_pcu build/synth && bash tools/gls.sh || status=1; \
	exit $$status
endef
