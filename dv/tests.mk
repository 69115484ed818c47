# top-level tests, included from the Makefile

SIM ?= tools/sim.sh
DV_OUT ?= $(BUILD)/dv
DV_SEED ?= 1
DV_LISTS := -f rtl/bf_default.f -f rtl/bf_checkers.f -f dv/tb/tb.f
DV_MIN_LISTS := -f rtl/bf_minimal.f -f rtl/bf_checkers.f -f dv/tb/tb.f

# lookup path, loaded through the backdoor
DV_LOOKUP_TESTS := lookup_random default_route_max first_lookup_after_init ecc reset_mid_traffic registers

# update path and commit, front door only
DV_COMMIT_TESTS := churn update_rate commit_chassis failed_batch duplicate_commit late_commit supervisor_reset

DV_TESTS := $(DV_LOOKUP_TESTS) $(DV_COMMIT_TESTS)

# these start the design from a random state
DV_RANDOM_START := lookup_random first_lookup_after_init reset_mid_traffic registers

dv_random = $(if $(filter $(1),$(DV_RANDOM_START)),-r bf_top)

.PHONY: dv-tests dv-tests-minimal dv-selftest $(addprefix dv-,$(DV_TESTS)) $(addprefix dv-minimal-,$(DV_TESTS))

dv-tests: dv-selftest $(addprefix dv-,$(DV_TESTS))

dv-tests-minimal: $(addprefix dv-minimal-,$(DV_TESTS))

dv-selftest:
	@mkdir -p $(DV_OUT)
	$(SIM) -t tb_self -s $(DV_SEED) -D BF_REDUCED rtl/bf_pkg.sv -f dv/tb/self.f > $(DV_OUT)/selftest.log 2>&1
	@grep -q "^RESULT: PASS" $(DV_OUT)/selftest.log

$(addprefix dv-,$(DV_TESTS)): dv-%:
	@mkdir -p $(DV_OUT)
	$(SIM) -t tb_top -s $(DV_SEED) -D BF_REDUCED $(call dv_random,$*) $(DV_LISTS) +test=$* > $(DV_OUT)/$*.log 2>&1
	@grep -q "^RESULT: PASS $*" $(DV_OUT)/$*.log

$(addprefix dv-minimal-,$(DV_TESTS)): dv-minimal-%:
	@mkdir -p $(DV_OUT)
	$(SIM) -t tb_top -s $(DV_SEED) -D BF_REDUCED -D BF_MINIMAL $(call dv_random,$*) $(DV_MIN_LISTS) +test=$* > $(DV_OUT)/minimal_$*.log 2>&1
	@grep -q "^RESULT: PASS $*" $(DV_OUT)/minimal_$*.log

# the same testbench under Verilator, which measures coverage; the lookup tests need one card only
DV_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -DBF_REDUCED --top-module tb_top

.PHONY: dv-verilator-build dv-verilator-one-build $(addprefix dv-verilator-,$(DV_TESTS))

dv-verilator-build:
	verilator $(DV_VERILATOR_FLAGS) $(DV_LISTS) -Mdir $(DV_OUT)/obj

dv-verilator-one-build:
	verilator $(DV_VERILATOR_FLAGS) -DBF_TB_ONE_CARD $(DV_LISTS) -Mdir $(DV_OUT)/obj_one

$(addprefix dv-verilator-,$(DV_LOOKUP_TESTS)): dv-verilator-%: dv-verilator-one-build
	$(DV_OUT)/obj_one/Vtb_top +test=$* +verilator+seed+$(DV_SEED) > $(DV_OUT)/verilator_$*.log 2>&1
	@grep -q "^RESULT: PASS $*" $(DV_OUT)/verilator_$*.log

$(addprefix dv-verilator-,$(DV_COMMIT_TESTS)): dv-verilator-%: dv-verilator-build
	$(DV_OUT)/obj/Vtb_top +test=$* +verilator+seed+$(DV_SEED) > $(DV_OUT)/verilator_$*.log 2>&1
	@grep -q "^RESULT: PASS $*" $(DV_OUT)/verilator_$*.log
