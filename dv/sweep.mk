# Seed sweep of the fine-time profiles on the 8 + 2 build, outside CI

SWEEP_LIST  ?= tests/cases/sweep_fine.txt
SWEEP_WORK  := $(BUILD)/sweep
SWEEP_SIM   := $(TB_BUILD)/small/Vmel_tb_top
SWEEP_GEN   := $(TB_BUILD)/gen/mel_gen
SEEDS       ?=
KINDS       ?= .

.PHONY: sweep-fine

# Rows to runs, one per seed. SEEDS (for example 1-200 or 3,17,40-45)
# replaces the seeds of every row. An option value lo:hi becomes one value
# in that range, hashed from the seed and the option's place in the row, so
# a run is repeated exactly by its name alone.
define SWEEP_EXPAND
function mix(seed, place,    h) {
  h = (seed * 2654435761 + place * 40503 + 12345) % 2147483647
  h = (h * 48271) % 2147483647
  return (h * 48271) % 2147483647
}
$$1 ~ /^#/ || NF < 3 || $$1 !~ kinds { next }
{
  spec = seeds != "" ? seeds : $$3
  parts = split(spec, ranges, ",")
  for (p = 1; p <= parts; p++) {
    if (split(ranges[p], bounds, "-") == 1) bounds[2] = bounds[1]
    for (seed = bounds[1] + 0; seed <= bounds[2] + 0; seed++) {
      line = $$1 "_" seed " " $$2 " " seed
      for (i = 4; i <= NF; i++) {
        value = $$i
        if (value ~ /^-?[0-9]+:-?[0-9]+$$/) {
          split(value, span, ":")
          value = span[1] + mix(seed, i) % (span[2] - span[1] + 1)
        }
        line = line " " value
      }
      print line
    }
  }
}
endef
export SWEEP_EXPAND

# One run: generate, drop the sources that the 8 + 2 build lacks, simulate.
# Fifteen minutes, and a second more for every thousand stimulus ticks.
define SWEEP_ONE
name=$$1 profile=$$2 seed=$$3
shift 3
stim=$(SWEEP_WORK)/$$name.stim
log=$(SWEEP_WORK)/$$name.log
start=$$SECONDS
if ! $(SWEEP_GEN) --profile "$$profile" --seed "$$seed" "$$@" > "$$stim.gen" 2> "$$log"; then
  echo "FAIL $$name seed=$$seed generator: $$(head -1 "$$log")" | tee "$(SWEEP_WORK)/$$name.result"
  exit 0
fi
awk '($$1 == "P" && $$3 >= 8) || ($$1 == "S" && $$3 >= 2) { next } { print }' "$$stim.gen" > "$$stim"
rm -f "$$stim.gen"
limit=$$((900 + $$(awk '$$1 == "END" { print $$2 }' "$$stim" | tail -1) / 1000))
timeout "$$limit" $(SWEEP_SIM) +name="$$name" +seed="$$seed" +stim="$$stim" \
  +verilator+rand+reset+2 +verilator+seed+"$$seed" > "$$log" 2>&1
status=$$?
result=$$(grep -m1 -E '^(PASS|FAIL) ' "$$log")
if [ -z "$$result" ]; then
  result="FAIL $$name seed=$$seed $$(grep -m1 -E '%Error|%Fatal|Assertion' "$$log" || echo "no result, exit status $$status")"
elif [ $$status -ne 0 ] && [[ $$result == PASS* ]]; then
  result="FAIL $$name seed=$$seed exit status $$status after PASS"
fi
echo "$$result ($$((SECONDS - start))s) mel_gen --profile $$profile --seed $$seed $$*" | tee "$(SWEEP_WORK)/$$name.result"
endef
export SWEEP_ONE

# Expand the list and run it, each run's result in its own file
define SWEEP_LAUNCH
@mkdir -p $(SWEEP_WORK)
@rm -f $(SWEEP_WORK)/*.result
@awk -v seeds='$(SEEDS)' -v kinds='$(KINDS)' "$$SWEEP_EXPAND" $(SWEEP_LIST) > $(SWEEP_WORK)/runs.txt
@test -s $(SWEEP_WORK)/runs.txt || { echo "$@: no runs in $(SWEEP_LIST)"; exit 1; }
@xargs -P $(JOBS) -L 1 bash -c "$$SWEEP_ONE" sweep < $(SWEEP_WORK)/runs.txt
endef

# A known failure is listed and still fails the sweep
sweep-fine: tb-small tb-gen
	$(SWEEP_LAUNCH)
	@runs=0; passed=0; known=0; failed=(); \
	while read -r name rest; do \
	  runs=$$((runs + 1)); \
	  if grep -q '^PASS ' $(SWEEP_WORK)/$$name.result 2>/dev/null; then passed=$$((passed + 1)); continue; fi; \
	  failed+=("$$name"); \
	  grep -qE "^$$name([[:space:]]|$$)" dv/known_failures.txt && known=$$((known + 1)); \
	done < $(SWEEP_WORK)/runs.txt; \
	[ $${#failed[@]} -gt 0 ] && echo "failed: $${failed[*]}"; \
	echo "sweep-fine: $$runs runs, $$passed passed, $${#failed[@]} failed ($$known of them known)"; \
	[ $${#failed[@]} -eq 0 ]

# Seed sweep with every lane strobe stopped for long spells, outside CI
.PHONY: sweep-stall

# Runs as in sweep-fine. A failed run that dv/known_failures.txt lists is
# reported but does not fail the target.
sweep-stall: SWEEP_LIST := tests/cases/sweep_stall.txt
sweep-stall: SWEEP_WORK := $(BUILD)/sweep_stall
sweep-stall: tb-small tb-gen
	$(SWEEP_LAUNCH)
	@runs=0; passed=0; known=(); failed=(); \
	while read -r name rest; do \
	  runs=$$((runs + 1)); \
	  if grep -q '^PASS ' $(SWEEP_WORK)/$$name.result 2>/dev/null; then passed=$$((passed + 1)); continue; fi; \
	  if grep -qE "^$$name([[:space:]]|$$)" dv/known_failures.txt; then known+=("$$name"); else failed+=("$$name"); fi; \
	done < $(SWEEP_WORK)/runs.txt; \
	[ $${#known[@]} -gt 0 ] && echo "known failures: $${known[*]}"; \
	[ $${#failed[@]} -gt 0 ] && echo "new failures: $${failed[*]}"; \
	echo "sweep-stall: $$runs runs, $$passed passed, $${#known[@]} failed as listed, $${#failed[@]} failed unlisted"; \
	[ $${#failed[@]} -eq 0 ]
