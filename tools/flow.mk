# commands of the synthesis and simulation tools; everything else in the
# Makefile speaks of them only through these variables

SIM_RUN := tools/sim.sh

# design-rule read of the whole design: latches, loops, undriven and
# multiply driven nets are refused
ELAB_CMD = gatesyn lint --top imc_top --rules chip --no-latches -f rtl/imc.f

TOOL_VERSIONS = gatesyn --version; laypnr -version 2>/dev/null | head -1; poppy --version 2>/dev/null | head -1; eqcheck --version 2>/dev/null | head -1
