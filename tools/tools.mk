# Team tool commands: simulation, elaboration check, synthesis and equivalence.

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= /usr/local/bin/laypnr
EQCHECK  ?= eqcheck

TEST_SIMS ?= poppy,verilator

# test: every manifest under both simulators
define tool_test
	python3 tools/run_tests.py --sims $(TEST_SIMS) $(if $(TESTS),--filter '$(TESTS)')
endef

# elab: no latch, combinational loop, undriven or multiply driven net
define tool_elab
	mkdir -p build/elab
	$(GATESYN) lint --top alb_pcu --rules chip --no-latches \
	  --ours syn/alb_macros_bb.sv --empty-blackboxes \
	  --lists build/elab/ -f $(RTL_SYN_FILES) > build/elab/elab.log 2>&1; \
	  status=$$?; cat build/elab/elab.log; exit $$status
endef

# synth: full-size netlist at the slow corner, proved against the RTL
define tool_synth
	bash tools/synth.sh alb_pcu build/synth
	bash tools/eqcheck.sh alb_pcu build/synth build/synth/alb_pcu.v
endef

# pnr: unit by unit, then the full netlist at gate level
define tool_pnr
	status=0; \
	LAYPNR=$(LAYPNR) bash tools/pnr.sh || status=1; \
	bash tools/synth.sh alb_pcu build/synth && bash tools/gls.sh || status=1; \
	exit $$status
endef
