#include <array>

#include "sacq_trk_model.h"

using namespace sacq::trk;

namespace {

std::array<Model::LoopState, kChannels> states;

bool channel_ok(int channel) { return channel >= 0 && channel < kChannels; }

}  // namespace

extern "C" {

// loop engine, one state per channel
int trk_loop_seed(int channel, unsigned doppler_step) {
  if (!channel_ok(channel)) return -1;
  Model::loop_seed(states[channel], doppler_step);
  return 0;
}

int trk_loop_seed_no_bits(int channel, unsigned doppler_step, int no_bits) {
  if (!channel_ok(channel)) return -1;
  Model::loop_seed(states[channel], doppler_step, no_bits != 0);
  return 0;
}

int trk_loop_dump(int channel, unsigned if_step, unsigned pll_pull_in, unsigned pll_track, unsigned fll_gain,
                  unsigned dll_gain, unsigned lock_cfg, unsigned lock_time, unsigned pull_in_cfg, unsigned cn0_cfg,
                  int generation, int ms, int ie, int qe, int ip, int qp, int il, int ql, unsigned* carrier,
                  unsigned* code, int* track, int* phase_lock, int* bit_sync, int* bit_position, int* cn0, int* loss,
                  int* bit_valid, int* bit, int* bit_index) {
  if (!channel_ok(channel)) return -1;
  const Model::LoopConfig config{if_step, pll_pull_in, pll_track, fll_gain, dll_gain, lock_cfg, lock_time, pull_in_cfg, cn0_cfg};
  const DumpEvent dump{channel, 0, generation, ms, ie, qe, ip, qp, il, ql};
  const Result result = Model::loop_dump(states[channel], config, dump);
  *carrier = result.carrier;
  *code = result.code;
  *track = result.track;
  *phase_lock = result.phase_lock;
  *bit_sync = result.bit_sync;
  *bit_position = result.bit_position;
  *cn0 = result.cn0;
  *loss = result.loss;
  *bit_valid = result.bit_valid;
  *bit = result.bit;
  *bit_index = result.bit_index;
  return result.generation;
}

// datapath steps
int trk_vector_angle(int x, int y) { return vectoring(x, y).angle; }

int trk_vector_magnitude(int x, int y) { return vectoring(x, y).magnitude; }

int trk_divide(int a, int b) { return divide(a, b); }

long long trk_log_db(unsigned long long u) { return log_db(u); }

int trk_aid(unsigned doppler_step) { return aid(doppler_step); }

int trk_prn_g2(int prn) { return prn_g2_state(prn); }
}
