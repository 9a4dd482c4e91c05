# Model self-test: generate stimulus, run it through the model alone
BUILD ?= ../../build/model
CC = gcc
CFLAGS = -std=c11 -O2 -Wall -Wextra -Werror
# The generator is built as the top-level test build builds it
GEN_CFLAGS = -std=gnu11 -O2 -Wall
CASES = $(wildcard ../../tests/cases/*.stim)
SEEDS = ../../tests/cases/seeds.txt
PROFILES = lossfree cmderr fullload self slices corner_edges corner_same_tick corner_full_buffer corner_late \
  corner_wrap corner_reset corner_switch_open corner_strip_edge corner_loss_switch corner_table_full \
  corner_long_queue corner_hit_cap corner_strip_order corner_release_race reconfig

.PHONY: selftest clean
selftest: $(BUILD)/mel_selftest $(BUILD)/mel_gen
	@fail=0; for p in $(PROFILES); do \
	  $(BUILD)/mel_gen --profile $$p --seed 1 --ticks 200000 > $(BUILD)/$$p.stim && \
	  $(BUILD)/mel_selftest $(BUILD)/$$p.stim || fail=1; \
	done; \
	test -n "$(CASES)" -a -f $(SEEDS) || { echo "FAIL selftest: no stored cases or seed list"; fail=1; }; \
	for f in $(CASES); do $(BUILD)/mel_selftest $$f || fail=1; done; \
	grep -v '^#' $(SEEDS) | while read name profile seed options; do \
	  $(BUILD)/mel_gen --profile $$profile --seed $$seed $$options > $(BUILD)/$$name.stim && \
	  $(BUILD)/mel_selftest $(BUILD)/$$name.stim || exit 1; \
	done || fail=1; \
	$(MAKE) --no-print-directory release-gap || fail=1; exit $$fail

# Requests near a release. Behind a 5,000-tick lane both outcomes must pass.
# A toggle at X = 3,500 of the surely refused switch of release_gap must
# fail, and so must a missing toggle at X = 7,000 of its request, which
# without the lag comes after the trailer and is surely accepted. The
# checker must also fail a self-validation hit moved onto the window of the
# released epoch's dropped claim, which only a later epoch on that index
# could have stamped.
GAP_SCENARIOS = release_gap release_gap_ts_reset release_gap_backlog

.PHONY: release-gap
release-gap: $(BUILD)/mel_selftest reject hot fine gap-order
	@fail=0; for s in $(GAP_SCENARIOS); do \
	  python3 ../tb/mel_stim.py $$s 1 > $(BUILD)/$$s.stim && \
	  $(BUILD)/mel_selftest $(BUILD)/$$s.stim --lag 5000 && \
	  $(BUILD)/mel_selftest $(BUILD)/$$s.stim --lag 5000 --accept || fail=1; \
	done; \
	for flip in 3500 7000; do \
	  if $(BUILD)/mel_selftest $(BUILD)/release_gap.stim --flip $$flip > /dev/null 2>&1; then \
	    echo "FAIL selftest release_gap passes with the epoch index inverted at tick $$flip"; fail=1; \
	  else \
	    echo "PASS selftest release_gap fails with the epoch index inverted at tick $$flip"; \
	  fi; \
	done; \
	python3 ../tb/mel_stim.py self_claim_released 1 > $(BUILD)/self_claim_released.stim && \
	$(BUILD)/mel_selftest $(BUILD)/self_claim_released.stim && \
	$(BUILD)/mel_selftest $(BUILD)/self_claim_released.stim --corrupt later_index || fail=1; \
	exit $$fail

# Slot order in the release gap. An older slot held by L2_HOLD keeps the
# slot that holds the release from its broadcast, so the switch of
# gap_order is surely refused. Both scenarios must pass with the stand-in
# taking or refusing undecided switches, with and without the lag, and
# gap_order must fail with the epoch index inverted at its X = 7,300. In
# gap_order_reject the older slot is skipped after a REJECT, so behind the
# lag the inverted index must pass, and without it, once the event has
# arrived, it must fail.
GAP_ORDER_TIMINGS = "" "--lag 5000" "--accept" "--lag 5000 --accept"

.PHONY: gap-order
gap-order: $(BUILD)/mel_selftest
	@fail=0; for s in gap_order gap_order_reject; do \
	  for timing in $(GAP_ORDER_TIMINGS); do \
	    $(BUILD)/mel_selftest scenario:$$s $$timing || fail=1; \
	  done; \
	done; \
	$(BUILD)/mel_selftest scenario:gap_order_reject --lag 5000 --flip 7300 || fail=1; \
	for run in "gap_order --flip 7300" "gap_order --lag 5000 --flip 7300" "gap_order_reject --flip 7300"; do \
	  if $(BUILD)/mel_selftest scenario:$$run > /dev/null 2>&1; then \
	    echo "FAIL selftest $$run passes with the epoch index inverted"; fail=1; \
	  else \
	    echo "PASS selftest $$run fails with the epoch index inverted"; \
	  fi; \
	done; \
	exit $$fail

# Second-level reject. Every scenario must pass with the stand-in starting
# slots as soon as they are ready and 500 ticks later, each with and without
# a 5,000-tick lane lag, and every reject corruption must fail for its own
# reason. With a start delay of 93 ticks the stand-in starts the slot of tag
# 3 in the tick its REJECT is applied, so a rejected run word in place of
# its event must fail. In reject_release the switch must pass taken and refused behind
# the lag, since the skip lets the release come before it, and must fail
# refused without the lag, since the run word has left by then. make
# checker-test reaches these through release-gap.
REJECT_SCENARIOS = reject reject_twice reject_tags reject_release
REJECT_CORRUPTIONS = reject_hit reject_tag reject_count reject_missing reject_event reject_counter reject_expired

.PHONY: reject
reject: $(BUILD)/mel_selftest
	@fail=0; for s in $(REJECT_SCENARIOS); do \
	  for timing in "" "--start-delay 500" "--lag 5000" "--start-delay 500 --lag 5000"; do \
	    $(BUILD)/mel_selftest scenario:$$s $$timing || fail=1; \
	  done; \
	done; \
	$(BUILD)/mel_selftest scenario:reject_release --lag 5000 --accept || fail=1; \
	if $(BUILD)/mel_selftest scenario:reject_release --flip 7300 > /dev/null 2>&1; then \
	  echo "FAIL selftest reject_release passes with the switch at 7300 refused"; fail=1; \
	else \
	  echo "PASS selftest reject_release fails with the switch at 7300 refused"; \
	fi; \
	for c in $(REJECT_CORRUPTIONS); do \
	  $(BUILD)/mel_selftest scenario:reject --start-delay 500 --corrupt $$c || fail=1; \
	done; \
	$(BUILD)/mel_selftest scenario:reject --start-delay 93 --corrupt reject_early || fail=1; \
	exit $$fail

$(BUILD)/mel_selftest: mel_selftest.c mel_model.c mel_check.c mel_crc.h mel_model.h mel_model_int.h | $(BUILD)
	$(CC) $(CFLAGS) -o $@ mel_selftest.c mel_model.c mel_check.c

$(BUILD)/mel_gen: ../gen/mel_gen.c mel_crc.h | $(BUILD)
	$(CC) $(GEN_CFLAGS) -I. -I../gen -o $@ $< -lm

$(BUILD):
	mkdir -p $@

clean:
	rm -f $(BUILD)/mel_selftest $(BUILD)/mel_gen $(BUILD)/*.stim

# Hot pixels. Every scenario must pass with and without a 5,000-tick lane
# lag, hot_gap also with its open gap hits reported as no-epoch discards,
# and every hot corruption must fail for its own reason: a hot-bank reply
# with one bit flipped, a hit of a hot pixel in an event, counter 16 or 17
# off by one in the global frame, the global frame cut to 9 data words, and
# a gap hit counted both as a hot and as a no-epoch discard. make
# checker-test reaches these through release-gap.
HOT_SCENARIOS = hot hot_gap hot_gap_read
HOT_CORRUPTIONS = hot_read hot_hit hot_sets hot_discards global_short

.PHONY: hot
hot: $(BUILD)/mel_selftest
	@fail=0; for s in $(HOT_SCENARIOS); do \
	  for timing in "" "--lag 5000"; do \
	    $(BUILD)/mel_selftest scenario:$$s $$timing || fail=1; \
	  done; \
	done; \
	$(BUILD)/mel_selftest scenario:hot_gap --lag 5000 --released-hits || fail=1; \
	for c in $(HOT_CORRUPTIONS); do \
	  $(BUILD)/mel_selftest scenario:hot --corrupt $$c || fail=1; \
	done; \
	$(BUILD)/mel_selftest scenario:hot_gap --lag 5000 --corrupt gap_twice || fail=1; \
	exit $$fail

# Fine time. The scenarios must end with the words, replies, refusals, slice
# placements, completeness and release ticks that they give by hand, fine
# and fine_slices also behind a 5,000-tick lane lag. The others run without
# the lag, because it would hold the release that their ticks depend on
# behind an earlier slot's trailer. The checker
# must fail a pixel word whose F_c differs from the model's, a hit moved by
# its offset to the early side of its window's first tick, and an old-epoch
# hit of the overlap sent in the new epoch's first slice. make checker-test
# reaches these through release-gap.
FINE_SCENARIOS = fine fine_slices
FINE_UNLAGGED = fine_tiling fine_tiling_ts_reset fine_release_claims

.PHONY: fine
fine: $(BUILD)/mel_selftest
	@fail=0; for s in $(FINE_SCENARIOS); do \
	  for timing in "" "--lag 5000"; do \
	    $(BUILD)/mel_selftest scenario:$$s $$timing || fail=1; \
	  done; \
	done; \
	for s in $(FINE_UNLAGGED); do $(BUILD)/mel_selftest scenario:$$s || fail=1; done; \
	for c in fine_code fine_edge; do \
	  $(BUILD)/mel_selftest scenario:fine --corrupt $$c || fail=1; \
	done; \
	$(BUILD)/mel_selftest scenario:fine_slices --corrupt fine_slice || fail=1; \
	exit $$fail
