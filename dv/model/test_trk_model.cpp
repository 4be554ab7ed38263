#include <algorithm>
#include <ctime>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "sacq_signal.h"
#include "sacq_track_signal.h"
#include "sacq_trk_model.h"

using namespace sacq::trk;

extern "C" {
int trk_loop_seed(int channel, unsigned doppler_step, int no_bits);
int trk_loop_dump(int channel, unsigned if_step, unsigned pll_pull_in, unsigned pll_track, unsigned fll_gain,
                  unsigned dll_gain, unsigned lock_cfg, unsigned lock_time, unsigned pull_in_cfg, unsigned cn0_cfg,
                  int generation, int ms, int ie, int qe, int ip, int qp, int il, int ql, unsigned* carrier,
                  unsigned* code, int* track, int* phase_lock, int* bit_sync, int* bit_position, int* cn0, int* loss,
                  int* bit_valid, int* bit, int* bit_index);
int trk_vector_angle(int x, int y);
int trk_divide(int a, int b);
}

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char* format, double a = 0, double b = 0, double c = 0) {
  if (condition) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL ");
  std::printf(format, a, b, c);
  std::printf("\n");
}

constexpr double kPi = 3.141592653589793238462643383279502884;
constexpr double kSampleRate = 16.368e6;
constexpr uint64_t kMs = 16368;

// vectoring and divide against double precision
void test_vectoring() {
  std::mt19937_64 random(1);
  const double gain = [] {
    double k = 1.0;
    for (int i = 0; i < 14; ++i) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
    return k;
  }();
  double worst_angle = 0.0, worst_magnitude = 0.0;
  for (int trial = 0; trial < 200000; ++trial) {
    const int bits = 1 + static_cast<int>(random() % 21);
    const int64_t range = int64_t{1} << bits;
    int64_t pair[2] = {static_cast<int64_t>(random() % (2 * range)) - range,
                       static_cast<int64_t>(random() % (2 * range)) - range};
    scale(pair, 2);
    if (pair[0] == 0 && pair[1] == 0) continue;
    const Vectored v = vectoring(pair[0], pair[1]);
    const double angle = std::atan2(static_cast<double>(pair[1]), static_cast<double>(pair[0])) / (2 * kPi) * 65536.0;
    double error = v.angle - angle;
    if (error > 32768) error -= 65536;
    if (error < -32768) error += 65536;
    worst_angle = std::max(worst_angle, std::fabs(error));
    const double length = std::hypot(static_cast<double>(pair[0]), static_cast<double>(pair[1]));
    worst_magnitude = std::max(worst_magnitude, std::fabs(v.magnitude / gain - length) / length);
  }
  std::printf("vectoring: worst angle error %.2f of 2^-16 turn, worst magnitude error %.2e\n", worst_angle, worst_magnitude);
  check(worst_angle <= 8.0, "vectoring angle error %.2f above 8 units of 2^-16 turn", worst_angle);
  check(worst_magnitude <= 2e-5 * 64, "vectoring magnitude relative error %.2e above 1.28e-3", worst_magnitude);
  check(vectoring(0, 0).angle == 0 && vectoring(0, 0).magnitude == 0, "vectoring of a zero vector is not 0");

  // PLL theta stays within a quarter turn for x >= 0
  int outside = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    int64_t pair[2] = {static_cast<int64_t>(random() % 100000), static_cast<int64_t>(random() % 200001) - 100000};
    scale(pair, 2);
    if (std::abs(vectoring(pair[0], pair[1]).angle) > 16384 + 8) ++outside;
  }
  check(outside == 0, "%.0f PLL angles outside a quarter turn", outside);

  double worst_quotient = 0.0;
  // the DLL divides sums of magnitudes of 20-bit values, so b >= 2^16 covers its range with room
  for (int trial = 0; trial < 200000; ++trial) {
    const int64_t b = (int64_t{1} << 16) + static_cast<int64_t>(random() % ((int64_t{1} << 23) - (int64_t{1} << 16)));
    const int64_t a = static_cast<int64_t>(random() % (2 * b + 1)) - b;
    const double error = std::fabs(divide(a, b) - 32768.0 * a / b);
    worst_quotient = std::max(worst_quotient, error);
  }
  std::printf("divide: worst error %.2f of 2^-15\n", worst_quotient);
  check(worst_quotient <= 4.0, "divide error %.2f above 4 units of 2^-15", worst_quotient);
  check(divide(5, 0) == 0, "divide by zero is not 0");
}

void test_scale() {
  int64_t values[4] = {3, -5, 0, 1};
  scale(values, 4);
  check(values[0] == 3 * (1 << 17) && values[1] == -5 * (1 << 17) && values[3] == 1 << 17, "scale of small values");
  int64_t large[2] = {(int64_t{1} << 30) + 12345, -(int64_t{1} << 29) - 1};
  scale(large, 2);
  check(large[0] == ((int64_t{1} << 30) + 12345) >> 11 && large[1] == (-(int64_t{1} << 29) - 1) >> 11,
        "scale of large values floors");
  int64_t zeros[2] = {0, 0};
  scale(zeros, 2);
  check(zeros[0] == 0 && zeros[1] == 0, "scale of zeros");
}

void test_log() {
  std::mt19937_64 random(2);
  double worst = 0.0;
  for (uint64_t u = 1; u < 5000; ++u) worst = std::max(worst, std::fabs(log_db(u) / 65536.0 - 10.0 * std::log10(u)));
  for (int trial = 0; trial < 200000; ++trial) {
    const uint64_t u = (random() >> (random() % 63)) | 1;
    worst = std::max(worst, std::fabs(log_db(u) / 65536.0 - 10.0 * std::log10(static_cast<double>(u))));
  }
  std::printf("L(u): worst error %.4f dB\n", worst);
  check(worst <= 0.07, "L(u) error %.4f dB above 0.07 dB", worst);
  bool table = log_table()[0] == 0;
  for (int f = 0; f < 64; ++f)
    table = table && std::fabs(log_table()[f] - 655360.0L * std::log10(1.0L + f / 64.0L)) <= 0.5L;
  check(table, "log table differs from round(655360 log10(1 + f / 64))");
}

// PRN table against the harness's codes and the acquisition harness's Gold codes
void test_prn_table() {
  int bad_state = 0, bad_code = 0, bad_gold = 0, prns = 0;
  for (int prn = 0; prn < 256; ++prn) {
    const int state = prn_g2_state(prn);
    const bool listed = (prn >= 1 && prn <= 32) || (prn >= 120 && prn <= 158) || (prn >= 193 && prn <= 202);
    if (!listed) {
      if (state >= 0) ++bad_state;
      continue;
    }
    ++prns;
    if (state != sacq::g2_initial_state(prn)) ++bad_state;
    const std::array<int8_t, kCodeChips> code = code_from_g2(static_cast<uint16_t>(state));
    const std::vector<uint8_t> chips = sacq::code_chips(prn);
    for (int j = 0; j < kCodeChips; ++j)
      if (code[j] != 1 - 2 * chips[j]) {
        ++bad_code;
        break;
      }
    if (prn <= 32) {
      const std::vector<uint8_t> gold = sacq::gold_code(prn);
      for (int j = 0; j < kCodeChips; ++j)
        if (code[j] != 1 - 2 * gold[j]) {
          ++bad_gold;
          break;
        }
    }
  }
  check(prns == 81, "%.0f PRNs in the table", prns);
  check(bad_state == 0, "%.0f G2 states differ from the harness", bad_state);
  check(bad_code == 0, "%.0f codes differ from the harness", bad_code);
  check(bad_gold == 0, "%.0f GPS codes differ from the Gold codes", bad_gold);
}

// aid and the epoch stepping of a hit against double precision
void test_handoff_arithmetic() {
  std::mt19937_64 random(3);
  double worst_aid = 0.0;
  for (int trial = 0; trial < 100000; ++trial) {
    const int32_t d = static_cast<int32_t>(random() % 2000001) - 1000000;
    worst_aid = std::max(worst_aid, std::fabs(aid(static_cast<uint32_t>(d)) - d / 1540.0));
  }
  check(worst_aid <= 1.02, "aid error %.3f above 1.02", worst_aid);
  for (int d = -40; d <= 40; ++d) {
    const double code = 268435456.0 * 250.0 * d / 1575.42e6;
    check(std::fabs(aid(kDopplerStep250Hz * static_cast<uint32_t>(d)) - code) <= 1.5, "aid of %.0f steps is %.0f", d,
          aid(kDopplerStep250Hz * static_cast<uint32_t>(d)));
  }

  int bad_sample = 0, bad_frac = 0, bad_steps = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const uint64_t start = random() % (uint64_t{1} << 40);
    const uint32_t phase = static_cast<uint32_t>(random() % 16368);
    const int doppler = static_cast<int>(random() % 81) - 40;
    const uint64_t accept = start + random() % 8184001;
    const HitStart plan = hit_start(start, phase, doppler, accept, kIfStepReset);

    const long double period = 16368.0L * (1.0L - 250.0L * doppler / 1575.42e6L);
    const long double first = static_cast<long double>(start + phase);
    const long double limit = static_cast<long double>(accept + kStartMargin);
    const long steps = first >= limit ? 0 : static_cast<long>(std::ceil((limit - first) / period));
    const long double epoch = first + steps * period;
    const uint64_t sample = static_cast<uint64_t>(std::ceil(epoch));
    const long double frac = (sample - epoch) * (1.0L + 250.0L * doppler / 1575.42e6L) / 16.0L;

    // the double formulas round differently only within a few 2^-32 of a whole sample
    if (std::fabs(epoch - std::round(epoch)) < 1e-6L) continue;
    if (plan.steps != steps) ++bad_steps;
    if (plan.start_sample != sample) ++bad_sample;
    if (std::fabs(plan.code_frac / 4294967296.0L - frac) > 1e-6L) ++bad_frac;
  }
  check(bad_steps == 0, "%.0f hits step a different number of periods", bad_steps);
  check(bad_sample == 0, "%.0f hits start at another sample", bad_sample);
  check(bad_frac == 0, "%.0f hits have a code fraction off by more than 1e-6 chip", bad_frac);
  const HitStart plan = hit_start(1000, 500, 4, 20000, kIfStepReset);
  check(plan.carrier == kIfStepReset + 4 * 65600 && plan.doppler_step == 4 * 65600, "hit carrier step");
}

// register helpers on a model driven with a fixed sample buffer
struct Driver {
  Model model;
  std::vector<uint8_t> samples;
  uint64_t base = 0;

  explicit Driver(std::vector<uint8_t> codes) : samples(std::move(codes)) {}

  void to(uint64_t target) {
    while (model.count() < target) {
      const uint64_t n = model.count();
      const size_t offset = static_cast<size_t>(n % samples.size());
      const size_t length = static_cast<size_t>(std::min<uint64_t>(target - n, samples.size() - offset));
      model.run(samples.data() + offset, length);
    }
  }
  void write(uint32_t address, uint32_t data) {
    model.write(model.count(), address, data);
    to(model.count() + 2);
  }
  uint32_t read(uint32_t address) { return model.read(model.count(), address); }
};

std::vector<uint8_t> noise_free(double doppler, double code_phase, double cn0, uint64_t count, int prn = 5) {
  sacq::TrackConfig config;
  config.noise = false;
  sacq::TrackSatellite s;
  s.prn = prn;
  s.cn0 = cn0;
  s.doppler = doppler;
  s.code_phase = code_phase;
  s.carrier_phase = 0.3;
  s.bit_epoch_offset = 3;
  s.bits = {1, -1, -1, 1, -1, 1, 1, 1, -1, -1, 1, -1, 1, -1, -1, 1, 1, 1, -1, 1, -1, -1, 1, -1, 1, 1, -1, 1, -1, 1};
  sacq::TrackSignal signal(config, {s}, 7);
  std::vector<uint8_t> codes(count);
  signal.generate(0, count, codes.data());
  return codes;
}

