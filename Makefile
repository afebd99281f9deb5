# Build and test entry points. Tool-specific commands live in tools/tools.mk.
include tools/tools.mk

BUILD    ?= build
JOBS     ?= $(shell nproc)
RTL_F    := rtl/ulm.f
PNR_F    := rtl/ulm_pnr.f
RAM_F    := dv/ram/ram_models.f
WAIVERS  := lint/waivers.vlt
VERILATOR_LINT = verilator --lint-only -Wall $(WAIVERS) --top-module ulm_top

.PHONY: all lint lint-verilator lint-slang elab test test-sim test-verilator formal-sim soak coverage coverage-full mutants \
  pick-sim-rows planted formal clean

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
# make test runs the short list once, from a random start state, and checks every test. The rows of
# dv/coverage/sim_rows.tsv run on the simulator, which takes about half the time, because every line,
# branch and bin that they hit in a full coverage run is hit by the rows left on Verilator. The others
# run on Verilator with line and branch coverage. The data stays in COV_DIR for make coverage. The builds run two
# threads each, as many side by side as JOBS allows, and the tests of a build start as soon as it is
# done. The longest tests and builds start first, by the times of dv/test_seconds.tsv, which each run
# writes again to COV_DIR/seconds.tsv. Every build is compiled at -O1 with its slow code at -O0. This took
# 90 to 134 processor-seconds for tb_ctrl against 163 to 173 at -O2, and the tests ran as fast. Two
# top-level tests took longer than the default wall-clock limit of 900 s on a loaded machine, so these
# tests get 1800 s; the cycle watchdog of each test is unchanged.
COV_DIR   := $(BUILD)/coverage
COV_STAMP := $(COV_DIR)/tests.passed
DV_SOURCES := $(shell find rtl dv -type f -not -path '*/__pycache__/*')

test:
	rm -rf $(COV_DIR)/data $(COV_DIR)/no_coverage $(COV_DIR)/merged.dat $(COV_STAMP)
	ULM_TEST_TIMEOUT=1800 python3 dv/run_tests.py --list dv/tests.list --build $(COV_DIR) --jobs $(JOBS) \
	  --build-jobs 2 --coverage $(COV_DIR)/data --no-coverage dv/coverage/not_run.tsv \
	  --sim '$(SIM_RUN)' --sim-rows dv/coverage/sim_rows.tsv --seconds dv/test_seconds.tsv --quick
	touch $(COV_STAMP)

# Every short row on Verilator with coverage, outside CI, then the rows whose points the others hold are
# picked again into dv/coverage/sim_rows.tsv.
COV_FULL_DIR := $(BUILD)/coverage-full

coverage-full:
	rm -rf $(COV_FULL_DIR)/data
	ULM_TEST_TIMEOUT=1800 python3 dv/run_tests.py --list dv/tests.list --build $(COV_FULL_DIR) --jobs $(JOBS) \
	  --build-jobs 2 --coverage $(COV_FULL_DIR)/data --seconds dv/test_seconds.tsv --quick
	python3 dv/coverage/pick_sim_rows.py --list dv/tests.list --data $(COV_FULL_DIR)/data \
	  --seconds $(COV_FULL_DIR)/seconds.tsv --out dv/coverage/sim_rows.tsv

# The simulator rows picked again from the Verilator rows of the last make test, outside CI. The rows that
# ran on the simulator there have no data and keep their place.
pick-sim-rows:
	python3 dv/coverage/pick_sim_rows.py --list dv/tests.list --data $(COV_DIR)/data \
	  --seconds $(COV_DIR)/seconds.tsv --previous dv/coverage/sim_rows.tsv --out dv/coverage/sim_rows.tsv

# The same list on the simulator, from its unknown start state, outside CI.
test-sim:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/sim --jobs $(JOBS) \
	  --sim '$(SIM_RUN)' --seconds dv/test_seconds.tsv

# The testbenches that hold the concurrent assertions of the formal properties, on the simulator.
SVA_TESTS := tb_hist_acc_formal,tb_seq_restart_formal,tb_cmd_rx_flip,tb_aux_hist_formal,tb_bkg_count_formal

formal-sim:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/formal-sim --jobs $(JOBS) \
	  --sim '$(SIM_RUN)' --only $(SVA_TESTS)

test-verilator:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/vl --jobs $(JOBS) --verilator \
	  --seconds dv/test_seconds.tsv

# Long tests at 4096 slots, outside CI.
soak:
	ULM_TEST_TIMEOUT=7200 python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/soak \
	  --jobs $(JOBS) --verilator --classes long

