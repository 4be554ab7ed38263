// The design's own layouts of the dump, result and start words, which only the unit monitors
// decode. No register, field or reset value is taken from here.
package tb_trk_design_pkg;

  `include "sacq_trk_defs.vh"

endpackage
