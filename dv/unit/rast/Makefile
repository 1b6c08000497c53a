# tn_rast smoke test: make -C dv/unit/rast [BUILD=dir]

ROOT  := ../../..
BUILD ?= $(ROOT)/../build/rast2/unit
RTL   := $(wildcard $(ROOT)/rtl/tn_rast*.v)
SVA   := $(ROOT)/dv/sva/tn_rast_sva.sv
SEEDS ?= 1 2 3

# name seed msaa d16 triangles width height small order-latency
CASES := small1x:1:0:0:60:96:64:1:40 big1x:2:0:0:12:100:70:0:40 small4x:3:1:0:40:48:40:1:40 \
         d16:4:0:1:40:64:64:1:40 big4x:5:1:0:8:40:34:0:40 slow1x:6:0:0:120:128:96:1:200 \
         slow4x:7:1:0:60:48:48:1:200

.PHONY: test
test: $(BUILD)/Vtb_rast
	@set -e; for c in $(CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  for s in $(SEEDS); do \
	    seed=$$(($$2 * 100 + $$s)); \
	    python3 rast_ref.py gen $$seed $$3 $$4 $$5 $$6 $$7 $$8 $(BUILD)/$$1_$$s.hex; \
	    $(BUILD)/Vtb_rast +items=$(BUILD)/$$1_$$s.hex +log=$(BUILD)/$$1_$$s.log \
	      +seed=$$seed +msaa=$$3 +d16=$$4 +olat=$$9 > $(BUILD)/$$1_$$s.out; \
	    grep -q ERROR $(BUILD)/$$1_$$s.out && { cat $(BUILD)/$$1_$$s.out; exit 1; } || true; \
	    printf '%-8s seed %-4s ' $$1 $$seed; \
	    python3 rast_ref.py check $$seed $$3 $$4 $$5 $$6 $$7 $$8 $(BUILD)/$$1_$$s.log; \
	    grep '^tiles' $(BUILD)/$$1_$$s.out | sed 's/^/                 /'; \
	  done; \
	done

$(BUILD)/Vtb_rast: tb_rast.sv $(RTL) $(SVA)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(ROOT)/rtl/include --top-module tb_rast -Mdir $(BUILD)/obj \
	  -o ../Vtb_rast tb_rast.sv $(RTL) $(SVA)
