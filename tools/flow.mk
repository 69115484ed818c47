# tool commands, kept here so the rest of the project names no tool

SIM := tools/sim.sh

# structural check of the whole design: latches, loops, undriven and multiply driven nets
# $(1) file list, $(2) defines
synth_elab = gatesyn lint --top bf_top --rules chip --no-latches --check-all \
  $(foreach d,$(2),-D $(d)) -f $(1)

tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

.PHONY: tools-check
tools-check:
	@for t in poppy gatesyn; do command -v $$t >/dev/null || { echo "$$t is not installed"; exit 1; }; done
	@$(tool_versions) 2>&1 | head -4
