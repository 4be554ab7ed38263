#include <cmath>
#include <cstdio>
#include <vector>

#include "sacq_signal.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char* name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name);
  }
}

// first ten chips of each PRN in octal, from the GPS interface specification
const int kFirstChipsOctal[32] = {01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454,
                                  01626, 01504, 01642, 01750, 01764, 01772, 01775, 01776,
                                  01156, 01467, 01633, 01715, 01746, 01763, 01063, 01706,
                                  01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712};

void test_gold_codes() {
  const std::vector<uint8_t> prn1 = sacq::gold_code(1);
  const uint8_t expected[10] = {1, 1, 0, 0, 1, 0, 0, 0, 0, 0};
  bool match = true;
  for (int i = 0; i < 10; ++i) match &= prn1[i] == expected[i];
  check(match, "prn 1 starts 1100100000");

  std::vector<std::vector<int>> values(32);
  for (int prn = 1; prn <= 32; ++prn) {
    const std::vector<uint8_t> code = sacq::gold_code(prn);
    int head = 0;
    for (int i = 0; i < 10; ++i) head = (head << 1) | code[i];
    char name[64];
    std::snprintf(name, sizeof(name), "prn %d first chips octal", prn);
    check(head == kFirstChipsOctal[prn - 1], name);
    int ones = 0;
    for (uint8_t bit : code) ones += bit;
    std::snprintf(name, sizeof(name), "prn %d balance", prn);
    check(ones == 512, name);
    for (uint8_t bit : code) values[prn - 1].push_back(1 - 2 * bit);
  }

  // correlations of Gold codes take only the values -1, -65 and 63
  bool three_valued = true;
  bool peak = true;
  for (int a = 0; a < 32; ++a) {
    for (int b = a; b < 32; ++b) {
      for (int shift = 0; shift < sacq::kCodeLength; ++shift) {
        int sum = 0;
        for (int i = 0; i < sacq::kCodeLength; ++i)
          sum += values[a][i] * values[b][(i + shift) % sacq::kCodeLength];
        if (a == b && shift == 0) peak &= sum == sacq::kCodeLength;
        else three_valued &= sum == -1 || sum == -65 || sum == 63;
      }
    }
  }
  check(peak, "autocorrelation peak 1023");
  check(three_valued, "correlations three-valued");
}

void test_noise() {
  sacq::Random random(12345);
  const int count = 1 << 20;
  double sum = 0.0, square = 0.0, fourth = 0.0;
  for (int i = 0; i < count; ++i) {
    const double x = random.gaussian();
    sum += x;
    square += x * x;
    fourth += x * x * x * x;
  }
  const double mean = sum / count;
  const double variance = square / count - mean * mean;
  check(std::fabs(mean) < 0.005, "noise mean");
  check(std::fabs(variance - 1.0) < 0.01, "noise variance");
  check(std::fabs(fourth / count - 3.0) < 0.05, "noise kurtosis");

  sacq::SnapshotConfig config;
  config.samples = 1 << 20;
  const std::vector<uint8_t> codes = sacq::generate(config, {}, 7);
  long large = 0, negative = 0;
  for (uint8_t code : codes) {
    large += code & 1;
    negative += (code >> 1) & 1;
  }
  // P(|x| >= 1 sigma) = 0.3173
  check(std::fabs(static_cast<double>(large) / codes.size() - 0.3173) < 0.003, "magnitude fraction");
  check(std::fabs(static_cast<double>(negative) / codes.size() - 0.5) < 0.003, "sign fraction");
}

void test_carrier_power() {
  sacq::SnapshotConfig config;
  config.samples = 4 * sacq::kSamplesPerMs;
  config.noise = false;
  sacq::SignalSpec spec = sacq::gps_signal(5, 1000.0, 1250.0, 45.0);
  std::vector<sacq::SignalTruth> truth;
  const std::vector<double> real = sacq::synthesize(config, {spec}, 3, &truth);
  double power = 0.0;
  for (double x : real) power += x * x;
  power /= real.size();
  const double expected = std::pow(10.0, 4.5) * 2.0 / sacq::kSampleRate;
  check(std::fabs(power / expected - 1.0) < 0.01, "carrier power from cn0");
  check(truth.size() == 1 && std::fabs(truth[0].amplitude - std::sqrt(2.0 * expected)) < 1e-12,
        "amplitude truth");
}

