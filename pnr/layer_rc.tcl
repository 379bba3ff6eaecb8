# wire values for estimates: the platform's, and M8 and M9, which it leaves at zero
source $::env(PLATFORM_DIR)/setRC.tcl

# Resistance is that of the extraction rules. The capacitance is fitted so
# that the clock tree of the metadata cache, estimated from its global routes,
# comes within 15 ps of the extracted tree at its median. Extraction gave its
# trunks 0.075 to 0.13 fF/um on these layers, less than the rules give at
# minimum spacing.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.2E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.2E-01
