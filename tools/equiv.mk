# EQUIVALENCE
# The reference is the RTL with the macros as black boxes, compared with the routed netlist at their pins.
# The check runs in its own folder with the inputs one folder below, as the checker requires.

# $(call EQUIV_REF,file list,folder)
EQUIV_REF = mkdir -p $(2)/in && gatesyn ref --top ulm_top --empty-blackboxes -o $(2)/in/ref.v \
  --findings $(2)/in/ref_findings.txt -f $(1) syn/fakeram_ports.v

# $(call EQUIV_JOB,folder): an x of the reference (a read past the end of a flip-flop RAM whose depth is not
# a power of two, guarded in the RTL) may take any value. Both designs start from the reset, without which
# the checker found no relation between the registers once the design held compared copies.
EQUIV_JOB = { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: ulm_top"; \
  echo "verilog_design2_top: ulm_top"; \
  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "reset: {rst_n: 0}"; \
  echo "reset_cycles: 2"; \
  echo "report_json: report.json"; \
  echo "log_file: equiv.log"; \
  echo "budget_wall_s: 3000"; \
  } > $(1)/job.yaml

# $(call EQUIV_RUN,folder); only an exit of 0 is a proof
EQUIV_RUN = cd $(1) && eqcheck --config job.yaml
