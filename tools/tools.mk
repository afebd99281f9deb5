# Commands of the team's proprietary tools, included by the Makefile.

# SIMULATOR
# A test run: the runner fills {filelist}, {top}, {seed}, {defines} and {plusargs}.
SIM_RUN = poppy sim --threads 1 --build-threads 1 -f {filelist} --top {top} --seed {seed} {defines} {plusargs}

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets.
ELAB_FLAGS = --rules chip --no-latches --ours syn/fakeram_ports.v --empty-blackboxes
ELAB_RUN = gatesyn lint --top ulm_top $(ELAB_FLAGS)
