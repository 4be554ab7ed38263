#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <set>
#include <vector>

#include "sacq_signal.h"
#include "sacq_track_signal.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char* name) {
  std::printf("%-4s %s\n", condition ? "ok" : "FAIL", name);
  if (condition) ++passed;
  else ++failed;
}

// prints the measured value against its limit, then checks it
void check_within(const char* name, double value, double expected, double tolerance) {
  const bool ok = std::fabs(value - expected) <= tolerance;
  std::printf("%-4s %-48s %.9g (expected %.9g +- %.3g)\n", ok ? "ok" : "FAIL", name, value, expected, tolerance);
  if (ok) ++passed;
  else ++failed;
}

int first_ten(const std::vector<uint8_t>& chips) {
  int value = 0;
  for (int i = 0; i < 10; ++i) value = (value << 1) | chips[i];
  return value;
}

int reverse_ten(int value) {
  int out = 0;
  for (int i = 0; i < 10; ++i) out |= ((value >> i) & 1) << (9 - i);
  return out;
}

std::vector<int> all_prns() {
  std::vector<int> prns;
  for (int prn = 1; prn <= 32; ++prn) prns.push_back(prn);
  for (int prn = 120; prn <= 158; ++prn) prns.push_back(prn);
  for (int prn = 193; prn <= 202; ++prn) prns.push_back(prn);
  return prns;
}

// replica of one satellite built only from the truth functions
struct Replica {
  double value;
  double quadrature;
};

Replica replica(const sacq::TrackSignal& signal, int satellite, uint64_t n, const std::vector<uint8_t>& chips,
                bool data, double code_offset = 0.0) {
  const double intermediate = signal.config().intermediate_frequency;
  const double if_cycles = std::fmod(intermediate / sacq::kSampleRate * static_cast<double>(n), 1.0);
  const double carrier = signal.carrier_phase(satellite, n);
  const double angle = 2.0 * M_PI * (if_cycles + (carrier - std::floor(carrier)));
  const double code = signal.code_phase(satellite, n) + code_offset;
  const long chip = static_cast<long>(std::floor(code)) % sacq::kCodeLength;
  double sign = chips[(chip + sacq::kCodeLength) % sacq::kCodeLength] ? -1.0 : 1.0;
  if (data) sign *= signal.bit(satellite, n);
  return {sign * std::cos(angle), sign * std::sin(angle)};
}