# COVERAGE
# Line and branch coverage of rtl/ from the data of make test, merged per source line, and the
# covergroup bins. The tests run first when they have not passed since the last change under rtl/ or dv/.
# Fails below 90% lines or branches, or with a bin never hit and not listed in dv/coverage/gaps.tsv.
# Exclusions are listed with their reasons in dv/coverage/exclusions.tsv, and the tests whose data is
# kept out in dv/coverage/not_run.tsv.
$(COV_STAMP): $(DV_SOURCES)
	$(MAKE) --no-print-directory test

coverage: $(COV_STAMP)
	rm -f $(COV_DIR)/merged.dat
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclusions dv/coverage/exclusions.tsv \
	  --gaps dv/coverage/gaps.tsv --threshold 90 > $(COV_DIR)/report.txt; report=$$?; \
	sed -n '/^LINE AND BRANCH/,/^excluded/p;/^bins hit/p;/^RESULT/p' $(COV_DIR)/report.txt; \
	echo "full report in $(COV_DIR)/report.txt"; \
	test $$report -eq 0

# FORMAL
# Every task of the command decoder proof. For the accumulator the check-bit lemma, the unbounded
# read-and-restart proof in its control and data tasks, and the same properties bounded at 24 cycles
# with every assertion at once. For the sequencer the unbounded proof that every restart orbit is one
# sweep of the bunches, once with bc_offset a multiple of the orbit length and once with any offset. For
# the background counters the unbounded proof of one watched group's hand-over, in a control task and
# four data tasks of a quarter of the groups each. A
# task passes only on a PASS status, so a failed, undecided or missing result fails.
FORMAL_JOBS ?= $(JOBS)
FORMAL_PROOFS := dv/formal/cmd_rx/cmd_rx.sby dv/formal/hist_acc/hist_acc.sby:ecc,control,data,bmc \
  dv/formal/hist_acc/seq_restart.sby:prove_zero,prove_any dv/formal/aux_hist/aux_hist.sby:ecc,prove \
  dv/formal/bkg_count/bkg_count.sby:control,data0,data1,data2,data3

formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

# UPSET CAMPAIGN
# One flipped bit per strike in the flip-flops of the layout build, outside CI. The register table is
# generated from the elaborated design and committed; rerun upset-regs whenever registers change.
# UPSET_SEEDS runs of UPSET_STRIKES strikes each. By default each run compiles the flips of one unit only
# and strikes that unit, so there are UPSET_SEEDS runs per unit. With UPSET_SPLIT empty one build holds
# the flips of every unit and each run strikes any of them. UPSET_RUN=--verilator runs the campaign on
# Verilator. UPSET_OPTIONS passes more options to the runner, for example --until 10:35 to start no run
# that would end after that UTC time. upset-collect adds up the logs again, and UPSET_COLLECT=--every-log
# takes every log in the build folder, for example after a second call that ran further seeds.
# Runs of an even seed strike with scan mode on, nibbles of 16 orbits and steps sent between strikes.
# UPSET_SCAN=on or off sets scan mode for every run.
# The defaults are the release campaign: 11 runs of 20 strikes in each of the 12 units, 2,640 strikes,
# of which 5 runs per unit (1,200 strikes) are in scan mode.
# The runs start seed by seed over all units, so a stop time cuts every unit alike.
UPSET_SEEDS   ?= 11
UPSET_STRIKES ?= 20
UPSET_JOBS    ?= 3
UPSET_RUN     ?= --sim '$(SIM_RUN)'
UPSET_SPLIT   ?= --per-unit
UPSET_SCAN    ?= even
UPSET_OPTIONS ?=
UPSET_COLLECT ?=

.PHONY: upset upset-collect upset-regs
upset-regs:
	python3 dv/upset/gen_upset_regs.py -f $(PNR_F) -f $(RAM_F) --build $(BUILD)/upset-regs \
	  --include dv/upset/upset_regs.svh --table dv/upset/upset_regs.tsv

upset:
	python3 dv/upset/run_upset.py --build $(BUILD)/upset --seeds $(UPSET_SEEDS) --strikes $(UPSET_STRIKES) \
	  --jobs $(UPSET_JOBS) $(UPSET_SPLIT) --scan $(UPSET_SCAN) $(UPSET_OPTIONS) $(UPSET_RUN)

upset-collect:
	python3 dv/upset/run_upset.py --build $(BUILD)/upset --seeds $(UPSET_SEEDS) --strikes $(UPSET_STRIKES) \
	  $(UPSET_SPLIT) --collect $(UPSET_COLLECT)

