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

# The unit rows named in dv/coverage/units.txt and the rows of dv/verilator.list run under Verilator
# with line and branch coverage, so one build serves both a test and its coverage, and the other rows
# in the simulator. VERILATOR_SIM=dv/verilator.sh runs them without coverage.
VERILATOR_SIM ?= dv/coverage/sim.sh
split_rows = mkdir -p $(1); awk 'NR == FNR { if ($$1 !~ /^\#/) cover[$$1] = 1; next } $$1 in cover' dv/coverage/units.txt dv/tests.list > $(1)/unit.list; \
  awk 'NR == FNR { if ($$1 !~ /^\#/) cover[$$1] = 1; next } !($$1 in cover)' dv/coverage/units.txt dv/tests.list > $(1)/top.list
test_lists = $(BUILD)/lists/top.list,$(BUILD)/lists/unit.list=$(VERILATOR_SIM),dv/verilator.list=$(VERILATOR_SIM)

# every check of CI in one run of the test runner: lint, elab, formal, mutants and the coverage
# report as rows of dv/ci.list beside the test rows, under one memory budget, longest first
ci: | $(BUILD)
	@rm -f $(BUILD)/verilator/*/built $(BUILD)/verilator/*/failed; \
	$(call split_rows,$(BUILD)/lists); \
	BUILD=$(BUILD) VERILATOR_LOCK=slot VERILATOR_OUT=$(BUILD)/verilator \
	  dv/run_tests.sh dv/ci.list,$(test_lists) $(BUILD)/ci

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

# the rows of make ci without its checks, coverage data in build/test/coverage
test:
	@rm -f $(BUILD)/verilator/*/built $(BUILD)/verilator/*/failed; \
	$(call split_rows,$(BUILD)/lists); \
	VERILATOR_LOCK=slot VERILATOR_OUT=$(BUILD)/verilator \
	  dv/run_tests.sh $(test_lists) $(BUILD)/test

# every row of the lists at its full length, outside CI, with the rows of dv/regress.list and
# dv/verilator_regress.list (rows with a +ci_ plusarg run shorter in make test), then the five-card rows once more on each of REGRESS_SEEDS,
# each run in a folder of its own; the target fails on any failed row of any run
REGRESS_SEEDS ?= 2 3
regress:
	@rm -f $(BUILD)/verilator/*/built $(BUILD)/verilator/*/failed; \
	mkdir -p $(BUILD)/lists; \
	awk '$$1 !~ /^#/ && $$3 == "tb_top" && $$2 !~ /BF_TB_ONE_CARD/' dv/tests.list dv/regress.list > $(BUILD)/lists/five_card.list; \
	{ TEST_LENGTH=full VERILATOR_LOCK=build VERILATOR_OUT=$(BUILD)/verilator \
	    dv/run_tests.sh dv/tests.list,dv/regress.list,dv/verilator.list=$${VERILATOR_SIM:-dv/verilator.sh},dv/verilator_regress.list=$${VERILATOR_SIM:-dv/verilator.sh} $(BUILD)/regress; \
	  echo $$? > $(BUILD)/regress.rc; } | tee $(BUILD)/regress.txt; \
	for seed in $(REGRESS_SEEDS); do \
	  { SEED=$$seed TEST_LENGTH=full dv/run_tests.sh $(BUILD)/lists/five_card.list $(BUILD)/regress_seed$$seed; \
	    echo $$? > $(BUILD)/regress_seed$$seed.rc; } | tee $(BUILD)/regress_seed$$seed.txt; \
	done; \
	passed=0; failed=0; broken=0; \
	for run in regress $(addprefix regress_seed,$(REGRESS_SEEDS)); do \
	  set -- $$(tail -1 $(BUILD)/$$run.txt | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p'); \
	  if [ $$# -ne 2 ]; then echo "$$run: no closing count"; broken=$$((broken + 1)); continue; fi; \
	  passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	  [ "$$(cat $(BUILD)/$$run.rc)" = 0 ] || broken=$$((broken + 1)); \
	done; \
	echo "regress: $$passed passed, $$failed failed, seed 1 and the five-card rows on seeds $(REGRESS_SEEDS)"; \
	[ $$failed -eq 0 ] && [ $$broken -eq 0 ]

# line and branch coverage of the RTL from the data that the rows of a make ci or make test run
# left (COVERAGE_RUN), merged and reported per file, and the test plan's cover bins in its logs;
# make ci runs it as its last row
COVERAGE_RUN ?= $(BUILD)/ci
coverage:
	@dv/coverage/run.sh $(COVERAGE_RUN)

# the synthesis reader on the whole design, every build at both sizes
elab: | $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b, full size"; \
	  $(call synth_elab,rtl/bf_$$b.f,) > $(BUILD)/elab_$$b.txt 2>&1 || { cat $(BUILD)/elab_$$b.txt; exit 1; }; \
	  echo "elab $$b, reduced size"; \
	  $(call synth_elab,rtl/bf_$$b.f,BF_REDUCED) > $(BUILD)/elab_$${b}_reduced.txt 2>&1 || { cat $(BUILD)/elab_$${b}_reduced.txt; exit 1; }; \
	done

# register arrays of over 4,096 bits in a netlist, $(1) output folder, $(2) top
flop_arrays = syn/flop_arrays.sh $(1)/$(2).v > $(1)/flop_arrays.txt || { cat $(1)/flop_arrays.txt; exit 1; }; \
  cat $(1)/flop_arrays.txt

# macros that one register bit reaches and the worst netlist slack, per unit, $(1) output
# folder, $(2) top
fanout = python3 syn/fanout.py $(1)/$(2).v rtl/macro $(1)/failing.txt > $(1)/fanout.txt || { cat $(1)/fanout.txt; exit 1; }; \
  cat $(1)/fanout.txt

# synthesis outside CI: the whole block at the reduced and the full size (make synth), or one
# unit at the size SIZE (make synth UNIT=bf_nh, SIZE=full)
synth:
ifeq ($(UNIT),)
	$(call synth_unit,bf_top,rtl/bf_default.f,$(BUILD)/synth/bf_top,BF_REDUCED)
	@$(call flop_arrays,$(BUILD)/synth/bf_top,bf_top)
	@$(call fanout,$(BUILD)/synth/bf_top,bf_top)
	$(call synth_unit,bf_top,rtl/bf_default.f,$(BUILD)/synth/bf_top_full,)
	@$(call flop_arrays,$(BUILD)/synth/bf_top_full,bf_top)
	@$(call fanout,$(BUILD)/synth/bf_top_full,bf_top)
else
	$(call synth_unit,$(UNIT),rtl/bf_default.f,$(BUILD)/synth/$(UNIT)$(call size_suffix,$(SIZE)),$(call size_define,$(SIZE)))
	@$(call flop_arrays,$(BUILD)/synth/$(UNIT)$(call size_suffix,$(SIZE)),$(UNIT))
	@$(call fanout,$(BUILD)/synth/$(UNIT)$(call size_suffix,$(SIZE)),$(UNIT))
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

# capacity at the full table size, outside CI: the route engine loaded to the rated route count (vrfs,
# one4, one6), host table A filled to its rated 32K routes by the installer (host), and every next hop
# and group of both epochs written and read back (nh)
CAPACITY_CASES ?= vrfs one4 one6 host nh

capacity:
	@mkdir -p $(BUILD)/capacity
	@status=0; for c in $(CAPACITY_CASES); do \
	  case $$c in \
	    host) args="-t tb_cuckoo -r bf_build_cuckoo -f dv/unit/cuckoo/files.f dv/unit/cuckoo/tb_cuckoo.sv +capacity_only" ;; \
	    nh) args="-t tb_nh -r bf_nh -f dv/unit/nh/files.f dv/unit/nh/tb_nh.sv +capacity" ;; \
	    *) args="-t tb_build_tree -r bf_build_tree -f dv/unit/build_tree/files.f dv/unit/build_tree/tb_build_tree.sv +capacity=$$c $(CAPACITY_ARGS)" ;; \
	  esac; \
	  $(SIM) -s $${SEED:-1} $$args > $(BUILD)/capacity/$$c.log 2>&1; \
	  grep -iE "^(MEASURE|RESULT)|error" $(BUILD)/capacity/$$c.log | head -40; \
	  grep -q "^RESULT: PASS" $(BUILD)/capacity/$$c.log || status=1; \
	done; exit $$status

