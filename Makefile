include tools/flow.mk

BUILD ?= build
BUILDS := default minimal no_ipv6 no_acl no_coord
LINT_JOBS ?= 4
LINT_DEFINES := BF_REDUCED

UNIT ?=
SIZE ?= reduced
size_define = $(if $(filter full,$(1)),,BF_REDUCED)
size_suffix = $(if $(filter full,$(1)),_full)

.PHONY: ci lint test regress elab synth reads gls model mutants capacity coverage pnr clean

ci: lint elab formal mutants test

# lint, every build at both sizes, LINT_JOBS Verilator runs at once (3.4 GB each at the full size), waivers in lint/waivers.vlt
lint: | $(BUILD)
	@rm -f $(BUILD)/lint_*.fail; \
	for b in $(BUILDS); do for size in full reduced; do echo "$$b $$size"; done; done | \
	  xargs -P $(LINT_JOBS) -L 1 sh -c 'define=; [ $$1 = reduced ] && define=-DBF_REDUCED; \
	    verilator --lint-only -Wall --top-module bf_top $$define lint/waivers.vlt -f rtl/bf_$$0.f -f rtl/bf_checkers.f \
	      > $(BUILD)/lint_$$0_$$1.txt 2>&1 || echo "lint $$0 $$1 failed" > $(BUILD)/lint_$$0_$$1.fail'; \
	for b in $(BUILDS); do slang -q --top bf_top -f rtl/bf_$$b.f -f rtl/bf_checkers.f || { echo "slang $$b failed"; exit 1; }; done; \
	if ls $(BUILD)/lint_*.fail >/dev/null 2>&1; then cat $(BUILD)/lint_*.fail; grep -h "^%" $(BUILD)/lint_*.txt; exit 1; fi; \
	echo "lint: $(BUILDS), full and reduced size, clean"

# unit and top-level tests in the simulator, then the top-level tests under Verilator
test:
	@status=0; \
	dv/run_tests.sh dv/tests.list $(BUILD)/test || status=1; \
	rm -f $(BUILD)/verilator/*/built $(BUILD)/verilator/*/failed; \
	SIM=$${VERILATOR_SIM:-dv/verilator.sh} VERILATOR_OUT=$(BUILD)/verilator \
	  dv/run_tests.sh dv/verilator.list $(BUILD)/test_verilator || status=1; \
	exit $$status

# every row of both lists at its full length, outside CI; rows with a +ci_ plusarg run shorter in make test
regress:
	@status=0; \
	TEST_LENGTH=full dv/run_tests.sh dv/tests.list $(BUILD)/regress || status=1; \
	rm -f $(BUILD)/verilator/*/built $(BUILD)/verilator/*/failed; \
	TEST_LENGTH=full SIM=$${VERILATOR_SIM:-dv/verilator.sh} VERILATOR_OUT=$(BUILD)/verilator \
	  dv/run_tests.sh dv/verilator.list $(BUILD)/regress_verilator || status=1; \
	exit $$status

# line and branch coverage of the RTL under Verilator, every unit and top-level row of the test
# list in both builds, exclusions in dv/coverage/exclude.vlt
coverage:
	@dv/coverage/run.sh dv/tests.list $(BUILD)/coverage

# the synthesis reader on the whole design, every build at both sizes
elab: | $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b, full size"; \
	  $(call synth_elab,rtl/bf_$$b.f,) > $(BUILD)/elab_$$b.txt 2>&1 || { cat $(BUILD)/elab_$$b.txt; exit 1; }; \
	  echo "elab $$b, reduced size"; \
	  $(call synth_elab,rtl/bf_$$b.f,BF_REDUCED) > $(BUILD)/elab_$${b}_reduced.txt 2>&1 || { cat $(BUILD)/elab_$${b}_reduced.txt; exit 1; }; \
	done

# synthesis outside CI: the whole block at the reduced and the full size (make synth), or one
# unit at the size SIZE (make synth UNIT=bf_nh, SIZE=full)
synth:
ifeq ($(UNIT),)
	$(call synth_unit,bf_top,rtl/bf_default.f,$(BUILD)/synth/bf_top,BF_REDUCED)
	$(call synth_unit,bf_top,rtl/bf_default.f,$(BUILD)/synth/bf_top_full,)
else
	$(call synth_unit,$(UNIT),rtl/bf_default.f,$(BUILD)/synth/$(UNIT)$(call size_suffix,$(SIZE)),$(call size_define,$(SIZE)))
endif

# reads past an array's end and x literals that reach a test, every unit at the reduced size
reads:
	@$(call synth_reads,rtl/bf_default.f,BF_REDUCED,$(BUILD)/reads)

# the netlist of the whole block at the reduced size in top_lookup_random, started from X on the
# platform's cell models and the project's macro models, outside CI
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls: $(BUILD)/synth/bf_top/bf_top.v
	@mkdir -p $(BUILD)/gls
	$(SIM) -t tb_top -s 1 -D BF_REDUCED -D BF_TB_ONE_CARD -D BF_TB_NETLIST $(foreach c,$(GLS_CELLS),-c $(c)) \
	  rtl/bf_pkg.sv $(wildcard rtl/macro/*.sv) $< -f dv/tb/tb.f +test=lookup_random > $(BUILD)/gls/top_lookup_random.log 2>&1; \
	  grep -E "^(SUMMARY|RESULT)" $(BUILD)/gls/top_lookup_random.log; grep -q "^RESULT: PASS" $(BUILD)/gls/top_lookup_random.log

$(BUILD)/synth/bf_top/bf_top.v:
	$(call synth_unit,bf_top,rtl/bf_default.f,$(BUILD)/synth/bf_top,BF_REDUCED)

# the route engine at the full table size loaded to the rated route count, outside CI
CAPACITY_CASES ?= vrfs one4 one6

capacity:
	@mkdir -p $(BUILD)/capacity
	@status=0; for c in $(CAPACITY_CASES); do \
	  $(SIM) -t tb_build_tree -s $${SEED:-1} -r bf_build_tree -f dv/unit/build_tree/files.f \
	    dv/unit/build_tree/tb_build_tree.sv +capacity=$$c $(CAPACITY_ARGS) > $(BUILD)/capacity/$$c.log 2>&1; \
	  grep -iE "^(MEASURE|RESULT)|error" $(BUILD)/capacity/$$c.log | head -40; \
	  grep -q "^RESULT: PASS" $(BUILD)/capacity/$$c.log || status=1; \
	done; exit $$status

# layout outside CI, unit by unit at the reduced size (make pnr, or make pnr UNIT=bf_key), settings
# in pnr/
PNR_UNITS ?= bf_key bf_nh bf_tree bf_csr bf_csr_frame bf_host bf_sort bf_tpc bf_mem bf_build bf_acl

pnr:
	@passed=0; failed=0; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(call pnr_unit,$$unit,$(BUILD)/pnr/$$unit,BF_REDUCED) > $(BUILD)/pnr_$$unit.txt 2>&1; \
	  if python3 pnr/check.py $$unit $(BUILD)/pnr/$$unit; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# protocol models, outside CI
model:
	model/run.sh $(BUILD)/model

# proofs at small sizes in SymbiYosys, each task passed or failed
.PHONY: formal
formal:
	formal/run.sh $(BUILD)/formal

# deliberate test bugs, each applied to a copy
mutants:
	mutants/run.sh mutants/table.tsv $(BUILD)/mutants

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
