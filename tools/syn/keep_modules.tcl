# -----------------------------------------------------------------------------
# keep_modules.tcl : kept modules keep their ports in the layout
# -----------------------------------------------------------------------------

# Stored in the design, so it holds for every later stage. Buffers, the clock
# tree and new logic stay on one side of each module port.
set_opt_config -keep_module_ports 1
