# team tools: simulator, synthesis lint
SIM_TEAM := tools/sim_poppy.sh
ELAB_CMD := tools/elab.sh
TOOLS_NEEDED := poppy gatesyn
