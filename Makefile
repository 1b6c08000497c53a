# Tineo-TBR build and check targets

SHELL      := /bin/bash
ROOT       := $(abspath .)
BUILD      ?= $(ROOT)/build
JOBS       ?= $(shell nproc)
RTL_F      := rtl/tn.f
ASAP7_F    := syn/asap7.f
INC        := -Irtl/include
TOP        := tn_top
PYTHON     ?= python3

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
RUMUR      ?= rumur
IVERILOG   ?= iverilog

.PHONY: all ci lint elab test test-unit $(addprefix test-unit-,$(UNITS)) test-top test-model coverage formal model synth synth-report pnr pnr-flow pnr-summary gate gate-reset gate-scene mutants clean FORCE

all: lint elab test

# A target that runs many jobs (scenes, proofs, mutants) joins the job pool of
# the make that called it, or opens one of JOBS when there is none.
POOL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# What CI runs on every landing, in one pool of JOBS. The mutants and the top
# level come first because each ends in a long chain of builds and scenes.
# With -k every target runs to its end and reports, and make ci still fails
# if any of them failed.
ci:
	+@$(MAKE) --no-print-directory -k -j $(JOBS) mutants test formal lint elab coverage

# Lint: Verilator -Wall and slang on the behavioral and the ASAP7 build, and
# Icarus in Verilog-2005 mode, which refuses SystemVerilog in the RTL
lint:
	$(VERILATOR) --lint-only -Wall $(INC) rtl/tn_lint.vlt -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall $(INC) rtl/tn_lint.vlt -DTN_ASAP7 -f $(RTL_F) -f $(ASAP7_F) --top-module $(TOP)
	$(SLANG) -q $(INC) -f $(RTL_F) --top $(TOP)
	$(SLANG) -q $(INC) -DTN_ASAP7 -f $(RTL_F) -f $(ASAP7_F) --top $(TOP)
	$(IVERILOG) -g2005 $(INC) -o /dev/null -s $(TOP) $$(grep -v '^//' $(RTL_F))
	@echo "lint: clean"

# Elaboration: no latch, no combinational loop, no undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: clean"

# Scenes that also run on further seeds (memory contents, latencies, reset values)
SEEDED_SCENES := many_small mesh_256x128 stencil_ops msaa_4x_depth discard_late \
  late_then_early_backpressure backpressure_mesh overflow_mid_draw reset_in_flight stray_return \
  frame_formats target_size_change random_frames_1x discard_early_runs_late overflow_tile_edges \
  write_hold_resumed write_hold_4x read_hold_resumed read_hold_4x zstore_slow_writes \
  zstore_aw_after_w zstore_depth_write_error

# Further runs of single scenes, as scene.seed, for scenes whose own check
# depends on timing that other seeds move
SCENE_SEEDS := reset_second_frame.4 reset_second_frame.5 overflow_tile_change.4

# Binning-rate scenes also run on the seed that was slowest for each
RATE_RUNS := bin_rate_mesh.6 bin_rate_scattered.4

# Every run past seed 1, as scene.seed
MORE_SEEDS = $(foreach scene,$(SEEDED_SCENES),$(scene).2 $(scene).3) $(SCENE_SEEDS) $(RATE_RUNS)

# Scenes that take longest, started first so that none of them ends the run
LONG_SCENES := bin_rate_mesh bin_rate_scattered overflow_full_screen_mix overflow_large_triangle \
  sparse_large_target mesh_640x480 list_queue_full_line overflow_misses_pending \
  overflow_pair_fills random_frames discard_early_runs_late random_frames_1x frame_formats \
  reset_skipped_tiles

# Tests: unit testbenches of the hardest units, the reference model's own
# tests, then the top level. They run on coverage builds, so make coverage
# only merges and reports. COVERAGE=0 builds without it.
COVERAGE ?= 1
TOP_COV  := $(if $(filter 1,$(COVERAGE)),--coverage)
TOP_DIR  := $(BUILD)/top
UNITS    := setup order tile rast