void test_codes() {
  for (int prn = 1; prn <= 32; ++prn) {
    char name[64];
    std::snprintf(name, sizeof(name), "prn %d equals the phase-selector code", prn);
    check(sacq::code_chips(prn) == sacq::gold_code(prn), name);
  }
  const int prn1 = first_ten(sacq::code_chips(1));
  std::printf("prn 1 first ten chips octal %o\n", prn1);
  check(prn1 == 01440, "prn 1 first ten chips octal 1440");

  // IS-GPS-200H, Table 6-I (sheet 2 of 5): initial G2 setting and first ten chips, octal
  const int sbas_prn[6] = {120, 121, 122, 123, 124, 125};
  const int sbas_delay[6] = {145, 175, 52, 21, 237, 235};
  const int sbas_setting[6] = {01106, 01241, 00267, 00232, 01617, 01076};
  const int sbas_chips[6] = {00671, 00536, 01510, 01545, 00160, 00701};
  for (int i = 0; i < 6; ++i) {
    const int prn = sbas_prn[i];
    const int chips = first_ten(sacq::code_chips(prn));
    const int setting = reverse_ten(sacq::g2_initial_state(prn));
    std::printf("prn %d delay %d first chips %04o setting %04o (published %04o %04o)\n", prn, sacq::g2_delay(prn),
                chips, setting, sbas_chips[i], sbas_setting[i]);
    char name[64];
    std::snprintf(name, sizeof(name), "prn %d published delay, chips and setting", prn);
    check(sacq::g2_delay(prn) == sbas_delay[i] && chips == sbas_chips[i] && setting == sbas_setting[i], name);
  }

  // registers loaded with the initial state, G1 from all ones
  std::vector<std::vector<int>> values;
  std::set<std::vector<uint8_t>> distinct;
  bool loaded = true;
  bool complement = true;
  for (int prn : all_prns()) {
    const std::vector<uint8_t> code = sacq::code_chips(prn);
    const uint16_t state = sacq::g2_initial_state(prn);
    int g1[10], g2[10];
    for (int i = 0; i < 10; ++i) {
      g1[i] = 1;
      g2[i] = (state >> (9 - i)) & 1;
    }
    for (int t = 0; t < sacq::kCodeLength; ++t) {
      loaded &= code[t] == (g1[9] ^ g2[9]);
      const int f1 = g1[2] ^ g1[9];
      const int f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
      for (int i = 9; i > 0; --i) {
        g1[i] = g1[i - 1];
        g2[i] = g2[i - 1];
      }
      g1[0] = f1;
      g2[0] = f2;
    }
    complement &= first_ten(code) == (reverse_ten(state) ^ 0x3ff);
    distinct.insert(code);
    std::vector<int> signs;
    for (uint8_t chip : code) signs.push_back(1 - 2 * chip);
    values.push_back(signs);
  }
  check(loaded, "codes from the loaded initial state");
  check(complement, "first ten chips are the complement of the initial setting");
  check(distinct.size() == values.size(), "81 distinct codes");

  // Gold family: against itself and prn 1 only the values -1, -65 and 63 off the peak
  bool three_valued = true;
  for (size_t a = 0; a < values.size(); ++a) {
    for (int shift = 0; shift < sacq::kCodeLength; ++shift) {
      int self = 0, cross = 0;
      for (int i = 0; i < sacq::kCodeLength; ++i) {
        const int other = values[a][(i + shift) % sacq::kCodeLength];
        self += values[a][i] * other;
        cross += values[0][i] * other;
      }
      if (shift == 0) three_valued &= self == sacq::kCodeLength;
      else three_valued &= self == -1 || self == -65 || self == 63;
      if (a > 0) three_valued &= cross == -1 || cross == -65 || cross == 63;
    }
  }
  check(three_valued, "correlations three-valued for every prn");
}

void test_normal() {
  sacq::NoiseStream random(2024);
  const long count = 1 << 23;
  const double limits[7] = {0.05, 0.25, 0.5, 1.0, 2.0, 3.0, 4.0};
  long beyond[7] = {0, 0, 0, 0, 0, 0, 0};
  double sum = 0.0, square = 0.0, fourth = 0.0;
  for (long i = 0; i < count; ++i) {
    const double x = random.normal();
    sum += x;
    square += x * x;
    fourth += x * x * x * x;
    for (int k = 0; k < 7; ++k) beyond[k] += std::fabs(x) >= limits[k];
  }
  check_within("normal mean", sum / count, 0.0, 5.0 / std::sqrt(count));
  check_within("normal variance", square / count, 1.0, 5.0 * std::sqrt(2.0 / count));
  check_within("normal fourth moment", fourth / count, 3.0, 5.0 * std::sqrt(96.0 / count));
  for (int k = 0; k < 7; ++k) {
    const double p = std::erfc(limits[k] / std::sqrt(2.0));
    char name[64];
    std::snprintf(name, sizeof(name), "normal P(|x| >= %.2f)", limits[k]);
    check_within(name, static_cast<double>(beyond[k]) / count, p, 5.0 * std::sqrt(p * (1.0 - p) / count));
  }
}

