# Tool commands for the make targets. Everything that names a tool lives here.

SIM_SEED   ?= 1
VL_JOBS    ?= $(shell nproc)

# Simulator: compile and run in one step. $(1) file list, $(2) top, $(3) plusargs
sim_run = poppy sim -F $(1) --top $(2) --seed $(SIM_SEED) $(3)

# Verilator build and run. $(1) file list, $(2) top, $(3) build dir, $(4) extra options
vl_build = verilator --binary --timing --assert -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -F $(1) --top-module $(2) -Mdir $(3) $(4)
# $(1) build dir, $(2) top, $(3) plusargs
vl_run = $(1)/V$(2) +verilator+quiet +verilator+seed+$(SIM_SEED) +verilator+rand+reset+2 $(3)

# Lint
vl_lint = verilator --lint-only -Wall -F $(1) --top-module $(2) $(3)
slang_lint = slang -F $(1) --top $(2) $(3)

# Structural check of the whole design: no latch, loop, undriven or multiply driven net
elab_cmd = tools/elab.sh $(1) $(2) tools/elab_waivers.txt

# Regression runner
regress_cmd = tools/regress.sh $(1) $(2)

# Synthesis at the slow corner. $(1) output folder, $(2) top module. The whole design also gets its
# per-unit table.
synth_cmd = mkdir -p $(1) && \
  { gatesyn tools/synth.tcl $(CURDIR) $(1) $(shell nproc) $(2) 2>&1; echo $$? >$(1)/synth.status; } | \
  tee $(1)/synth.log && [ "$$(cat $(1)/synth.status)" = 0 ] && \
  { [ $(2) != car_top ] || { tools/synth_table.py $(1)/synth.log $(1)/$(2).v >$(1)/units.txt && cat $(1)/units.txt; }; }

# Proofs. $(1) job file in formal/, $(2) tasks; work folders go under $(BUILD)/formal
formal_cmd = mkdir -p $(BUILD)/formal && cd formal && \
  sby -f --prefix $(CURDIR)/$(BUILD)/formal/$(basename $(1)) $(1) $(2)

# Every tool that the per-landing targets need must be on the path
tools_check_cmd = for tool in poppy gatesyn verilator slang sby; do \
  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Line and branch coverage of every regression test under Verilator
coverage_cmd = tools/coverage.sh $(1) $(2)
