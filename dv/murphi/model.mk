# =============================================================================
# model.mk : rumur runs of the reorder window models
# =============================================================================

MODEL_BUILD ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../build/murphi)
MODEL_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MODEL_CC    := cc -O2 -mcx16
MODEL_TIME  := 600

# Model and rumur options
MODEL_RUNS  := protocol pipeline

# The protocol model is searched to a depth of 12 rules, because a rejoin
# started with no free epoch mark first shows as an unmarked rejoin slot after
# 12 rules. The search runs on one thread: with several threads a state first
# reached by a longer path is not expanded again, so states inside the bound
# are missed and the count varies from run to run.
protocol_SOURCE       := pmt_rob_protocol.m
protocol_OPTS         := --bound 12 --threads 1

pipeline_SOURCE       := pmt_rob_pipeline.m
pipeline_OPTS         :=

.PHONY: model model-tools $(addprefix model-,$(MODEL_RUNS))

model: $(addprefix model-,$(MODEL_RUNS))

model-tools:
	@command -v rumur > /dev/null || { apt-get update -q && apt-get install -y -q rumur; }
	@command -v rumur > /dev/null

$(addprefix model-,$(MODEL_RUNS)): model-%: model-tools
	@mkdir -p $(MODEL_BUILD)
	rumur $($*_OPTS) --set-capacity 1073741824 --output $(MODEL_BUILD)/$*.c $(MODEL_DIR)/$($*_SOURCE)
	$(MODEL_CC) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	timeout $(MODEL_TIME) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1 \
	  || { tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -q "No error found" $(MODEL_BUILD)/$*.log || { tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -A2 "State Space Explored" $(MODEL_BUILD)/$*.log | tail -n 1 | sed "s/^\s*/$*: /"