# The scene list is read once, when a target first needs it
SCENES = $(eval SCENES := $$(shell PYTHONPATH=$(ROOT)/dv/model $(PYTHON) -m tnref.gen --list | cut -d ' ' -f 1))$(SCENES)
SCENE_ORDER = $(filter $(SCENES),$(LONG_SCENES)) $(filter-out $(LONG_SCENES),$(SCENES))
TOP_RUNS = $(foreach scene,$(SCENE_ORDER),$(TOP_DIR)/results/$(scene).1 \
  $(addprefix $(TOP_DIR)/results/,$(filter $(scene).%,$(MORE_SEEDS))))

test: test-top test-unit test-model

test-unit: $(addprefix test-unit-,$(UNITS))

$(addprefix test-unit-,$(UNITS)): test-unit-%:
	MAKEFLAGS= make -C dv/unit/$* BUILD=$(BUILD)/unit_$* COVERAGE=$(COVERAGE) run

test-model:
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/model/tests/test_arith.py
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/model/tests/test_render.py
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/model/tests/test_check.py
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/model/tests/test_scenes.py
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) -m tnref.accuracy

# One target per scene and seed, so that the scenes share the job pool. A run
# always leaves its result file, and the summary below fails on any that is
# missing or does not end in "0 failed".
test-top:
	@[ -n "$(SCENES)" ] || { echo "test: cannot list the scenes"; exit 1; }
	+@$(MAKE) --no-print-directory $(POOL) $(TOP_RUNS)
	@failed=0; \
	for run in $(TOP_RUNS); do \
	  grep -E '^(PASS|KNOWN|FAIL) ' $$run 2>/dev/null || { echo "FAIL  $$(basename $$run): no result"; failed=1; }; \
	  tail -n 1 $$run 2>/dev/null | grep -q ', 0 failed$$' || failed=1; \
	done; \
	grep -h '^figure ' $(TOP_RUNS); \
	echo "$$(cat $(TOP_RUNS) | grep -c '^PASS ') passed, $$(cat $(TOP_RUNS) | grep -c '^KNOWN ') known failures"; \
	[ $$failed -eq 0 ] || { echo "test: some scenes failed"; exit 1; }

# Verilator leaves out its own -j when it finds a job pool in MAKEFLAGS, and
# the pool is not passed to this recipe, so the model would compile on one
# core. It is cleared to give the build its JOBS cores, since every scene
# waits for it.
$(TOP_DIR)/obj/tb_sim: FORCE
	MAKEFLAGS= $(PYTHON) dv/run_tests.py $(TOP_DIR) --jobs $(JOBS) --build-only $(TOP_COV)

$(TOP_DIR)/results/%: $(TOP_DIR)/obj/tb_sim
	@mkdir -p $(@D)
	-@$(PYTHON) dv/run_tests.py $(TOP_DIR) --jobs 1 --no-build --scenes $(basename $*) \
	  --seed $(subst .,,$(suffix $*)) $(TOP_COV) >$@ 2>&1

# Coverage of the RTL from every test run above: line and branch points per
# unit and for the block, and the test plan's cover points with their hits.
# Exclusions sit in dv/coverage.vlt, each with its reason.
COVERAGE_DIR   := $(BUILD)/coverage
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

