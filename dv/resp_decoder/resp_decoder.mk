# response decoder, session failure and port 3 parser testbenches

RESP_DECODER_BUILD ?= $(BUILD)/resp_decoder_unit
RESP_DECODER_SEEDS ?= 1 2 3
RESP_DECODER_BENCHES := resp_decoder session_fail parser3

.PHONY: test-resp-decoder

test-resp-decoder:
	@mkdir -p $(RESP_DECODER_BUILD); \
	passed=0; failures=""; \
	for bench in $(RESP_DECODER_BENCHES); do \
	  for seed in $(RESP_DECODER_SEEDS); do \
	    log=$(RESP_DECODER_BUILD)/$$bench.$$seed.log; \
	    $(call sim_run,dv/resp_decoder/$$bench.f,,tb_$$bench,$$seed,+seed=$$seed) > $$log 2>&1 && status=0 || status=1; \
	    if [ $$status = 0 ] && grep -q "^TEST $$bench PASSED" $$log; then \
	      passed=$$((passed + 1)); echo "PASS $$bench.$$seed"; \
	    else \
	      failures="$$failures $$bench.$$seed"; echo "FAIL $$bench.$$seed ($$log)"; \
	    fi; \
	  done; \
	done; \
	echo "resp_decoder: $$passed passed, $$(echo $$failures | wc -w) failed"; \
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }
