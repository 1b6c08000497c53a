# tn_rast unit testbench: make run [BUILD=dir] [SEEDS="1 2 3"]

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit_rast
RTL   := $(wildcard $(ROOT)/rtl/tn_rast*.v)
SVA   := $(ROOT)/dv/sva/tn_rast_sva.sv
SEEDS ?= 1 2 3

# name seed msaa d16 triangles width height mix order-latency stall-percent
# (mix 0 large, 1 small, 2 the quad_rate scene's triangles)
CASES := small1x:1:0:0:60:96:64:1:40:30 big1x:2:0:0:12:100:70:0:40:30 \
         small4x:3:1:0:40:48:40:1:40:30 d16:4:0:1:40:64:64:1:40:30 \
         big4x:5:1:0:8:40:34:0:40:30 slow1x:6:0:0:120:128:96:1:200:30 \
         slow4x:7:1:0:60:48:48:1:200:30

# The rate case runs with every port ready, so it measures the traversal alone.
RATE_CASE := 8:0:0:1536:128:128:2:20:0
RATE_MIN  := 0.9

# COVERAGE=1 builds with line and cover-point coverage, one .dat per run
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt
COV_FILE   = +verilator+coverage+file+$(BUILD)/coverage_$(1).dat
endif

.PHONY: run test rate build clean

run: test rate

test: build
	@set -e; for c in $(CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  for s in $(SEEDS); do \
	    seed=$$(($$2 * 100 + $$s)); \
	    python3 rast_ref.py gen $$seed $$3 $$4 $$5 $$6 $$7 $$8 $(BUILD)/$$1_$$s.hex; \
	    $(BUILD)/Vtb_rast +items=$(BUILD)/$$1_$$s.hex +log=$(BUILD)/$$1_$$s.log \
	      +seed=$$seed +msaa=$$3 +d16=$$4 +olat=$$9 +stall=$${10} +ready_step=3 $(call COV_FILE,$$1_$$s) > $(BUILD)/$$1_$$s.out; \
	    if grep -q -e ERROR -e '%Error' $(BUILD)/$$1_$$s.out; then cat $(BUILD)/$$1_$$s.out; exit 1; fi; \
	    printf '%-8s seed %-4s ' $$1 $$seed; \
	    python3 rast_ref.py check $$seed $$3 $$4 $$5 $$6 $$7 $$8 $(BUILD)/$$1_$$s.log; \
	  done; \
	done

rate: build
	@set -e; set -- $$(echo $(RATE_CASE) | tr ':' ' '); \
	python3 rast_ref.py gen $$1 $$2 $$3 $$4 $$5 $$6 $$7 $(BUILD)/rate.hex; \
	$(BUILD)/Vtb_rast +items=$(BUILD)/rate.hex +log=$(BUILD)/rate.log \
	  +seed=$$1 +msaa=$$2 +d16=$$3 +olat=$$8 +stall=$$9 $(call COV_FILE,rate) > $(BUILD)/rate.out; \
	if grep -q -e ERROR -e '%Error' $(BUILD)/rate.out; then cat $(BUILD)/rate.out; exit 1; fi; \
	printf 'rate     seed %-4s ' $$1; \
	python3 rast_ref.py check $$1 $$2 $$3 $$4 $$5 $$6 $$7 $(BUILD)/rate.log; \
	grep '^rate' $(BUILD)/rate.out | awk -v min=$(RATE_MIN) \
	  '{ r = $$2 / $$5; printf "rate     %.3f quads per clock (%d quads, %d clocks, floor %s)\n", r, $$2, $$5, min; \
	     exit (r < min) }'; \
	grep -e '^depth stage' -e '^start' $(BUILD)/rate.out | sed 's/^/         /'; \
	grep '^start' $(BUILD)/rate.out | awk '{ exit ($$4 == 0) }' || \
	  { echo 'rate     no primitive started from the record back to back'; exit 1; }

build: $(BUILD)/Vtb_rast

$(BUILD)/Vtb_rast: tb_rast.sv $(RTL) $(SVA)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_rast -Mdir $(BUILD)/obj \
	  -o ../Vtb_rast $(COV_FLAGS) tb_rast.sv $(RTL) $(SVA) >$(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
