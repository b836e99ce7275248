# team tools: simulator, synthesis lint, synthesis, place and route
SIM_TEAM := tools/sim_poppy.sh
ELAB_CMD := tools/elab.sh
SYNTH_CMD := tools/synth.sh
PNR_CMD := tools/pnr.sh
TOOLS_NEEDED := poppy gatesyn
# sign-off checks of a netlist: gate-level test, reset from unknown values, equivalence
GATES_CMD := tools/gates.sh
XRESET_CMD := tools/xreset.sh
EQUIV_CMD := tools/equiv.sh
EQUIV_STAGES_CMD := tools/synth_unit.sh