// the snapshot harness at constant Doppler must give the same samples
void test_snapshot_convention() {
  struct Case {
    int prn;
    double delay;
    double doppler;
    double phase;
  };
  const Case cases[3] = {{5, 1000.25, 1250.0, 0.7}, {17, 9000.0, -3400.0, 4.0}, {30, 123.7, 4990.0, 2.2}};
  for (const Case& c : cases) {
    sacq::SnapshotConfig snapshot;
    snapshot.samples = 4 * sacq::kSamplesPerMs;
    snapshot.noise = false;
    sacq::SignalSpec spec = sacq::gps_signal(c.prn, c.delay, c.doppler, 45.0);
    spec.carrier_phase = c.phase;
    spec.data = false;
    const std::vector<double> reference = sacq::synthesize(snapshot, {spec}, 1);

    const double chips_per_sample = sacq::kChipRate / sacq::kSampleRate * (1.0 + c.doppler / sacq::kCarrierFrequency);
    sacq::TrackSatellite satellite;
    satellite.prn = c.prn;
    satellite.cn0 = 45.0;
    satellite.doppler = c.doppler;
    satellite.code_phase = std::fmod(sacq::kCodeLength - c.delay * chips_per_sample, sacq::kCodeLength);
    satellite.carrier_phase = c.phase / (2.0 * M_PI);
    satellite.bits.assign(4, 1);
    sacq::TrackConfig config;
    config.noise = false;
    sacq::TrackSignal signal(config, {satellite}, 1);
    std::vector<double> real(snapshot.samples);
    signal.synthesize(0, real.size(), real.data());

    double worst = 0.0;
    for (size_t n = 0; n < real.size(); ++n) worst = std::max(worst, std::fabs(real[n] - reference[n]));
    char name[96];
    std::snprintf(name, sizeof(name), "prn %d largest difference to snapshot / A", c.prn);
    check_within(name, worst / signal.amplitude(0), 0.0, 1e-3);
  }
}

void test_truth() {
  sacq::TrackSatellite satellite;
  satellite.prn = 140;
  satellite.doppler = -2750.5;
  satellite.doppler_rate = 35.0;
  satellite.code_phase = 711.8125;
  satellite.carrier_phase = 0.3;
  sacq::TrackConfig config;
  sacq::TrackSignal signal(config, {satellite}, 5);

  check(signal.code_phase(0, 0) == 711.8125 && signal.carrier_phase(0, 0) == 0.3 && signal.doppler(0, 0) == -2750.5,
        "truth at sample 0 is the set value");

  double carrier_error = 0.0, code_error = 0.0;
  const uint64_t points[4] = {20000, 1000000, 300000001, 900000000};
  const uint64_t step = sacq::kSamplesPerMs;
  for (uint64_t n : points) {
    const double dt = 2.0 * step / sacq::kSampleRate;
    const double frequency = (signal.carrier_phase(0, n + step) - signal.carrier_phase(0, n - step)) / dt;
    const double chip_rate = (signal.code_phase(0, n + step) - signal.code_phase(0, n - step)) / dt;
    const double expected_frequency = -2750.5 + 35.0 * n / sacq::kSampleRate;
    carrier_error = std::max({carrier_error, std::fabs(frequency - signal.doppler(0, n)),
                              std::fabs(signal.doppler(0, n) - expected_frequency)});
    code_error = std::max(code_error, std::fabs(chip_rate - sacq::kChipRate * (1.0 + expected_frequency /
                                                                                          sacq::kCarrierFrequency)));
  }
  check_within("carrier phase slope against Doppler, Hz", carrier_error, 0.0, 1e-4);
  check_within("code phase slope against 1.023e6 (1 + fd / L1), chips/s", code_error, 0.0, 1e-3);

  // epochs: the code phase crosses 1023 (k + 1) between the sample before and the epoch sample
  bool epochs = true;
  const long test_epochs[5] = {0, 1, 19, 4000, 55000};
  for (long k : test_epochs) {
    const uint64_t n = signal.epoch_sample(0, k);
    const double target = sacq::kCodeLength * (k + 1.0);
    epochs &= signal.code_phase(0, n) >= target && signal.code_phase(0, n - 1) < target;
    epochs &= signal.epoch(0, n) == k && signal.epoch(0, n - 1) == k - 1;
  }
  check(epochs, "epoch samples at the code phase crossings");
  const double period = (signal.epoch_sample(0, 1001) - signal.epoch_sample(0, 1)) / 1000.0;
  const double doppler = signal.doppler(0, signal.epoch_sample(0, 501));
  check_within("mean epoch spacing around epoch 500, samples", period,
               sacq::kSamplesPerMs / (1.0 + doppler / sacq::kCarrierFrequency), 0.01);

  satellite.code_phase = 0.0;
  sacq::TrackSignal aligned(config, {satellite}, 5);
  check(aligned.epoch_sample(0, 0) == 0 && aligned.epoch(0, 0) == 0, "code phase 0 puts epoch 0 at sample 0");
}

