# tn_order unit testbench: make run [BUILD=dir] [SEED=n]

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_order
SEED  ?= 1
JOBS  ?= 2
SVA   ?= $(ROOT)/dv/sva/tn_order_sva.sv

RTL := $(ROOT)/rtl/tn_order.v \
       $(ROOT)/rtl/tn_order_queue.v \
       $(ROOT)/rtl/tn_order_tables.v \
       $(ROOT)/rtl/tn_order_tags.v \
       $(ROOT)/rtl/tn_order_sb.v \
       $(ROOT)/rtl/tn_order_zcalc.v \
       $(ROOT)/rtl/tn_order_release.v \
       $(ROOT)/rtl/tn_blend.v \
       $(ROOT)/rtl/tn_ram_1r1w.v

TB := tb_order_ref.sv \
      $(SVA) \
      tb_order.sv

# COVERAGE=1 builds with line and cover-point coverage, one .dat per run
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt
COV_FILE   = +verilator+coverage+file+$(BUILD)/coverage_$(1).dat
endif

.PHONY: run build clean

run: build
	$(BUILD)/Vtb_order +seed=$(SEED) $(call COV_FILE,seed$(SEED))

build:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_order -Mdir $(BUILD) \
	  -CFLAGS -O1 $(COV_FLAGS) $(RTL) $(TB) >$(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
