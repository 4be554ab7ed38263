`verilator_config

// the macro models stand in for the ASAP7 fakeram macros in simulation and are not shipped
lint_off -file "rtl/models/*"
