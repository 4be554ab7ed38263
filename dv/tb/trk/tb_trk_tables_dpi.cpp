#include "sacq_trk_model.h"

extern "C" {

int tb_trk_log_entry(int index) { return sacq::trk::log_table()[static_cast<size_t>(index) & 63]; }

int tb_trk_cn0_entry(int index) { return sacq::trk::cn0_bias_table()[static_cast<size_t>(index) & 255]; }

}  // extern "C"
