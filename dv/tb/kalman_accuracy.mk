KALMAN_ACCURACY_TESTS ?= kalman_random kalman_dense
KALMAN_ACCURACY_LSB ?= 2

.PHONY: kalman-accuracy

# fair value against the double filter over the random filter tests; a log without its line fails
kalman-accuracy:
	@$(MAKE) --no-print-directory tb-test TB_ONLY="$(KALMAN_ACCURACY_TESTS)" TB_BUILD=$(TB_BUILD) MODEL_BUILD=$(MODEL_BUILD)
	@logs=$$(awk -v tests=" $(KALMAN_ACCURACY_TESTS) " '!/^#/ && NF >= 3 && index(tests, " " $$1 " ") \
	  { print "$(TB_BUILD)/" $$1 "." $$2 ($$4 == "random" ? ".random" : "") ".log" }' $(TB_TESTS)); \
	[ -n "$$logs" ] || { echo "kalman-accuracy: no test of $(KALMAN_ACCURACY_TESTS) in $(TB_TESTS)"; exit 1; }; \
	awk -v limit=$(KALMAN_ACCURACY_LSB) ' \
	  FNR == 1 { logs++; seen[FILENAME] = 0 } \
	  /^KALMAN_ACCURACY / { \
	    seen[FILENAME] = 1; \
	    for (i = 2; i <= NF; i++) { split($$i, kv, "="); v[kv[1]] = kv[2] } \
	    if (v["updates"] + 0 == 0) { print FILENAME ": no filter update"; bad = 1 } \
	    updates += v["updates"]; decisions += v["decisions"]; \
	    if (v["basis_lsb"] + 0 > basis) basis = v["basis_lsb"] + 0; \
	    if (v["fair_lsb"] + 0 > fair) fair = v["fair_lsb"] + 0 } \
	  END { \
	    for (f in seen) if (!seen[f]) { print f ": no KALMAN_ACCURACY line"; bad = 1 } \
	    printf "kalman-accuracy: %d logs, %d updates, %d decisions, basis %.3f LSB, fair value %.3f LSB, limit %d LSB\n", \
	      logs, updates, decisions, basis, fair, limit; \
	    if (fair > limit) { print "kalman-accuracy: fair value outside the limit"; bad = 1 } \
	    exit bad }' $$logs