coverage: test
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@scenes=$$(PYTHONPATH=$(ROOT)/dv/model $(PYTHON) -m tnref.gen --list | cut -d ' ' -f 1); \
	[ -n "$$scenes" ] || { echo "coverage: cannot list the scenes"; exit 1; }; \
	missing=0; \
	for scene in $$scenes; do \
	  [ -s $(BUILD)/top/runs/$$scene/coverage_seed1.dat ] || { echo "coverage: no data from $$scene"; missing=1; }; \
	done; \
	for run in $(MORE_SEEDS); do \
	  scene=$${run%.*}; seed=$${run##*.}; \
	  [ -s $(BUILD)/top/runs/$$scene.seed$$seed/coverage_seed$$seed.dat ] || { echo "coverage: no data from $$scene seed $$seed"; missing=1; }; \
	done; \
	for unit in setup order tile rast; do \
	  ls $(BUILD)/unit_$$unit/coverage_*.dat >/dev/null 2>&1 || { echo "coverage: no data from unit $$unit"; missing=1; }; \
	done; \
	[ $$missing -eq 0 ] || exit 1
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  $(BUILD)/unit_*/coverage_*.dat $(BUILD)/top/runs/*/coverage_seed*.dat
	$(PYTHON) dv/coverage_report.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR) \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) | tee $(COVERAGE_DIR)/report.txt; \
	  status=$${PIPESTATUS[0]}; \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 $(COVERAGE_DIR)/rtl.dat; \
	  exit $$status

# SymbiYosys proofs, one run per task of every dv/formal/*.sby, side by side.
# Every run prints PASS, FAIL, UNKNOWN (undecided), ERROR or TIMEOUT, and
# anything but PASS fails the target. FORMAL_LIMIT_<file>.<task> overrides
# the time limit of one run (seconds).
SBY          ?= sby
FORMAL_JOBS  ?= $(JOBS)
FORMAL_LIMIT ?= 1800
FORMAL_DIR   := $(abspath $(BUILD))/formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@runs=$$(cd dv/formal && for file in *.sby; do \
	  name=$${file%.sby}; \
	  tasks=$$($(SBY) --dumptasks $$file) || exit 1; \
	  if [ -z "$$tasks" ]; then echo $$name; else for task in $$tasks; do echo $$name.$$task; done; fi; \
	done) || { echo "formal: cannot list the tasks"; exit 1; }; \
	[ -n "$$runs" ] || { echo "formal: no proofs found"; exit 1; }; \
	rm -f $(FORMAL_DIR)/*.result; \
	$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(FORMAL_JOBS)) \
	  $$(for run in $$runs; do echo $(FORMAL_DIR)/$$run.result; done); \
	failed=0; \
	for run in $$runs; do \
	  if [ -f $(FORMAL_DIR)/$$run.result ]; then cat $(FORMAL_DIR)/$$run.result; else echo "formal: $$run ERROR no result"; failed=1; fi; \
	  grep -q ' PASS ' $(FORMAL_DIR)/$$run.result 2>/dev/null || failed=1; \
	done; \
	[ $$failed -eq 0 ] || { echo "formal: some proofs did not pass, see $(FORMAL_DIR)"; exit 1; }

$(FORMAL_DIR)/%.result:
	@name=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	limit=$(or $(FORMAL_LIMIT_$*),$(FORMAL_LIMIT)); \
	start=$$(date +%s); \
	cd dv/formal && timeout -k 30 $$limit $(SBY) -f -d $(FORMAL_DIR)/$* $$name.sby $$task \
	  >$(FORMAL_DIR)/$*.log 2>&1; \
	code=$$?; \
	status=$$(head -n 1 $(FORMAL_DIR)/$*/status 2>/dev/null | cut -d ' ' -f 1); \
	if [ $$code -eq 124 ] || [ $$code -eq 137 ]; then result=TIMEOUT; \
	elif [ $$code -eq 0 ] && [ "$$status" = PASS ]; then result=PASS; \
	elif [ "$$status" = FAIL ] || [ "$$status" = UNKNOWN ]; then result=$$status; \
	else result=ERROR; fi; \
	echo "formal: $* $$result $$(( $$(date +%s) - start )) s (limit $$limit s)" | tee $@

