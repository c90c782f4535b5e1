# sign-off targets: make mutants and make coverage (CI runs both), make synth and make pnr [UNIT=<unit>]

.PHONY: mutants coverage synth pnr

mutants:
	@bash dv/mutants/run.sh

# every test of make test but those that build no simulation
coverage:
	@bash dv/coverage/coverage.sh $(filter-out $(COVERAGE_NONE),$(TESTS))

synth:
	@bash syn/synth.sh

pnr:
	@bash syn/pnr.sh $(UNIT)

# the names under which the mutant table lists the fast-command and event-builder tests
.PHONY: test_fast_cmd test_event_builder
test_fast_cmd: fast_cmd
test_event_builder: event_builder
