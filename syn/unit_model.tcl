# =============================================================================
# unit_model.tcl : Liberty timing model of one synthesized unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

# The model carries the clock's source latency, which the top adds itself
set_clock_latency -source 0 [all_clocks]

# The top is timed at the slow corner only, the corner of the setup budget
write_timing_model -scene WC -library_name $::env(DESIGN_NAME)_WC \
  -cell_name $::env(DESIGN_NAME) $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_WC.lib