struct Correlation {
  double amplitude;
  double phase;
};

Correlation correlate(const sacq::TrackSignal& signal, int satellite, const std::vector<double>& real, uint64_t first,
                      size_t begin, size_t end, double code_offset = 0.0) {
  const std::vector<uint8_t> chips = sacq::code_chips(signal.satellites()[satellite].prn);
  double in_phase = 0.0, quadrature = 0.0, energy = 0.0;
  for (size_t i = begin; i < end; ++i) {
    const Replica r = replica(signal, satellite, first + i, chips, true, code_offset);
    in_phase += real[i] * r.value;
    quadrature += real[i] * r.quadrature;
    energy += r.value * r.value;
  }
  return {std::hypot(in_phase, quadrature) / energy, std::atan2(-quadrature, in_phase) / (2.0 * M_PI)};
}

void test_correlation() {
  std::vector<sacq::TrackSatellite> list(3);
  list[0].prn = 9;
  list[0].doppler = 3120.4;
  list[0].doppler_rate = -42.0;
  list[0].code_phase = 100.37;
  list[0].carrier_phase = 0.81;
  list[1].prn = 133;
  list[1].doppler = -4521.0;
  list[1].doppler_rate = 7.5;
  list[1].code_phase = 1022.9;
  list[1].carrier_phase = 0.05;
  list[1].bit_epoch_offset = 13;
  list[2].prn = 199;
  list[2].doppler = 250.0;
  list[2].doppler_rate = 80.0;
  list[2].code_phase = 0.0;
  list[2].carrier_phase = 0.5;
  list[2].bit_epoch_offset = 4;

  const size_t window = 10 * sacq::kSamplesPerMs;
  const uint64_t starts[2] = {0, 300000017};
  for (const sacq::TrackSatellite& satellite : list) {
    sacq::TrackConfig config;
    config.noise = false;
    sacq::TrackSignal signal(config, {satellite}, 11);
    const double amplitude = signal.amplitude(0);
    for (uint64_t first : starts) {
      std::vector<double> real(window);
      signal.synthesize(first, window, real.data());
      char name[96];

      const Correlation whole = correlate(signal, 0, real, first, 0, window);
      std::snprintf(name, sizeof(name), "prn %d at %llu amplitude / A", satellite.prn,
                    static_cast<unsigned long long>(first));
      check_within(name, whole.amplitude / amplitude, 1.0, 1e-3);
      std::snprintf(name, sizeof(name), "prn %d at %llu phase error, cycles", satellite.prn,
                    static_cast<unsigned long long>(first));
      check_within(name, whole.phase, 0.0, 1e-3);

      // half a chip early and late fall to half the peak on either side
      const Correlation early = correlate(signal, 0, real, first, 0, window, -0.5);
      const Correlation late = correlate(signal, 0, real, first, 0, window, 0.5);
      std::snprintf(name, sizeof(name), "prn %d at %llu early / A", satellite.prn,
                    static_cast<unsigned long long>(first));
      check_within(name, early.amplitude / amplitude, 0.5, 0.02);
      std::snprintf(name, sizeof(name), "prn %d at %llu (early - late) / A", satellite.prn,
                    static_cast<unsigned long long>(first));
      check_within(name, (early.amplitude - late.amplitude) / amplitude, 0.0, 0.02);

      // a line through the middle of the window at the Doppler truth leaves no phase slope
      const uint64_t middle = first + window / 2;
      const double middle_phase = signal.carrier_phase(0, middle);
      const double frequency = signal.doppler(0, middle);
      const std::vector<uint8_t> chips = sacq::code_chips(satellite.prn);
      double halves[2] = {0.0, 0.0};
      for (int half = 0; half < 2; ++half) {
        double in_phase = 0.0, quadrature = 0.0;
        for (size_t i = half * window / 2; i < (half + 1) * window / 2; ++i) {
          const uint64_t n = first + i;
          const double offset = (static_cast<double>(n) - static_cast<double>(middle)) / sacq::kSampleRate;
          const double cycles = std::fmod(config.intermediate_frequency / sacq::kSampleRate * n, 1.0) +
                                std::fmod(middle_phase, 1.0) + frequency * offset;
          const long chip = static_cast<long>(std::floor(signal.code_phase(0, n))) % sacq::kCodeLength;
          const double wipe = (chips[chip] ? -1.0 : 1.0) * signal.bit(0, n);
          in_phase += real[i] * wipe * std::cos(2.0 * M_PI * cycles);
          quadrature += real[i] * wipe * std::sin(2.0 * M_PI * cycles);
        }
        halves[half] = std::atan2(-quadrature, in_phase) / (2.0 * M_PI);
      }
      const double residual = (halves[1] - halves[0]) / (window / 2 / sacq::kSampleRate);
      std::snprintf(name, sizeof(name), "prn %d at %llu Doppler residual, Hz", satellite.prn,
                    static_cast<unsigned long long>(first));
      check_within(name, residual, 0.0, 0.2);
    }
  }
}

