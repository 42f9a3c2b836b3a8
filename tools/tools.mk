# Team tool command lines

# Simulator: compiles and runs in one call
# $(1) file list, $(2) top, $(3) seed; further files and plusargs follow
SIM = poppy sim --threads 1 --seed $(3) -f $(1) --top $(2)
SIM_NAME = poppy

# Simulator run with a status record and a simulated-time limit (hook)
SIM_GUARDED = tools/sim_guarded.sh

# Elaboration check
# The clock gate is a black box, so its behavioral latch is not flagged.
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches --blackbox cpt_clock_gate -f $(2)

# Versions
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Team tools that the per-landing checks need on PATH
TEAM_TOOLS = poppy gatesyn

# Synthesis at the slow corner
# $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) modules kept
SYNTH = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5)
SYNTH_REPORT = python3 tools/synth_report.py
