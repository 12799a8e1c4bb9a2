# Formal proofs of the correctness invariants, each a task of a .sby file.
# A proof that fails, errors or ends undecided fails the target.

FORMAL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(abspath $(FORMAL)/../build/formal)
SBY ?= sby

# Yosys's abc can hang with a long TMPDIR
export TMPDIR := /tmp

# <folder>/<task>
# Longest first, so that parallel runs finish close together
PROOFS := \
	cap_replay/bmc \
	out_order/bmc \
	dma_tail/bmc \
	dma_wlast/prove \
	out_order/cover \
	dma_axi/cover \
	dma_tail/cover \
	cap_replay/cover \
	llr_owner/prove \
	llr_owner/cover \
	dma_axi/prove \
	dma_wlast/cover

.PHONY: all clean $(PROOFS)

all: $(PROOFS)

$(PROOFS):
	@mkdir -p $(BUILD)
	cd $(FORMAL)/$(@D) && $(SBY) -f $(@D).sby -d $(BUILD)/$(@D)_$(@F) $(@F) > $(BUILD)/$(@D)_$(@F).log 2>&1 \
	  || { tail -n 20 $(BUILD)/$(@D)_$(@F).log; echo "formal: $@ did not pass"; exit 1; }
	@grep -E "summary: Elapsed clock|DONE" $(BUILD)/$(@D)_$(@F).log | sed 's/^/$(@D)\/$(@F): /'

clean:
	rm -rf $(BUILD)
