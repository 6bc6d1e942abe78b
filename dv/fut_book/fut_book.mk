# futures book unit testbench

FUT_BOOK_BUILD ?= $(BUILD)/fut_book_unit
FUT_BOOK_FILES := dv/fut_book/fut_book.f
FUT_BOOK_SEEDS ?= 1 2 3
FUT_BOOK_CYCLES ?= 20000

.PHONY: test-fut-book

test-fut-book:
	@mkdir -p $(FUT_BOOK_BUILD); \
	passed=0; failures=""; \
	for seed in $(FUT_BOOK_SEEDS); do \
	  log=$(FUT_BOOK_BUILD)/fut_book.$$seed.log; \
	  $(call sim_run,$(FUT_BOOK_FILES),,tb,$$seed,+seed=$$seed +cycles=$(FUT_BOOK_CYCLES)) > $$log 2>&1 && status=0 || status=1; \
	  if [ $$status = 0 ] && grep -q "^TEST fut_book PASSED" $$log; then \
	    passed=$$((passed + 1)); echo "PASS fut_book.$$seed"; \
	  else \
	    failures="$$failures fut_book.$$seed"; echo "FAIL fut_book.$$seed ($$log)"; \
	  fi; \
	done; \
	echo "fut_book: $$passed passed, $$(echo $$failures | wc -w) failed"; \
	[ -z "$$failures" ] || { echo "failing:$$failures"; exit 1; }
