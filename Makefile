# Build and test entry points. Tool-specific commands live in tools/tools.mk.
include tools/tools.mk

BUILD    ?= build
JOBS     ?= $(shell nproc)
RTL_F    := rtl/ulm.f
PNR_F    := rtl/ulm_pnr.f
RAM_F    := dv/ram/ram_models.f
WAIVERS  := lint/waivers.vlt
VERILATOR_LINT = verilator --lint-only -Wall $(WAIVERS) --top-module ulm_top

.PHONY: all lint lint-verilator lint-slang elab test test-verilator clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR_LINT) -f $(RTL_F) -f $(RAM_F)
	$(VERILATOR_LINT) -f $(PNR_F) -f $(RAM_F)

lint-slang:
	slang --top ulm_top -Werror -f $(RTL_F) -f $(RAM_F)
	slang --top ulm_top -Werror -f $(PNR_F) -f $(RAM_F)

# ELABORATION
elab:
	$(ELAB_RUN) -f $(RTL_F)
	$(ELAB_RUN) -f $(PNR_F)

# TESTS
test:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/sim --jobs $(JOBS) \
	  --sim '$(SIM_RUN)'

test-verilator:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/vl --jobs $(JOBS) --verilator

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION
.PHONY: ci
ci: lint elab test
