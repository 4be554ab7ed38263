// The design's own constants, for internal layouts that no document gives bit by bit. Only tb_pkg
// reads this package, one name at a time, and never for a register, field or reset value.
package tb_design_pkg;

  `include "sacq_defs.vh"

endpackage