// a noise-free signal: dumps against the amplitude from a direct average over the carrier cycle
void test_correlation() {
  const double doppler = 1234.0, cn0 = 80.0;
  sacq::TrackConfig config;
  config.noise = false;
  sacq::TrackSatellite s;
  s.prn = 5;
  s.cn0 = cn0;
  s.doppler = doppler;
  s.code_phase = 100.3;
  s.carrier_phase = 0.3;
  s.bits = std::vector<int>(40, 1);
  sacq::TrackSignal signal(config, {s}, 7);
  const uint64_t count = 40 * kMs;
  std::vector<uint8_t> codes(count);
  signal.generate(0, count, codes.data());

  Driver driver(codes);
  const uint64_t start = signal.epoch_sample(0, 2) + 4;
  const double chips = std::fmod(signal.code_phase(0, start), 1023.0);
  const uint32_t carrier = kIfStepReset + static_cast<uint32_t>(std::llround(doppler * 4294967296.0 / kSampleRate));
  driver.write(kStartG2, sacq::g2_initial_state(5));
  driver.write(kStartSampleLo, static_cast<uint32_t>(start));
  driver.write(kStartCode, static_cast<uint32_t>(std::llround(chips * 4294967296.0)));
  driver.write(kStartCarrier, carrier);
  driver.write(kPllPullIn, 0);
  driver.write(kPllTrack, 0);
  driver.write(kFllGain, 0);
  driver.write(kDllGain, 0);
  driver.write(kChCmd, 0x100);
  driver.to(start + 4 * kMs);

  // phase of the replica against the signal, and the mean of the quantized cosine times the tables
  const double amplitude = signal.amplitude(0);
  const double offset = std::fmod(signal.carrier_phase(0, start) + 4.092e6 * start / kSampleRate, 1.0);
  const int cosine[8] = {2, 1, -1, -2, -2, -1, 1, 2}, sine[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  double mean_i = 0.0, mean_q = 0.0;
  const int steps = 1 << 16;
  for (int k = 0; k < steps; ++k) {
    const double theta = (k + 0.5) / steps;
    const double x = amplitude * std::cos(2 * kPi * (theta + offset));
    const int v = (x < 0 ? -1 : 1) * (std::fabs(x) >= 1.0 ? 3 : 1);
    const int q = static_cast<int>(theta * 8) & 7;
    mean_i += v * cosine[q];
    mean_q -= v * sine[q];
  }
  const double expected = std::hypot(mean_i, mean_q) / steps * 16368.0;

  int dumps = 0;
  for (const DumpEvent& dump : driver.model.dumps) {
    const double prompt = std::hypot(dump.ip, dump.qp);
    const double early = std::hypot(dump.ie, dump.qe), late = std::hypot(dump.il, dump.ql);
    std::printf("noise-free dump %d: prompt %.0f early %.0f late %.0f, expected prompt %.0f\n", dumps, prompt, early, late,
                expected);
    check(std::fabs(prompt / expected - 1.0) < 0.03, "prompt %.0f against the expected %.0f", prompt, expected);
    check(std::fabs(early / expected - 0.5) < 0.05 && std::fabs(late / expected - 0.5) < 0.05,
          "early %.0f and late %.0f against half of %.0f", early, late, expected);
    check(std::fabs(dump.ip) <= 16369 * 6 && std::fabs(dump.qp) <= 16369 * 6, "sums within 18 bits");
    ++dumps;
  }
  check(dumps == 4, "%.0f dumps in the 4 ms after a start 4 samples past an epoch", dumps);
}

// twelve channels on one noise-free satellite, so every commit brings twelve bit entries at one sample
struct Twelve {
  Driver driver;
  uint64_t start = 0;

  Twelve() : driver(noise_free(-2100.0, 700.5, 55.0, 700 * kMs)) {
    sacq::TrackSatellite s;
    sacq::TrackConfig config;
    s.prn = 5;
    s.doppler = -2100.0;
    s.code_phase = 700.5;
    sacq::TrackSignal signal(config, {s}, 7);
    start = signal.epoch_sample(0, 1) + 4;
    const double chips = std::fmod(signal.code_phase(0, start), 1023.0);
    driver.write(kFllGain, 0);
    driver.write(kLockTime, 0x00640001);
    driver.write(kPullInCfg, 0x000105DC);
    driver.write(kMeasPeriod, 0);
    driver.write(kStartG2, sacq::g2_initial_state(5));
    driver.write(kStartSampleLo, static_cast<uint32_t>(start));
    driver.write(kStartCode, static_cast<uint32_t>(std::llround(chips * 4294967296.0)));
    driver.write(kStartCarrier, kIfStepReset + static_cast<uint32_t>(std::llround(-2100.0 * 4294967296.0 / kSampleRate)));
    for (int channel = 0; channel < kChannels; ++channel) driver.write(kChCmd, 0x100 | channel);
  }

  // the commit sample of the next bit entries
  uint64_t next_bits() {
    driver.model.bits.clear();
    while (driver.model.bits.empty()) driver.to(driver.model.count() + 1000);
    return driver.model.bits.front().count;
  }
};

void test_bit_fifo() {
  Twelve twelve;
  Driver& d = twelve.driver;
  const uint64_t first = twelve.next_bits();
  std::vector<BitPush> pushes(d.model.bits.begin(), d.model.bits.end());
  check(pushes.size() == 12, "%.0f entries at the first bit commit", pushes.size());
  bool order = true;
  for (size_t k = 0; k < pushes.size(); ++k)
    order = order && (pushes[k].entry & 0xf) == k && pushes[k].count == first && !pushes[k].dropped && (pushes[k].entry >> 16) == 0;
  check(order, "entries of one commit sample enter in channel order with index 0");
  check((d.read(kStatus) >> 16) == 12, "FIFO level %.0f after 12 entries", d.read(kStatus) >> 16);
  check(!((d.read(kIrqStatus) >> kIrqFifoLevel) & 1), "FIFO_LEVEL set at level 12 with threshold 16", 0);
  check(d.read(kBitData) == pushes[0].entry, "BIT_DATA shows the head entry");

  // second commit: 24 entries, third fills 32 and drops channels 8 to 11
  twelve.next_bits();
  check((d.read(kStatus) >> 16) == 24, "FIFO level %.0f after 24 entries", d.read(kStatus) >> 16);
  d.write(kIrqStatus, 0x1ff);
  const uint64_t third = twelve.next_bits();
  int dropped = 0;
  bool highest = true;
  for (const BitPush& push : d.model.bits) {
    if (push.dropped) ++dropped;
    highest = highest && push.dropped == ((push.entry & 0xf) >= 8);
  }
  check(dropped == 4 && highest, "%.0f entries dropped, highest channels first", dropped);
  check((d.read(kFlags) >> kFlagFifoFull) & 1, "FLAGS.FIFO_FULL not set");
  check(d.read(kFifoDrops) == 4, "FIFO_DROPS %.0f", d.read(kFifoDrops));
  check(((d.read(kIrqStatus) >> kIrqFifoFull) & 1) && ((d.read(kIrqStatus) >> kIrqFifoLevel) & 1),
        "FIFO_FULL and FIFO_LEVEL interrupts");
  check(third - first == 40 * kMs || third - first == 40 * kMs + 1 || third - first + 1 == 40 * kMs,
        "bits 20 ms apart (%.0f samples for two)", static_cast<double>(third - first));

  // a pop in the cycle of the next commit sample acts first, so one entry of the full FIFO goes in
  const uint64_t fourth = twelve.next_bits();
  Twelve again;
  Driver& e = again.driver;
  e.to(fourth - 4);
  e.write(kFifoDrops, 0);
  e.to(fourth);
  e.model.bits.clear();
  e.model.write(e.model.count(), kBitPop, 0);
  e.to(e.model.count() + 1);
  int taken = 0;
  for (const BitPush& push : e.model.bits) taken += push.dropped ? 0 : 1;
  check(e.model.bits.size() == 12 && taken == 1 && !e.model.bits.front().dropped, "a pop at the commit lets %.0f entries in",
        taken);
  check(e.read(kFifoDrops) == 11, "FIFO_DROPS %.0f after the pop", e.read(kFifoDrops));

  // pop of an empty FIFO
  for (int k = 0; k < 40; ++k) e.write(kBitPop, 0);
  check((e.read(kFlags) >> kFlagPopEmpty) & 1, "POP_EMPTY not set");
  check(e.read(kBitData) == 0 && (e.read(kStatus) >> 16) == 0, "empty FIFO reads 0");
}

// measurement latches against sums of the committed steps over the samples since the start
void test_measurement() {
  Twelve twelve;
  Driver& d = twelve.driver;
  const StartEvent start = [&] {
    d.to(twelve.start + 1);
    return d.model.starts.at(0);
  }();
  uint64_t checked = 0;
  int bad_nco = 0, bad_bits = 0;
  bool synced_seen = false;
  for (int tick = 0; tick < 24; ++tick) {
    const uint64_t n = twelve.start + 2000 + static_cast<uint64_t>(tick) * 117000;
    d.to(n - 1);
    d.model.write(d.model.count(), kCtrl, 1);
    d.to(n + 1);

    // carrier and code positions by summing each committed step over its samples
    uint64_t carrier_total = 0, code_total = start.code_frac, from = start.start_sample;
    uint32_t carrier = start.carrier, code = start.code_step;
    int64_t sync_period = -1;
    int position = 0;
    for (const CommitEvent& commit : d.model.commits) {
      if (commit.channel != 0 || commit.sample > n) continue;
      carrier_total += static_cast<uint64_t>(carrier) * (commit.sample - from);
      code_total += static_cast<uint64_t>(code) * (commit.sample - from);
      from = commit.sample;
      carrier = commit.result.carrier;
      code = commit.result.code;
      if (commit.result.bit_sync && sync_period < 0) {
        position = commit.result.bit_position;
        int64_t period = 0;
        for (const DumpEvent& dump : d.model.dumps) {
          if (dump.channel != 0) continue;
          if (dump.epoch + kUpdateLag == commit.sample) sync_period = period;
          ++period;
        }
      }
    }
    carrier_total += static_cast<uint64_t>(carrier) * (n - from);
    code_total += static_cast<uint64_t>(code) * (n - from);
    const uint64_t chips = code_total >> 32;
    const uint32_t epochs = static_cast<uint32_t>(chips / kCodeChips);
    const bool nco = d.read(channel_address(0, kMeasPhase)) == static_cast<uint32_t>(carrier_total) &&
                     d.read(channel_address(0, kMeasCycles)) == static_cast<uint32_t>(carrier_total >> 32) &&
                     d.read(channel_address(0, kMeasCodeFrac)) == static_cast<uint32_t>(code_total) &&
                     d.read(channel_address(0, kMeasChip)) == chips % kCodeChips &&
                     d.read(channel_address(0, kMeasEpochs)) == epochs &&
                     d.read(channel_address(0, kMeasCarrier)) == carrier;
    if (!nco) ++bad_nco;

    // bits started since the synchronizing dump, counted one period at a time
    uint32_t expected_bits = 0;
    if (sync_period >= 0) {
      synced_seen = true;
      uint32_t started = 0;
      for (int64_t p = sync_period + 1; p <= epochs; ++p)
        if (p % 20 == position) ++started;
      expected_bits = static_cast<uint32_t>((epochs + 20 - position) % 20) | (started << 8);
    }
    if (d.read(channel_address(0, kMeasBits)) != expected_bits) ++bad_bits;
    ++checked;
  }
  check(bad_nco == 0, "%.0f of %.0f ticks with latched oscillators off the summed steps", bad_nco, checked);
  check(bad_bits == 0 && synced_seen, "%.0f of %.0f ticks with MEAS_BITS off the period count", bad_bits, checked);
}

// same-cycle rules of starts, stops and ticks
void test_same_cycle() {
  const std::vector<uint8_t> codes = noise_free(800.0, 10.25, 50.0, 300 * kMs);
  const uint64_t start_sample = 40000;

  // a software start and a hit in one cycle
  {
    Driver d(codes);
    d.to(100000);
    d.write(kStartSampleLo, 200000);
    d.write(kStartG2, 0x3ff);
    d.model.write(d.model.count(), kChCmd, 0x100);
    d.to(d.model.count() + 1);
    d.model.hit(d.model.count(), Hit{7, 9, 100, 2, d.model.count() - 50});
    d.to(d.model.count() + 2000);
    check(d.model.starts.size() == 2, "%.0f starts", d.model.starts.size());
    if (d.model.starts.size() == 2) {
      check(d.model.starts[0].channel == 0 && d.model.starts[0].software, "software start takes channel 0");
      check(d.model.starts[1].channel == 1 && !d.model.starts[1].software, "hit takes channel 1");
    }
    check((d.read(channel_address(1, kChSource)) >> 16) == ((7 << 8) | 9), "CH_SOURCE of the hit %x",
          d.read(channel_address(1, kChSource)));
  }

  // a software start of a channel reserved by a hit is refused, and a stop of it has no effect
  {
    Driver d(codes);
    d.to(1000000);
    const uint64_t n = d.model.count();
    const Hit old{7, 9, 100, 2, n - 1000000};
    const uint64_t issue = Model::hit_issue(n, hit_start(old.start_count, old.code_phase, old.doppler, n, kIfStepReset).steps);
    d.model.hit(n, old);
    d.write(kStartSampleLo, static_cast<uint32_t>(n + 100000));
    d.model.write(d.model.count(), kChCmd, 0x200);
    d.to(d.model.count() + 2);
    d.model.write(d.model.count(), kChCmd, 0x100);
    d.to(d.model.count() + 2);
    check(issue > d.model.count(), "the hit is still stepping");
    check(d.model.starts.empty(), "no start before the hit's stepping ends");
    check((d.read(kFlags) >> kFlagStartBusy) & 1, "START_BUSY not set");
    check((d.read(kIrqStatus) >> kIrqStartError) & 1, "START_ERROR not set");
    d.to(issue);
    check((d.read(kStatus) & 1) == 0, "channel 0 idle in the start_valid cycle");
    d.to(issue + 1);
    check(d.model.starts.size() == 1 && d.model.starts[0].channel == 0 && !d.model.starts[0].software,
          "the hit's start follows the stop");
    check(d.read(kStatus) & 1, "channel 0 busy after the hit's start");
  }

  // loop registers are refused while a channel is busy
  {
    Driver d(codes);
    bool error = true;
    d.model.write(d.model.count(), kPllTrack, 0x12345678, true, &error);
    d.to(d.model.count() + 2);
    check(!error && d.read(kPllTrack) == 0x12345678, "a loop register write while every channel is idle");
    d.write(kStartSampleLo, 30000);
    d.write(kChCmd, 0x100);
    d.to(d.model.count() + 2);
    for (uint32_t address = kIfStep; address <= kCn0Cfg; address += 4) {
      const uint32_t before = d.read(address);
      d.model.write(d.model.count(), address, ~before, true, &error);
      d.to(d.model.count() + 2);
      check(error && d.read(address) == before, "loop register %x written while a channel is busy", address);
    }
    d.model.write(d.model.count(), kHitAge, 1234, true, &error);
    d.to(d.model.count() + 2);
    check(!error && d.read(kHitAge) == 1234, "HIT_AGE written while a channel is busy");
  }

  // a start at the margin and one sample late
  {
    Driver d(codes);
    d.write(kStartSampleLo, static_cast<uint32_t>(d.model.count() + 3 + kStartMargin));
    d.model.write(d.model.count(), kChCmd, 0x100);
    d.to(d.model.count() + 3);
    check(d.model.starts.size() == 1, "a start at exactly the margin is taken");
    d.write(kStartSampleLo, static_cast<uint32_t>(d.model.count() + 2 + kStartMargin));
    d.model.write(d.model.count(), kChCmd, 0x101);
    d.to(d.model.count() + 3);
    check(d.model.starts.size() == 1 && ((d.read(kFlags) >> kFlagStartLate) & 1), "a start one sample late is refused");
    bool error = false;
    d.model.write(d.model.count(), kChCmd, 0x10c, true, &error);
    check(error, "CH_CMD of channel 12 gives PSLVERR");
  }

  // reference run: epochs and commits of channel 0
  auto started = [&](Driver& d) {
    d.write(kStartG2, sacq::g2_initial_state(5));
    d.write(kStartSampleLo, start_sample);
    d.write(kStartCarrier, kIfStepReset + static_cast<uint32_t>(std::llround(800.0 * 4294967296.0 / kSampleRate)));
    d.write(kChCmd, 0x100);
  };
  Driver reference(codes);
  started(reference);
  reference.to(start_sample + 10 * kMs);
  const uint64_t epoch = reference.model.dumps.at(3).epoch;
  const uint64_t commit = reference.model.commits.at(3).sample;
  const Result committed = reference.model.commits.at(3).result;
  check(commit == epoch + kUpdateLag, "commit at E + UPDATE_LAG");

  // stop at an epoch
  {
    Driver d(codes);
    started(d);
    d.to(epoch - 1);
    d.model.write(d.model.count(), kChCmd, 0x200);
    d.to(epoch + 1);
    check(d.read(channel_address(0, kChStatus)) == (4u | (1u << 24)), "channel stopping, status %x",
          d.read(channel_address(0, kChStatus)));
    check(d.read(channel_address(0, kChEndLo)) == static_cast<uint32_t>(epoch), "CH_END at the stop");
    d.to(epoch + kUpdateLag - 1);
    check(d.read(kStatus) & 1, "busy one sample before N + UPDATE_LAG");
    d.to(epoch + kUpdateLag);
    check((d.read(kStatus) & 1) == 0, "idle at N + UPDATE_LAG");
    d.to(epoch + 5 * kMs);
    check(d.model.dumps.size() == 3, "stop at the epoch leaves %.0f dumps", d.model.dumps.size());
  }

  // stop at a commit sample
  {
    Driver d(codes);
    started(d);
    d.to(commit - 1);
    d.model.write(d.model.count(), kChCmd, 0x200);
    d.to(commit + kMs);
    check(d.model.commits.size() == 3, "stop at the commit leaves %.0f commits", d.model.commits.size());
    check(d.read(channel_address(0, kChEndLo)) == static_cast<uint32_t>(commit), "CH_END at the commit sample");
  }

  // ticks at a commit sample and at the start sample, one tick for a request at a periodic tick
  {
    Driver d(codes);
    started(d);
    d.write(kMeasPeriod, static_cast<uint32_t>(commit - d.model.count() - 1));
    d.to(start_sample - 1);
    d.model.write(d.model.count(), kCtrl, 1);
    d.to(start_sample + 2);
    check(d.read(kMeasCountLo) == start_sample, "tick at the start sample");
    check(d.read(channel_address(0, kMeasChip)) == 0 && d.read(channel_address(0, kMeasPhase)) == 0 &&
              d.read(channel_address(0, kMeasEpochs)) == 0 && d.read(channel_address(0, kMeasCodeFrac)) == 0,
          "start values at the start tick");
    check((d.read(channel_address(0, kMeasStatus)) & 3) == 2, "pull-in at the start tick");
    const uint32_t ticks = d.read(kMeasTick);
    d.to(commit - 1);
    d.model.write(d.model.count(), kCtrl, 1);
    d.to(commit + 1);
    check(d.read(kMeasTick) == ticks + 1, "a request at a periodic tick makes one tick");
    check(d.read(kMeasCountLo) == commit, "tick at the commit sample");
    check(d.read(channel_address(0, kMeasCarrier)) == committed.carrier, "the tick sees the committed carrier");
    check(d.read(channel_address(0, kMeasEpochs)) == 4, "MEAS_EPOCHS %.0f at the commit tick",
          d.read(channel_address(0, kMeasEpochs)));

    // W1C and a new event
    d.write(kIrqStatus, 0x1ff);
    check(d.read(kIrqStatus) == 0, "W1C clears");
    d.write(kMeasPeriod, 100);
    d.to(d.model.count() + 97);
    const uint64_t tick = d.model.count() + 2;
    d.to(tick - 1);
    d.model.write(d.model.count(), kIrqStatus, 1u << kIrqMeas);
    d.to(tick);
    d.model.write(d.model.count(), kIrqStatus, 1u << kIrqMeas);
    d.to(tick + 1);
    check((d.read(kIrqStatus) >> kIrqMeas) & 1, "a W1C in the tick cycle leaves MEAS set");
  }

  // irq one cycle after the status and enable
  {
    Driver d(codes);
    d.write(kIrqEnable, 1u << kIrqStartError);
    d.write(kStartSampleLo, 0);
    const uint64_t n = d.model.count();
    d.model.write(n, kChCmd, 0x100);
    d.to(n + 2);
    check(!d.model.irq(), "irq low in the cycle after the refusal");
    d.to(n + 3);
    check(d.model.irq(), "irq high two cycles after the refused start");
    d.model.write(d.model.count(), kIrqStatus, 1u << kIrqStartError);
    d.to(d.model.count() + 1);
    check(d.model.irq(), "irq still high the cycle after the clear");
    d.to(d.model.count() + 1);
    check(!d.model.irq(), "irq low after the clear");
  }
}

// hits: checks, drops and the start they make
void test_hits() {
  Driver d(noise_free(500.0, 3.0, 50.0, 4 * kMs));
  d.to(100000);
  d.write(kHitAge, 50000);
  const uint64_t n = d.model.count();
  d.model.hit(n, Hit{33, 1, 0, 0, n - 10});
  d.to(n + 2);
  d.model.hit(d.model.count(), Hit{1, 2, 0, 0, d.model.count() + 1});
  d.to(d.model.count() + 2);
  d.model.hit(d.model.count(), Hit{1, 3, 0, 0, d.model.count() - 50001});
  d.to(d.model.count() + 2);
  check(d.read(kFlags) == 0xe, "FLAGS %x after BAD_PRN, AHEAD and TOO_OLD", d.read(kFlags));
  check(d.read(kDropCounts) == 0x01010100u, "DROP_COUNTS %x", d.read(kDropCounts));
  d.write(kDropCounts, 0);
  check(d.read(kDropCounts) == 0, "DROP_COUNTS clears");

  for (int k = 0; k < 13; ++k) {
    const uint64_t at = d.model.count();
    d.model.hit(at, Hit{static_cast<uint8_t>(k + 1), static_cast<uint8_t>(k), static_cast<uint16_t>(100 * k), static_cast<int16_t>(k - 6), at - 1000});
    d.to(at + 1200);
  }
  check(d.model.starts.size() == 12, "%.0f starts from 13 hits", d.model.starts.size());
  check((d.read(kFlags) >> kFlagNoChannel) & 1, "NO_CHANNEL after the thirteenth hit");
  check((d.read(kStatus) & 0xfff) == 0xfff, "all channels busy");
  bool fields = true;
  for (const StartEvent& start : d.model.starts) {
    const int k = start.channel;
    fields = fields && start.g2 == sacq::g2_initial_state(k + 1) && start.carrier == kIfStepReset + 65600u * (k - 6);
    fields = fields && d.read(channel_address(k, kChStartLo)) == static_cast<uint32_t>(start.start_sample);
  }
  check(fields, "hit starts carry the PRN's G2 state, the carrier step and the start sample");

  // SBAS hits and software starts with NO_BITS start without data bits
  Driver sbas(noise_free(500.0, 3.0, 50.0, 4 * kMs));
  sbas.to(100000);
  sbas.model.hit(sbas.model.count(), Hit{133, 1, 0, 0, sbas.model.count() - 10});
  sbas.to(sbas.model.count() + 100);
  sbas.model.hit(sbas.model.count(), Hit{32, 2, 0, 0, sbas.model.count() - 10});
  sbas.to(sbas.model.count() + 100);
  sbas.write(kStartG2, 0x10000 | 0x155);
  sbas.write(kStartSampleLo, static_cast<uint32_t>(sbas.model.count() + 20000));
  sbas.write(kChCmd, 0x102);
  sbas.to(sbas.model.count() + 10);
  check(sbas.model.starts.size() == 3 && sbas.model.starts[0].no_bits && !sbas.model.starts[1].no_bits &&
            sbas.model.starts[2].no_bits,
        "no-bits flags of an SBAS hit, a GPS hit and a software start");
  check(((sbas.read(channel_address(0, kChSource)) >> 11) & 1) && !((sbas.read(channel_address(1, kChSource)) >> 11) & 1) &&
            sbas.read(channel_address(2, kChSource)) == (0x155u | (1u << 10) | (1u << 11)),
        "CH_SOURCE NO_BITS");
  check(sbas.read(kStartG2) == 0x10155, "START_G2 keeps NO_BITS");
}

// the DPI loop functions against the model's dumps of a tracked noisy signal, channel by channel
void test_dpi() {
  sacq::TrackConfig config;
  std::vector<sacq::TrackSatellite> satellites;
  for (int k = 0; k < 3; ++k) {
    sacq::TrackSatellite s;
    s.prn = 3 + 7 * k;
    s.cn0 = 38.0 + 3 * k;
    s.doppler = -1500.0 + 1300.0 * k;
    s.code_phase = 200.0 + 250.0 * k;
    satellites.push_back(s);
  }
  sacq::TrackSignal signal(config, satellites, 11);
  std::vector<uint8_t> codes(1200 * kMs);
  signal.generate(0, codes.size(), codes.data());
  Driver d(codes);
  d.write(kLockTime, 0x00640014);
  d.write(kPullInCfg, 0x000205DC);
  d.write(kCn0Cfg, 0xFFF00004);
  std::vector<uint32_t> doppler_steps;
  for (int k = 0; k < 3; ++k) {
    const uint64_t start = signal.epoch_sample(k, 2 + k) + 4;
    const double chips = std::fmod(signal.code_phase(k, start), 1023.0);
    const uint32_t step = static_cast<uint32_t>(std::llround((satellites[k].doppler + 40.0 * k) * 4294967296.0 / kSampleRate));
    d.write(kStartG2, sacq::g2_initial_state(satellites[k].prn));
    d.write(kStartSampleLo, static_cast<uint32_t>(start));
    d.write(kStartCode, static_cast<uint32_t>(std::llround(chips * 4294967296.0)));
    d.write(kStartCarrier, kIfStepReset + step);
    d.write(kChCmd, 0x100 | (2 * k));
    doppler_steps.push_back(step);
  }
  d.to(1200 * kMs);
  for (int k = 0; k < 3; ++k) trk_loop_seed(2 * k, doppler_steps[k], 0);

  int mismatches = 0, dumps = 0, tracked = 0, bits = 0;
  int per_channel[kChannels] = {};
  for (size_t i = 0; i < d.model.dumps.size(); ++i) {
    const DumpEvent& dump = d.model.dumps[i];
    const Result& expected = d.model.results[i];
    unsigned carrier = 0, code = 0;
    int track, lock, sync, position, cn0, loss, valid, bit, index;
    const int generation = trk_loop_dump(dump.channel, kIfStepReset, kPllPullInReset, kPllTrackReset, kFllGainReset,
                                         kDllGainReset, kLockCfgReset, 0x00640014, 0x000205DC, 0xFFF00004, dump.generation,
                                         dump.ms, dump.ie, dump.qe, dump.ip, dump.qp, dump.il, dump.ql, &carrier, &code,
                                         &track, &lock, &sync, &position, &cn0, &loss, &valid, &bit, &index);
    const bool same = generation == expected.generation && carrier == expected.carrier && code == expected.code &&
                      track == expected.track && lock == expected.phase_lock && sync == expected.bit_sync &&
                      position == expected.bit_position && cn0 == expected.cn0 && loss == expected.loss &&
                      valid == expected.bit_valid && (!valid || (bit == expected.bit && index == expected.bit_index));
    if (!same) ++mismatches;
    ++dumps;
    ++per_channel[dump.channel];
    tracked += track;
    bits += valid;
  }
  std::printf("dpi: %d dumps (%d, %d, %d), %d in track, %d bits, %d mismatches\n", dumps, per_channel[0], per_channel[2],
              per_channel[4], tracked, bits, mismatches);
  check(dumps > 1500 && tracked > 500 && bits > 10, "dpi run too short: %.0f dumps %.0f in track %.0f bits", dumps, tracked, bits);
  check(mismatches == 0, "%.0f DPI loop results differ from the model", mismatches);
  check(trk_loop_seed(12, 0, 0) < 0, "a channel out of range is refused");

  // a loop seeded without data bits never synchronizes on the same dumps
  Model::LoopState plain, quiet;
  Model::loop_seed(plain, doppler_steps[0]);
  Model::loop_seed(quiet, doppler_steps[0], true);
  const Model::LoopConfig loop{kIfStepReset, kPllPullInReset, kPllTrackReset, kFllGainReset, kDllGainReset,
                               kLockCfgReset, 0x00640014, 0x000205DC, 0xFFF00004};
  int plain_bits = 0, quiet_bits = 0, quiet_sync = 0;
  for (const DumpEvent& dump : d.model.dumps) {
    if (dump.channel != 0) continue;
    plain_bits += Model::loop_dump(plain, loop, dump).bit_valid;
    const Result result = Model::loop_dump(quiet, loop, dump);
    quiet_bits += result.bit_valid;
    quiet_sync += result.bit_sync;
  }
  check(plain_bits > 0 && quiet_bits == 0 && quiet_sync == 0, "a loop without data bits gave %.0f bits (%.0f with bits)",
        quiet_bits, plain_bits);
  check(trk_vector_angle(100, 100) == vectoring(100, 100).angle && trk_divide(-3, 7) == divide(-3, 7), "DPI steps");
}

// loop rules of the lock detector, the FLL pair and the C/N0 estimator, on loop states driven dump by dump
Model::LoopConfig quiet_loop(uint32_t lock_cfg, uint32_t pull_in_cfg = 0x0000FFFF, uint32_t fll_gain = 0) {
  return Model::LoopConfig{kIfStepReset, 0, 0, fll_gain, 0, lock_cfg, 0xFFFFFFFF, pull_in_cfg, 10};
}

Result loop_step(Model::LoopState& state, const Model::LoopConfig& config, int ms, int ip, int qp) {
  return Model::loop_dump(state, config, DumpEvent{0, 0, 0, ms, 0, 0, ip, qp, 0, 0});
}

int64_t floor_shift(int64_t value, int shift) {
  return static_cast<int64_t>(std::floor(static_cast<double>(value) / static_cast<double>(int64_t{1} << shift)));
}

// the filter step of one closed block, with u already known
int64_t filtered(int64_t lf, int64_t u, int shift) { return lf + floor_shift((u << 8) - lf, shift); }

void test_lock_blocks() {
  // u of a block whose scaling is worked out by hand: (4, -3) after the negation and 4 bits of shift
  const int64_t u_tilted = std::abs(vectoring(640000, -480000).angle);
  check(std::fabs(u_tilted - std::atan2(0.75, 1.0) / (2 * kPi) * 65536.0) <= 8.0, "u of (4, -3) is %.0f", u_tilted);

  // without data bits every dump is a block of one period
  {
    const Model::LoopConfig config = quiet_loop(0x00026448);
    Model::LoopState state;
    Model::loop_seed(state, 0, true);
    check(state.lf == 1 << 22 && !state.ok && !state.bad && !state.block_active, "seed of the lock filter");
    loop_step(state, config, 0, -40000, 30000);
    // one-period blocks filter with LOCK_SHIFT + 3
    const int64_t first = filtered(1 << 22, u_tilted, 5);
    check(state.lf == first && !state.block_active, "no-bits block of one period gives LF %.0f, expected %.0f", state.lf,
          first);
    loop_step(state, config, 7, 0, 0);
    check(state.lf == filtered(first, 16384, 5), "no-bits zero block gives LF %.0f", state.lf);
  }

  // with data bits before sync: blocks of periods 0 to 9 and 10 to 19
  {
    const Model::LoopConfig config = quiet_loop(0x00026448);
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    bool held = true;
    for (int m = 0; m < 9; ++m) {
      loop_step(state, config, m, 1000 + m, 10 * m);
      held = held && state.lf == 1 << 22 && state.block_active;
    }
    check(held && state.ib == 9036 && state.qb == 360, "block of periods 0 to 8 sums IB %.0f QB %.0f", state.ib, state.qb);
    loop_step(state, config, 9, 1009, 90);
    // IB 10045 and QB 450 have 14 bits, so the scaling shifts by 6
    const int64_t u = std::abs(vectoring(10045 << 6, 450 << 6).angle);
    const int64_t closed = filtered(1 << 22, u, 2);
    check(state.ib == 10045 && state.qb == 450 && !state.block_active && state.lf == closed,
          "block of periods 0 to 9 closes with LF %.0f, expected %.0f", state.lf, closed);

    // equal and opposite halves read as a bit change after the fifth period: IH 2,500, D 5,000 with 13 bits
    for (int m = 10; m < 20; ++m) loop_step(state, config, m, m < 15 ? 500 : -500, 0);
    const int64_t u_turned = std::abs(vectoring(5000 << 7, 0).angle);
    check(state.ih == 2500 && state.ib == 5000 && state.qb == 0 && state.lf == filtered(closed, u_turned, 2),
          "block of periods 10 to 19 with a bit change after the fifth takes D");

    // a bit change after the fourth period: B = 2,000 x (4 - 6), IH = 2,000 x (4 - 1), D = 16,000, so D wins
    for (int m = 0; m < 10; ++m) loop_step(state, config, m, m < 4 ? 2000 : -2000, 100);
    check(state.ih == 6000 && state.ib == 16000 && state.qb == 0, "D of a bit change after the fourth period");

    // after the second period B = 2,000 x (2 - 8) is larger than D = 8,000, so B stays
    for (int m = 10; m < 20; ++m) loop_step(state, config, m, m < 12 ? 2000 : -2000, 100);
    check(state.ih == -2000 && state.ib == -12000 && state.qb == 1000, "B of a bit change after the second period");

    // the same magnitudes keep B: B = (10,000, 0) and D = (-10,000, 0) after a constant block
    for (int m = 10; m < 20; ++m) loop_step(state, config, m, 1000, 0);
    check(state.ib == 10000 && state.qb == 0, "a tie keeps B");
  }

  // a seed whose first dumps come in the middle of a block: nothing is summed until the next start
  {
    const Model::LoopConfig config = quiet_loop(0x00026448);
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    for (int m = 5; m < 10; ++m) loop_step(state, config, m, 3000, 0);
    check(state.lf == 1 << 22 && !state.block_active, "an end without a start closes nothing");
    loop_step(state, config, 10, 123, 45);
    check(state.block_active && state.ib == 123 && state.qb == 45, "a block starts at m = 10");
  }

  // sync in the middle of a block discards it, and the first synchronized block runs from BIT_POSITION for 20 periods
  {
    const Model::LoopConfig config = quiet_loop(0x00126448, 0x0002FFFF);
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    for (int m = 0; m < 4; ++m) loop_step(state, config, m, 800, 0);
    state.track = true;
    state.histogram[4] = 1;
    state.best = 4;
    state.best_count = 1;
    const int32_t before = state.lf;
    const Result sync = loop_step(state, config, 4, -800, 0);
    check(sync.bit_sync && sync.bit_position == 4 && !state.block_active, "sync at m = 4 discards the block");
    bool untouched = true;
    for (int m = 5; m < 24; ++m) {
      loop_step(state, config, m % 20, 700, 0);
      untouched = untouched && state.lf == before && !state.block_active;
    }
    check(untouched, "no block between the sync and the next BIT_POSITION");
    int64_t ib = 0, qb = 0;
    bool open = true;
    for (int k = 0; k < 19; ++k) {
      loop_step(state, config, (4 + k) % 20, 600 + k, -k);
      ib += 600 + k;
      qb -= k;
      open = open && state.block_active && state.lf == before;
    }
    check(open && state.ib == ib && state.qb == qb, "synchronized block sums IB %.0f QB %.0f", state.ib, state.qb);
    loop_step(state, config, 3, 619, -19);
    ib += 619;
    qb -= 19;
    // IB 12,190 and QB -190 have 14 bits
    const int64_t u = std::abs(vectoring(ib << 6, qb << 6).angle);
    // 20-period blocks filter with SYNC_SHIFT
    check(state.ib == 12190 && !state.block_active && state.lf == filtered(before, u, 1),
          "synchronized block closes at m = 3 with LF %.0f", state.lf);
  }

  // a synchronized bit summed below half its magnitudes sets LF to a quarter turn; at exactly half it is filtered
  {
    const Model::LoopConfig config = quiet_loop(0x00126448, 0x0002FFFF);
    auto synced = [&](int32_t lf) {
      Model::LoopState state;
      Model::loop_seed(state, 0, false);
      state.track = true;
      state.synced = true;
      state.best = 7;
      state.lf = lf;
      return state;
    };
    // 15 periods of 1,000 and 5 of -1,000: IB 10,000 and AB 20,000
    Model::LoopState half = synced(20 << 14);
    for (int k = 0; k < 20; ++k) loop_step(half, config, (7 + k) % 20, k < 15 ? 1000 : -1000, 0);
    const int64_t u = std::abs(vectoring(10000 << 6, 0).angle);
    check(half.ab == 20000 && half.ib == 10000 && half.lf == filtered(20 << 14, u, 1) && half.ok,
          "a bit at exactly half its magnitudes is filtered, LF %.0f", half.lf);

    // 14 and 6: IB 8,000 below half of AB 20,000, whatever the angle
    Model::LoopState low = synced(20 << 14);
    Result result{};
    for (int k = 0; k < 20; ++k) result = loop_step(low, config, (7 + k) % 20, k < 14 ? -1000 : 1000, 0);
    check(low.ib == -8000 && low.lf == 1 << 22 && !result.phase_lock && low.bad, "a bit below half sets LF to 2^22");

    // the same sums before sync are judged by their half-turned angle alone
    Model::LoopState early;
    Model::loop_seed(early, 0, false);
    for (int m = 0; m < 10; ++m) loop_step(early, config, m, m < 7 ? 1000 : -1000, 0);
    check(early.ab == 10000 && early.lf < 1 << 22, "a pre-sync block is never set to a quarter turn (LF %.0f)", early.lf);
  }

  // a dump that ends a block and synchronizes closes the block first
  {
    const Model::LoopConfig config = quiet_loop(0x00026448, 0x0002FFFF);
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    for (int m = 0; m < 9; ++m) loop_step(state, config, m, 900, 0);
    state.track = true;
    state.histogram[9] = 1;
    state.best = 9;
    state.best_count = 1;
    const Result sync = loop_step(state, config, 9, -900, 0);
    // IB 7,200 has 13 bits
    const int64_t u = std::abs(vectoring(7200 << 7, 0).angle);
    check(sync.bit_sync && sync.bit_position == 9 && state.lf == filtered(1 << 22, u, 2) && !state.block_active,
          "the block of periods 0 to 9 closes before the sync at m = 9");
    for (int m = 10; m < 29; ++m) loop_step(state, config, m % 20, 500, 0);
    check(!state.block_active, "no block before m = 9 after the sync");
    loop_step(state, config, 9, 500, 0);
    check(state.block_active && state.ib == 500, "the first synchronized block starts at m = 9");
  }
}

struct Prompt {
  int ip, qp;
};

// the PLL angle of a pair by hand: negated into the right half-plane, shifted to 20 significant bits
int64_t hand_angle(int64_t i, int64_t q) {
  if (i < 0) {
    i = -i;
    q = -q;
  }
  const int64_t largest = std::max(std::abs(i), std::abs(q));
  int bits = 0;
  while (bits < 62 && (largest >> bits) != 0) ++bits;
  const int shift = 20 - bits;
  const int64_t x = shift >= 0 ? i * (int64_t{1} << shift) : floor_shift(i, -shift);
  const int64_t y = shift >= 0 ? q * (int64_t{1} << shift) : floor_shift(q, -shift);
  return vectoring(x, y).angle;
}

int64_t hand_error(int64_t i, int64_t q) { return i == 0 && q == 0 ? 16384 : std::abs(hand_angle(i, q)); }

// the largest in-phase sum that one sign change after any period of a window gives, trying every place
int64_t hand_most(const std::vector<Prompt>& window) {
  int64_t total = 0;
  for (const Prompt& prompt : window) total += prompt.ip;
  int64_t most = std::abs(total), before = 0;
  for (const Prompt& prompt : window) {
    before += prompt.ip;
    most = std::max(most, std::abs(before - (total - before)));
  }
  return most;
}

int64_t hand_magnitudes(const std::vector<Prompt>& window) {
  int64_t sum = 0;
  for (const Prompt& prompt : window) sum += std::abs(prompt.ip);
  return sum;
}

bool hand_weak(const std::vector<Prompt>& window) { return 3 * hand_most(window) < 2 * hand_magnitudes(window); }

struct HandClose {
  int m;
  bool weak;
  int64_t lf;
};

// a channel with data bits in track before sync: each 10-period block closes with B or D, whichever is
// larger, and is weak on its 20-period window with the block before it (10 zero prompts after the seed)
std::vector<HandClose> hand_presync(int64_t lf, int first, const std::vector<Prompt>& prompts) {
  std::vector<Prompt> earlier(10, Prompt{0, 0}), block;
  std::vector<HandClose> closes;
  bool active = false;
  for (size_t k = 0; k < prompts.size(); ++k) {
    const int m = (first + static_cast<int>(k)) % 20;
    if (m % 10 == 0) {
      block.clear();
      active = true;
    }
    if (!active) continue;
    block.push_back(prompts[k]);
    if (m % 10 != 9) continue;
    active = false;

    int64_t bi = 0, bq = 0, hi = 0, hq = 0;
    for (int j = 0; j < 10; ++j) {
      bi += block[j].ip;
      bq += block[j].qp;
      if (j < 5) {
        hi += block[j].ip;
        hq += block[j].qp;
      }
    }
    const int64_t di = 2 * hi - bi, dq = 2 * hq - bq;
    if (di * di + dq * dq > bi * bi + bq * bq) {
      bi = di;
      bq = dq;
    }

    std::vector<Prompt> window = earlier;
    window.insert(window.end(), block.begin(), block.end());
    const bool weak = hand_weak(window);
    lf = weak ? 1 << 22 : filtered(lf, hand_error(bi, bq), 2);
    closes.push_back({m, weak, lf});
    earlier = block;
  }
  return closes;
}

// a channel without data bits in track: one-period blocks, and at m = 9 and 19 the window of the last 20
// prompts (zero before the seed) is weak when 2 sum |IP| < 3 sum |QP|
std::vector<HandClose> hand_plain(int64_t lf, int first, const std::vector<Prompt>& prompts) {
  std::vector<Prompt> history(20, Prompt{0, 0});
  std::vector<HandClose> closes;
  for (size_t k = 0; k < prompts.size(); ++k) {
    const int m = (first + static_cast<int>(k)) % 20;
    history.push_back(prompts[k]);
    lf = filtered(lf, hand_error(prompts[k].ip, prompts[k].qp), 5);
    if (m % 10 != 9) continue;
    int64_t in_phase = 0, quadrature = 0;
    for (size_t j = history.size() - 20; j < history.size(); ++j) {
      in_phase += std::abs(history[j].ip);
      quadrature += std::abs(history[j].qp);
    }
    const bool weak = 2 * in_phase < 3 * quadrature;
    if (weak) lf = 1 << 22;
    closes.push_back({m, weak, lf});
  }
  return closes;
}

// weak blocks of a channel in track before sync and without data bits
void test_weak_blocks() {
  // a margin of 255 keeps these channels from synchronizing
  const Model::LoopConfig config = quiet_loop(kLockCfgReset, 0x00FFFFFF);
  const int32_t locked = 20 << 14;
  auto channel = [&](bool track, bool no_bits) {
    Model::LoopState state;
    Model::loop_seed(state, 0, no_bits);
    state.track = track;
    state.lf = locked;
    return state;
  };
  auto block = [&](Model::LoopState& state, int first, const std::vector<Prompt>& prompts) {
    Result result{};
    for (size_t k = 0; k < prompts.size(); ++k)
      result = loop_step(state, config, (first + static_cast<int>(k)) % 20, prompts[k].ip, prompts[k].qp);
    return result;
  };

  // LF after each close of the model, to set against the hand closes
  auto model_closes = [&](Model::LoopState& state, int first, const std::vector<Prompt>& prompts) {
    std::vector<HandClose> closes;
    for (size_t k = 0; k < prompts.size(); ++k) {
      const int m = (first + static_cast<int>(k)) % 20;
      const bool closing = state.block_active && m % 10 == 9;
      loop_step(state, config, m, prompts[k].ip, prompts[k].qp);
      if (closing || (state.no_bits && m % 10 == 9)) closes.push_back({m, state.lf == 1 << 22, state.lf});
    }
    return closes;
  };
  auto differing = [](const std::vector<HandClose>& model, const std::vector<HandClose>& hand) {
    const size_t common = std::min(model.size(), hand.size());
    double count = static_cast<double>(std::max(model.size(), hand.size()) - common);
    for (size_t k = 0; k < common; ++k) count += model[k].m != hand[k].m || model[k].lf != hand[k].lf;
    return count;
  };

  auto in_phase = [](const std::vector<int>& values) {
    std::vector<Prompt> prompts;
    for (const int value : values) prompts.push_back({value, 0});
    return prompts;
  };

  auto u_of = [](int64_t ib, int shift) {
    return int64_t{std::abs(vectoring(shift >= 0 ? ib << shift : ib >> -shift, 0).angle)};
  };

  // IMAX and IMIN restart with each block, AB sums the block alone, and every close keeps the block
  {
    Model::LoopState state = channel(false, false);
    state.imax = 1234;
    state.imin = -567;
    state.ibp = 89;
    state.maxp = 90;
    state.minp = -91;
    state.abp = 92;
    state.ihp = 93;
    state.qhp = 94;
    state.average = 95;
    Model::loop_seed(state, 0, false);
    check(state.imax == 0 && state.imin == 0 && state.ibp == 0 && state.maxp == 0 && state.minp == 0 &&
              state.abp == 0 && state.ihp == 0 && state.qhp == 0 && state.average == 0,
          "seeding clears IMAX, IMIN, the earlier half and A");

    // S = 300, -500, -300 to m = 9, then -400, 1,100
    block(state, 0, in_phase({300, -800, 200, 0, 0, 0, 0, 0, 0, 0}));
    check(state.ib == -300 && state.imax == 300 && state.imin == -500 && state.ab == 1300,
          "IB %.0f IMAX %.0f IMIN %.0f at m = 9", state.ib, state.imax, state.imin);
    check(state.ibp == -300 && state.maxp == 300 && state.minp == -500 && state.abp == 1300,
          "the close at m = 9 keeps IBP %.0f MAXP %.0f MINP %.0f", state.ibp, state.maxp, state.minp);
    loop_step(state, config, 10, -400, 0);
    check(state.ib == -400 && state.imax == 0 && state.imin == -400 && state.ab == 400,
          "the block start at m = 10 restarts IMAX, IMIN and AB: IMIN %.0f AB %.0f", state.imin, state.ab);
    loop_step(state, config, 11, 1500, 0);
    check(state.ib == 1100 && state.imax == 1100 && state.imin == -400 && state.ab == 1900 && state.abp == 1300,
          "IB %.0f IMAX %.0f AB %.0f at m = 11", state.ib, state.imax, state.ab);
    for (int m = 12; m < 20; ++m) loop_step(state, config, m, 0, 0);
    check(state.ibp == 1100 && state.maxp == 1100 && state.minp == -400 && state.abp == 1900,
          "the close at m = 19 keeps IBP %.0f MAXP %.0f ABP %.0f", state.ibp, state.maxp, state.abp);
    loop_step(state, config, 0, 700, 0);
    check(state.imax == 700 && state.imin == 0 && state.ab == 700, "m = 0 restarts IMAX %.0f AB %.0f", state.imax,
          state.ab);
    loop_step(state, config, 1, -900, 0);
    check(state.ib == -200 && state.imax == 700 && state.imin == -200 && state.ab == 1600 && state.ibp == 1100,
          "IB %.0f IMIN %.0f AB %.0f at m = 1", state.ib, state.imin, state.ab);

    // only a channel with data bits before sync keeps them
    Model::LoopState plain = channel(true, true);
    block(plain, 0, in_phase({2000, -3000, 2000, -3000, 2000, -3000, 2000, -3000, 2000, -3000}));
    check(plain.imax == 0 && plain.imin == 0 && plain.ibp == 0 && plain.maxp == 0 && plain.abp == 0,
          "a channel without data bits keeps IMAX %.0f IMIN %.0f IBP %.0f", plain.imax, plain.imin, plain.ibp);

    // a synchronized block that starts at m = 10 sets AB and leaves IMAX alone
    Model::LoopState synced = channel(true, false);
    synced.synced = true;
    synced.best = 10;
    synced.ab = 5000;
    synced.imax = 300;
    loop_step(synced, config, 10, -700, 0);
    check(synced.block_active && synced.ab == 700 && synced.imax == 300,
          "a synchronized block at m = 10 gives AB %.0f IMAX %.0f", synced.ab, synced.imax);
  }

  // clean bit edges after periods 1, 3 and 8 of the first block, which takes B or D by magnitude at m = 9
  {
    const int edges[3] = {1, 3, 8};
    const int32_t high[3] = {1000, 3000, 8000};
    const int32_t low[3] = {-8000, -4000, 0};
    // chosen IB: B = -8,000 against D = 2,000, D = 6,000 against B = -4,000, B = 6,000 against D = 4,000
    const int32_t chosen[3] = {-8000, 6000, 6000};
    for (int k = 0; k < 3; ++k) {
      std::vector<int> values;
      for (int period = 0; period < 10; ++period) values.push_back(period < edges[k] ? 1000 : -1000);
      Model::LoopState state = channel(true, false);
      block(state, 0, in_phase(values));
      // 8,000 and 6,000 have 13 bits
      const int64_t u = u_of(std::abs(chosen[k]), 7);
      check(state.imax == high[k] && state.imin == low[k] && state.ib == chosen[k] && state.ab == 10000 &&
                state.lf == filtered(locked, u, 2) && state.ok,
            "a bit edge after period %.0f gives LF %.0f", edges[k], state.lf);
    }
  }

  // a noisy edge after period 2: B = (-1,500, 300) against D = (500, -100) keeps B, 11 bits
  {
    Model::LoopState state = channel(true, false);
    const std::vector<Prompt> noisy = {{500, 200},   {300, -100}, {-600, 300}, {-200, -400}, {-500, 100},
                                       {100, 0},     {-700, -200}, {-300, 300}, {400, -100},  {-500, 200}};
    block(state, 0, noisy);
    const int64_t u = std::abs(vectoring(1500 << 9, -(300 << 9)).angle);
    check(state.imax == 800 && state.imin == -1500 && state.ib == -1500 && state.qb == 300 && state.ab == 4100 &&
              state.lf == filtered(locked, u, 2),
          "a noisy edge after period 2 gives LF %.0f", state.lf);
  }

  // a bit edge at m = 0, 7 or 13: M = AB = 20,000 wherever it falls, so no window is weak; the second
  // block is kept as the earlier half
  {
    const int edges[3] = {0, 7, 13};
    const int32_t sums[3] = {-10000, -10000, -4000};
    const int32_t high[3] = {0, 0, 3000};
    const int32_t low[3] = {-10000, -10000, -4000};
    // |IB| taken by the blocks: B = -10,000 twice; D = 6,000 against B = 4,000, then B = -10,000;
    // B = 10,000, then D = 6,000 against B = -4,000 (14 and 13 bits)
    const int32_t first[3] = {10000, 6000, 10000};
    const int32_t second[3] = {10000, 10000, 6000};
    for (int k = 0; k < 3; ++k) {
      std::vector<int> values;
      for (int m = 0; m < 20; ++m) values.push_back(m < edges[k] ? 1000 : -1000);
      Model::LoopState state = channel(true, false);
      const Result result = block(state, 0, in_phase(values));
      const int64_t u_first = first[k] == 10000 ? u_of(10000, 6) : u_of(6000, 7);
      const int64_t u_second = second[k] == 10000 ? u_of(10000, 6) : u_of(6000, 7);
      const int64_t expected = filtered(filtered(locked, u_first, 2), u_second, 2);
      check(state.ibp == sums[k] && state.maxp == high[k] && state.minp == low[k] && state.abp == 10000,
            "a bit edge at m = %.0f keeps IBP %.0f MAXP %.0f", edges[k], state.ibp, state.maxp);
      check(state.ab == 10000 && state.lf == expected && result.phase_lock && !state.bad,
            "a bit edge at m = %.0f gives LF %.0f, expected %.0f", edges[k], state.lf, expected);
    }
  }

  // one prompt of -2,000 in a bit of 1,000: judged alone, the block of m = 10 to 19 would be weak with the
  // prompt at m = 14 (M = 7,000 against AB = 11,000) and not with it at m = 10 (M = AB = 11,000); the window
  // has IW = M = 17,000 against 21,000 for either place, so it is not weak, and both blocks keep B
  // (10,000 and 7,000, as D = -3,000 is smaller)
  {
    const int places[2] = {14, 10};
    const int32_t lowest[2] = {0, -2000};
    const int64_t expected = filtered(filtered(locked, u_of(10000, 6), 2), u_of(7000, 7), 2);
    for (int k = 0; k < 2; ++k) {
      std::vector<int> values(20, 1000);
      values[places[k]] = -2000;
      Model::LoopState state = channel(true, false);
      const Result result = block(state, 0, in_phase(values));
      check(state.imax == 7000 && state.imin == lowest[k] && state.ab == 11000 && state.ib == 7000 &&
                state.ibp == 7000 && state.abp == 11000 && state.lf == expected && result.phase_lock && !state.bad,
            "one prompt of the other sign at m = %.0f gives LF %.0f, expected %.0f", places[k], state.lf, expected);
    }
  }

  // noise-like signs: S = 700, 400, 900, 0, 200, 600, 0, 800, 700, 400, then -400, 200, 0, -500, -200,
  // -900, -800, -400, -700, -500; the first block is judged with the empty earlier half of the seed and is
  // weak (M = 1,400 against AB = 4,800), and the window has IW = -100, M = max(2 x 900 + 100, -100 + 2 x 500)
  // = 1,900 against ABP + AB = 8,500, so it is weak as well
  const std::vector<Prompt> noise = in_phase({700, -300, 500, -900, 200, 400, -600, 800, -100, -300,
                                              -400, 600, -200, -500, 300, -700, 100, 400, -300, 200});
  // the blocks keep B = (400, 0) with IH = 200 and D = (0, 0), and B = (-500, 0) with IH = -200 and
  // D = (100, 0), both 9 bits
  const int64_t u_noise_first = u_of(400, 11), u_noise_second = u_of(500, 11);
  {
    Model::LoopState state = channel(true, false);
    const std::vector<Prompt> head(noise.begin(), noise.begin() + 10);
    block(state, 0, head);
    check(state.ib == 400 && state.ab == 4800 && state.lf == 1 << 22 && !state.ok && state.bad,
          "the first close after the seed judges its block alone, LF %.0f", state.lf);
    const std::vector<Prompt> tail(noise.begin() + 10, noise.end());
    const Result result = block(state, 10, tail);
    check(state.ibp == -500 && state.imax == 200 && state.imin == -900 && state.ab == 3700 && state.abp == 3700 &&
              state.maxp == 200 && state.minp == -900,
          "noise block IBP %.0f IMAX %.0f IMIN %.0f", state.ibp, state.imax, state.imin);
    // bad from m = 9 on
    check(state.lf == 1 << 22 && state.bad && !result.phase_lock && state.loss_count == 11,
          "a window of noise-like signs gives LF %.0f and loss count %.0f", state.lf, state.loss_count);
  }

  // the same window in pull-in is filtered
  {
    Model::LoopState state = channel(false, false);
    block(state, 0, noise);
    const int64_t expected = filtered(filtered(locked, u_noise_first, 2), u_noise_second, 2);
    check(state.ib == -500 && state.lf == expected && !state.bad && state.ibp == -500 && state.abp == 3700,
          "a weak window in pull-in is filtered, LF %.0f", state.lf);
  }

  // a half-turned first block: B = (3,000, 0), IH = 2,000, QH = 2,500, so D = (1,000, 5,000) is taken
  {
    Model::LoopState state = channel(true, false);
    const std::vector<Prompt> turned = {{2000, 2500}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
                                        {1000, -2500}, {500, 0}, {-500, 0}, {0, 0}, {0, 0}};
    block(state, 0, turned);
    // D has 13 bits, so the scaling shifts by 7
    const int64_t u = std::abs(vectoring(1000 << 7, 5000 << 7).angle);
    check(std::fabs(u - std::atan2(5.0, 1.0) / (2 * kPi) * 65536.0) <= 8.0, "u of (1, 5) is %.0f", u);
    check(state.ib == 1000 && state.qb == 5000 && state.ab == 4000 && state.imax == 3500 && state.imin == 0 &&
              state.ibp == 3000 && state.lf == filtered(locked, u, 2) && !state.bad,
          "a half-turned block gives LF %.0f", state.lf);
  }

  // a bit edge at m = 15: the second block sums B = 0 and takes D = (10,000, 0), 14 bits, while IBP keeps
  // the sum; the window has IW = 10,000, a largest prefix of 15,000 and M = AB = 20,000
  {
    Model::LoopState state = channel(true, false);
    std::vector<int> values;
    for (int m = 0; m < 20; ++m) values.push_back(m < 15 ? 1000 : -1000);
    block(state, 0, in_phase(values));
    const int64_t u = u_of(10000, 6);
    check(u <= 8 && state.ib == 10000 && state.ibp == 0 && state.maxp == 5000 && state.minp == 0 &&
              state.lf == filtered(filtered(locked, u, 2), u, 2) && state.ok,
          "a bit change after the fifth period of the second block gives LF %.0f", state.lf);
  }

  // S = 1,000 to 6,000, 5,250, 4,500, 5,250, 6,000 in each block: a block alone and the window of two both
  // have 3 M = 2 AB (6,000 against 9,000 and 12,000 against 18,000), so every close is filtered; both blocks
  // keep B = 6,000 against D = 4,000, 13 bits
  {
    const std::vector<int> half = {1000, 1000, 1000, 1000, 1000, 1000, -750, -750, 750, 750};
    std::vector<int> values = half;
    values.insert(values.end(), half.begin(), half.end());
    Model::LoopState state = channel(true, false);
    block(state, 0, in_phase(values));
    const int64_t u = u_of(6000, 7);
    const int64_t tie = filtered(filtered(locked, u, 2), u, 2);
    check(state.ibp == 6000 && state.abp == 9000 && state.maxp == 6000 && state.minp == 0 && state.lf == tie,
          "a window at 3 M = 2 AB gives LF %.0f, expected %.0f", state.lf, tie);

    // -751 and 751 in the second block keep S between 4,499 and 6,000, so ABP + AB = 18,002 makes it weak
    values[16] = -751;
    values[18] = 751;
    block(state, 0, in_phase(values));
    check(state.ibp == 6000 && state.abp == 9002 && state.maxp == 6000 && state.lf == 1 << 22,
          "a window just past 3 M = 2 AB gives LF %.0f", state.lf);
  }

  // one bit edge before each period of the window, in a window whose correct M gives 3 M = 2 AB exactly
  // (x = 1,000 with four prompts of -800: M = 12,800, AB = 19,200) or one past it (-801: 12,799 against
  // 19,201); the negatives avoid the periods on either side of the edge and three lie in the second block,
  // which alone would be weak; windows run from m = 0 to 19 and from m = 10 to 9
  {
    int construction = 0, differ = 0, weak_ends = 0, kept = 0, cases = 0;
    for (const int first : {0, 10}) {
      for (const int extra : {0, 1}) {
        for (int edge = 0; edge < 20; ++edge) {
          std::vector<int> x(20, 1000);
          x[edge == 3 || edge == 4 ? 6 : 3] = -800;
          int offset = 0;
          auto near_edge = [&](int place) { return place == edge || place == edge - 1; };
          while (near_edge(11 + offset) || near_edge(14 + offset) || near_edge(17 + offset)) ++offset;
          for (int k = 0; k < 3; ++k) x[11 + offset + 3 * k] = -800;
          x[17 + offset] -= extra;
          std::vector<Prompt> window;
          for (int j = 0; j < 20; ++j) window.push_back({j < edge ? x[j] : -x[j], 0});
          const std::vector<Prompt> second(window.begin() + 10, window.end());
          std::vector<Prompt> alone(10, Prompt{0, 0});
          alone.insert(alone.end(), second.begin(), second.end());
          construction += hand_most(window) != 12800 - extra || hand_magnitudes(window) != 19200 + extra ||
                          !hand_weak(alone);

          Model::LoopState state = channel(true, false);
          const std::vector<HandClose> hand = hand_presync(locked, first, window);
          const std::vector<HandClose> model = model_closes(state, first, window);
          differ += differing(model, hand) != 0;
          weak_ends += hand.back().weak;

          // the last close keeps the second block as summed with its own prefix extremes
          int64_t sum = 0, most = 0, least = 0, magnitudes = 0;
          for (const Prompt& prompt : second) {
            sum += prompt.ip;
            most = std::max(most, sum);
            least = std::min(least, sum);
            magnitudes += std::abs(prompt.ip);
          }
          kept += state.ibp == sum && state.maxp == most && state.minp == least && state.abp == magnitudes;
          ++cases;
        }
      }
    }
    check(construction == 0, "%.0f edge windows off 3 M = 2 AB or with a second block that passes alone",
          construction);
    check(differ == 0, "%.0f of %.0f edge windows differ from the hand closes", differ, cases);
    check(weak_ends == 40, "%.0f edge windows weak at their last close, 40 expected", weak_ends);
    check(kept == cases, "%.0f of %.0f edge windows keep the second block as the earlier half", kept, cases);
  }

  // noise-like prompts whose window of the first two blocks passes and whose overlapped window of the last
  // two is weak; the last block alone would pass, so the closes must carry the block before them
  {
    const std::vector<Prompt> blocks = in_phase({-350, -100, -600, -350, -500, -650, 900,  850, 950, 900,
                                                 550,  -300, 400,  1000, -50,  -200, -750, 900, -450, 850,
                                                 450,  700,  -700, 1000, 100,  800,  500,  650, -1000, -50});
    std::vector<Prompt> last(10, Prompt{0, 0});
    last.insert(last.end(), blocks.begin() + 20, blocks.end());
    for (const int first : {0, 10}) {
      Model::LoopState state = channel(true, false);
      const std::vector<HandClose> hand = hand_presync(locked, first, blocks);
      const std::vector<HandClose> model = model_closes(state, first, blocks);
      check(hand.size() == 3 && !hand[0].weak && !hand[1].weak && hand[2].weak && !hand_weak(last),
            "noise blocks from m = %.0f not weak only on the overlapped window", first);
      check(differing(model, hand) == 0 && state.bad && state.loss_count == 1,
            "noise blocks from m = %.0f: %.0f closes differ, LF %.0f at the end", first, differing(model, hand),
            state.lf);
    }
  }

  // 10 prompts at the largest correlator sum (6 x 16,369) and at the 18-bit extremes, then as many of the
  // other sign: IMAX, IMIN, IBP, MAXP, MINP and ABP hold 10 of them, and the window with its edge at the
  // block boundary keeps M = AB (1,964,280, or 2,621,430 with 3 M of 7,864,290) without wrap
  {
    const int levels[2][2] = {{98214, -98214}, {131071, -131072}};
    for (const auto& level : levels) {
      std::vector<Prompt> prompts(10, Prompt{level[0], 0});
      prompts.insert(prompts.end(), 10, Prompt{level[1], 0});
      Model::LoopState state = channel(true, false);
      const std::vector<Prompt> head(prompts.begin(), prompts.begin() + 10);
      block(state, 0, head);
      const int32_t up = 10 * level[0], down = 10 * level[1];
      check(state.imax == up && state.imin == 0 && state.ibp == up && state.maxp == up && state.minp == 0 &&
                state.abp == static_cast<uint32_t>(up),
            "10 prompts of %.0f give IMAX %.0f ABP %.0f", level[0], state.imax, state.abp);
      Model::LoopState fresh = channel(true, false);
      const std::vector<HandClose> model = model_closes(fresh, 0, prompts);
      const std::vector<HandClose> hand = hand_presync(locked, 0, prompts);
      check(fresh.imax == 0 && fresh.imin == down && fresh.ibp == down && fresh.maxp == 0 && fresh.minp == down &&
                fresh.abp == static_cast<uint32_t>(-down),
            "10 prompts of %.0f give IMIN %.0f ABP %.0f", level[1], fresh.imin, fresh.abp);
      check(differing(model, hand) == 0 && !hand.back().weak && !fresh.bad && hand_most(prompts) == up - down,
            "a full-scale edge at the block boundary: %.0f closes differ, LF %.0f", differing(model, hand), fresh.lf);
    }
  }

  // 20 prompts at the 18-bit extremes of one sign: the blocks of 1,310,710 and -1,310,720 have 21 bits and
  // are shifted down by one
  {
    Model::LoopState high = channel(true, false);
    block(high, 0, in_phase(std::vector<int>(20, 131071)));
    const int64_t u_high = u_of(1310710, -1);
    check(high.ibp == 1310710 && high.abp == 1310710 && high.maxp == 1310710 && high.minp == 0,
          "full-scale blocks IBP %.0f ABP %.0f MAXP %.0f", high.ibp, high.abp, high.maxp);
    check(high.lf == filtered(filtered(locked, u_high, 2), u_high, 2) && !high.bad,
          "a full-scale positive window gives LF %.0f", high.lf);

    Model::LoopState low = channel(true, false);
    block(low, 0, in_phase(std::vector<int>(20, -131072)));
    const int64_t u_low = u_of(1310720, -1);
    check(low.ibp == -1310720 && low.abp == 1310720 && low.maxp == 0 && low.minp == -1310720,
          "full-scale blocks IBP %.0f ABP %.0f MINP %.0f", low.ibp, low.abp, low.minp);
    check(low.lf == filtered(filtered(locked, u_low, 2), u_low, 2) && !low.bad,
          "a full-scale negative window gives LF %.0f", low.lf);

    // alternating extremes: each block has S = 131,071 - k and -(k + 1), IB = -5 and AB = 1,310,715, and the
    // window IW = -10 and M = 262,152
    std::vector<int> alternating;
    for (int m = 0; m < 20; ++m) alternating.push_back(m % 2 ? -131072 : 131071);
    Model::LoopState noisy = channel(true, false);
    block(noisy, 0, in_phase(alternating));
    check(noisy.ibp == -5 && noisy.abp == 1310715 && noisy.maxp == 131071 && noisy.minp == -5 &&
              noisy.lf == 1 << 22 && hand_most(in_phase(alternating)) == 262152,
          "an alternating full-scale window gives LF %.0f", noisy.lf);
  }

  // synchronizing dumps before the window ends, with a margin of 2 or 3
  struct Histogram {
    int bin, count, other, other_count;
  };
  auto syncing_channel = [&](const Histogram& histogram) {
    Model::LoopState state = channel(true, false);
    state.histogram[histogram.bin] = static_cast<uint8_t>(histogram.count);
    state.histogram[histogram.other] = static_cast<uint8_t>(histogram.other_count);
    state.best = histogram.bin;
    state.best_count = histogram.count;
    state.second = histogram.other_count;
    return state;
  };

  // the dump at m = 9 that synchronizes closes and judges its block first: bin 9 reaches 3 against a second
  // of 1, and with the empty earlier half of the seed M = 2,100 against AB = 4,100 is weak
  {
    const Model::LoopConfig syncing = quiet_loop(kLockCfgReset, 0x0002FFFF);
    Model::LoopState state = syncing_channel({9, 2, 15, 1});
    const std::vector<int> values = {600, 400, -500, -300, -200, 700, 300, 100, 200, -800};
    Result result{};
    bool early = false;
    for (int m = 0; m < 10; ++m) {
      result = loop_step(state, syncing, m, values[m], 0);
      early = early || (m < 9 && result.bit_sync);
    }
    check(!early && result.bit_sync && result.bit_position == 9 && !state.block_active && state.imax == 1300 &&
              state.ab == 4100 && state.abp == 4100 && state.lf == 1 << 22 && state.bad && !result.phase_lock,
          "the synchronizing dump at m = 9 judges its block, LF %.0f", state.lf);
  }

  // 10 prompts of 1,000 from m = 10, then the noise prompts synchronized at m = 12, where -200 follows 600 and
  // bin 12 reaches 4 against a second of 1: the window at m = 9 passes (M = 11,400 against 14,800), the block
  // of m = 10 to 19 is dropped and m = 19 closes nothing, though its window would be weak
  {
    const Model::LoopConfig syncing = quiet_loop(kLockCfgReset, 0x0003FFFF);
    Model::LoopState state = syncing_channel({12, 3, 5, 1});
    for (int m = 10; m < 20; ++m) loop_step(state, syncing, m, 1000, 0);
    Result result{};
    bool early = false;
    for (int m = 0; m < 20; ++m) {
      result = loop_step(state, syncing, m, noise[m].ip, 0);
      early = early || (m < 12 && result.bit_sync);
      if (m == 12)
        check(result.bit_sync && result.bit_position == 12 && !state.block_active && state.ib == 0 &&
                  state.imax == 200 && state.imin == -400,
              "sync at m = 12 drops the block, IB %.0f IMAX %.0f", state.ib, state.imax);
    }
    const int64_t expected = filtered(filtered(locked, u_of(10000, 6), 2), u_noise_first, 2);
    check(!early && state.synced && !state.block_active && state.ibp == 400 && state.abp == 4800 &&
              state.lf == expected && !state.bad && result.phase_lock,
          "a window that straddles the sync is not judged, LF %.0f, expected %.0f", state.lf, expected);
  }

  // the noise prompts synchronized at m = 19, where 200 follows -300: the block is closed first and its
  // window is weak
  {
    const Model::LoopConfig syncing = quiet_loop(kLockCfgReset, 0x0003FFFF);
    Model::LoopState state = syncing_channel({19, 3, 5, 1});
    Result result{};
    bool early = false;
    for (int m = 0; m < 20; ++m) {
      result = loop_step(state, syncing, m, noise[m].ip, 0);
      early = early || (m < 19 && result.bit_sync);
    }
    check(!early && result.bit_sync && result.bit_position == 19 && !state.block_active && state.ibp == -500 &&
              state.abp == 3700 && state.lf == 1 << 22 && state.bad && !result.phase_lock,
          "the synchronizing dump at m = 19 closes a weak window, LF %.0f", state.lf);
  }

  // without data bits IH and QH sum |IP| and |QP| over the halves m = 0 to 9 and 10 to 19, never the block's
  // sums, and m = 9 and 19 keep them as IHP and QHP
  {
    Model::LoopState state = channel(false, true);
    bool sums = true;
    for (int m = 0; m < 20; ++m) {
      const int sign = m % 2 ? -1 : 1;
      loop_step(state, config, m, sign * (100 + m), -sign * (10 + m));
      if (m == 0) sums = sums && state.ih == 100 && state.qh == 10;
      if (m == 4) sums = sums && state.ih == 510 && state.qh == 60 && state.ib == 104;
      if (m == 8) sums = sums && state.ihp == 0 && state.qhp == 0;
      if (m == 9) sums = sums && state.ih == 1045 && state.qh == 145 && state.ihp == 1045 && state.qhp == 145;
      if (m == 10) sums = sums && state.ih == 110 && state.qh == 20 && state.ihp == 1045;
      if (m == 12) sums = sums && state.ih == 333 && state.qh == 63;
    }
    check(sums, "half sums restart at m = 10, IH %.0f QH %.0f at m = 19", state.ih, state.qh);
    const int32_t ih = state.ih, qh = state.qh, ihp = state.ihp, qhp = state.qhp;
    loop_step(state, config, 0, -50, 7);
    check(ih == 1145 && qh == 245 && ihp == 1145 && qhp == 245 && state.ih == 50 && state.qh == 7 &&
              state.ihp == 1145,
          "half sums IH %.0f QH %.0f at m = 19, IH %.0f after m = 0", ih, qh, state.ih);
  }

  // (1,000, 600) with data bit changes to m = 9, then (800, 600): the first half alone passes (10,000
  // against 6,000) and the window of both halves, IH = 18,000 against QH = 12,000, is exactly 2/3 and is
  // filtered, though the second half alone would be weak
  auto signed_prompt = [](int m, int ip, int qp) { return m % 2 ? Prompt{-ip, -qp} : Prompt{ip, qp}; };
  const int64_t u_head = std::abs(vectoring(1000 << 10, 600 << 10).angle);
  const int64_t u_tail = std::abs(vectoring(800 << 10, 600 << 10).angle);
  const int64_t u_tilted = std::abs(vectoring(800 << 10, 601 << 10).angle);
  {
    Model::LoopState state = channel(true, true);
    int64_t expected = locked;
    Result result{};
    for (int m = 0; m < 10; ++m) {
      const Prompt prompt = signed_prompt(m, 1000, 600);
      result = loop_step(state, config, m, prompt.ip, prompt.qp);
      expected = filtered(expected, u_head, 5);
    }
    check(state.ih == 10000 && state.qh == 6000 && state.lf == expected && !state.bad && result.phase_lock,
          "a first half that passes gives LF %.0f expected %.0f", state.lf, expected);

    for (int m = 10; m < 20; ++m) {
      const Prompt prompt = signed_prompt(m, 800, 600);
      result = loop_step(state, config, m, prompt.ip, prompt.qp);
      expected = filtered(expected, u_tail, 5);
    }
    check(state.ih == 8000 && state.qh == 6000 && state.lf == expected && !state.bad && result.phase_lock &&
              state.loss_count == 0,
          "a window at exactly 2/3 gives LF %.0f expected %.0f", state.lf, expected);
  }

  // the same window with (800, 601) at m = 13 has QHP + QH = 12,001 and is weak at m = 19 in track only
  {
    std::vector<Prompt> window;
    for (int m = 0; m < 20; ++m)
      window.push_back(m < 10 ? signed_prompt(m, 1000, 600) : signed_prompt(m, 800, m == 13 ? 601 : 600));
    int64_t expected = locked;
    for (int m = 0; m < 20; ++m) expected = filtered(expected, m < 10 ? u_head : m == 13 ? u_tilted : u_tail, 5);

    Model::LoopState state = channel(true, true);
    const Result result = block(state, 0, window);
    check(state.ihp == 8000 && state.qhp == 6001 && state.lf == 1 << 22 && state.bad && !result.phase_lock &&
              state.loss_count == 1,
          "a window just below 2/3 gives LF %.0f and loss count %.0f", state.lf, state.loss_count);

    Model::LoopState pulling = channel(false, true);
    block(pulling, 0, window);
    check(pulling.ihp == 8000 && pulling.qhp == 6001 && pulling.lf == expected && !pulling.bad,
          "a weak window in pull-in is filtered, LF %.0f expected %.0f", pulling.lf, expected);
  }

  // halves of (1,000, 100), (300, 250) and (500, 300) from m = 0: the windows at m = 9 and 19 pass, and the
  // window at the second m = 9 (8,000 against 5,500) is weak because of its earlier half, though that last
  // half alone passes (5,000 against 3,000); the same from m = 10 closes at m = 19, 9 and 19
  {
    std::vector<Prompt> halves;
    const Prompt levels[3] = {{1000, 100}, {300, 250}, {500, 300}};
    for (int k = 0; k < 30; ++k) halves.push_back(signed_prompt(k, levels[k / 10].ip, levels[k / 10].qp));
    for (const int first : {0, 10}) {
      Model::LoopState state = channel(true, true);
      const std::vector<HandClose> hand = hand_plain(locked, first, halves);
      const std::vector<HandClose> model = model_closes(state, first, halves);
      check(hand.size() == 3 && !hand[0].weak && !hand[1].weak && hand[2].weak,
            "no-bits halves from m = %.0f weak only at the last close", first);
      check(differing(model, hand) == 0 && state.ihp == 5000 && state.qhp == 3000 && state.bad,
            "no-bits halves from m = %.0f: %.0f closes differ, LF %.0f at the end", first, differing(model, hand),
            state.lf);
    }
  }

  // 20 prompts with IP = -131,072: IHP + IH = 2,621,440 and QHP + QH up to as much need 22 bits, and
  // 5,242,880 is compared with 3 (QHP + QH) without wrap, so QP = 0 is not weak; QP of 87,381 gives
  // 5,242,860 just below and 87,382 gives 5,242,920; each half alone decides as its window does
  {
    const int quadrature[4] = {0, 87381, 87382, -131072};
    const int32_t sums[4] = {0, 873810, 873820, 1310720};
    const bool weak[4] = {false, false, true, true};
    for (int k = 0; k < 4; ++k) {
      const int64_t u = std::abs(vectoring(int64_t{131072} << 2, -int64_t{quadrature[k]} << 2).angle);
      int64_t expected = locked;
      for (int m = 0; m < 20; ++m) expected = filtered(expected, u, 5);
      if (weak[k]) expected = 1 << 22;

      Model::LoopState state = channel(true, true);
      block(state, 0, std::vector<Prompt>(20, Prompt{-131072, quadrature[k]}));
      check(state.ih == 1310720 && state.ihp == 1310720 && state.qh == sums[k] && state.qhp == sums[k] &&
                state.lf == expected && state.bad == weak[k],
            "a full-scale window with QP = %.0f gives IH %.0f and LF %.0f", quadrature[k], state.ih, state.lf);
    }
  }
}

// the average phase error of pull-in and its single step into W on the first dump in track
void test_phase_average() {
  struct Case {
    uint32_t pll_pull_in, pll_track;
    int ip, qp;
  };
  // KS = 32,768 - 9,984 with the reset gains; -20,480 with a track K1 above the pull-in one, for a positive
  // and a negative theta
  const Case cases[3] = {{kPllPullInReset, kPllTrackReset, 1000, 350},
                         {0x30001000, 0x08006000, 1000, 300},
                         {0x30001000, 0x08006000, -1000, 420}};
  for (const Case& c : cases) {
    // no data bits, so every dump closes a block; ok from the first dump and LOCK_TIME 40
    const Model::LoopConfig config{kIfStepReset, c.pll_pull_in, c.pll_track, 0, 0, 0x0002FFFF, 0xFFFF0028,
                                   0x0000FFFF, 10};
    const int64_t k1_pull = c.pll_pull_in & 0xffff, k2_pull = c.pll_pull_in >> 16;
    const int64_t k1_track = c.pll_track & 0xffff, k2_track = c.pll_track >> 16;
    const int64_t step = k1_pull - k1_track;
    const int64_t theta = hand_angle(c.ip, c.qp);

    Model::LoopState state;
    Model::loop_seed(state, 0, true);
    int64_t average = 0, at_switch = 0, switched = -1, transfer = 0, later = 0;
    int wrong_w = 0, wrong_average = 0, wrong_carrier = 0;
    for (int k = 0; k < 44; ++k) {
      const bool track = state.track;
      const int64_t before = state.w;
      const Result result = loop_step(state, config, k % 20, c.ip, c.qp);

      // theta is constant, so W moves by K2 theta and, on track dumps, KS times A before the dump
      const int64_t moved = state.w - before - (track ? k2_track : k2_pull) * theta;
      if (track && average != 0) {
        at_switch = average;
        transfer = moved;
      }
      if (track && average == 0) later += moved != 0;
      wrong_w += moved != (track ? step * average * 256 : 0);
      const uint32_t carrier = kIfStepReset + static_cast<uint32_t>(state.w >> 24) +
                               static_cast<uint32_t>(floor_shift((track ? k1_track : k1_pull) * theta, 16));
      wrong_carrier += result.carrier != carrier;

      average = track ? 0 : average + floor_shift(theta - average, 5);
      wrong_average += state.average != average;
      if (!track && result.track) switched = k;
    }

    // A after 40 dumps of pull-in, within one unit per dump of theta (1 - (31/32)^40)
    const double settled = theta * (1.0 - std::pow(31.0 / 32.0, 40));
    check(switched == 39 && wrong_average == 0 && std::fabs(at_switch - settled) <= 40.0,
          "A %.0f at the switch against %.1f of theta", at_switch, settled);
    check(wrong_w == 0 && wrong_carrier == 0 && transfer == step * at_switch * 256 && at_switch != 0 && later == 0,
          "W steps %.0f and carriers %.0f off, %.0f later track dumps move W by KS A", wrong_w, wrong_carrier, later);
    check((transfer > 0) == ((step > 0) == (theta > 0)), "the transfer %.0f has the sign of KS theta", transfer);
  }
}

void test_lock_filter() {
  // thresholds 132 and 132 with shift 1, so one-period blocks shift by 4: a zero block moves LF a sixteenth
  // of the way to 2^22, and 132 x 2^14 = 2,162,688
  const Model::LoopConfig config = quiet_loop(0x00018484);
  const int32_t start[4] = {2027246, 2027247, 2027248, 2027249};
  const int64_t after[4] = {2162687, 2162688, 2162689, 2162689};
  const bool ok[4] = {true, false, false, false};
  const bool bad[4] = {false, false, true, true};
  for (int k = 0; k < 4; ++k) {
    Model::LoopState state;
    Model::loop_seed(state, 0, true);
    state.lf = start[k];
    const Result result = loop_step(state, config, 0, 0, 0);
    check(state.lf == after[k] && state.ok == ok[k] && state.bad == bad[k] && result.phase_lock == ok[k],
          "LF %.0f from %.0f against threshold 2,162,688", state.lf, start[k]);
  }

  // floor of a falling filter, a rising filter from 0, and flags held between blocks
  {
    const Model::LoopConfig narrow = quiet_loop(0x00036448);
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    for (int m = 0; m < 10; ++m) loop_step(state, narrow, m, -4000, 3000);
    const int64_t u = std::abs(vectoring(640000, -480000).angle);
    check(state.lf == (1 << 22) + floor_shift((u << 8) - (1 << 22), 3), "LF after a falling step %.0f", state.lf);

    Model::LoopState rising;
    Model::loop_seed(rising, 0, true);
    rising.lf = 0;
    loop_step(rising, narrow, 0, 0, 0);
    check(rising.lf == (1 << 22) >> 6, "LF from 0 after a zero block %.0f", rising.lf);
  }

  // ok set at a block's end counts every dump until LOCK_TIME
  {
    Model::LoopConfig config = quiet_loop(0x0000FF01);
    config.lock_time = 0x00010003;
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    Result result{};
    for (int m = 0; m < 9; ++m) result = loop_step(state, config, m, 5000, 0);
    check(!result.phase_lock && state.lock_count == 0, "no lock before the first block closes");
    result = loop_step(state, config, 9, 5000, 0);
    check(result.phase_lock && state.lock_count == 1 && !result.track, "lock count 1 at the block's end");
    loop_step(state, config, 10, -5000, 0);
    result = loop_step(state, config, 11, 5000, 0);
    check(result.phase_lock && result.track, "track on the third dump with ok held");
  }
}

void test_fll_pair() {
  // FLL gain 1 in pull-in and no PLL, so each dump moves W by 256 phi
  auto phi_of = [](Model::LoopState& state, const Model::LoopConfig& config, int ms, int ip, int qp) {
    const int64_t before = state.w;
    loop_step(state, config, ms, ip, qp);
    return (state.w - before) / 256;
  };
  // a bit change with a small turn: cross -100,000 and dot -1,000,000, 20 bits, no scaling
  const int64_t wide_flip = vectoring(-1000000, -100000).angle;
  const int64_t narrow_flip = vectoring(1000000, 100000).angle;
  check(std::fabs(wide_flip - (-32768.0 + std::atan2(0.1, 1.0) / (2 * kPi) * 65536.0)) <= 8.0,
        "wide angle of the bit change %.0f", wide_flip);
  check(std::fabs(narrow_flip - std::atan2(0.1, 1.0) / (2 * kPi) * 65536.0) <= 8.0, "narrow angle %.0f", narrow_flip);
  // a bit change with no turn: cross 0 and dot -1,000,000
  const int64_t half = vectoring(-1000000, 0).angle;
  check(half > 32760 && half <= 32768, "a zero cross with a negative dot is %.0f, a positive half turn", half);

  const Model::LoopConfig wide = quiet_loop(0x00026448, 0x0200FFFF, 1);
  const Model::LoopConfig narrow = quiet_loop(0x00026448, 0x0000FFFF, 1);
  {
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    check(phi_of(state, wide, 0, 1000, 0) == 0, "phi 0 on the first dump");
    check(phi_of(state, wide, 1, -1000, -100) == wide_flip, "wide pair at pull_ms 1 of 2");
    // cross 100,000 and dot -1,000,000, negated
    check(phi_of(state, wide, 2, 1000, 0) == vectoring(1000000, -100000).angle, "narrow pair at pull_ms 2 of 2");
  }
  {
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    phi_of(state, wide, 0, 1000, 0);
    check(phi_of(state, wide, 1, -1000, 0) == half, "half-turn edge in the wide range");
    check(phi_of(state, narrow, 2, 1000, 0) == vectoring(1000000, 0).angle, "half-turn edge in the narrow range");
  }
  {
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    check(phi_of(state, narrow, 0, 1000, 0) == 0 && phi_of(state, narrow, 1, -1000, -100) == narrow_flip,
          "FLL_WIDE_TIME 0 keeps the narrow pair");
  }
  {
    // a pull-in channel with ok set takes the track FLL gain: 0 here, so W stays put, then 1 in the high half
    Model::LoopConfig config = wide;
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    state.ok = true;
    phi_of(state, config, 0, 1000, 0);
    check(phi_of(state, config, 1, -1000, -100) == 0, "no FLL step at a pull-in gain of 1 while ok");
    config.fll_gain = 0x00010000;
    check(phi_of(state, config, 2, 1000, 0) == vectoring(1000000, -100000).angle, "track gain while ok, narrow pair");
    state.ok = false;
    check(phi_of(state, config, 3, 1000, 0) == 0, "pull-in gain 0 again once ok is clear");
  }
  {
    // in track the pair is narrow whatever pull_ms is
    Model::LoopConfig config = wide;
    config.fll_gain = 0x00010000;
    Model::LoopState state;
    Model::loop_seed(state, 0, false);
    state.track = true;
    phi_of(state, config, 0, 1000, 0);
    check(state.pull_ms == 0 && phi_of(state, config, 1, -1000, -100) == narrow_flip, "narrow pair in track");
  }
  {
    // a start without data bits never takes the wide pair
    Model::LoopState state;
    Model::loop_seed(state, 0, true);
    check(phi_of(state, wide, 0, 1000, 0) == 0 && phi_of(state, wide, 1, -1000, -100) == narrow_flip,
          "narrow pair without data bits");
  }
}

// C/N0: the table from the specification's formula in long double with a secant search, and estimates by hand
long double rho(long double a) {
  const long double g = std::sqrt(2.0L / kPi) * std::exp(-a * a / 2) + a * std::erf(a / std::sqrt(2.0L));
  return 10.0L * std::log10(g * g / (1.0L + a * a - g * g));
}

int bias_entry(int i) {
  const long double r = 2.0L + (i + 0.5L) / 16.0L;
  if (r <= rho(0.0L)) return -10240;
  long double low = 1e-6L, high = 20.0L;
  for (int step = 0; step < 200 && high - low > 1e-15L; ++step) {
    const long double f_low = rho(low) - r, f_high = rho(high) - r;
    long double next = high - f_high * (high - low) / (f_high - f_low);
    if (!(next > low && next < high)) next = 0.5L * (low + high);
    if (rho(next) < r)
      low = next;
    else
      high = next;
    const long double middle = 0.5L * (low + high);
    if (rho(middle) < r)
      low = middle;
    else
      high = middle;
  }
  const long double a = 0.5L * (low + high);
  return static_cast<int>(std::lround(256.0L * (10.0L * std::log10(a * a / 2.0L) - r)));
}

int64_t hand_log(uint64_t u) {
  int e = 63;
  while (!((u >> e) & 1)) --e;
  const uint64_t f = (e >= 6 ? u >> (e - 6) : u << (6 - e)) - 64;
  return 197283 * e + std::llround(655360.0L * std::log10(1.0L + f / 64.0L));
}

// the prompts repeat 64 times, so S1 and S2 grow by 64 and a ratio taken at 2^8 dumps equals the one of
// the four prompts at 2^2
int cn0_of(const std::vector<int>& prompts, uint32_t cn0_cfg) {
  Model::LoopConfig config = quiet_loop(0x00026448);
  config.cn0_cfg = cn0_cfg;
  Model::LoopState state;
  Model::loop_seed(state, 0, false);
  Result result{};
  for (size_t k = 0; k < 64 * prompts.size(); ++k)
    result = loop_step(state, config, static_cast<int>(k % 20), prompts[k % prompts.size()], 77);
  return result.cn0;
}

void test_cn0() {
  const std::array<int16_t, 256>& table = cn0_bias_table();
  int differ = 0;
  for (int i = 0; i < 256; ++i) differ += table[i] != bias_entry(i);
  check(differ == 0, "%.0f entries of B differ from the long double secant search", differ);
  check(table[0] == -10240 && table[6] == -10240 && table[7] == -3585 && table[8] == -2953 && table[80] == -832 &&
            table[100] == -792 && table[255] == -771,
        "B end points and entries");
  bool rising = true;
  for (int i = 8; i < 256; ++i) rising = rising && table[i] >= table[i - 1];
  check(rising && table[255] >= -771, "B rises to -771");

  // 256 dumps of CN0_LOG 2, which acts as 8
  check(cn0_of({500, -500, 500, -500}, 2) == 255, "den = 0 gives 255");
  check(cn0_of({0, 0, 0, 0}, 2) == 0, "num = 0 gives 0");
  check(cn0_of({100, 101, 100, 101}, 2) == 255, "a large ratio clamps at 255");
  check(cn0_of({100, -100, 0, 0}, 2) == 0, "a ratio below 2 dB clamps at 0");

  // S1 64 x 1,000, S2 64 x 300,000: num and den are 2^12 times 1,000,000 and 200,000, offset -100
  const int64_t r = hand_log(1000000) - hand_log(200000);
  const int64_t i = std::clamp<int64_t>((r - 131072) >> 12, 0, 255);
  const int64_t expected = (r + 256 * -832 + 30 * 65536 + 256 * -100 + 8192) >> 14;
  check(i == 80 && expected == 134, "hand estimate: index %.0f value %.0f", i, expected);
  check(cn0_of({300, 100, -200, 400}, 0xFF9C0002) == expected, "estimate %.0f against the hand value 134",
        cn0_of({300, 100, -200, 400}, 0xFF9C0002));
  check(cn0_of({300, 100, -200}, 0xFF9C0002) == 0, "no estimate before 2^8 dumps");
  check(cn0_of({300, 100, -200, 400}, 0xFF9C000F) == 0, "CN0_LOG 15 acts as 10, so no estimate after 256 dumps");

  Driver d(std::vector<uint8_t>(4096, 0));
  d.write(kPullInCfg, 0xAB123456);
  check(d.read(kPullInCfg) == 0xAB123456, "PULL_IN_CFG keeps FLL_WIDE_TIME");
}

// twelve channels for one simulated second, without the signal generation
void test_speed() {
  std::mt19937_64 random(4);
  std::vector<uint8_t> codes(16368000);
  for (uint8_t& code : codes) code = static_cast<uint8_t>(random() & 3);
  Driver d(codes);
  d.write(kStartSampleLo, 20000);
  d.write(kPullInCfg, 0x0008FFFF);
  d.write(kLockTime, 0xFFFFFFFF);
  for (int channel = 0; channel < kChannels; ++channel) {
    d.write(kStartG2, static_cast<uint32_t>(prn_g2_state(channel + 1)));
    d.write(kChCmd, 0x100 | channel);
  }
  d.to(20000);
  d.model.record = false;
  const std::clock_t begin = std::clock();
  d.to(20000 + 16368000);
  const double seconds = static_cast<double>(std::clock() - begin) / CLOCKS_PER_SEC;
  std::printf("speed: 12 channels, 1 simulated second in %.2f s of CPU time\n", seconds);
  check((d.read(kStatus) & 0xfff) == 0xfff, "all channels still running");
  check(seconds <= 2.0, "one simulated second took %.2f s, above 2 s", seconds);
}

}  // namespace

int main() {
  test_vectoring();
  test_scale();
  test_log();
  test_prn_table();
  test_handoff_arithmetic();
  test_correlation();
  test_bit_fifo();
  test_measurement();
  test_same_cycle();
  test_hits();
  test_lock_blocks();
  test_weak_blocks();
  test_phase_average();
  test_lock_filter();
  test_fll_pair();
  test_cn0();
  test_speed();
  test_dpi();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