# Murphi models of the list and depth protocols (outside CI)
model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in dv/murphi/*.m; do \
	  name=$$(basename $$m .m); \
	  $(RUMUR) --output $(BUILD)/model/$$name.c $$m; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name; \
	done

# Synthesis and pre-placement timing at the slow corner. SYNTH_TOP=tn_rast (or
# any other module) synthesizes that unit alone under the same constraints.
# synth-report reruns only the report on an existing 1_synth.odb. First,
# syn/ports.tcl checks that every net between units with logic at both ends
# has its budget in the SDC (ports.txt lists them).
SYNTH_TOP   ?= tn_top
SYNTH_DIR   := $(BUILD)/synth$(if $(filter tn_top,$(SYNTH_TOP)),,_$(SYNTH_TOP))
SYNTH_UNITS := $(if $(filter tn_top,$(SYNTH_TOP)),u_setup u_bin u_list u_walk u_rast u_order u_tile u_axi)
SYNTH_VARS  := DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(JOBS) \
  DESIGN_NAME=$(SYNTH_TOP) DESIGN_NICKNAME=$(SYNTH_TOP)

synth:
	@mkdir -p $(SYNTH_DIR)
	$(YOSYS) -q -l $(SYNTH_DIR)/ports.log -c syn/ports.tcl > $(SYNTH_DIR)/ports.txt || { cat $(SYNTH_DIR)/ports.txt; exit 1; }
	$(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile $(SYNTH_VARS) synth
	$(MAKE) synth-report

synth-report:
	rm -f $(SYNTH_DIR)/report.txt
	$(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile $(SYNTH_VARS) SYNTH_UNITS="$(SYNTH_UNITS)" \
	  SYNTH_REPORT=$(SYNTH_DIR)/report.txt RUN_SCRIPT=$(ROOT)/syn/report.tcl run
	@for key in cells flops area_um2 macro_area_um2 worst_slack_ps_synth worst_slack_ps; do \
	  grep -Eq "^$$key: -?[0-9]" $(SYNTH_DIR)/report.txt || { echo "synth: $$key missing from report"; exit 1; }; \
	done
	@for unit in $(SYNTH_UNITS); do \
	  grep -Eq "^unit $$unit: cells [0-9]" $(SYNTH_DIR)/report.txt \
	    && grep -Eq "^unit_slack_ps $$unit: -?[0-9]" $(SYNTH_DIR)/report.txt \
	    && grep -Eq "^submodule $$unit\.[^:]+: cells [0-9]" $(SYNTH_DIR)/report.txt \
	    || { echo "synth: $$unit missing from report"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/report.txt
	@! grep -q '^missing:' $(SYNTH_DIR)/report.txt || { echo "synth: report incomplete"; exit 1; }

# Layout through routing and the final reports (outside CI), from the same
# config.mk and SDC as synthesis. Plain make pnr lays out every unit and
# block, PNR_JOBS at a time with PNR_CORES each, every parent after its
# blocks and tn_tile last with every core, then fails unless each one meets
# the requirements (pnr-summary). Detailed routing takes up to 9 GB a layout
# and 17 GB for tn_tile, so the defaults fit a machine of 24 GB. make pnr UNIT=tn_bin lays out one unit.
# tn_setup, tn_list, tn_rast and tn_order are laid out around their
# submodules, which are laid out first as hard blocks, each with its own
# checks and its abstract (LEF and Liberty per corner). A block may also be
# laid out alone, as in make pnr UNIT=tn_order_tags, into the folder where
# its parent's flow finds it (syn/config.mk, Hard blocks). See README, Layout.
PNR_UNITS    := tn_setup tn_bin tn_list tn_walk tn_rast tn_order tn_tile tn_axi
PNR_TREE     := $(patsubst syn/%/config.mk,%,$(wildcard syn/*/config.mk syn/*/*/config.mk))
PNR_BLOCKS_ALL := $(notdir $(foreach path,$(PNR_TREE),$(if $(findstring /,$(path)),$(path))))
PNR_LAST     := tn_tile
PNR_JOBS     ?= 2
PNR_CORES    ?= 4
PNR_PATH     := $(filter $(UNIT) %/$(UNIT),$(PNR_TREE))
PNR_BLOCKS   := $(notdir $(filter $(PNR_PATH)/%,$(PNR_TREE)))
PNR_NICKNAME := $(if $(PNR_PATH),$(subst /,_,$(PNR_PATH)),$(UNIT))
PNR_DIR      := $(BUILD)/pnr_$(firstword $(subst /, ,$(PNR_PATH)) $(UNIT))
PNR_RESULTS  := $(PNR_DIR)/results/asap7/$(PNR_NICKNAME)/base
PNR_VARS     := WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) $(if $(PNR_PATH), \
  DESIGN_CONFIG=$(ROOT)/syn/$(PNR_PATH)/config.mk, \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT))
# The flow's own make runs without -k: with it, the flow stops after the
# floorplan on sub-steps that it makes as side effects of other steps.
PNR_FLOW     := $(MAKE) -S -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_VARS)
PNR_ABSTRACT  = $(BUILD)/pnr_$(firstword $(subst /, ,$(1)))/results/asap7/$(subst /,_,$(1))/base/$(notdir $(1))
pnr_path      = $(filter $(1) %/$(1),$(PNR_TREE))

ifeq ($(UNIT),)
# Every layout runs to its end whatever the others do, and the summary then
# fails on any that missed or did not finish.
pnr:
	-+$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-design-,$(filter-out $(PNR_LAST),$(PNR_BLOCKS_ALL) $(PNR_UNITS)))
	-+$(MAKE) --no-print-directory pnr-design-$(PNR_LAST) PNR_CORES=$(JOBS)
	$(MAKE) --no-print-directory pnr-summary
