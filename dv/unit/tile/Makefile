# tn_tile unit testbench

ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit_tile
VERILATOR ?= verilator
JOBS      ?= 2
SEEDS     ?= 1 2 3 4 5

RTL := $(addprefix $(ROOT)/rtl/,tn_tile.v tn_tile_depth.v tn_tile_color.v tn_tile_wb.v \
       tn_tile_move.v tn_tile_pending.v tn_zs_test.v tn_ram_1r1w.v)
SRC := tb_tile.sv $(ROOT)/dv/sva/tn_tile_sva.sv $(RTL)

# COVERAGE=1 builds with line and cover-point coverage, one .dat per run
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt
COV_FILE   = +verilator+coverage+file+$(BUILD)/coverage_$(1).dat
endif

.PHONY: build run clean

build: $(BUILD)/Vtb_tile

$(BUILD)/Vtb_tile: $(SRC)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_tile -Mdir $(BUILD) -j $(JOBS) $(COV_FLAGS) $(SRC)

run: build
	@set -e; for seed in $(SEEDS); do \
	  echo "tile seed $$seed"; \
	  $(BUILD)/Vtb_tile +seed=$$seed $(call COV_FILE,seed$$seed) | tee $(BUILD)/seed$$seed.log | grep -E "passed|ERROR|mismatches|writeback"; \
	  grep -q " 0 failed" $(BUILD)/seed$$seed.log; \
	  ! grep -q "Assertion failed" $(BUILD)/seed$$seed.log; \
	done

clean:
	rm -rf $(BUILD)
