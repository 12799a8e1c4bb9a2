# Murphi models of the ring, bank and decoder-pipeline protocols

BUILD ?= $(abspath ../build/model)
MODELS := ring_banks decoder_hazard
LIMIT := 300
# Checker threads, 0 for one a core
THREADS ?= 0

.PHONY: all faults $(MODELS)

all: $(MODELS)

$(MODELS):
	@mkdir -p $(BUILD)
	rumur $@.m --threads $(THREADS) --output $(BUILD)/$@.c
	cc -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  tail -4 $(BUILD)/$@.log; \
	  grep -q "No error found" $(BUILD)/$@.log && test $$status -eq 0

# Deliberate test bugs in copies of ring_banks.m, each of which the checker must find
faults:
	python3 plant_faults.py --threads $(THREADS) --limit $(LIMIT)