# layout outside CI, unit by unit at the reduced size (make pnr, or make pnr UNIT=bf_key), settings
# in pnr/
# The route engine is too large to lay out whole beside the other work, so its parts are units of
# their own, with the logic between them in bf_build_tree_glue. The top's own logic is laid out as
# bf_rst_sync, bf_scrub_passes and bf_top_glue.
FRESH_LEVELS = 1 2 3 4 5
ENGINE_PARTS = seq glue $(addprefix fresh_level,$(FRESH_LEVELS)) merge wq_level wq slot sep join tri shift path split
# The ACL stage is laid out as its top, one of its four alike tuple groups and one of its 16 alike
# tuples, and bf_acl.sv holds nothing but their wiring.
ACL_PARTS = stage group tuple
PNR_UNITS ?= bf_key bf_nh bf_tree bf_csr bf_csr_frame bf_host bf_sort bf_tpc bf_mem bf_build \
  $(addprefix bf_acl_,$(ACL_PARTS)) bf_rst_sync bf_scrub_passes bf_top_glue \
  $(addprefix bf_build_tree_,$(ENGINE_PARTS))

# A unit may name a module laid out with other parameters under a name and in a folder of its
# own, as bf_build_tree_fresh is at every level that bf_build_tree instances.
$(foreach level,$(FRESH_LEVELS), \
  $(eval PNR_MODULE_bf_build_tree_fresh_level$(level) = bf_build_tree_fresh) \
  $(eval PNR_PARAMETERS_bf_build_tree_fresh_level$(level) ?= LEVEL=$(level)))
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))

pnr: | $(BUILD)
	@passed=0; failed=0; \
	$(foreach unit,$(or $(UNIT),$(PNR_UNITS)), \
	  $(if $(PNR_PARAMETERS_$(unit)),echo "$(unit) with $(PNR_PARAMETERS_$(unit))";) \
	  rm -rf $(BUILD)/pnr/$(unit); \
	  $(call pnr_unit,$(call pnr_module,$(unit)),$(BUILD)/pnr/$(unit),BF_REDUCED $(PNR_PARAMETERS_$(unit))) > $(BUILD)/pnr_$(unit).txt 2>&1; \
	  script=$$?; [ $$script -eq 0 ] || echo "$(unit): layout script exit $$script, log in $(BUILD)/pnr_$(unit).txt"; \
	  if python3 pnr/check.py $(call pnr_module,$(unit)) $(BUILD)/pnr/$(unit) && [ $$script -eq 0 ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi;) \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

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
