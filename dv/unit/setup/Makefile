# tn_setup unit test: make -C dv/unit/setup BUILD=<folder>

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_setup
SEED  ?= 1
COUNT ?= 300

RTL := $(addprefix $(ROOT)/rtl/,tn_setup.v tn_setup_core.v tn_setup_grad.v tn_setup_sched.v tn_setup_div.v tn_setup_round.v tn_setup_lane.v tn_setup_abn.v \
         tn_setup_seed.v tn_mul18.v)
SVA := $(ROOT)/dv/sva/tn_setup_sva.sv

# COVERAGE=1 builds with line and cover-point coverage, one .dat per run
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt
COV_FILE   = +verilator+coverage+file+$(BUILD)/coverage_$(1).dat
endif

.PHONY: build run
build: $(BUILD)/obj/Vtb_setup

run: $(BUILD)/obj/Vtb_setup
	python3 gen_vectors.py --out $(BUILD)/vec --seed $(SEED) --count $(COUNT)
	$(BUILD)/obj/Vtb_setup +vec=$(BUILD)/vec $(call COV_FILE,seed$(SEED))

$(BUILD)/obj/Vtb_setup: $(RTL) $(SVA) tb_setup.sv
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 -Wno-fatal -O2 -I$(ROOT)/rtl/include \
	  --top-module tb_setup -Mdir $(BUILD)/obj $(COV_FLAGS) $(RTL) $(SVA) tb_setup.sv >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)
