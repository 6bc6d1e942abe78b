# order transmitter testbench, outputs under $(BUILD)/order_tx

ORDER_TX_BUILD = $(BUILD)/order_tx
ORDER_TX_SEEDS ?= 1 2 3
ORDER_TX_REDUCED_SEED ?= 4
ORDER_TX_RANDOM_STATE_SEED ?= 5
ORDER_TX_FILES = dv/order_tx/order_tx.f
ORDER_TX_TEST ?=
ORDER_TX_ARGS = $(if $(ORDER_TX_TEST),+test=$(ORDER_TX_TEST))
ORDER_TX_COVERAGE ?= --coverage-line

.PHONY: test-order-tx test-order-tx-verilator

# Every test on each seed, once with two contracts and once from a random register state,
# then the captures through tshark. A run passes on its summary line only.
test-order-tx:
	mkdir -p $(ORDER_TX_BUILD)
	check_run() {
	  grep -q '^order_tx: [0-9]* passed, 0 failed$$' $$1 && [ $$3 -eq 0 ] \
	    || { grep -v '^ *Time:' $$1 | tail -n 40; echo "$$2: exit status $$3"; exit 1; }
	  echo "$$2: $$(grep '^order_tx:' $$1)"
	  python3 dv/order_tx/frames_to_pcap.py $(if $(ORDER_TX_TEST),--allow-empty) $(ORDER_TX_BUILD)/$$2.txt $(ORDER_TX_BUILD)/$$2.pcap
	}
	for seed in $(ORDER_TX_SEEDS); do
	  $(call sim_run,$(ORDER_TX_FILES),,tb,$$seed,+seed=$$seed +frames=$(ORDER_TX_BUILD)/seed$$seed.txt $(ORDER_TX_ARGS)) \
	    > $(ORDER_TX_BUILD)/seed$$seed.log 2>&1 && status=0 || status=$$?
	  check_run $(ORDER_TX_BUILD)/seed$$seed.log seed$$seed $$status
	done
	seed=$(ORDER_TX_REDUCED_SEED)
	$(call sim_run,$(ORDER_TX_FILES),,tb,$$seed,+define+TXTB_CONTRACTS=2 +seed=$$seed +frames=$(ORDER_TX_BUILD)/contracts2.txt $(ORDER_TX_ARGS)) \
	  > $(ORDER_TX_BUILD)/contracts2.log 2>&1 && status=0 || status=$$?
	check_run $(ORDER_TX_BUILD)/contracts2.log contracts2 $$status
	seed=$(ORDER_TX_RANDOM_STATE_SEED)
	$(call sim_run_random,$(ORDER_TX_FILES),,tb,$$seed,+seed=$$seed +frames=$(ORDER_TX_BUILD)/random_state.txt $(ORDER_TX_ARGS),lpt_order_tx) \
	  > $(ORDER_TX_BUILD)/random_state.log 2>&1 && status=0 || status=$$?
	check_run $(ORDER_TX_BUILD)/random_state.log random_state $$status

# the same testbench in Verilator, which measures line and branch coverage. The test tasks end
# up in one coroutine of some 180,000 lines, which the C++ compiler does not finish at -Os, so
# the generated code is compiled without optimization.
test-order-tx-verilator:
	mkdir -p $(ORDER_TX_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 4 --top-module tb -Mdir $(ORDER_TX_BUILD)/verilator \
	  -o tb_order_tx $(ORDER_TX_COVERAGE) --MAKEFLAGS OPT_FAST=-O0 -f $(ORDER_TX_FILES) > $(ORDER_TX_BUILD)/verilator/build.log 2>&1 \
	  || { tail -n 40 $(ORDER_TX_BUILD)/verilator/build.log; exit 1; }
	$(ORDER_TX_BUILD)/verilator/tb_order_tx +seed=1 +frames=$(ORDER_TX_BUILD)/verilator/seed1.txt $(ORDER_TX_ARGS) \
	  +verilator+coverage+file+$(ORDER_TX_BUILD)/verilator/coverage.dat \
	  > $(ORDER_TX_BUILD)/verilator/seed1.log 2>&1 && status=0 || status=$$?
	grep -q '^order_tx: [0-9]* passed, 0 failed$$' $(ORDER_TX_BUILD)/verilator/seed1.log && [ $$status -eq 0 ] \
	  || { tail -n 40 $(ORDER_TX_BUILD)/verilator/seed1.log; exit 1; }
	grep '^order_tx:' $(ORDER_TX_BUILD)/verilator/seed1.log
