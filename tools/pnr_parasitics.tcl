# PLATFORM WIRE VALUES
source $::env(PLATFORM_DIR)/setRC.tcl

# EXTRACTION RULES
# Estimates from placement on take the final extraction's rules, and keep them when a step
# sources setRC.tcl again. With the layer values alone the fast-corner clock tree came out later
# than after extraction, so hold repair left outputs met by its margin that failed once routed.
set_extraction_rules_file -flow $::env(RCX_RULES)
