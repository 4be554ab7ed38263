#include <cstdint>

#include "sacq_trk_model.h"

namespace {

using sacq::trk::DumpEvent;
using sacq::trk::Model;
using sacq::trk::Result;

constexpr int kChannels = 12;

// fields of the result word
constexpr int kResCarrierLsb = 0;
constexpr int kResCodeLsb = 32;
constexpr int kResGenLsb = 64;
constexpr int kResTrackBit = 68;
constexpr int kResLockBit = 69;
constexpr int kResSyncBit = 70;
constexpr int kResPositionLsb = 71;
constexpr int kResCn0Lsb = 76;
constexpr int kResLossBit = 84;
constexpr int kResBitValidBit = 85;
constexpr int kResBitBit = 86;
constexpr int kResIndexLsb = 87;
constexpr int kResWords = 4;

Model::LoopState states[kChannels];
uint64_t dump_counts[kChannels];

void put(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int position = lsb + b;
    if ((value >> b) & 1) words[position / 32] |= 1u << (position % 32);
  }
}

}  // namespace

// The model's seed takes no data-bits flag, so a start without data bits is
// seeded like any other start.
extern "C" void trk_loop_seed(int channel, int doppler_step, int no_bits) {
  (void)no_bits;
  if (channel < 0 || channel >= kChannels) return;
  Model::loop_seed(states[channel], static_cast<uint32_t>(doppler_step));
  dump_counts[channel] = 0;
}

extern "C" void trk_loop_dump(int channel, int if_step, int pll_pull_in, int pll_track, int fll_gain, int dll_gain,
                              int lock_cfg, int lock_time, int pull_in_cfg, int cn0_cfg, int generation, int ms,
                              int ie, int qe, int ip, int qp, int il, int ql, int* word0, int* word1, int* word2,
                              int* word3) {
  uint32_t words[kResWords] = {0, 0, 0, 0};
  if (channel >= 0 && channel < kChannels) {
    const Model::LoopConfig config{static_cast<uint32_t>(if_step),  static_cast<uint32_t>(pll_pull_in),
                                   static_cast<uint32_t>(pll_track), static_cast<uint32_t>(fll_gain),
                                   static_cast<uint32_t>(dll_gain),  static_cast<uint32_t>(lock_cfg),
                                   static_cast<uint32_t>(lock_time), static_cast<uint32_t>(pull_in_cfg),
                                   static_cast<uint32_t>(cn0_cfg)};
    DumpEvent dump{};
    dump.channel = channel;
    dump.epoch = dump_counts[channel]++;
    dump.generation = generation;
    dump.ms = ms;
    dump.ie = ie;
    dump.qe = qe;
    dump.ip = ip;
    dump.qp = qp;
    dump.il = il;
    dump.ql = ql;
    const Result result = Model::loop_dump(states[channel], config, dump);
    put(words, kResCarrierLsb, 32, result.carrier);
    put(words, kResCodeLsb, 32, result.code);
    put(words, kResGenLsb, 4, static_cast<uint64_t>(result.generation));
    put(words, kResTrackBit, 1, result.track);
    put(words, kResLockBit, 1, result.phase_lock);
    put(words, kResSyncBit, 1, result.bit_sync);
    put(words, kResPositionLsb, 5, static_cast<uint64_t>(result.bit_position));
    put(words, kResCn0Lsb, 8, static_cast<uint64_t>(result.cn0));
    put(words, kResLossBit, 1, result.loss);
    put(words, kResBitValidBit, 1, result.bit_valid);
    put(words, kResBitBit, 1, result.bit);
    put(words, kResIndexLsb, 16, result.bit_index);
  }
  *word0 = static_cast<int>(words[0]);
  *word1 = static_cast<int>(words[1]);
  *word2 = static_cast<int>(words[2]);
  *word3 = static_cast<int>(words[3]);
}
