# team tools: simulator, synthesis lint, synthesis, place and route
SIM_TEAM := tools/sim_poppy.sh
ELAB_CMD := tools/elab.sh
SYNTH_CMD := tools/synth.sh
PNR_CMD := tools/pnr.sh
TOOLS_NEEDED := poppy gatesyn laypnr
