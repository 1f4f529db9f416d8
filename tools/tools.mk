# Team tool commands

# Simulator
SIM_CMD   ?= poppy sim
SIM_FLAGS ?= --check on

# Elaboration check: latches, combinational loops, undriven and multiply driven nets
ELAB_CMD  ?= gatesyn lint --rules chip --no-latches

# Version report
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
