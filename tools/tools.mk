# Team tool commands, included by the top Makefile.

SIM_ONE := tools/sim_one.sh
ELAB_ONE := tools/elab_one.sh

export SIM_ONE

.PHONY: tool-versions
tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr -version
	@eqcheck --version
