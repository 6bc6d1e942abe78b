# lookup and index estimator unit testbench

INDEX_EST_BUILD ?= $(BUILD)/index_est
INDEX_EST_FILES := dv/index_est/index_est.f
INDEX_EST_C := dv/index_est/est_ref.c
INDEX_EST_TESTS ?= dv/index_est/tests.txt
INDEX_EST_ONLY ?=

.PHONY: test-index-est test-index-est-list

test-index-est-list:
	@grep -v '^#' $(INDEX_EST_TESTS)

test-index-est:
	@mkdir -p $(INDEX_EST_BUILD); \
	passed=0; failures=""; \
	while read -r name config seed start; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  if [ -n "$(INDEX_EST_ONLY)" ] && ! echo " $(INDEX_EST_ONLY) " | grep -q " $$name "; then continue; fi; \
	  case "$$config" in \
	    default) sizes="4 512" ;; \
	    reduced) sizes="1 64" ;; \
	    small) sizes="1 32" ;; \
	    large) sizes="8 1024" ;; \
	    *) echo "unknown configuration $$config"; exit 1 ;; \
	  esac; \
	  set -- $$sizes; \
	  defines="+define+ESTTB_INDICES=$$1 +define+ESTTB_CONSTITUENTS=$$2"; \
	  run="$$name.$$config.$$seed$${start:+.$$start}"; \
	  log=$(INDEX_EST_BUILD)/$$run.log; \
	  if [ -z "$$start" ]; then \
	    $(call sim_run,$(INDEX_EST_FILES),$(INDEX_EST_C),tb,$$seed,$$defines +test=$$name +seed=$$seed) \
	      > $$log 2>&1 && status=0 || status=1; \
	  else \
	    $(call sim_run_random,$(INDEX_EST_FILES),$(INDEX_EST_C),tb,$$seed,$$defines +test=$$name +seed=$$seed,$$start) \
	      > $$log 2>&1 && status=0 || status=1; \
	  fi; \
	  if [ $$status = 0 ] && grep -q "^TEST $$name PASSED" $$log; then \
	    passed=$$((passed + 1)); echo "PASS $$run"; \
	  else \
	    failures="$$failures $$run"; echo "FAIL $$run ($$log)"; \
	  fi; \
	done < $(INDEX_EST_TESTS); \
	echo "index_est: $$passed passed, $$(echo $$failures | wc -w) failed"; \
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }
