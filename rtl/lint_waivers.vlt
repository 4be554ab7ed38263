`verilator_config

// the macro models stand in for the ASAP7 fakeram macros in simulation and are not shipped
lint_off -file "rtl/models/*"

// the abort pin keeps the name of the interface specification, the simulator renames it in its own C++
lint_off -rule SYMRSVDWORD -file "rtl/top/*" -match "*abort*"
