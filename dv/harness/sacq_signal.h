#ifndef SACQ_SIGNAL_H
#define SACQ_SIGNAL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <optional>
#include <random>
#include <string>
#include <vector>

namespace sacq {

// front-end constants
constexpr double kSampleRate = 16.368e6;
constexpr double kIntermediateFrequency = 4.092e6;
constexpr double kChipRate = 1.023e6;
constexpr double kCarrierFrequency = 1575.42e6;
constexpr int kCodeLength = 1023;
constexpr int kSamplesPerMs = 16368;
constexpr int kSamplesPerDataBit = 20 * kSamplesPerMs;
constexpr int kWordsPerBank = 256;
constexpr int kSamplesPerWord = 64;

// 2-bit front-end sample: bit 1 is the sign (1 = negative), bit 0 the
// magnitude (1 = 3, 0 = 1)
inline int sample_value(uint8_t code) { return ((code & 2) ? -1 : 1) * ((code & 1) ? 3 : 1); }

std::vector<uint8_t> gold_code(int prn);

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  double uniform();
  double gaussian();
  uint64_t next() { return engine_(); }

 private:
  std::mt19937_64 engine_;
  bool has_spare_ = false;
  double spare_ = 0.0;
};

// unset optional fields are drawn from the parameter stream
struct SignalSpec {
  std::vector<uint8_t> code;
  int prn = 0;
  std::optional<double> code_delay;
  std::optional<double> doppler;
  double cn0 = 45.0;
  std::optional<double> carrier_phase;
  std::optional<long> first_bit_edge;
  std::vector<int> data_signs;
  bool data = true;
};

struct SignalTruth {
  int prn = 0;
  double code_delay = 0.0;
  double doppler = 0.0;
  double cn0 = 0.0;
  double amplitude = 0.0;
  double carrier_phase = 0.0;
  long first_bit_edge = 0;
  std::vector<int> data_signs;
};

struct SnapshotConfig {
  size_t samples = 4 * kSamplesPerMs;
  double sigma = 1.0;
  bool noise = true;
  double threshold = 1.0;
  double intermediate_frequency = kIntermediateFrequency;
  double doppler_span = 5000.0;
};

SignalSpec gps_signal(int prn, double code_delay, double doppler, double cn0);

std::vector<double> synthesize(const SnapshotConfig& config, const std::vector<SignalSpec>& signals,
                               uint64_t seed, std::vector<SignalTruth>* truth = nullptr);

std::vector<uint8_t> quantize(const std::vector<double>& real, double threshold);

std::vector<uint8_t> generate(const SnapshotConfig& config, const std::vector<SignalSpec>& signals,
                              uint64_t seed, std::vector<SignalTruth>* truth = nullptr);

void fill(uint8_t* out, size_t count, const SnapshotConfig& config,
          const std::vector<SignalSpec>& signals, uint64_t seed,
          std::vector<SignalTruth>* truth = nullptr);

// snapshot RAM image, word[0] holds bits 63:0 and word[1] bits 127:64
using RamWord = std::array<uint64_t, 2>;
std::vector<RamWord> pack_bank(const uint8_t* samples, size_t count);
std::vector<RamWord> pack_snapshot(const std::vector<uint8_t>& samples);

std::string truth_line(const SignalTruth& truth);

}  // namespace sacq

#endif