void test_cn0() {
  std::vector<sacq::TrackSatellite> list(2);
  list[0].prn = 7;
  list[0].cn0 = 40.0;
  list[0].doppler = 1500.0;
  list[0].doppler_rate = -20.0;
  list[0].code_phase = 300.5;
  list[1].prn = 131;
  list[1].cn0 = 46.0;
  list[1].doppler = -3210.0;
  list[1].code_phase = 12.25;
  list[1].carrier_phase = 0.4;
  list[1].bit_epoch_offset = 9;
  sacq::TrackConfig config;
  config.sigma = 2.5;
  sacq::TrackSignal signal(config, list, 77);

  const size_t total = 1000 * sacq::kSamplesPerMs;
  const size_t chunk = 10 * sacq::kSamplesPerMs;
  std::vector<std::vector<uint8_t>> chips;
  for (const sacq::TrackSatellite& s : list) chips.push_back(sacq::code_chips(s.prn));
  double cross[2] = {0.0, 0.0}, energy[2] = {0.0, 0.0}, power = 0.0;
  std::vector<double> real(chunk);
  for (size_t first = 0; first < total; first += chunk) {
    signal.synthesize(first, chunk, real.data());
    for (size_t i = 0; i < chunk; ++i) {
      power += real[i] * real[i];
      for (int s = 0; s < 2; ++s) {
        const Replica r = replica(signal, s, first + i, chips[s], true);
        cross[s] += real[i] * r.value;
        energy[s] += r.value * r.value;
      }
    }
  }

  // carrier power A^2 / 2 against the one-sided density 2 sigma^2 / fs of the white noise
  double amplitude[2], carrier_power = 0.0;
  for (int s = 0; s < 2; ++s) {
    amplitude[s] = cross[s] / energy[s];
    carrier_power += amplitude[s] * amplitude[s] / 2.0;
  }
  const double variance = power / total - carrier_power;
  check_within("noise sigma from the samples", std::sqrt(variance), config.sigma, 0.002);
  for (int s = 0; s < 2; ++s) {
    const double measured = 10.0 * std::log10((amplitude[s] * amplitude[s] / 2.0) / (2.0 * variance / sacq::kSampleRate));
    char name[64];
    std::snprintf(name, sizeof(name), "prn %d measured C/N0, dB-Hz", list[s].prn);
    check_within(name, measured, list[s].cn0, 0.3);
  }

  // quantizer: P(|x| >= sigma) = 0.3173 for noise alone
  sacq::TrackSignal noise(config, {}, 78);
  std::vector<uint8_t> codes(1 << 20);
  noise.generate(0, codes.size(), codes.data());
  long large = 0, negative = 0;
  for (uint8_t code : codes) {
    large += code & 1;
    negative += (code >> 1) & 1;
  }
  check_within("magnitude bit fraction", static_cast<double>(large) / codes.size(), 0.3173, 0.003);
  check_within("sign bit fraction", static_cast<double>(negative) / codes.size(), 0.5, 0.003);
}