# MUTANTS
mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) --sim '$(SIM_RUN)'

# DELIBERATE TEST BUGS
# Each row of dv/mutants/planted.tsv removes one protection in a copy of the tree, and passes only when
# its test fails there.
planted:
	python3 dv/mutants/run_mutants.py --table dv/mutants/planted.tsv --planted --build $(BUILD)/planted \
	  --jobs $(JOBS) --sim '$(SIM_RUN)'

# SYNTHESIS
include tools/synth.mk

SYNTH_DIR := $(BUILD)/synth
SLACK_CHECK = awk '$$1 ~ /^-?[0-9]+(\.[0-9]+)?$$/ { slack = $$1; seen = 1 } \
  END { if (!seen) { print FILENAME ": no worst slack was written"; exit 1 } \
        if (slack < 0) { print FILENAME ": worst setup slack " slack " ps is negative"; exit 1 } \
        print FILENAME ": worst setup slack " slack " ps" }'

.PHONY: synth synth-product synth-layout
synth: synth-product synth-layout

synth-product:
	rm -f $(SYNTH_DIR)/ulm/worst_slack.txt
	$(call SYNTH_RUN,$(RTL_F),$(SYNTH_DIR)/ulm)
	@$(SLACK_CHECK) $(SYNTH_DIR)/ulm/worst_slack.txt

synth-layout:
	rm -f $(SYNTH_DIR)/ulm_pnr/worst_slack.txt
	$(call SYNTH_RUN,$(PNR_F),$(SYNTH_DIR)/ulm_pnr)
	@$(SLACK_CHECK) $(SYNTH_DIR)/ulm_pnr/worst_slack.txt

# PLACE AND ROUTE
# The layout build (256 slots) through the stock flow, then the sign-off check of its reports.
include tools/pnr.mk

PNR_DIR     := $(BUILD)/pnr
PNR_NETLIST := $(abspath $(SYNTH_DIR)/ulm_pnr/ulm_top.v)
PNR_LOGS    := $(PNR_DIR)/logs/asap7/ulm/base

.PHONY: pnr pnr-netlist
pnr-netlist:
	rm -f $(SYNTH_DIR)/ulm_pnr/ulm_top.v $(SYNTH_DIR)/ulm_pnr/copy_flops.tsv
	$(call SYNTH_RUN,$(PNR_F),$(SYNTH_DIR)/ulm_pnr)

pnr: pnr-netlist
	$(call PNR_RUN,$(PNR_NETLIST),$(PNR_DIR))
	$(call PNR_SIGNOFF,$(PNR_NETLIST),$(PNR_DIR),$(abspath $(PNR_DIR))/signoff.log)
	python3 pnr/check_layout.py $(PNR_DIR)/signoff.log $(PNR_LOGS)/5_2_route.json "WC BC"

# NETLIST SIMULATION
# The synthesized netlist of the layout build, with the kit's cell models and the macro models. The reset,
# records and flip tests start from x. The records test runs a second time with every flip-flop at a random
# power-up value, as silicon starts. A start from x relies on the coefficient store's clear after reset,
# because a scrubber that compares copies never written takes the simulator's x into its state and keeps
# it there, and then no record is sent.
NETLIST_DIR := $(BUILD)/netlist
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: netlist netlist-reset netlist-records
netlist: pnr-netlist
	$(MAKE) --no-print-directory netlist-reset netlist-records netlist-flips

netlist-reset:
	mkdir -p $(NETLIST_DIR)
	test -f $(PNR_NETLIST) || { echo "no synthesized netlist: run make pnr-netlist first"; exit 1; }
	{ for model in $(CELL_MODELS); do echo "-v $$model"; done; echo $(PNR_NETLIST); cat $(RAM_F); \
	  echo dv/netlist/tb_reset_from_x.sv; } > $(NETLIST_DIR)/reset.f
	$(call NETLIST_SIM,$(NETLIST_DIR)/reset.f,tb_reset_from_x,$(NETLIST_DIR)/reset.log,,tb_reset_from_x)

