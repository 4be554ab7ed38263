#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "sacq_model.h"
#include "sacq_signal.h"

namespace {

constexpr int kBankWords = 256;
constexpr int kWordSamples = 64;
constexpr int kSlots = 64;

sacq_model::Snapshot snapshot;
sacq_model::CodeRam code(kSlots);
sacq_model::FineResult result;
int snapshot_banks = 0;

// the bits past the last sample of a bank are never read as samples, so they hold junk
std::vector<uint64_t> junk_bits;

void set_samples(const std::vector<uint8_t>& samples, int banks, uint64_t seed) {
  snapshot.samples = samples;
  snapshot.samples.resize(static_cast<size_t>(banks) * sacq_model::kSamplesPerMs, 0);
  snapshot.filled_banks = banks;
  snapshot.capture_ended = true;
  snapshot_banks = banks;
  std::mt19937_64 engine(seed ^ 0x5deece66dULL);
  junk_bits.assign(static_cast<size_t>(banks) * 2, 0);
  for (uint64_t& bits : junk_bits) bits = engine();
}

}  // namespace

// uniform: every 2-bit code equally likely; otherwise Gaussian noise through the front-end quantizer
extern "C" void tb_fine_snapshot_noise(int banks, long long seed, int uniform) {
  const size_t count = static_cast<size_t>(banks) * sacq_model::kSamplesPerMs;
  std::vector<uint8_t> samples(count);
  if (uniform) {
    std::mt19937_64 engine(static_cast<uint64_t>(seed));
    for (uint8_t& sample : samples) sample = static_cast<uint8_t>(engine() & 3);
  } else {
    sacq::SnapshotConfig config;
    config.samples = count;
    samples = sacq::generate(config, {}, static_cast<uint64_t>(seed));
  }
  set_samples(samples, banks, static_cast<uint64_t>(seed));
}

// every sample the same 2-bit code
extern "C" void tb_fine_snapshot_constant(int banks, int sample) {
  const size_t count = static_cast<size_t>(banks) * sacq_model::kSamplesPerMs;
  set_samples(std::vector<uint8_t>(count, static_cast<uint8_t>(sample & 3)), banks, static_cast<uint64_t>(sample));
}

// one satellite at a whole-sample code delay, without data bits; cn0 <= 0 means no noise,
// and then the quantizer threshold sits at 0.7 of the carrier amplitude
extern "C" void tb_fine_snapshot_signal(int banks, long long seed, int prn, int delay, double doppler,
                                        double intermediate, double cn0) {
  sacq::SnapshotConfig config;
  config.samples = static_cast<size_t>(banks) * sacq_model::kSamplesPerMs;
  config.intermediate_frequency = intermediate;
  config.noise = cn0 > 0.0;
  sacq::SignalSpec spec = sacq::gps_signal(prn, static_cast<double>(delay), doppler, cn0 > 0.0 ? cn0 : 45.0);
  spec.data = false;
  std::vector<sacq::SignalTruth> truth;
  const std::vector<double> real = sacq::synthesize(config, {spec}, static_cast<uint64_t>(seed), &truth);
  const double threshold = config.noise ? config.threshold * config.sigma : 0.7 * truth.at(0).amplitude;
  set_samples(sacq::quantize(real, threshold), banks, static_cast<uint64_t>(seed));
}

// half 0 holds bits 63:0 of the 128-bit word, sample i of the word in bits 2i+1:2i
extern "C" long long tb_fine_snap_half(int bank, int address, int half) {
  if (bank < 0 || bank >= snapshot_banks || address < 0 || address >= kBankWords || half < 0 || half > 1)
    return 0;
  uint64_t bits = 0;
  const size_t base = static_cast<size_t>(bank) * sacq_model::kSamplesPerMs +
                      static_cast<size_t>(address) * kWordSamples + static_cast<size_t>(half) * 32;
  for (int i = 0; i < 32; ++i) {
    if (address * kWordSamples + half * 32 + i >= sacq_model::kSamplesPerMs) {
      const uint64_t keep = (uint64_t{1} << (2 * i)) - 1;
      bits = (bits & keep) | (junk_bits[static_cast<size_t>(bank) * 2 + half] & ~keep);
      break;
    }
    bits |= static_cast<uint64_t>(snapshot.samples[base + i] & 3) << (2 * i);
  }
  return static_cast<long long>(bits);
}

extern "C" void tb_fine_code_gold(int slot, int prn) {
  if (slot < 0 || slot >= kSlots) return;
  code.load_bits(slot, sacq::gold_code(prn));
}

// pattern 0: every chip bit 0, 1: every chip bit 1, 2: random; bit 31 of word 31 is junk in each
extern "C" void tb_fine_code_fill(int slot, int pattern, long long seed) {
  if (slot < 0 || slot >= kSlots) return;
  std::mt19937_64 engine(static_cast<uint64_t>(seed));
  for (int word = 0; word < sacq_model::kCodeWords; ++word) {
    uint32_t bits = pattern == 0 ? 0u : pattern == 1 ? 0xffffffffu : static_cast<uint32_t>(engine());
    if (word == sacq_model::kCodeWords - 1) bits = (bits & 0x7fffffffu) | static_cast<uint32_t>(engine() << 31);
    code.slots[slot][word] = bits;
  }
}

extern "C" int tb_fine_code_word(int slot, int word) {
  if (slot < 0 || slot >= kSlots || word < 0 || word >= sacq_model::kCodeWords) return 0;
  return static_cast<int>(code.slots[slot][word]);
}

// returns 0 when the model refused the command
extern "C" int tb_fine_expect(int slot, int m, int start, int doppler, int if_step, long long* peak, int* tap,
                              int* row) {
  if (slot < 0 || slot >= kSlots || m < 1 || m > snapshot_banks) return 0;
  try {
    sacq_model::fine_bank(snapshot, code, slot, m, start, doppler, static_cast<uint32_t>(if_step), result);
  } catch (const std::exception&) {
    return 0;
  }
  *peak = static_cast<long long>(result.peak);
  *tap = result.tap;
  *row = result.row;
  return 1;
}

// the sums of the last command given to tb_fine_expect
extern "C" long long tb_fine_cell(int row, int tap) {
  if (row < 0 || row >= sacq_model::kFineRows || tap < 0 || tap >= sacq_model::kFineTaps) return -1;
  return static_cast<long long>(result.sums[row][tap]);
}