void test_bit_edges() {
  const int offsets[3] = {0, 7, 19};
  const double code_phases[2] = {0.0, 517.3};
  const std::vector<int> bits = {1, -1, -1, 1, -1, 1, 1, -1};
  for (double code_phase : code_phases) {
    for (int offset : offsets) {
      sacq::TrackSatellite satellite;
      satellite.prn = 3;
      satellite.cn0 = 50.0;
      satellite.doppler = 1800.0;
      satellite.doppler_rate = 20.0;
      satellite.code_phase = code_phase;
      satellite.carrier_phase = 0.2;
      satellite.bit_epoch_offset = offset;
      satellite.bits = bits;
      sacq::TrackConfig config;
      config.noise = false;
      sacq::TrackSignal signal(config, {satellite}, 3);
      const std::vector<uint8_t> chips = sacq::code_chips(3);

      // periods whose bit is in the list: bit k covers epochs offset + 20 (k - 1) to offset + 20 k - 1
      const long last_epoch = offset + 20 * static_cast<long>(bits.size() - 1) - 1;
      const size_t total = signal.epoch_sample(0, last_epoch + 1);
      std::vector<double> real(total);
      signal.synthesize(0, total, real.data());

      double worst = 0.0;
      bool truth = true;
      long periods = 0;
      for (long k = code_phase > 0.0 ? -1 : 0; k <= last_epoch; ++k) {
        const size_t begin = k < 0 ? 0 : signal.epoch_sample(0, k);
        const size_t end = signal.epoch_sample(0, k + 1);
        const long index = static_cast<long>(std::floor((k - offset) / 20.0)) + 1;
        const int expected = bits[index];
        double in_phase = 0.0, energy = 0.0;
        for (size_t n = begin; n < end; ++n) {
          const Replica r = replica(signal, 0, n, chips, false);
          in_phase += real[n] * r.value;
          energy += r.value * r.value;
        }
        worst = std::max(worst, std::fabs(in_phase / energy / signal.amplitude(0) - expected));
        truth &= signal.bit_index(0, begin) == index && signal.bit_index(0, end - 1) == index;
        truth &= signal.bit(0, begin) == expected && signal.bit(0, end - 1) == expected;
        ++periods;
      }
      char name[96];
      std::snprintf(name, sizeof(name), "offset %d code %.1f: worst period sign error (%ld periods)", offset,
                    code_phase, periods);
      check_within(name, worst, 0.0, 2e-3);
      std::snprintf(name, sizeof(name), "offset %d code %.1f: bit and bit_index truth", offset, code_phase);
      check(truth, name);
      if (code_phase == 0.0 && offset == 0) check(signal.bit_index(0, 0) == 1, "offset 0 at epoch 0 starts bit 1");
    }
  }

  // drawn bits are the same for the same seed and roughly balanced
  sacq::TrackSatellite drawn;
  sacq::TrackSignal one({}, {drawn}, 21), two({}, {drawn}, 21), other({}, {drawn}, 22);
  long same = 0, differ = 0, ones = 0;
  for (long k = 0; k < 4000; ++k) {
    same += one.bit_value(0, k) == two.bit_value(0, k);
    differ += one.bit_value(0, k) != other.bit_value(0, k);
    ones += one.bit_value(0, k) > 0;
  }
  check(same == 4000, "drawn bits repeat for a seed");
  check_within("drawn bits that change with the seed", differ / 4000.0, 0.5, 0.05);
  check_within("drawn bits of value +1", ones / 4000.0, 0.5, 0.05);
}

