# tool commands, kept here so the rest of the project names no tool

SIM := tools/sim.sh

# structural check of the whole design: latches, loops, undriven and multiply driven nets
# $(1) file list, $(2) defines
# the macro models are read as trusted library views, not judged as design
synth_elab = gatesyn lint --top bf_top --rules chip --no-latches --check-all \
  $(foreach d,$(2),-D $(d)) $(foreach m,$(wildcard rtl/macro/*.sv),--ours $(m)) -f $(1)

# synthesis of one unit or the top at the slow corner, netlist and reports in $(3)
# $(1) top module, $(2) file list, $(3) output folder, $(4) defines
SYNTH_THREADS ?= 4

synth_unit = rm -rf $(3) && mkdir -p $(3) && \
  SYNTH_THREADS=$(SYNTH_THREADS) /usr/bin/time -f "peak %M kB, %e s" -o $(3)/resources.txt \
  gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) > $(3)/synth.log 2>&1 \
  || { tail -20 $(3)/synth.log; echo "synthesis of $(1) failed, log in $(3)/synth.log"; exit 1; }; \
  cat $(3)/summary.txt $(3)/resources.txt

# reads that can pass an array's end and x literals that can reach a test, for every module of
# the list synthesized on its own at its default parameters, because a run shows at most 20
# messages of one kind and one per array
# $(1) file list, $(2) defines, $(3) output folder
synth_reads = rm -rf $(3) && mkdir -p $(3) && \
  for m in $$(sed -n 's|^rtl/\(bf_[a-z0-9_]*\)\.sv$$|\1|p' $(1) | grep -v '_pkg$$'); do \
    gatesyn lint --top $$m --rules chip $(foreach d,$(2),-D $(d)) \
      $(foreach m,$(wildcard rtl/macro/*.sv),--ours $(m)) -f $(1) > $(3)/$$m.txt 2>&1 \
      || { cat $(3)/$$m.txt; echo "check of $$m failed"; exit 1; }; \
  done; \
  cat $(3)/*.txt | grep -E '^Warning: \[SV-(276|295|255)\]' | sort -u > $(3)/reads.txt; \
  cat $(3)/reads.txt; echo "$$(wc -l < $(3)/reads.txt) places, list in $(3)/reads.txt"

# synthesis, layout and equivalence check of one unit, status and reports in $(2)
# $(1) unit, $(2) output folder, $(3) defines
pnr_unit = tools/pnr_unit.sh $(1) $(2) $(3)

tool_versions = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

.PHONY: tools-check
tools-check:
	@for t in poppy gatesyn laypnr eqcheck; do command -v $$t >/dev/null || { echo "$$t is not installed"; exit 1; }; done
	@$(tool_versions) 2>&1 | head -4
