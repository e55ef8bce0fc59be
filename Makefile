# Caorle-RAST build and test targets.

include tools/tools.mk

BUILD   ?= build
RTL_F   := rtl/car.f
TOP     := car_top
BIN_RTL_F := rtl/car_bin.f
BIN_TOP   := car_bin_top
TEX_RTL_F := rtl/car_tex.f
TEX_TOP   := car_tex_top
TB_F    := dv/tb/files.f
TB_TOP  := car_tb
UNIT    ?= coarse
TEST    ?= smoke
PLUSARGS ?=

.PHONY: all lint test elab unit vunit top vtop bin vbin tex vtex sys vsys texsys vtexsys clean synth tools-check coverage formal mutants model long

all: lint test elab

# Lint of the simulation build (assertions in) and the synthesis build
LINT_WAIVERS := rtl/car_lint.vlt

lint:
	$(call vl_lint,$(RTL_F),$(TOP),$(LINT_WAIVERS))
	$(call vl_lint,$(RTL_F),$(TOP),-DSYNTHESIS $(LINT_WAIVERS) rtl/car_lint_synth.vlt)
	$(call slang_lint,$(RTL_F),$(TOP),)
	$(call slang_lint,$(RTL_F),$(TOP),-DSYNTHESIS)
	$(call vl_lint,$(BIN_RTL_F),$(BIN_TOP),$(LINT_WAIVERS))
	$(call vl_lint,$(BIN_RTL_F),$(BIN_TOP),-DSYNTHESIS $(LINT_WAIVERS) rtl/car_lint_synth.vlt)
	$(call slang_lint,$(BIN_RTL_F),$(BIN_TOP),)
	$(call slang_lint,$(BIN_RTL_F),$(BIN_TOP),-DSYNTHESIS)
	$(call vl_lint,$(TEX_RTL_F),$(TEX_TOP),$(LINT_WAIVERS))
	$(call vl_lint,$(TEX_RTL_F),$(TEX_TOP),-DSYNTHESIS $(LINT_WAIVERS) rtl/car_lint_synth.vlt)
	$(call slang_lint,$(TEX_RTL_F),$(TEX_TOP),)
	$(call slang_lint,$(TEX_RTL_F),$(TEX_TOP),-DSYNTHESIS)

elab:
	$(call elab_cmd,$(TOP),$(RTL_F))
	$(call elab_cmd,$(BIN_TOP),$(BIN_RTL_F))
	$(call elab_cmd,$(TEX_TOP),$(TEX_RTL_F))

# The test and coverage runners share the jobserver of a parallel make
test:
	+$(call regress_cmd,dv/regress.list,$(BUILD)/regress)

coverage:
	+$(call coverage_cmd,dv/regress.list,$(BUILD)/coverage)

# Tests too long for CI, run before a release and after a change to the RTL they cover: under the
# simulator, then under Verilator at full size with no time limit
long:
	+$(call regress_cmd,dv/long.list,$(BUILD)/long); sim=$$?; \
	$(call coverage_long_cmd,dv/long.list,$(BUILD)/long_verilator) && [ $$sim -eq 0 ]

# Deliberate test bugs, each applied to a copy under build/mutants/
mutants:
	dv/mutants/run.sh $(MUTANTS); run=$$?; dv/mutants/equiv/prove.sh $(MUTANTS) && [ $$run -eq 0 ]

# One target a job file, so that a parallel make runs them side by side
FORMAL_JOBS := car_fifo car_order car_bin_axi_rd car_bin_axi_wr car_bin_ring car_tex_tag car_tex_data

.PHONY: $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	$(call formal_cmd,$*.sby,)

