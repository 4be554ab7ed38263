#include "sacq_signal.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <stdexcept>

namespace sacq {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr uint64_t kNoiseStreamKey = 0x9e3779b97f4a7c15ULL;

// G2 output taps per PRN, numbered 1 to 10
constexpr int kG2Taps[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
    {3, 10}, {2, 3}, {3, 4}, {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10},
    {1, 4}, {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9}, {1, 3}, {4, 6},
    {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};

long floor_mod(long value, long modulus) {
  long r = value % modulus;
  return r < 0 ? r + modulus : r;
}

}  // namespace

std::vector<uint8_t> gold_code(int prn) {
  if (prn < 1 || prn > 32) throw std::invalid_argument("prn must be 1 to 32");
  int g1[10], g2[10];
  for (int i = 0; i < 10; ++i) g1[i] = g2[i] = 1;
  const int tap_a = kG2Taps[prn - 1][0] - 1;
  const int tap_b = kG2Taps[prn - 1][1] - 1;

  std::vector<uint8_t> code(kCodeLength);
  for (int chip = 0; chip < kCodeLength; ++chip) {
    code[chip] = static_cast<uint8_t>(g1[9] ^ g2[tap_a] ^ g2[tap_b]);
    const int g1_feedback = g1[2] ^ g1[9];
    const int g2_feedback = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
    for (int i = 9; i > 0; --i) {
      g1[i] = g1[i - 1];
      g2[i] = g2[i - 1];
    }
    g1[0] = g1_feedback;
    g2[0] = g2_feedback;
  }
  return code;
}

double Random::uniform() {
  return static_cast<double>(engine_() >> 11) * 0x1.0p-53;
}

double Random::gaussian() {
  if (has_spare_) {
    has_spare_ = false;
    return spare_;
  }
  const double u1 = 1.0 - uniform();
  const double u2 = uniform();
  const double radius = std::sqrt(-2.0 * std::log(u1));
  const double angle = kTwoPi * u2;
  spare_ = radius * std::sin(angle);
  has_spare_ = true;
  return radius * std::cos(angle);
}

SignalSpec gps_signal(int prn, double code_delay, double doppler, double cn0) {
  SignalSpec spec;
  spec.code = gold_code(prn);
  spec.prn = prn;
  spec.code_delay = code_delay;
  spec.doppler = doppler;
  spec.cn0 = cn0;
  return spec;
}

std::vector<double> synthesize(const SnapshotConfig& config, const std::vector<SignalSpec>& signals,
                               uint64_t seed, std::vector<SignalTruth>* truth) {
  const size_t count = config.samples;
  std::vector<double> real(count, 0.0);
  Random parameters(seed);
  Random noise(seed ^ kNoiseStreamKey);
  const double noise_density = 2.0 * config.sigma * config.sigma / kSampleRate;
  const long bit_count = static_cast<long>(count / kSamplesPerDataBit) + 2;
  if (truth) truth->clear();

  for (const SignalSpec& spec : signals) {
    if (spec.code.size() != static_cast<size_t>(kCodeLength))
      throw std::invalid_argument("code must hold 1023 chips");

    // every draw is taken even when overridden, so one override leaves the rest unchanged
    const double drawn_delay = parameters.uniform() * kSamplesPerMs;
    const double drawn_doppler = (2.0 * parameters.uniform() - 1.0) * config.doppler_span;
    const double drawn_phase = parameters.uniform() * kTwoPi;
    const long drawn_edge = static_cast<long>(parameters.uniform() * kSamplesPerDataBit);
    std::vector<int> signs(bit_count);
    for (long i = 0; i < bit_count; ++i) signs[i] = parameters.uniform() < 0.5 ? -1 : 1;

    SignalTruth t;
    t.prn = spec.prn;
    t.code_delay = spec.code_delay.value_or(drawn_delay);
    t.doppler = spec.doppler.value_or(drawn_doppler);
    t.cn0 = spec.cn0;
    t.carrier_phase = spec.carrier_phase.value_or(drawn_phase);
    t.first_bit_edge = spec.first_bit_edge.value_or(drawn_edge);
    if (!spec.data) {
      signs.assign(bit_count, 1);
    } else {
      for (size_t i = 0; i < spec.data_signs.size() && i < signs.size(); ++i)
        signs[i] = spec.data_signs[i] < 0 ? -1 : 1;
    }
    t.data_signs = signs;
    const double carrier_power = std::pow(10.0, spec.cn0 / 10.0) * noise_density;
    t.amplitude = std::sqrt(2.0 * carrier_power);

    // chip rate over sample rate is exactly 1/16 at zero Doppler, so chip
    // edges land on whole samples for a whole-sample delay
    const double chips_per_sample = (kChipRate / kSampleRate) * (1.0 + t.doppler / kCarrierFrequency);
    const double frequency = config.intermediate_frequency + t.doppler;
    int chip_value[kCodeLength];
    for (int i = 0; i < kCodeLength; ++i) chip_value[i] = spec.code[i] ? -1 : 1;

    for (size_t n = 0; n < count; ++n) {
      const double offset = static_cast<double>(n) - t.code_delay;
      const long chip = floor_mod(static_cast<long>(std::floor(offset * chips_per_sample)), kCodeLength);
      const long bit = (static_cast<long>(n) - t.first_bit_edge + kSamplesPerDataBit) / kSamplesPerDataBit;
      const double cycles = frequency * static_cast<double>(n) / kSampleRate;
      const double phase = kTwoPi * (cycles - std::floor(cycles)) + t.carrier_phase;
      real[n] += t.amplitude * signs[bit] * chip_value[chip] * std::cos(phase);
    }
    if (truth) truth->push_back(t);
  }

  if (config.noise)
    for (size_t n = 0; n < count; ++n) real[n] += config.sigma * noise.gaussian();
  return real;
}

std::vector<uint8_t> quantize(const std::vector<double>& real, double threshold) {
  std::vector<uint8_t> codes(real.size());
  for (size_t n = 0; n < real.size(); ++n) {
    const uint8_t sign = real[n] < 0.0;
    const uint8_t magnitude = std::fabs(real[n]) >= threshold;
    codes[n] = static_cast<uint8_t>((sign << 1) | magnitude);
  }
  return codes;
}

std::vector<uint8_t> generate(const SnapshotConfig& config, const std::vector<SignalSpec>& signals,
                              uint64_t seed, std::vector<SignalTruth>* truth) {
  return quantize(synthesize(config, signals, seed, truth), config.threshold * config.sigma);
}

void fill(uint8_t* out, size_t count, const SnapshotConfig& config,
          const std::vector<SignalSpec>& signals, uint64_t seed, std::vector<SignalTruth>* truth) {
  SnapshotConfig sized = config;
  sized.samples = count;
  const std::vector<uint8_t> codes = generate(sized, signals, seed, truth);
  for (size_t n = 0; n < count; ++n) out[n] = codes[n];
}

std::vector<RamWord> pack_bank(const uint8_t* samples, size_t count) {
  if (count > static_cast<size_t>(kSamplesPerMs)) throw std::invalid_argument("bank holds 16368 samples");
  std::vector<RamWord> words(kWordsPerBank, RamWord{0, 0});
  for (size_t i = 0; i < count; ++i) {
    const size_t bit = 2 * (i % kSamplesPerWord);
    words[i / kSamplesPerWord][bit / 64] |= static_cast<uint64_t>(samples[i] & 3) << (bit % 64);
  }
  return words;
}

std::vector<RamWord> pack_snapshot(const std::vector<uint8_t>& samples) {
  std::vector<RamWord> image;
  for (size_t start = 0; start < samples.size(); start += kSamplesPerMs) {
    const size_t count = std::min(samples.size() - start, static_cast<size_t>(kSamplesPerMs));
    const std::vector<RamWord> bank = pack_bank(samples.data() + start, count);
    image.insert(image.end(), bank.begin(), bank.end());
  }
  return image;
}

std::string truth_line(const SignalTruth& truth) {
  char text[256];
  std::snprintf(text, sizeof(text),
                "prn %d delay %.6f doppler %.3f cn0 %.2f amplitude %.6e phase %.6f edge %ld",
                truth.prn, truth.code_delay, truth.doppler, truth.cn0, truth.amplitude,
                truth.carrier_phase, truth.first_bit_edge);
  return text;
}

}  // namespace sacq
