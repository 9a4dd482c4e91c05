# Model self-test: generate stimulus, run it through the model alone
BUILD ?= ../../build/model
CC = gcc
CFLAGS = -std=c11 -O2 -Wall -Wextra -Werror
CASES = $(wildcard ../tests/cases/*.stim)
SEEDS = ../tests/cases/seeds.txt
PROFILES = lossfree cmderr fullload self slices corner_edges corner_same_tick corner_full_buffer corner_late \
  corner_wrap corner_reset corner_switch_open corner_strip_edge corner_loss_switch corner_table_full \
  corner_long_queue corner_hit_cap corner_strip_order corner_release_race reconfig

.PHONY: selftest clean
selftest: $(BUILD)/mel_selftest $(BUILD)/mel_gen
	@fail=0; for p in $(PROFILES); do \
	  $(BUILD)/mel_gen --profile $$p --seed 1 --ticks 200000 > $(BUILD)/$$p.stim && \
	  $(BUILD)/mel_selftest $(BUILD)/$$p.stim || fail=1; \
	done; \
	for f in $(CASES); do $(BUILD)/mel_selftest $$f || fail=1; done; \
	grep -v '^#' $(SEEDS) | while read name profile seed options; do \
	  $(BUILD)/mel_gen --profile $$profile --seed $$seed $$options > $(BUILD)/$$name.stim && \
	  $(BUILD)/mel_selftest $(BUILD)/$$name.stim || exit 1; \
	done || fail=1; exit $$fail

$(BUILD)/mel_selftest: mel_selftest.c mel_model.c mel_check.c mel_crc.h mel_model.h mel_model_int.h | $(BUILD)
	$(CC) $(CFLAGS) -o $@ mel_selftest.c mel_model.c mel_check.c

$(BUILD)/mel_gen: ../gen/mel_gen.c mel_crc.h | $(BUILD)
	$(CC) $(CFLAGS) -I. -o $@ $< -lm

$(BUILD):
	mkdir -p $@

clean:
	rm -f $(BUILD)/mel_selftest $(BUILD)/mel_gen $(BUILD)/*.stim