else
pnr:
	$(if $(filter $(UNIT),$(PNR_UNITS) $(PNR_BLOCKS_ALL)),,$(error UNIT must be one of $(sort $(PNR_UNITS) $(PNR_BLOCKS_ALL))))
	-for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-design-$$block; done
	$(MAKE) --no-print-directory pnr-design-$(UNIT)
	$(PYTHON) scripts/pnr_summary.py $(PNR_DIR) $(if $(findstring /,$(PNR_PATH)),--design $(UNIT))
endif

# One layout. A parent waits for its blocks and is not started while one of
# them has no abstract, because its flow would then lay that block out again.
$(foreach design,$(PNR_UNITS) $(PNR_BLOCKS_ALL),$(eval pnr-design-$(design): \
  $(addprefix pnr-design-,$(notdir $(filter $(call pnr_path,$(design))/%,$(PNR_TREE))))))
pnr-design-%:
	@for block in $(notdir $(filter $(call pnr_path,$*)/%,$(PNR_TREE))); do \
	  test -f $(call PNR_ABSTRACT,$(call pnr_path,$*)/$$block).lef \
	    || { echo "pnr: $* not laid out, block $$block has no abstract"; exit 1; }; \
	done
	+$(MAKE) --no-print-directory pnr-flow UNIT=$*

pnr-flow:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish
	$(PNR_FLOW) RUN_SCRIPT=$(ROOT)/syn/pnr_checks.tcl run
ifneq ($(findstring /,$(PNR_PATH)),)
	[ $(PNR_RESULTS)/$(UNIT).lef -nt $(PNR_RESULTS)/6_final.odb ] || $(PNR_FLOW) generate_abstract
	ln -sf $(UNIT)_WC.lib $(PNR_RESULTS)/$(UNIT)_typ.lib
endif

# Routed figures of every unit and block; a unit or block without reports fails
pnr-summary:
	$(PYTHON) scripts/pnr_summary.py $(addprefix $(BUILD)/pnr_,$(PNR_UNITS))

