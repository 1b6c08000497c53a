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

.PHONY: all ci lint elab test test-unit test-top model synth synth-report pnr pnr-summary gate gate-reset gate-scene mutants clean

all: lint elab test

# What CI runs on every landing
ci: lint elab test mutants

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
  frame_formats target_size_change random_frames_1x discard_early_runs_late overflow_tile_edges

# Tests: unit testbenches of the hardest units, then the top level
test: test-unit test-top

test-unit:
	$(MAKE) -C dv/unit/setup BUILD=$(BUILD)/unit_setup run
	$(MAKE) -C dv/unit/order BUILD=$(BUILD)/unit_order run
	$(MAKE) -C dv/unit/tile BUILD=$(BUILD)/unit_tile run
	$(MAKE) -C dv/unit/rast BUILD=$(BUILD)/unit_rast run

test-top:
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/model/tests/test_arith.py
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) -m tnref.accuracy
	$(PYTHON) dv/run_tests.py $(BUILD)/top --jobs $(JOBS)
	@for seed in 2 3; do \
	  $(PYTHON) dv/run_tests.py $(BUILD)/top --jobs $(JOBS) --no-build --seed $$seed \
	    --scenes $(SEEDED_SCENES) || exit 1; \
	done

# SymbiYosys proofs, one run per task of every dv/formal/*.sby. A proof that
# fails, errors, runs past ten minutes or ends undecided fails the target.
SBY          ?= sby
FORMAL_LIMIT ?= 600
FORMAL_DIR   := $(abspath $(BUILD))/formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@set -e; failed=0; cd dv/formal; \
	for file in *.sby; do \
	  name=$$(basename $$file .sby); \
	  tasks=$$($(SBY) --dumptasks $$file); \
	  for task in $${tasks:-.}; do \
	    run=$$name; arg=; \
	    if [ "$$task" != . ]; then run=$${name}_$$task; arg=$$task; fi; \
	    start=$$(date +%s); \
	    if timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FORMAL_DIR)/$$run $$file $$arg >$(FORMAL_DIR)/$$run.log 2>&1 \
	       && grep -q '^PASS' $(FORMAL_DIR)/$$run/status; then \
	      result=PASS; \
	    else \
	      result=FAIL; failed=1; \
	    fi; \
	    echo "formal: $$run $$result $$(( $$(date +%s) - start )) s"; \
	  done; \
	done; \
	[ $$failed -eq 0 ] || { echo "formal: some proofs did not pass, see $(FORMAL_DIR)"; exit 1; }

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
# synth-report reruns only the report on an existing 1_synth.odb.
SYNTH_TOP   ?= tn_top
SYNTH_DIR   := $(BUILD)/synth$(if $(filter tn_top,$(SYNTH_TOP)),,_$(SYNTH_TOP))
SYNTH_UNITS := $(if $(filter tn_top,$(SYNTH_TOP)),u_setup u_bin u_list u_walk u_rast u_order u_tile u_axi)
SYNTH_VARS  := DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(JOBS) \
  DESIGN_NAME=$(SYNTH_TOP) DESIGN_NICKNAME=$(SYNTH_TOP)

synth:
	@mkdir -p $(SYNTH_DIR)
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

# Layout of one unit through routing and the final reports (outside CI), from
# the same config.mk and SDC as synthesis: make pnr UNIT=tn_bin. The block as
# a whole is too large for the flow, so it is laid out unit by unit.
PNR_UNITS := tn_setup tn_bin tn_list tn_walk tn_rast tn_order tn_tile tn_axi
PNR_CORES ?= 2
PNR_DIR   := $(BUILD)/pnr_$(UNIT)
PNR_VARS  := DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
  DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(UNIT)

pnr:
	@echo " $(PNR_UNITS) " | grep -q " $(UNIT) " || { echo "pnr: UNIT must be one of $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_VARS) finish
	rm -f $(PNR_DIR)/checks.rpt
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_VARS) PNR_CHECKS=$(PNR_DIR)/checks.rpt \
	  RUN_SCRIPT=$(ROOT)/syn/pnr_checks.tcl run
	$(PYTHON) scripts/pnr_summary.py $(PNR_DIR)

# Routed figures of every unit laid out so far; a unit without reports fails
pnr-summary:
	$(PYTHON) scripts/pnr_summary.py $(wildcard $(BUILD)/pnr_tn_*/)

# Gate-level checks of the tn_top netlist from make synth (outside CI). The
# reset from X runs in Icarus on the ASAP7 Verilog cell models. For the scene
# against the reference model, Verilator builds 373k model instances too
# slowly, so Yosys first replaces every cell by its function from the ASAP7
# Liberty files and flattens the netlist. Both use the register-file models.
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
  read_verilog $(GATE_MODELS) $(GATE_NETLIST); hierarchy -check -top tn_top; proc; flatten; opt_clean; \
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

# The flattened netlist's top is renamed so that dv/gate/tn_top_gate.v can
# wrap it for the testbench. The C++ is built at -O0 to keep the build short.
gate-scene:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)/scene
	[ $(GATE_DIR)/tn_top_netlist.v -nt $(GATE_NETLIST) ] || \
	  TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p '$(GATE_FLATTEN)'
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  $(INC) -Idv/tb --top-module tb_top -Mdir $(GATE_DIR)/scene/obj -o tb_sim -j $(JOBS) -CFLAGS -O0 \
	  $(GATE_TB) $(GATE_DIR)/tn_top_netlist.v dv/gate/tn_top_gate.v > $(GATE_DIR)/scene/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/scene/build.log; exit 1; }
	$(PYTHON) dv/run_tests.py $(GATE_DIR)/scene --no-build --jobs 1 --scenes $(GATE_SCENE)

clean:
	rm -rf $(BUILD)

# Mutants: each deliberate fault of dv/mutants/mutants.tsv on its own copy of the tree
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))
mutants:
	@mkdir -p $(BUILD)/mutants
	@bash dv/mutants/run.sh baseline $(BUILD)/mutants
	@cut -f1 dv/mutants/mutants.tsv | tail -n +2 | \
	  xargs -P $(MUTANT_JOBS) -I{} bash dv/mutants/run.sh {} $(BUILD)/mutants \
	  | sort | tee $(BUILD)/mutants/results.txt
	@bash dv/mutants/summary.sh $(BUILD)/mutants/results.txt
