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
  { [ $(2) != car_top ] && [ $(2) != car_bin_top ] && [ $(2) != car_tex_top ] || \
    { tools/synth_table.py $(1)/synth.log $(1)/$(2).v $(2) >$(1)/units.txt && cat $(1)/units.txt; }; } && \
  $(call synth_setup_check,$(1)/synth.log,$(2))

# The first wns line of the log is the setup figure (report_wns -max). Hold is left to layout,
# because synthesis sees ideal clocks. $(1) log, $(2) top
synth_setup_check = wns=$$(sed -n 's/^[[:space:]]*wns \(-\{0,1\}[0-9.]\{1,\}\)[[:space:]]*$$/\1/p' $(1) | head -n 1); \
  if [ -z "$$wns" ]; then echo "synthesis of $(2): no setup wns line in $(1)"; exit 1; fi; \
  if awk -v wns="$$wns" 'BEGIN { exit !(wns < 0) }'; then \
    echo "synthesis of $(2): negative setup slack, wns $$wns ps"; exit 1; fi; \
  echo "synthesis of $(2): setup wns $$wns ps"

# Synthesis with the register-file macros kept as cells, timed with them. $(1) output folder,
# $(2) top module. A top also gets its per-unit table, with the macros counted per unit.
synth_macros_top_cmd = mkdir -p $(1) && \
  { SYNTH_RAMS=macros gatesyn tools/synth.tcl $(CURDIR) $(1) $(shell nproc) $(2) 2>&1; echo $$? >$(1)/synth.status; } | \
  tee $(1)/synth.log && [ "$$(cat $(1)/synth.status)" = 0 ] && \
  { [ $(2) != car_top ] && [ $(2) != car_bin_top ] && [ $(2) != car_tex_top ] || \
    { tools/synth_table.py $(1)/synth.log $(1)/$(2).v $(2) >$(1)/units.txt && cat $(1)/units.txt; }; }

# Proofs. $(1) job file in formal/, $(2) tasks; work folders go under $(BUILD)/formal
formal_cmd = mkdir -p $(BUILD)/formal && cd formal && \
  sby -f --prefix $(CURDIR)/$(BUILD)/formal/$(basename $(1)) $(1) $(2)

# Every tool that the per-landing targets need must be on the path
tools_check_cmd = for tool in poppy gatesyn verilator slang sby; do \
  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Line and branch coverage of every regression test under Verilator
coverage_cmd = tools/coverage.sh $(1) $(2)

# The long tests under Verilator with coverage on, at full size and with no time limit. Their
# coverage is not judged, since they are a handful of tests.
coverage_long_cmd = COVERAGE_SCALE=100 COVERAGE_TIMEOUT=0 COVERAGE_REPORT=off tools/coverage.sh $(1) $(2)

# LAYOUT
# The stock flow's make on the router. $(1) work folder, $(2) module
PNR_CORES ?= 3
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(1) UNIT=$(2) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(shell command -v laypnr) \
  $(pnr_unit_vars_$(2))

# Flow variables of one unit that hold laypnr's own options. The tree builder of car_bin_list
# otherwise leaves the RAM macros' clock pins about 290 ps ahead of the registers, which costs the
# tail read inputs their setup time in hold buffers; -max_skew keeps the tree balanced.
pnr_unit_vars_car_bin_list = CTS_ARGS='-max_skew 60'

pnr_results = $(CURDIR)/$(1)/results/asap7/$(2)/base

# Synthesis under the flow's own variables (stages kept for the equivalence check), then every
# layout stage from that netlist. make -o keeps the flow from running its own synthesis.
pnr_cmd = rm -rf $(1) && mkdir -p $(call pnr_results,$(1),$(2)) $(1)/logs && \
  /usr/bin/time -f '%e s, %M KB' -o $(1)/logs/synth_time.txt $(call pnr_flow,$(1),$(2)) run-yosys YOSYS_EXE=gatesyn RUN_YOSYS_ARGS=--orfs \
    SYNTH_GATESYN_STAGES=$(CURDIR)/$(1)/stages > $(1)/logs/synth.log 2>&1 || \
    { tail -20 $(1)/logs/synth.log; exit 1; } ; \
  cp syn/car_layout.sdc $(call pnr_results,$(1),$(2))/1_2_yosys.sdc && \
  /usr/bin/time -f '%e s, %M KB' -o $(1)/logs/time.txt \
  $(call pnr_flow,$(1),$(2)) -o $(call pnr_results,$(1),$(2))/1_2_yosys.v \
    -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc finish > $(1)/logs/flow.log 2>&1 || \
    { tail -30 $(1)/logs/flow.log; exit 1; }

