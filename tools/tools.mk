# team tools: simulator, synthesis lint, synthesis
SIM_TEAM := tools/sim_poppy.sh
ELAB_CMD := tools/elab.sh
SYNTH_CMD := tools/synth.sh
TOOLS_NEEDED := poppy gatesyn