void test_code_timing() {
  // no data and no Doppler: the sign of r / cos gives the chip
  sacq::SnapshotConfig config;
  config.samples = sacq::kSamplesPerMs + 200;
  config.noise = false;
  sacq::SignalSpec spec = sacq::gps_signal(1, 100.0, 0.0, 50.0);
  spec.carrier_phase = 0.3;
  spec.data = false;
  const std::vector<double> real = sacq::synthesize(config, {spec}, 1);
  const std::vector<uint8_t> code = sacq::gold_code(1);
  bool match = true;
  for (int n = 0; n < static_cast<int>(config.samples); ++n) {
    const double carrier = std::cos(2.0 * M_PI * 0.25 * n + 0.3);
    if (std::fabs(carrier) < 0.1) continue;
    const int chip = (((n - 100) >> 4) % 1023 + 1023) % 1023;
    const int sign = (real[n] / carrier) < 0 ? 1 : 0;
    match &= sign == code[chip];
  }
  check(match, "chip i spans samples tau + 16i to tau + 16i + 15");

  // code Doppler: at +5 kHz the period shrinks by 16368 x 5000 / 1575.42e6 samples
  sacq::SnapshotConfig long_config;
  long_config.samples = 16 * sacq::kSamplesPerMs;
  long_config.noise = false;
  sacq::SignalSpec fast = sacq::gps_signal(1, 0.0, 5000.0, 50.0);
  fast.carrier_phase = 0.0;
  fast.data = false;
  const std::vector<double> moved = sacq::synthesize(long_config, {fast}, 1);
  const double period = sacq::kSamplesPerMs / (1.0 + 5000.0 / sacq::kCarrierFrequency);
  long mismatches = 0, tested = 0;
  for (int n = 15 * sacq::kSamplesPerMs; n < 16 * sacq::kSamplesPerMs; ++n) {
    const double carrier = std::cos(2.0 * M_PI * (sacq::kIntermediateFrequency + 5000.0) * n / sacq::kSampleRate);
    if (std::fabs(carrier) < 0.2) continue;
    const double position = std::fmod(n, period) / period * 1023.0;
    const double edge_distance = std::fabs(position - std::round(position));
    if (edge_distance < 0.01) continue;
    const int chip = static_cast<int>(position) % 1023;
    ++tested;
    mismatches += ((moved[n] / carrier) < 0 ? 1 : 0) != code[chip];
  }
  check(tested > 8000 && mismatches == 0, "code Doppler period");
}

void test_data_edges() {
  sacq::SnapshotConfig config;
  config.samples = 48 * sacq::kSamplesPerMs;
  config.noise = false;
  sacq::SignalSpec spec = sacq::gps_signal(3, 0.0, 0.0, 50.0);
  spec.carrier_phase = 0.0;
  spec.first_bit_edge = 5000;
  spec.data_signs = {1, -1, 1, 1};
  std::vector<sacq::SignalTruth> truth;
  const std::vector<double> real = sacq::synthesize(config, {spec}, 9, &truth);
  sacq::SignalSpec plain = spec;
  plain.data = false;
  const std::vector<double> reference = sacq::synthesize(config, {plain}, 9);
  bool match = true;
  for (int n = 0; n < static_cast<int>(config.samples); ++n) {
    const int expected = n < 5000 ? 1 : (n < 5000 + sacq::kSamplesPerDataBit ? -1 : 1);
    match &= real[n] == expected * reference[n];
  }
  check(match, "data signs change at the edge and every 20 ms");

  // drawn edges spread over 20 ms
  double sum = 0.0;
  const int trials = 400;
  for (int seed = 0; seed < trials; ++seed) {
    sacq::SnapshotConfig tiny;
    tiny.samples = 16;
    tiny.noise = false;
    std::vector<sacq::SignalTruth> drawn;
    sacq::synthesize(tiny, {sacq::gps_signal(1, 0.0, 0.0, 40.0)}, seed, &drawn);
    sum += static_cast<double>(drawn[0].first_bit_edge) / sacq::kSamplesPerDataBit;
  }
  check(std::fabs(sum / trials - 0.5) < 0.05, "edge offset uniform");
}

void test_packing() {
  std::vector<uint8_t> samples(sacq::kSamplesPerMs + 64);
  for (size_t i = 0; i < samples.size(); ++i) samples[i] = static_cast<uint8_t>((i * 7 + i / 64) & 3);
  const std::vector<sacq::RamWord> image = sacq::pack_snapshot(samples);
  check(image.size() == 2 * sacq::kWordsPerBank, "two banks of 256 words");
  bool match = true;
  for (size_t i = 0; i < samples.size(); ++i) {
    const size_t bank = i / sacq::kSamplesPerMs;
    const size_t index = i % sacq::kSamplesPerMs;
    const sacq::RamWord& word = image[bank * sacq::kWordsPerBank + index / 64];
    const unsigned bit = 2 * (index % 64);
    const uint64_t half = bit < 64 ? word[0] : word[1];
    match &= ((half >> (bit % 64)) & 3) == samples[i];
  }
  check(match, "sample positions");
  check((image[255][1] >> 32) == 0 && (image[255][1] & 0xffffffffULL) != 0,
        "word 255 holds 48 samples");
  check(image[256 + 1][0] == 0 && image[256 + 1][1] == 0, "short bank padded with zeros");
}

void test_reproducible() {
  sacq::SnapshotConfig config;
  config.samples = 20000;
  const std::vector<sacq::SignalSpec> signals = {sacq::gps_signal(7, 321.5, -2250.0, 44.0)};
  check(sacq::generate(config, signals, 42) == sacq::generate(config, signals, 42), "same seed same samples");
  check(sacq::generate(config, signals, 42) != sacq::generate(config, signals, 43), "seed changes samples");
}

}  // namespace

int main() {
  test_gold_codes();
  test_noise();
  test_carrier_power();
  test_code_timing();
  test_data_edges();
  test_packing();
  test_reproducible();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