void test_switching() {
  sacq::TrackSatellite steady;
  steady.prn = 12;
  steady.cn0 = 48.0;
  steady.doppler = 900.0;
  steady.code_phase = 40.0;
  sacq::TrackSatellite switched;
  switched.prn = 150;
  switched.cn0 = 52.0;
  switched.doppler = -1700.0;
  switched.doppler_rate = 11.0;
  switched.code_phase = 800.5;
  switched.on_sample = 10001;
  switched.off_sample = 80003;
  sacq::TrackConfig config;
  config.noise = false;

  const size_t total = 100000;
  std::vector<double> both(total), alone(total), only(total);
  sacq::TrackSignal(config, {steady, switched}, 4).synthesize(0, total, both.data());
  sacq::TrackSignal(config, {steady}, 4).synthesize(0, total, alone.data());
  sacq::TrackSignal solo(config, {switched}, 4);
  solo.synthesize(0, total, only.data());

  bool outside = true;
  double inside = 0.0, power = 0.0;
  for (size_t n = 0; n < total; ++n) {
    if (n < switched.on_sample || n >= switched.off_sample) {
      outside &= both[n] == alone[n] && only[n] == 0.0;
    } else {
      inside = std::max(inside, std::fabs(both[n] - alone[n] - only[n]));
      power += only[n] * only[n];
    }
  }
  check(outside, "nothing of the switched satellite outside [on, off)");
  check_within("sum of the satellites inside [on, off)", inside, 0.0, 1e-12);
  const double amplitude = solo.amplitude(0);
  check_within("power inside [on, off) / (A^2 / 2)",
               power / (switched.off_sample - switched.on_sample) / (amplitude * amplitude / 2.0), 1.0, 0.01);
  check(std::fabs(only[switched.on_sample]) + std::fabs(only[switched.on_sample + 1]) > 0.0 &&
            std::fabs(only[switched.off_sample - 1]) + std::fabs(only[switched.off_sample - 2]) > 0.0,
        "present at the first and last samples");
}

std::vector<sacq::TrackSatellite> block_satellites() {
  std::vector<sacq::TrackSatellite> list(3);
  list[0].prn = 22;
  list[0].cn0 = 45.0;
  list[0].doppler = 2222.2;
  list[0].doppler_rate = -60.0;
  list[0].code_phase = 12.3;
  list[1].prn = 127;
  list[1].cn0 = 39.0;
  list[1].doppler = -700.0;
  list[1].code_phase = 1000.0;
  list[1].on_sample = 50000;
  list[1].off_sample = 250001;
  list[2].prn = 202;
  list[2].cn0 = 42.0;
  list[2].doppler = 4100.0;
  list[2].doppler_rate = 120.0;
  list[2].code_phase = 0.0;
  list[2].bit_epoch_offset = 11;
  return list;
}

