# Formal proofs at the formal size: every .sby file in dv/formal, each in its
# own folder under build/formal, passing only if every task ends PASS

SBY ?= sby
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 900

# Jobs too slow for make ci, run by make formal-long with their own time limit
FORMAL_LONG ?= table_buckets_long table_keys_long table_place table_place_reach \
  table_move table_move_lookup table_move_reach table_swap table_swap_lookup \
  table_swap_reach table_spare table_spare_lookup table_spare_reach \
  table_pause_lookup table_pause_reach table_induct
FORMAL_LONG_TIMEOUT ?= 3600

formal_run = python3 dv/formal/run_formal.py --build $(BUILD)/formal --parallel $(FORMAL_JOBS) \
  --timeout $(FORMAL_TIMEOUT) --sby $(SBY)

.PHONY: formal formal-long

formal:
	@$(formal_run) $(addprefix --exclude ,$(FORMAL_LONG))

formal-long:
	@if [ -z "$(strip $(FORMAL_LONG))" ]; then \
	  echo "formal-long: no jobs are listed in FORMAL_LONG"; exit 1; fi
	@$(formal_run) --timeout $(FORMAL_LONG_TIMEOUT) $(FORMAL_LONG)

# One job by name, for example make formal-upd_sched
formal-%:
	@$(formal_run) $*
