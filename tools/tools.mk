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

# Layout: the stock OpenROAD-flow-scripts flow run on laypnr
# $(1) flow config, $(2) work folder; flow variables and targets follow
# The hook after synthesis sets the sign-off aim, which the design database
# keeps for every later step. The stock scripts do not read PNR_AIM.
PNR_FLOW = make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
  WORK_HOME=$(2) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=2 \
  POST_SYNTH_TCL=$(CURDIR)/tools/pnr_signoff_aim.tcl

# Equivalence of a netlist with the RTL (hook)
# $(1) top, $(2) file list, $(3) netlist, $(4) synthesis hints, $(5) work folder,
# $(6) macros compared at their pins, $(7) reset inputs that start the run
EQCHECK = tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5) "$(6)" "$(7)"

# Gate-level simulation from X, without the cells' timing checks
# $(1) top, $(2) seed; files and plusargs follow
GATE_SIM = poppy sim --threads 1 --seed $(2) -nospecify --top $(1)

# Team tools that layout and sign-off need on PATH
SIGNOFF_TOOLS = poppy gatesyn laypnr eqcheck

# Versions
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Team tools that the per-landing checks need on PATH
TEAM_TOOLS = poppy gatesyn

# Synthesis at the slow corner
# $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) modules kept,
# $(6) the reset inputs of the top, if any
SYNTH = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) '$(strip $(6))' $(5)
SYNTH_REPORT = python3 tools/synth_report.py