void test_blocks() {
  sacq::TrackConfig config;
  const size_t total = 300000;
  std::vector<uint8_t> reference(total);
  sacq::TrackSignal whole(config, block_satellites(), 99);
  whole.generate(0, total, reference.data());
  std::vector<double> reference_real(total);
  whole.synthesize(0, total, reference_real.data());

  // contiguous calls of uneven sizes, then a restart from 0
  sacq::TrackSignal pieces(config, block_satellites(), 99);
  std::vector<uint8_t> joined(total);
  uint32_t lcg = 12345;
  size_t calls = 0;
  for (size_t first = 0; first < total;) {
    lcg = lcg * 1664525u + 1013904223u;
    const size_t limit = (lcg >> 31) ? 40 : 30000;
    const size_t size = std::min<size_t>(total - first, 1 + (lcg >> 8) % limit);
    pieces.generate(first, size, joined.data() + first);
    first += size;
    ++calls;
  }
  std::printf("block test: %zu calls\n", calls);
  check(joined == reference, "uneven contiguous calls give the same samples");
  std::vector<uint8_t> again(total);
  pieces.generate(0, total, again.data());
  check(again == reference, "restart from sample 0");

  // random access at a noise block boundary and inside a block
  const uint64_t starts[2] = {5 * sacq::kTrackNoiseBlock, 7 * sacq::kTrackNoiseBlock + 4321};
  for (uint64_t first : starts) {
    sacq::TrackSignal late(config, block_satellites(), 99);
    std::vector<uint8_t> part(60000);
    late.generate(first, part.size(), part.data());
    check(std::equal(part.begin(), part.end(), reference.begin() + first), "start at a later sample");
  }
  std::vector<double> real_part(70000);
  sacq::TrackSignal late(config, block_satellites(), 99);
  late.synthesize(123456, real_part.size(), real_part.data());
  check(std::equal(real_part.begin(), real_part.end(), reference_real.begin() + 123456),
        "unquantized samples identical from a later start");

  sacq::TrackSignal reseeded(config, block_satellites(), 100);
  std::vector<uint8_t> different(total);
  reseeded.generate(0, total, different.data());
  long changed = 0;
  for (size_t n = 0; n < total; ++n) changed += different[n] != reference[n];
  check(changed > static_cast<long>(total / 2), "another seed changes the samples");
}

void report_speed() {
  sacq::TrackConfig config;
  std::vector<sacq::TrackSatellite> twelve;
  const int prns[12] = {1, 4, 9, 13, 17, 22, 26, 31, 120, 133, 194, 201};
  for (int i = 0; i < 12; ++i) {
    sacq::TrackSatellite s;
    s.prn = prns[i];
    s.cn0 = 38.0 + i;
    s.doppler = -4000.0 + 700.0 * i;
    s.doppler_rate = 0.5 * i;
    s.code_phase = 83.3 * i;
    twelve.push_back(s);
  }
  const size_t total = 200 * sacq::kSamplesPerMs;
  const size_t chunk = 10 * sacq::kSamplesPerMs;
  std::vector<uint8_t> out(chunk);
  struct Run {
    const char* name;
    size_t satellites;
    bool noise;
  };
  const Run runs[4] = {{"noise only", 0, true}, {"1 satellite, no noise", 1, false},
                       {"1 satellite and noise", 1, true}, {"12 satellites and noise", 12, true}};
  for (const Run& run : runs) {
    config.noise = run.noise;
    sacq::TrackSignal signal(config, std::vector<sacq::TrackSatellite>(twelve.begin(), twelve.begin() + run.satellites), 1);
    const auto start = std::chrono::steady_clock::now();
    for (size_t first = 0; first < total; first += chunk) signal.generate(first, chunk, out.data());
    const double elapsed = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("speed %-26s %7.1f Msample/s\n", run.name, total / elapsed / 1e6);
  }
}

}  // namespace

int main() {
  test_codes();
  test_normal();
  test_snapshot_convention();
  test_truth();
  test_correlation();
  test_bit_edges();
  test_switching();
  test_blocks();
  test_cn0();
  report_speed();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
