# EQUIVALENCE
# The routed netlist is proved equal to its RTL in two steps that chain. The first proves the synthesized
# netlist of the layout build against the reference, guided by the stages that synthesis wrote beside it.
# The second proves the routed netlist against that synthesized netlist, register by register. Both run in
# the equivalence folder with their inputs one folder below, as the checker requires.
EQUIV_SYNTH_DIR  = $(SYNTH_DIR)/ulm_pnr
EQUIV_THREADS   ?= 2
EQUIV_BUDGET_S  ?= 3600

# $(call EQUIV_REF,file list,folder)
# The macros are read as library cells from their Liberty files, so that the checker can also read the
# stages, which name them. They are compared at their pins.
EQUIV_REF = mkdir -p $(2)/in && gatesyn ref --top ulm_top -o $(2)/in/ref.v --findings $(2)/in/ref_findings.txt \
  $(foreach lib,$(SYNTH_MACRO_LIBS),--lib $(lib)) -f $(1)

# $(call EQUIV_JOB,folder)
# Step one, the reference against the synthesized netlist: an x of the reference (a read past the end of a
# flip-flop RAM whose depth is not a power of two, guarded in the RTL) may take any value. Without the
# stages as hints the checker found no relation between the registers once the design held compared copies.
# Step two, the synthesized netlist against the routed one: registers pair by name, one to one.
EQUIV_LIBS = [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))]

EQUIV_JOB = test -f $(EQUIV_SYNTH_DIR)/stages/ladder.txt || \
    { echo "no synthesis stages in $(EQUIV_SYNTH_DIR): run make pnr first"; exit 1; }; \
  cp $(EQUIV_SYNTH_DIR)/ulm_top.v $(1)/in/synth.v && rm -rf $(1)/in/stages && \
  cp -r $(EQUIV_SYNTH_DIR)/stages $(1)/in/stages && \
  { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v']"; \
  echo "  - ['in/synth.v']"; \
  echo "verilog_design1_top: ulm_top"; \
  echo "verilog_design2_top: ulm_top"; \
  echo "liberty_files: $(EQUIV_LIBS)"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "report_json: synth_report.json"; \
  echo "log_file: synth.log"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
  } > $(1)/synth.yaml && \
  { \
  echo "input_paths:"; \
  echo "  - ['in/synth.v']"; \
  echo "  - ['in/netlist.v']"; \
  echo "verilog_design1_top: ulm_top"; \
  echo "verilog_design2_top: ulm_top"; \
  echo "liberty_files: $(EQUIV_LIBS)"; \
  echo "mode: strict"; \
  echo "clock: ['clk']"; \
  echo "report_json: route_report.json"; \
  echo "log_file: route.log"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
  } > $(1)/route.yaml

# $(call EQUIV_RUN,folder)
# Both steps run even when the first fails, so that each gives its verdict. Only an exit code of 0 from
# each is a proof.
EQUIV_RUN = cd $(1) && \
  eqcheck --config synth.yaml > synth.out 2>&1; synth=$$?; \
  eqcheck --config route.yaml > route.out 2>&1; route=$$?; \
  grep -h "Verdict" synth.log route.log; \
  echo "equivalence: RTL to synthesized netlist exit $$synth, synthesized to routed netlist exit $$route"; \
  test $$synth -eq 0 && test $$route -eq 0