netlist-records:
	mkdir -p $(NETLIST_DIR)
	test -f $(PNR_NETLIST) || { echo "no synthesized netlist: run make pnr-netlist first"; exit 1; }
	{ for model in $(CELL_MODELS); do echo "-v $$model"; done; echo +define+ULM_NUM_SLOTS=256; \
	  echo +define+ULM_NETLIST; echo $(PNR_NETLIST); cat $(RAM_F); echo rtl/common/ulm_pkg.sv; \
	  echo +incdir+dv/env; echo +incdir+dv/top; echo +incdir+dv/upset; echo +incdir+dv/netlist; \
	  echo dv/env/ulm_env_pkg.sv; echo dv/top/tb_top.sv; } > $(NETLIST_DIR)/records.f
	$(call NETLIST_SIM,$(NETLIST_DIR)/records.f,tb_top,$(NETLIST_DIR)/records.log,+TEST=netlist_records +SEED=1,netlist_records)
	$(call NETLIST_SIM,$(NETLIST_DIR)/records.f,tb_top,$(NETLIST_DIR)/records_random.log,+TEST=netlist_records +SEED=1 $(NETLIST_RANDOM_START),netlist_records)

# Single-copy flips of every triplicated register on the same netlist. Synthesis lists the flip-flops
# of every kept copy instance beside the netlist, and tmr_flips.py turns that list into the flips. It
# fails when a copy of TMR_TABLE is missing, when a copy bit has no flip-flop of its own inside the
# copy, or when a flip-flop is held by two copies. TMR_FLIPS_PER_REGISTER flips of each register are
# spread over its copies and bits. With 0 every flip-flop of every copy is flipped, but the forced nets
# slow the simulator down: on a loaded machine the records test took about 7 minutes and this test
# about 30 with 1,191 flips (107 triplicated registers). With the default of 1,422 flips (132
# registers) it took 96 minutes at a load of 12 to 30 on eight cores, and a run of 264 flips beside it
# took 49. An earlier run of every copy flip-flop was stopped after 30 minutes with its flips unfinished.
# A triplicated register added since make upset-regs last ran fails the list. A table regenerated into
# the build folder can be named instead.
TMR_FLIPS_PER_REGISTER ?= 12
TMR_TABLE ?= dv/upset/upset_regs.tsv
COPY_FLOPS := $(SYNTH_DIR)/ulm_pnr/copy_flops.tsv

.PHONY: netlist-flips
netlist-flips:
	mkdir -p $(NETLIST_DIR)
	test -f $(PNR_NETLIST) || { echo "no synthesized netlist: run make pnr-netlist first"; exit 1; }
	test -f $(COPY_FLOPS) && ! test $(PNR_NETLIST) -nt $(COPY_FLOPS) || \
	  { echo "no copy flip-flop list of this netlist: run make pnr-netlist again"; exit 1; }
	python3 dv/netlist/tmr_flips.py --table $(TMR_TABLE) --copies $(COPY_FLOPS) \
	  --flips-per-register $(TMR_FLIPS_PER_REGISTER) --out $(NETLIST_DIR)/tmr_flips.svh \
	  > $(NETLIST_DIR)/tmr_flips.log; status=$$?; cat $(NETLIST_DIR)/tmr_flips.log; test $$status -eq 0
	{ for model in $(CELL_MODELS); do echo "-v $$model"; done; echo +define+ULM_NUM_SLOTS=256; \
	  echo +define+ULM_NETLIST; echo +define+ULM_TMR_FLIPS; echo $(PNR_NETLIST); cat $(RAM_F); \
	  echo rtl/common/ulm_pkg.sv; echo +incdir+dv/env; echo +incdir+dv/top; echo +incdir+dv/upset; \
	  echo +incdir+dv/netlist; echo +incdir+$(NETLIST_DIR); echo dv/env/ulm_env_pkg.sv; \
	  echo dv/top/tb_top.sv; } > $(NETLIST_DIR)/flips.f
	$(call NETLIST_SIM,$(NETLIST_DIR)/flips.f,tb_top,$(NETLIST_DIR)/flips.log,+TEST=netlist_tmr_flips +SEED=1,netlist_tmr_flips)

# EQUIVALENCE
# The routed netlist of the layout build against its RTL.
include tools/equiv.mk

comma := ,
space := $(subst ,, )
EQUIV_DIR := $(BUILD)/equiv

.PHONY: equiv
equiv:
	test -f $(PNR_DIR)/results/asap7/ulm/base/6_final.v || { echo "no routed netlist: run make pnr first"; exit 1; }
	rm -rf $(EQUIV_DIR)
	$(call EQUIV_REF,$(PNR_F),$(EQUIV_DIR))
	cp $(PNR_DIR)/results/asap7/ulm/base/6_final.v $(EQUIV_DIR)/in/netlist.v
	$(call EQUIV_JOB,$(EQUIV_DIR))
	$(call EQUIV_RUN,$(EQUIV_DIR))

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION
.PHONY: ci
ci: lint test elab formal formal-sim mutants planted coverage