# Gate-level checks of the tn_top netlist from make synth (outside CI). The
# reset from X runs in Icarus on the ASAP7 Verilog cell models. For the scene
# against the reference model, Yosys replaces every cell by its function from
# the ASAP7 Liberty files and flattens each module that tn_top instantiates
# (a unit, or the submodules of a unit that synthesis dissolved). Both checks
# use the register-file models.
GATE_NETLIST ?= $(SYNTH_DIR)/results/asap7/tn_top/base/1_2_yosys.v
GATE_SCENE   ?= full_screen
GATE_DIR     := $(BUILD)/gate
ASAP7_CELLS  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_LIBS   := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
  SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_MODELS  := $(wildcard $(ROOT)/syn/models/*.v)
# The performance monitor binds to nets inside tn_top that the netlist does
# not keep, and it only reports figures, so the gate-level testbench leaves it out.
GATE_TB      := $(addprefix $(ROOT)/dv/tb/,tb_pkg.sv tb_apb_driver.sv tb_packet_driver.sv \
  tb_shader_model.sv tb_axi_memory.sv tb_watchdog.sv tb_top.sv)

GATE_FLATTEN := $(foreach lib,$(ASAP7_LIBS),read_liberty -ignore_miss_func $(lib);) \
  read_verilog $(GATE_MODELS) $(GATE_NETLIST); hierarchy -check -top tn_top; proc; \
  setattr -mod -unset keep_hierarchy *; \
  setattr -mod -set keep_hierarchy 1 tn_top/c:u_* %M; flatten; hierarchy -top tn_top; opt_clean -purge; \
  rename tn_top tn_top_netlist; write_verilog -noattr $(GATE_DIR)/tn_top_netlist.v

gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	$(MAKE) --no-print-directory gate-scene || status=1; \
	exit $$status

gate-reset:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/reset.vvp -s tb_gate_reset $(wildcard $(ASAP7_CELLS)/*RVT*.v) \
	  $(ASAP7_CELLS)/empty.v $(GATE_MODELS) $(GATE_NETLIST) dv/gate/tb_gate_reset.v \
	  > $(GATE_DIR)/reset_build.log 2>&1 || { cat $(GATE_DIR)/reset_build.log; exit 1; }
	vvp -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	@grep -q '^PASS gate reset' $(GATE_DIR)/reset.log

# Verilator converts each of those modules alone into a library, which the
# testbench then links, because one conversion of the whole netlist passed
# 7.5 GB. Its own --hierarchical mode does not help here, since every block's
# run parses the whole netlist again. Each module goes to a file of its own
# under a plain name for the -y lookup, and the netlist's top is renamed so
# that dv/gate/tn_top_gate.v can wrap it for the testbench. The C++ is built
# at -O0 to keep the build short.
gate-scene:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)/scene
	[ $(GATE_DIR)/tn_top_netlist.v -nt $(GATE_NETLIST) ] || \
	  TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p '$(GATE_FLATTEN)'
	rm -rf $(GATE_DIR)/lib $(GATE_DIR)/scene/gate_* && mkdir -p $(GATE_DIR)/lib
	perl -ne 's/\\tn_\w+\$$tn_top\.([\w.]+) /"gate_" . ($$1 =~ tr|.|_|r) . " "/ge; \
	  open(OUT, ">", "$(GATE_DIR)/lib/$$1.v") || die if /^module (\w+)/; print OUT if fileno(OUT)' \
	  $(GATE_DIR)/tn_top_netlist.v
	ls $(GATE_DIR)/lib/gate_*.v | xargs -P $(JOBS) -I{} bash -c 'block=$$(basename {} .v); \
	  $(VERILATOR) --cc --build -j 1 --lib-create $$block --top-module $$block -Wno-fatal \
	  --x-assign unique --x-initial unique -y $(GATE_DIR)/lib -Mdir $(GATE_DIR)/scene/$$block -CFLAGS -O0 {} \
	  > $(GATE_DIR)/scene/$$block.log 2>&1 || { tail -20 $(GATE_DIR)/scene/$$block.log; exit 255; }'
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  $(INC) -Idv/tb -y $(GATE_DIR)/lib --top-module tb_top -Mdir $(GATE_DIR)/scene/obj -o tb_sim -j $(JOBS) \
	  -CFLAGS -O0 $(GATE_TB) dv/gate/tn_top_gate.v $(GATE_DIR)/scene/gate_*/gate_*.sv \
	  $(GATE_DIR)/scene/gate_*/libgate_*.a > $(GATE_DIR)/scene/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/scene/build.log; exit 1; }
	$(PYTHON) dv/run_tests.py $(GATE_DIR)/scene --no-build --jobs 1 --scenes $(GATE_SCENE)

clean:
	rm -rf $(BUILD)

# Mutants: each deliberate fault of dv/mutants/mutants.tsv on its own copy of
# the tree, one target per row after the baseline. A row's build takes two
# cores, so on its own the target runs JOBS / 2 rows at a time.
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))
MUTANT_DIR  := $(BUILD)/mutants
# rows whose scene is a long one are started first
MUTANT_IDS   = $(shell grep -v '^\#' dv/mutants/mutants.tsv | tail -n +2 | \
  awk -F'\t' -v long=" $(LONG_SCENES) " '{ print (index(long, " " $$9 " ") ? 0 : 1), $$1 }' | \
  sort -s -n -k1,1 | cut -d ' ' -f 2)

mutants:
	@mkdir -p $(MUTANT_DIR)
	@[ -n "$(MUTANT_IDS)" ] || { echo "mutants: no rows in the table"; exit 1; }
	@rm -f $(MUTANT_DIR)/*.result
	+@$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(MUTANT_JOBS)) \
	  $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_IDS)))
	@for id in $(MUTANT_IDS); do \
	  cat $(MUTANT_DIR)/$$id.result 2>/dev/null | grep . || echo "$$id: no result"; \
	done | sort | tee $(MUTANT_DIR)/results.txt
	@bash dv/mutants/summary.sh $(MUTANT_DIR)/results.txt

$(MUTANT_DIR)/baseline.txt: FORCE
	@bash dv/mutants/run.sh baseline $(MUTANT_DIR)

$(MUTANT_DIR)/%.result: $(MUTANT_DIR)/baseline.txt
	-@bash dv/mutants/run.sh $* $(MUTANT_DIR) >$@
