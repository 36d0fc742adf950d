# -----------------------------------------------------------------------------
# tools.mk : commands of the simulation and synthesis tools
# -----------------------------------------------------------------------------

# elaboration check by the synthesis tool's linter
ELAB_CHECK := gatesyn lint --rules chip --no-latches