# Equivalence of a routed unit with its RTL. $(1) work folder, $(2) module, $(3) layout work folder
eq_cmd = tools/eqcheck.sh $(2) $(3) $(1)

# Logic depth at every port of a unit's netlist after synthesis, in the router's timer, for the
# cut arrivals of syn/car_layout.sdc. $(1) module, $(2) netlist, $(3) report
port_depth_cmd = UNIT=$(1) NETLIST=$(2) REPORT=$(3) laypnr -no_init -exit syn/port_depth.tcl \
  > $(3).log 2>&1 || { tail -5 $(3).log; exit 1; }

# BLOCK TIMING
# The top of a block with its layout units as boxes, by the synthesis script in the macro mode. The
# boxes keep their parameters in the netlist, which the timer does not take, and every one is the
# unit's default, as laid out, so they are dropped. $(1) output folder, $(2) top, $(3) units
block_top_cmd = SYNTH_RAMS=macros SYNTH_BOXES="$(3)" gatesyn tools/synth.tcl $(CURDIR) $(1) $(SYNTH_THREADS) $(2) \
  > $(1)/top.log 2>&1 || { tail -20 $(1)/top.log; exit 1; } ; \
  perl -pe 's/^(\s+\w+) \#\(.*\) (\w+) \($$/$$1 $$2 (/' $(1)/$(2).v > $(1)/top.v

# Timing of the block on its routed units, with the variables of syn/block_timing.tcl set. $(1) log
block_timing_cmd = laypnr -no_init -exit syn/block_timing.tcl > $(1) 2>&1; rc=$$?; \
  grep -E '^(Error|\[ERROR)' $(1) | head -5; exit $$rc

# NETLIST SIMULATION
# Synthesis with the register-file macros kept as cells. $(1) output folder, $(2) top module
SYNTH_THREADS ?= $(shell nproc)
synth_macros_cmd = mkdir -p $(1) && SYNTH_RAMS=macros gatesyn tools/synth.tcl $(CURDIR) $(1) $(SYNTH_THREADS) $(2) \
  > $(1)/synth.log 2>&1 || { tail -20 $(1)/synth.log; exit 1; }

# One test on a netlist with the kit's cell models and our macro models, started from X and without
# timing. $(1) netlist, $(2) testbench file list, $(3) testbench top, $(4) test, $(5) log
ASAP7_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
netlist_sim_cmd = poppy sim -F $(2) $(addprefix -v ,$(ASAP7_CELLS)) $(1) --top $(3) \
  --seed $(SIM_SEED) -nospecify +TEST=$(4) > $(5) 2>&1; rc=$$?; \
  grep -v '^[[:space:]]*$$' $(5) | tail -n 3; \
  [ $$rc -eq 0 ] && [ "$$(grep -v '^[[:space:]]*$$' $(5) | tail -n 1)" = "TEST PASSED" ]

# MODEL CHECKING
# One Murphi model: generate its verifier, compile it and run it under the wall-clock budget.
# $(1) model file, $(2) build folder. Passes only when the verifier exits with zero and reports
# no error.
MODEL_THREADS ?= 2
MODEL_WALL_S  ?= 300
model_cmd = rm -rf $(2) && mkdir -p $(2) && \
  rumur --threads $(MODEL_THREADS) --output $(2)/verifier.c $(1) >$(2)/rumur.log 2>&1 && \
  cc -std=c11 -O2 -mcx16 -o $(2)/verifier $(2)/verifier.c -lpthread >$(2)/cc.log 2>&1 && \
  { /usr/bin/time -f '%e s, %M KB' -o $(2)/time.txt timeout $(MODEL_WALL_S) $(2)/verifier >$(2)/check.log 2>&1; \
    echo $$? >$(2)/status; } ; \
  rc=$$(cat $(2)/status 2>/dev/null || echo none); \
  grep -E 'states, |error|Error' $(2)/check.log | tail -n 4; \
  if [ "$$rc" = 0 ] && grep -q '^[[:space:]]*No error found' $(2)/check.log; then \
    echo "model $(1): passed in $$(cat $(2)/time.txt)"; \
  else \
    echo "model $(1): FAILED (exit $$rc, 124 is the $(MODEL_WALL_S) s limit; logs in $(2))"; exit 1; \
  fi
