# line and branch coverage of the RTL under Verilator, every test of the list; the instrumented
# full-size runs take several times longer than under the simulator, so they get a longer limit
COVERAGE_TIMEOUT ?= 1800

.PHONY: coverage

coverage:
	python3 dv/coverage/run.py --list dv/tests.list --known dv/known_issues.list \
	  --exclusions dv/coverage/exclusions.txt --doc doc/verification.rst \
	  --build $(BUILD)/cov --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) --target 90 \
	  $(if $(TESTS),--tests $(TESTS))
