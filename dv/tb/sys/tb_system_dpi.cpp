#include <cstdint>
#include <cstdio>
#include <exception>
#include <memory>
#include <vector>

#include "sacq_signal.h"
#include "sacq_track_signal.h"

#ifdef VERILATOR
#include "verilated.h"
#endif

namespace {

constexpr uint64_t kBlock = 4 * sacq::kSamplesPerMs;

std::vector<sacq::TrackSatellite> satellites;
std::unique_ptr<sacq::TrackSignal> signal;
std::vector<uint8_t> block;
uint64_t block_first = UINT64_MAX;

bool valid(int satellite) {
  return signal && satellite >= 0 && satellite < static_cast<int>(satellites.size());
}

}  // namespace

extern "C" {

// errors the simulator has counted, after raising its stop limit; -1 where it keeps no count
int sys_simulator_errors(int limit) {
#ifdef VERILATOR
  VerilatedContext* context = Verilated::threadContextp();
  if (limit > 0) context->errorLimit(limit);
  return context->errorCount();
#else
  (void)limit;
  return -1;
#endif
}

// the first alternating bits give every bit edge a sign change, so bit sync needs few bits
void sys_add_satellite(int prn, double cn0, double doppler, double rate, double code_phase, int bit_offset,
                       int alternating) {
  sacq::TrackSatellite s;
  s.prn = prn;
  s.cn0 = cn0;
  s.doppler = doppler;
  s.doppler_rate = rate;
  s.code_phase = code_phase;
  s.carrier_phase = 0.1 * prn;
  s.bit_epoch_offset = bit_offset;
  for (int k = 0; k < alternating; ++k) s.bits.push_back(k % 2 == 0 ? 1 : -1);
  satellites.push_back(s);
}

int sys_start(long long seed) {
  try {
    signal = std::make_unique<sacq::TrackSignal>(sacq::TrackConfig{}, satellites, static_cast<uint64_t>(seed));
  } catch (const std::exception& error) {
    std::printf("tb_system: error: %s\n", error.what());
    return -1;
  }
  block_first = UINT64_MAX;
  for (const sacq::TrackSatellite& s : satellites)
    std::printf("tb_system: satellite prn %d cn0 %.1f doppler %.1f Hz rate %.2f Hz/s code %.3f chips bit offset %d\n",
                s.prn, s.cn0, s.doppler, s.doppler_rate, s.code_phase, s.bit_epoch_offset);
  return 0;
}

int sys_sample(long long count) {
  if (!signal || count < 0) return 0;
  const uint64_t n = static_cast<uint64_t>(count);
  const uint64_t first = n / kBlock * kBlock;
  if (first != block_first) {
    block.resize(kBlock);
    signal->generate(first, kBlock, block.data());
    block_first = first;
  }
  return block[n - first];
}

// code RAM word w of a slot: chips 32 w to 32 w + 31, chip c in bit c mod 32
unsigned sys_code_word(int prn, int word) {
  if (word < 0 || word >= 32) return 0;
  std::vector<uint8_t> chips;
  try {
    chips = sacq::code_chips(prn);
  } catch (const std::exception&) {
    return 0;
  }
  uint32_t value = 0;
  for (int bit = 0; bit < 32; ++bit) {
    const int chip = 32 * word + bit;
    if (chip < sacq::kCodeLength && chips[chip]) value |= 1u << bit;
  }
  return value;
}

int sys_g2(int prn) {
  try {
    return sacq::g2_initial_state(prn);
  } catch (const std::exception&) {
    return -1;
  }
}

long long sys_epoch(int satellite, long long n) {
  if (!valid(satellite) || n < 0) return -1;
  return signal->epoch(satellite, static_cast<uint64_t>(n));
}

long long sys_epoch_sample(int satellite, long long epoch) {
  if (!valid(satellite) || epoch < 0) return -1;
  return static_cast<long long>(signal->epoch_sample(satellite, epoch));
}

long long sys_bit_index(int satellite, long long n) {
  if (!valid(satellite) || n < 0) return -1;
  return signal->bit_index(satellite, static_cast<uint64_t>(n));
}

int sys_bit_value(int satellite, long long index) {
  if (!valid(satellite)) return 0;
  return signal->bit_value(satellite, index);
}

double sys_doppler(int satellite, long long n) {
  if (!valid(satellite) || n < 0) return 0.0;
  return signal->doppler(satellite, static_cast<uint64_t>(n));
}

}  // extern "C"