# Model checks of the binner's protocols and the texture cache, not run in CI. Every model in
# model/ runs in a folder of its own under $(BUILD)/model and must end without an error within
# five minutes.
MODELS := $(basename $(notdir $(wildcard model/*.m)))

model: $(addprefix model-,$(MODELS))
	@[ -n "$(MODELS)" ] || { echo "model: no model in model/"; exit 1; }

model-%:
	$(call model_cmd,model/$*.m,$(BUILD)/model/$*)

# One unit testbench under the simulator or Verilator
unit:
	$(call sim_run,dv/unit/$(UNIT)/files.f,car_$(UNIT)_tb,$(PLUSARGS))

vunit:
	mkdir -p $(BUILD)/vl_$(UNIT)
	$(call vl_build,dv/unit/$(UNIT)/files.f,car_$(UNIT)_tb,$(BUILD)/vl_$(UNIT))
	$(call vl_run,$(BUILD)/vl_$(UNIT),car_$(UNIT)_tb,$(PLUSARGS))

# One top-level test
top:
	$(call sim_run,$(TB_F),$(TB_TOP),+TEST=$(TEST) $(PLUSARGS))

vtop:
	mkdir -p $(BUILD)/vl_top
	$(call vl_build,$(TB_F),$(TB_TOP),$(BUILD)/vl_top)
	$(call vl_run,$(BUILD)/vl_top,$(TB_TOP),+TEST=$(TEST) $(PLUSARGS))

# One binner top-level test
BIN_TB_F := dv/bin/files.f

bin:
	$(call sim_run,$(BIN_TB_F),car_bin_tb,+TEST=$(TEST) $(PLUSARGS))

vbin:
	mkdir -p $(BUILD)/vl_bin
	$(call vl_build,$(BIN_TB_F),car_bin_tb,$(BUILD)/vl_bin)
	$(call vl_run,$(BUILD)/vl_bin,car_bin_tb,+TEST=$(TEST) $(PLUSARGS))

# One texture unit test
TEX_TB_F := dv/tex/files.f

tex:
	$(call sim_run,$(TEX_TB_F),car_tex_tb,+TEST=$(TEST) $(PLUSARGS))

vtex:
	mkdir -p $(BUILD)/vl_tex
	$(call vl_build,$(TEX_TB_F),car_tex_tb,$(BUILD)/vl_tex)
	$(call vl_run,$(BUILD)/vl_tex,car_tex_tb,+TEST=$(TEST) $(PLUSARGS))

# One system test: the binner into the tiled rasterizer, against a second rasterizer in immediate mode
SYS_F   := dv/sys/files.f
SYS_TOP := car_sys_tb

sys:
	$(call sim_run,$(SYS_F),$(SYS_TOP),+TEST=$(TEST) $(PLUSARGS))

vsys:
	mkdir -p $(BUILD)/vl_sys
	$(call vl_build,$(SYS_F),$(SYS_TOP),$(BUILD)/vl_sys)
	$(call vl_run,$(BUILD)/vl_sys,$(SYS_TOP),+TEST=$(TEST) $(PLUSARGS))

# One texture system test: the rasterizer's uv beats as requests to the texture unit
TEXSYS_F   := dv/texsys/files.f
TEXSYS_TOP := car_texsys_tb

texsys:
	$(call sim_run,$(TEXSYS_F),$(TEXSYS_TOP),+TEST=$(TEST) $(PLUSARGS))

vtexsys:
	mkdir -p $(BUILD)/vl_texsys
	$(call vl_build,$(TEXSYS_F),$(TEXSYS_TOP),$(BUILD)/vl_texsys)
	$(call vl_run,$(BUILD)/vl_texsys,$(TEXSYS_TOP),+TEST=$(TEST) $(PLUSARGS))

clean:
	rm -rf $(BUILD)

tools-check:
	@$(tools_check_cmd)

# Synthesis and timing at the slow corner of every block in turn, or of one top or unit
# (SYNTH_TOP=car_bary). A block or unit fails on a negative setup slack.
SYNTH_TOP ?= car_top
SYNTH_BLOCKS := car_top car_bin_top car_tex_top
SYNTH_LIST := $(if $(filter command line,$(origin SYNTH_TOP)),$(SYNTH_TOP),$(SYNTH_BLOCKS))

synth: $(addprefix synth-,$(SYNTH_LIST))

synth-%:
	$(call synth_cmd,$(BUILD)/synth_$*,$*)

# The same with the RAMs above 4,096 bits on the register-file macros, timed with them
.PHONY: synth-macros

synth-macros:
	$(call synth_macros_top_cmd,$(BUILD)/synth_macros_$(SYNTH_TOP),$(SYNTH_TOP))

# Whole-design netlist with the register-file macros, and one top-level test on it from X
NETLIST_DIR := $(BUILD)/netlist

.PHONY: netlist-sim netlist-sim-bin netlist-sim-tex

$(NETLIST_DIR)/car_top.v: $(wildcard rtl/*.sv rtl/*.svh) rtl/car.f tools/synth.tcl
	$(call synth_macros_cmd,$(NETLIST_DIR),car_top)

netlist-sim: $(NETLIST_DIR)/car_top.v
	$(call netlist_sim_cmd,$<,dv/tb/netlist.f,$(TB_TOP),$(TEST),$(NETLIST_DIR)/sim_$(TEST).log)

# The binner's netlist with its register-file macros, from X: one binner test (TEST, smoke by
# default) and one system test (SYS_TEST) with the rasterizers from the RTL
BIN_NETLIST_DIR := $(BUILD)/netlist_bin
SYS_TEST ?= sys_smoke

$(BIN_NETLIST_DIR)/car_bin_top.v: $(wildcard rtl/*.sv rtl/*.svh) rtl/car_bin.f tools/synth.tcl
	$(call synth_macros_cmd,$(BIN_NETLIST_DIR),car_bin_top)

netlist-sim-bin: $(BIN_NETLIST_DIR)/car_bin_top.v
	$(call netlist_sim_cmd,$<,dv/bin/netlist.f,car_bin_tb,$(TEST),$(BIN_NETLIST_DIR)/sim_$(TEST).log)
	$(call netlist_sim_cmd,$<,dv/sys/netlist.f,$(SYS_TOP),$(SYS_TEST),$(BIN_NETLIST_DIR)/sim_$(SYS_TEST).log)

# The texture unit's netlist with its register-file macros, and one texture test (TEST) on it from X
TEX_NETLIST_DIR := $(BUILD)/netlist_tex

$(TEX_NETLIST_DIR)/car_tex_top.v: $(wildcard rtl/*.sv rtl/*.svh) rtl/car_tex.f tools/synth.tcl
	$(call synth_macros_cmd,$(TEX_NETLIST_DIR),car_tex_top)

netlist-sim-tex: $(TEX_NETLIST_DIR)/car_tex_top.v
	$(call netlist_sim_cmd,$<,dv/tex/netlist.f,car_tex_tb,$(TEST),$(TEX_NETLIST_DIR)/sim_$(TEST).log)

# Layout, equivalence and KLayout DRC of one unit (UNIT=car_regs or UNIT=regs), or of every unit
# of every block, a few at a time, with the netlist tests and the block timing of each block. Not
# run in CI.
PNR_UNITS ?= car_regs car_coarse car_fine car_setup car_order_group car_bary car_lod \
  car_bin_regs car_bin_front car_bin_walk car_bin_list car_bin_wr_group car_bin_replay car_bin_axi_rd \
  car_tex_regs_group car_tex_in car_tex_lod car_tex_probe car_tex_addr car_tex_tag car_tex_fill \
  car_tex_data car_tex_filter
PNR_LIST  := $(if $(filter command line,$(origin UNIT)),car_$(UNIT:car_%=%),$(PNR_UNITS))
PNR_WHOLE := $(if $(filter command line,$(origin UNIT)),,yes)

# Layouts at a time. Each takes PNR_CORES cores and up to about 6 GB; the longest start first.
PNR_JOBS ?= 3
PNR_LONGEST := car_bary car_bin_list car_setup car_lod car_fine car_coarse
PNR_ORDER := $(filter $(PNR_LIST),$(PNR_LONGEST)) $(filter-out $(PNR_LONGEST),$(PNR_LIST))

# The netlist tests of every block, and the timing of every block on its routed units
# (instance:unit pairs, for make block-timing too)
PNR_NETLIST_TESTS := netlist-sim netlist-sim-bin netlist-sim-tex
BLOCK_UNITS_car_top = u_regs:car_regs u_setup:car_setup u_coarse:car_coarse u_fine:car_fine \
  u_order_group:car_order_group u_bary:car_bary u_lod:car_lod
BLOCK_UNITS_car_bin_top = u_regs:car_bin_regs u_front:car_bin_front u_walk:car_bin_walk \
  u_list:car_bin_list u_wr_group:car_bin_wr_group u_replay:car_bin_replay u_axi_rd:car_bin_axi_rd
BLOCK_UNITS_car_tex_top = u_regs:car_tex_regs_group u_in:car_tex_in u_lod:car_tex_lod \
  u_probe:car_tex_probe u_addr:car_tex_addr u_tag:car_tex_tag u_fill:car_tex_fill u_data:car_tex_data \
  u_filter:car_tex_filter
block_units = $(foreach pair,$(BLOCK_UNITS_$(1)),$(word 2,$(subst :, ,$(pair))))
PNR_BLOCKS := $(foreach block,car_top car_bin_top car_tex_top,$(if $(BLOCK_UNITS_$(block)),$(if \
  $(filter-out $(PNR_LIST),$(call block_units,$(block))),,$(block))))
PNR_CHECKS := $(if $(PNR_WHOLE),$(PNR_NETLIST_TESTS) $(addprefix pnr-block-,$(PNR_BLOCKS)))

# DRC_MODE=full runs the platform's deck unchanged in one hierarchical run instead of its two parts.
# DRC_JOBS jobs of the DRC run at a time, each on one core.
DRC_MODE ?= parts
DRC_JOBS ?= 3
drc_cmd = DRC_JOBS=$(DRC_JOBS) syn/drc.sh $(1) $(BUILD)/pnr/$(1) $(BUILD)/drc$(if $(filter full,$(DRC_MODE)),_full)/$(1) $(DRC_MODE)

.PHONY: pnr pnr-units equiv drc layout-table

# The table and the block timings are printed even when a unit fails, and then make pnr fails
pnr:
	+$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units; rc=$$?; \
	python3 syn/layout_table.py $(BUILD) $(PNR_LIST) || rc=1; \
	for block in $(if $(PNR_WHOLE),$(PNR_BLOCKS)); do \
	  echo "$$block: $$(cat $(BUILD)/block/$$block/result.txt 2>/dev/null || echo 'block timing not run')"; \
	done; \
	exit $$rc

pnr-units: $(addprefix pnr-,$(PNR_ORDER)) $(PNR_CHECKS)

.NOTINTERMEDIATE: layout-%

# DRC runs even when the equivalence check fails. A unit fails on either, and on a negative slack,
# an unrouted net or a router violation in its table row.
pnr-%: layout-%
	$(call eq_cmd,$(BUILD)/eq/$*,$*,$(BUILD)/pnr/$*); eq=$$?; \
	$(call drc_cmd,$*); drc=$$?; \
	python3 syn/layout_table.py $(BUILD) $*; row=$$?; \
	[ $$eq -eq 0 ] && [ $$drc -eq 0 ] && [ $$row -eq 0 ]

layout-%:
	$(call pnr_cmd,$(BUILD)/pnr/$*,$*)

equiv: $(addprefix equiv-,$(PNR_LIST))

equiv-%:
	$(call eq_cmd,$(BUILD)/eq/$*,$*,$(BUILD)/pnr/$*)

drc: $(addprefix drc-,$(PNR_LIST))

drc-%:
	$(call drc_cmd,$*)

layout-table:
	python3 syn/layout_table.py $(BUILD) $(PNR_LIST)

# Logic depth at each port of a unit, from the synthesis of its layout (syn/port_depth.tcl)
port-depth-%:
	$(call port_depth_cmd,$*,$(call pnr_results,$(BUILD)/pnr/$*,$*)/1_2_yosys.v,$(BUILD)/pnr/$*/port_depth.txt)
	cat $(BUILD)/pnr/$*/port_depth.txt

# Timing of a whole block (BLOCK=car_top, car_bin_top or car_tex_top) on the routed units of make
# pnr, across the cuts between them. Not run in CI.
BLOCK ?= car_top

.PHONY: block-timing

# $(1) block. The result line records the outcome for the summary of make pnr.
define block_timing_run
	rm -rf $(BUILD)/block/$(1) && mkdir -p $(BUILD)/block/$(1)
	$(call block_top_cmd,$(BUILD)/block/$(1),$(1),$(foreach pair,$(BLOCK_UNITS_$(1)),$(word 2,$(subst :, ,$(pair)))))
	( export BLOCK_TOP=$(1) DESIGN_NAME=$(1) BLOCK_NETLIST=$(BUILD)/block/$(1)/top.v \
	    BLOCK_UNITS="$(BLOCK_UNITS_$(1))" BLOCK_SDC=syn/car_layout.sdc PNR_DIR=$(BUILD)/pnr \
	    REPORT=$(BUILD)/block/$(1)/timing.txt; \
	  $(call block_timing_cmd,$(BUILD)/block/$(1)/timing.log) ); rc=$$?; \
	  cat $(BUILD)/block/$(1)/timing.txt; \
	  if [ $$rc -eq 0 ]; then echo "block timing passed" > $(BUILD)/block/$(1)/result.txt; \
	  else echo "block timing failed, see $(BUILD)/block/$(1)/timing.txt" > $(BUILD)/block/$(1)/result.txt; fi; \
	  exit $$rc
endef

block-timing:
	$(call block_timing_run,$(BLOCK))

# Inside make pnr a block is timed once the layouts of its units are done
$(foreach block,$(PNR_BLOCKS),$(eval pnr-block-$(block): $(foreach pair,$(BLOCK_UNITS_$(block)),layout-$(word 2,$(subst :, ,$(pair))))))

pnr-block-%:
	$(call block_timing_run,$*)
