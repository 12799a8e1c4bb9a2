# Budgie-BDM build and test targets

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)
PYTHON ?= python3

include $(ROOT)/tools/tools.mk

TOP_F := rtl/bdg_top.f
SIM_F := rtl/bdg_top_sim.f
UNITS := ctl fe cap acq tim pll dmp llr ldp out dma

# Reduced sizes used by the formal proofs and block layout
SMALL_PARAMS := -GRING_SAMPLES=4096 -GMAX_FFT=64 -GMAX_Z=128 -GCODE_TABLE_DEPTH=256

.PHONY: all lint lint-verilator lint-slang test elab model formal coverage clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -f $(TOP_F) --top-module bdg_top
	verilator --lint-only -Wall -f $(TOP_F) --top-module bdg_top $(SMALL_PARAMS)

lint-slang:
	slang --quiet -Weverything -f $(TOP_F) --top bdg_top
	slang --quiet -Weverything -f $(SIM_F) --top bdg_top

test:
	BDG_SIM_HOOK=$(SIM_HOOK) $(PYTHON) dv/run_tests.py --sim both --jobs $(JOBS)

elab:
	$(ELAB_CMD) --top bdg_top -f $(TOP_F)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
