include tools/flow.mk

BUILD ?= build
BUILDS := default minimal
LINT_DEFINES := BF_REDUCED

UNIT ?= bf_top

.PHONY: ci lint test elab synth model mutants clean

ci: lint elab mutants test

# lint, both builds at both sizes in parallel, waivers in lint/waivers.vlt
lint: | $(BUILD)
	@rm -f $(BUILD)/lint_*.fail; \
	for b in $(BUILDS); do \
	  for size in full reduced; do \
	    define=; [ $$size = reduced ] && define=-DBF_REDUCED; \
	    ( verilator --lint-only -Wall --top-module bf_top $$define lint/waivers.vlt -f rtl/bf_$$b.f -f rtl/bf_checkers.f \
	        > $(BUILD)/lint_$${b}_$$size.txt 2>&1 || echo "lint $$b $$size failed" > $(BUILD)/lint_$${b}_$$size.fail ) & \
	  done; \
	done; \
	wait; \
	for b in $(BUILDS); do slang -q --top bf_top -f rtl/bf_$$b.f -f rtl/bf_checkers.f || exit 1; done; \
	if ls $(BUILD)/lint_*.fail >/dev/null 2>&1; then cat $(BUILD)/lint_*.fail; grep -h "^%" $(BUILD)/lint_*.txt; exit 1; fi; \
	echo "lint: both builds, full and reduced size, clean"

# unit and top-level tests
test:
	dv/run_tests.sh dv/tests.list $(BUILD)/test

# the synthesis reader on the whole design
elab: | $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b, full size"; \
	  $(call synth_elab,rtl/bf_$$b.f,) > $(BUILD)/elab_$$b.txt 2>&1 || { cat $(BUILD)/elab_$$b.txt; exit 1; }; \
	  echo "elab $$b, reduced size"; \
	  $(call synth_elab,rtl/bf_$$b.f,BF_REDUCED) > $(BUILD)/elab_$${b}_reduced.txt 2>&1 || { cat $(BUILD)/elab_$${b}_reduced.txt; exit 1; }; \
	done

# synthesis at the reduced size, one unit or the top (make synth UNIT=bf_nh), outside CI
synth:
	$(call synth_unit,$(UNIT),rtl/bf_default.f,$(BUILD)/synth/$(UNIT),BF_REDUCED)

# protocol models, outside CI
model:
	model/run.sh $(BUILD)/model

# deliberate test bugs, each applied to a copy
mutants:
	mutants/run.sh mutants/table.tsv $(BUILD)/mutants

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
