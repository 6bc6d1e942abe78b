FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_FILES := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
# the longest files start first, so that make -j3 ends sooner
FORMAL_FIRST := risk_gate risk_limit order_tx
FORMAL_JOBS := $(foreach job,$(FORMAL_FIRST),$(filter $(job),$(FORMAL_FILES))) \
  $(filter-out $(FORMAL_FIRST),$(FORMAL_FILES))
FORMAL_TIMEOUT ?= 5400
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

# every proof file with all its tasks; anything but a pass of each task fails
formal: $(addprefix formal-,$(FORMAL_JOBS))
	@echo "formal: $(words $(FORMAL_JOBS)) proof files passed"

# Yosys's abc hangs with a long TMPDIR, so it is set to /tmp.
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*_*
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$* $(FORMAL_DIR)/$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1 && status=0 || status=$$?; \
	[ $$status -ne 124 ] || echo "TIMEOUT formal $* after $(FORMAL_TIMEOUT) s"; \
	tasks=$$(sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_DIR)/$*.sby | grep -v -E '^(\[|#|$$)' | cut -d: -f1 || true); \
	dirs=$(FORMAL_BUILD)/$*; \
	[ -z "$$tasks" ] || dirs=$$(for task in $$tasks; do echo $(FORMAL_BUILD)/$*_$$task; done); \
	failed=0; \
	for dir in $$dirs; do \
	  result=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || true); \
	  if [ $$status -eq 0 ] && [ "$$result" = PASS ] && grep -q 'DONE (PASS, rc=0)' $$dir/logfile.txt; then \
	    echo "PASS formal $$(basename $$dir) ($$(grep -h -E '^(mode|depth)' $$dir/config.sby | tr '\n' ' ')$$(grep -h -A1 '^\[engines\]' $$dir/config.sby | tail -n 1))"; \
	  else \
	    failed=1; echo "FAIL formal $$(basename $$dir) (exit $$status, status $${result:-none})"; \
	    grep -h -E 'summary|Assert failed|ERROR' $$dir/logfile.txt 2>/dev/null | tail -n 6 || true; \
	  fi; \
	done; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ] || { echo "failing: formal $* ($(FORMAL_BUILD)/$*.log)"; exit 1; }

# copies of the sources with deliberate test bugs, each of which must fail its proof
PLANTED_TABLE := $(FORMAL_DIR)/planted/planted.csv
PLANTED_JOBS ?= 2
PLANTED_TIMEOUT ?= 900
# names of rows to run alone, or every row
PLANTED_ONLY ?=

.PHONY: formal-planted

formal-planted:
	python3 $(FORMAL_DIR)/planted/run_planted.py --table $(PLANTED_TABLE) --build $(FORMAL_BUILD)/planted \
	  --jobs $(PLANTED_JOBS) --timeout $(PLANTED_TIMEOUT) $(if $(PLANTED_ONLY),--only $(PLANTED_ONLY))

# every deliberate test bug of planted_fcs.py must give a counterexample to the fcs properties
.PHONY: formal-planted-fcs
formal-planted-fcs:
	@mkdir -p $(FORMAL_BUILD)
	@timeout $(FORMAL_TIMEOUT) python3 $(FORMAL_DIR)/planted_fcs.py . $(FORMAL_BUILD)/planted_fcs \
	  || { echo "failing: formal-planted-fcs ($(FORMAL_BUILD)/planted_fcs)"; exit 1; }
