# Line and branch coverage of the RTL at the 8 + 2 size

COV_BUILD := $(BUILD)/cov
COV_SIM   := $(COV_BUILD)/sim/Vmel_tb_top

.PHONY: coverage

# The old binary is removed so that a changed model library always relinks
$(COV_SIM): $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	@mkdir -p $(@D)
	rm -f $@
	verilator $(TB_VFLAGS) --coverage-line --coverage-user -Mdir $(@D) -GNUM_DC=8 -GNUM_SG=2 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

coverage: $(COV_SIM) tb-gen
	dv/coverage.sh $(COV_BUILD) $(COV_SIM) $(TB_BUILD)/gen/mel_gen
