# Line and branch coverage of the RTL at the 8 + 2 size, from the tests that
# run on the coverage build

.PHONY: coverage

coverage: tb-cov tb-gen
	dv/coverage.sh $(COV_BUILD) $(COV_SIM) $(TB_BUILD)
