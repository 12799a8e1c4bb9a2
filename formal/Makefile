# Formal proofs of the correctness invariants, each a task of a .sby file,
# and the planted faults that each proof must catch. A proof that fails,
# errors or ends undecided fails the target, and so does a fault that passes.

FORMAL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(FORMAL)/../build/formal)
SBY ?= sby
PYTHON ?= python3

# Yosys's abc can hang with a long TMPDIR
export TMPDIR := /tmp

# <folder>/<task>
# Longest first, so that parallel runs finish close together
PROOFS := \
	cmb_line/a_path \
	cmb_line/b_taps \
	cap_replay/bmc \
	dma_tail/bmc \
	out_order/bmc \
	cap_replay/reads \
	dma_wlast/prove \
	out_order/cover \
	dma_axi/cover \
	dma_tail/cover \
	cap_replay/cover \
	llr_owner/prove \
	llr_owner/cover \
	dma_axi/prove \
	dma_wlast/cover \
	cmb_line/cover

# Deliberate test faults, one per row of faults/faults.tsv
FAULTS := $(addprefix fault/,$(shell grep -v '^\#' $(FORMAL)/faults/faults.tsv | tail -n +2 | cut -f1))

# The longest proofs and faults, started first
LONGEST := cmb_line/a_path cmb_line/b_taps cap_replay/bmc out_order/bmc dma_tail/bmc fault/dma_tail_ahead_slot dma_wlast/prove \
	fault/dma_axi_limit

.PHONY: all proofs faults clean $(PROOFS) $(FAULTS)

all: $(LONGEST) $(PROOFS) $(FAULTS)

proofs: $(PROOFS)

faults: $(FAULTS)

$(PROOFS):
	@mkdir -p $(BUILD)
	cd $(FORMAL)/$(@D) && $(SBY) -f $(@D).sby -d $(BUILD)/$(@D)_$(@F) $(@F) > $(BUILD)/$(@D)_$(@F).log 2>&1 \
	  || { tail -n 20 $(BUILD)/$(@D)_$(@F).log; echo "formal: $@ did not pass"; exit 1; }
	@grep -E "summary: Elapsed clock|DONE" $(BUILD)/$(@D)_$(@F).log | sed 's/^/$(@D)\/$(@F): /'

$(FAULTS):
	@mkdir -p $(BUILD)
	$(PYTHON) $(FORMAL)/faults/run.py --build $(BUILD)/faults $(@F) > $(BUILD)/fault_$(@F).log 2>&1 \
	  || { cat $(BUILD)/fault_$(@F).log; echo "formal: $@ was not caught"; exit 1; }
	@grep -E "^$(@F):" $(BUILD)/fault_$(@F).log | sed 's/^/fault\//'

clean:
	rm -rf $(BUILD)
