# Mutation runs. Each mutant of a table is applied to its own copy
# of the sources in the build folder and run against its test.

MUTANTS_TABLE ?= dv/mutants/mutants.csv
MUTANTS_ONLY ?=
MUTANTS_JOBS ?= 4
MUTANTS_TIMEOUT ?= 900

.PHONY: mutants mutants-list mutants-equiv mutants-equiv-long mutants-tx-extra mutants-tx-extra-equiv

# the rows listed as equivalent are proved again first, on the sources as they are
mutants: mutants-equiv
	python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --build $(BUILD)/mutants \
	  --jobs $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT) --slang $(SLANG) \
	  $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))

# every candidate line with the fault it would get, for review of the draw
mutants-list:
	python3 dv/mutants/draw.py --list

# rows that survive because they cannot change any output, proved with eqy
mutants-equiv:
	python3 dv/mutants/equiv.py --build $(BUILD)/mutants/equiv --jobs $(MUTANTS_JOBS) \
	  $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))

# Proofs too long for CI, each reading a whole decoder, into the same folder, so that a later
# make mutants counts their rows as proved rather than known.
MUTANTS_EQUIV_LONG_TIMEOUT ?= 7200

mutants-equiv-long:
	python3 dv/mutants/equiv.py --list dv/mutants/equivalent_long.txt --build $(BUILD)/mutants/equiv \
	  --jobs $(MUTANTS_JOBS) --timeout $(MUTANTS_EQUIV_LONG_TIMEOUT) $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))

# the further draw in the order transmitter, a table of its own judged by the whole unit testbench
MUTANTS_TX_DIR := dv/mutants/order_tx_extra
MUTANTS_TX_BUILD = $(BUILD)/mutants_tx

mutants-tx-extra: mutants-tx-extra-equiv
	python3 dv/mutants/run.py --table $(MUTANTS_TX_DIR)/mutants.csv --build $(MUTANTS_TX_BUILD) \
	  --jobs $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT) --slang $(SLANG) \
	  $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))

mutants-tx-extra-equiv:
	python3 dv/mutants/equiv.py --table $(MUTANTS_TX_DIR)/mutants.csv --list $(MUTANTS_TX_DIR)/equivalent.txt \
	  --build $(MUTANTS_TX_BUILD)/equiv --jobs $(MUTANTS_JOBS) $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))
