# line and branch coverage of the RTL under Verilator, every test of the list

.PHONY: coverage

coverage:
	python3 dv/coverage/run.py --list dv/tests.list --known dv/known_issues.list \
	  --exclusions dv/coverage/exclusions.txt --doc doc/verification.rst \
	  --build $(BUILD)/cov --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --target 90 \
	  $(if $(TESTS),--tests $(TESTS))
