#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <vector>

#include "sacq_model.h"
#include "sacq_signal.h"

using namespace sacq_model;
using Cd = std::complex<double>;

extern "C" {
void sacq_model_reset();
void sacq_model_set_bank_word(int bank, int address, unsigned word0, unsigned word1, unsigned word2, unsigned word3);
void sacq_model_set_filled(int banks);
void sacq_model_set_code_word(int slot, int word, unsigned value);
void sacq_model_set_config(unsigned if_step, unsigned scale_code, unsigned scale_signal, unsigned scale_inverse,
                           unsigned shifts, unsigned fine_threshold);
int sacq_model_run_job(int seq, int prn, int slot, int center, int rows, int m, unsigned threshold);
unsigned sacq_model_record_word(int index);
int sacq_model_frame_count();
int sacq_model_frame_re(int frame, int position);
int sacq_model_row_count();
void sacq_model_set_candidates(int candidates);
int sacq_model_rank();
int sacq_model_candidate_count();
int sacq_model_candidate_d(int rank);
int sacq_model_candidate_lag(int rank);
int sacq_model_select_fine(int rank);
unsigned sacq_model_fine_peak_lo();
int sacq_model_fine_code_phase();
unsigned sacq_model_row_peak(int row);
int sacq_model_step_resample_block(int block, unsigned step);
int sacq_model_step_output_re(int k);
int sacq_model_step_output_im(int k);
}

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const char* format, double a = 0, double b = 0) {
  char name[256];
  std::snprintf(name, sizeof(name), format, a, b);
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name);
  }
}

const double kPi = 3.141592653589793238462643383279502884;

int reverse_bits(int value) {
  int result = 0;
  for (int b = 0; b < 11; ++b)
    if (value & (1 << b)) result |= 1 << (10 - b);
  return result;
}

int schedule_bits(uint32_t schedule) {
  int count = 0;
  for (int b = 0; b < 11; ++b) count += (schedule >> b) & 1;
  return count;
}

std::vector<Cd> direct_dft(const std::vector<Cd>& x, bool inverse) {
  const int n = static_cast<int>(x.size());
  std::vector<Cd> table(n);
  for (int i = 0; i < n; ++i) table[i] = std::polar(1.0, (inverse ? 2.0 : -2.0) * kPi * i / n);
  std::vector<Cd> result(n);
  for (int k = 0; k < n; ++k) {
    Cd sum = 0;
    for (int i = 0; i < n; ++i) sum += x[i] * table[(static_cast<long>(k) * i) % n];
    result[k] = sum;
  }
  return result;
}

// Worst-case error per rail after the transform, from the stage rules: a
// scaled stage adds up to 1/2, a twiddle rounding 1/2 plus 2^-15.5 of the
// largest rail for the table's own rounding; sums double an error, scaling halves it.
double error_bound(uint32_t schedule, double initial, double largest_rail) {
  double bound = initial;
  for (int s = 0; s < 11; ++s) {
    const bool scaled = (schedule >> s) & 1;
    bound = scaled ? bound + 0.5 : 2.0 * bound;
    if ((s & 1) && s < 10) bound = bound * (1.0 + 3e-5) + 0.5 + 2.0 * largest_rail * 0.5 / 32768.0;
  }
  return bound;
}

struct Compare {
  double max_error = 0;
  bool saturated = false;
};

Compare compare_transform(const std::vector<Cd>& input, uint32_t schedule, bool inverse) {
  Frame in, out;
  for (int k = 0; k < kFftSize; ++k) {
    in[k].re = static_cast<int32_t>(input[k].real());
    in[k].im = static_cast<int32_t>(input[k].imag());
  }
  Compare result;
  result.saturated = transform(in, schedule, inverse, out);
  const std::vector<Cd> expected = direct_dft(input, inverse);
  const double scale = std::ldexp(1.0, -schedule_bits(schedule));
  for (int p = 0; p < kFftSize; ++p) {
    const Cd want = expected[reverse_bits(p)] * scale;
    result.max_error = std::max(result.max_error, std::fabs(out[p].re - want.real()));
    result.max_error = std::max(result.max_error, std::fabs(out[p].im - want.imag()));
  }
  return result;
}

// Second reading of the transform rules, stage by stage over butterfly
// groups, used to check the model bit for bit including saturation.
struct Reference {
  std::vector<long> re, im;
  bool saturated = false;

  long clip(long y) {
    if (y > 32767 || y < -32768) saturated = true;
    return std::max(-32768L, std::min(32767L, y));
  }
};

bool reference_transform(const Frame& in, uint32_t schedule, bool inverse, Frame& out) {
  Reference x;
  x.re.resize(kFftSize);
  x.im.resize(kFftSize);
  for (int i = 0; i < kFftSize; ++i) {
    x.re[i] = inverse ? in[i].im : in[i].re;
    x.im[i] = inverse ? in[i].re : in[i].im;
  }
  for (int stage = 0; stage < 11; ++stage) {
    const int half = 1024 >> stage;
    const bool scaled = (schedule >> stage) & 1;
    for (int group = 0; group < kFftSize; group += 2 * half) {
      for (int offset = 0; offset < half; ++offset) {
        const int i = group + offset;
        long b_re = x.re[i + half], b_im = x.im[i + half];
        // odd stages: -j on the upper half of each 4h block
        if ((stage % 2 == 1) && ((group / (2 * half)) % 2 == 1)) {
          const long t = b_re;
          b_re = b_im;
          b_im = -t;
        }
        long sums[4] = {x.re[i] + b_re, x.im[i] + b_im, x.re[i] - b_re, x.im[i] - b_im};
        for (long& y : sums)
          if (scaled) y = static_cast<long>(std::floor((y + 1) / 2.0));
        x.re[i] = x.clip(sums[0]);
        x.im[i] = x.clip(sums[1]);
        x.re[i + half] = x.clip(sums[2]);
        x.im[i + half] = x.clip(sums[3]);
      }
    }
    if (stage % 2 == 1 && stage < 10) {
      const int block = 4 * half;
      for (int i = 0; i < kFftSize; ++i) {
        const int quarter = (i % block) / half;
        const int k = quarter == 0 ? 0 : quarter == 1 ? 2 : quarter == 2 ? 1 : 3;
        const int e = (i % half) * k * (kFftSize / block);
        const double angle = 2 * kPi * e / kFftSize;
        const long c = std::lround(32768 * std::cos(angle));
        const long d = std::lround(-32768 * std::sin(angle));
        const long long real = static_cast<long long>(x.re[i]) * c - static_cast<long long>(x.im[i]) * d;
        const long long imag = static_cast<long long>(x.re[i]) * d + static_cast<long long>(x.im[i]) * c;
        x.re[i] = x.clip(static_cast<long>(std::floor((real + 16384) / 32768.0)));
        x.im[i] = x.clip(static_cast<long>(std::floor((imag + 16384) / 32768.0)));
      }
    }
  }
  for (int p = 0; p < kFftSize; ++p) {
    out[p].re = static_cast<int32_t>(inverse ? x.im[p] : x.re[p]);
    out[p].im = static_cast<int32_t>(inverse ? x.re[p] : x.im[p]);
  }
  return x.saturated;
}

const uint32_t kSchedules[] = {0x000, 0x7ff, 0x03f, 0x555, 0x2aa, 0x7c0, 0x0f0, 0x401};

void test_transform_impulse_and_tone() {
  for (uint32_t schedule : kSchedules) {
    const int bits = schedule_bits(schedule);
    for (int inverse = 0; inverse < 2; ++inverse) {
      // impulse at sample 37: a unit-magnitude ramp of phases in every bin
      std::vector<Cd> impulse(kFftSize, 0.0);
      const double impulse_amplitude = std::min(16000.0, 15.0 * std::ldexp(1.0, bits));
      impulse[37] = Cd(impulse_amplitude, -impulse_amplitude / 2);
      Compare c = compare_transform(impulse, schedule, inverse);
      check(!c.saturated, "impulse schedule %.0f inverse %.0f no saturation", schedule, inverse);
      check(c.max_error <= error_bound(schedule, 0, impulse_amplitude), "impulse schedule %.0f error %.2f",
            schedule, c.max_error);

      // tone in bin 301: all its energy in one output
      std::vector<Cd> tone(kFftSize);
      const double tone_amplitude = std::min(8000.0, 7.0 * std::ldexp(1.0, bits));
      for (int n = 0; n < kFftSize; ++n)
        tone[n] = Cd(std::round(tone_amplitude * std::cos(2 * kPi * 301 * n / kFftSize)),
                     std::round(tone_amplitude * std::sin(2 * kPi * 301 * n / kFftSize)));
      c = compare_transform(tone, schedule, inverse);
      check(!c.saturated, "tone schedule %.0f inverse %.0f no saturation", schedule, inverse);
      check(c.max_error <= error_bound(schedule, 0, 32767), "tone schedule %.0f error %.2f", schedule,
            c.max_error);
    }
  }

  // a full-scale constant must saturate an unscaled transform
  Frame in, out;
  for (Complex& x : in) x = Complex{20000, 0};
  check(transform(in, 0x000, false, out), "full-scale constant saturates");
  check(!transform(in, 0x7ff, false, out), "full-scale constant fits when every stage scales");
  check(out[0].re == 20000 && out[0].im == 0, "scaled constant gives its mean in bin 0");
}

void test_transform_random() {
  std::mt19937_64 random(99);
  for (uint32_t schedule : kSchedules) {
    const int bits = schedule_bits(schedule);
    const double amplitude = std::min(12000.0, 60.0 * std::ldexp(1.0, bits));
    std::uniform_real_distribution<double> uniform(-amplitude, amplitude);
    std::vector<Cd> input(kFftSize);
    for (Cd& x : input) x = Cd(std::round(uniform(random)), std::round(uniform(random)));
    for (int inverse = 0; inverse < 2; ++inverse) {
      const Compare c = compare_transform(input, schedule, inverse);
      check(!c.saturated, "random schedule %.0f inverse %.0f no saturation", schedule, inverse);
      check(c.max_error <= error_bound(schedule, 0, 32767), "random schedule %.0f error %.2f", schedule,
            c.max_error);
    }
  }
}

void test_transform_bit_exact() {
  std::mt19937_64 random(123);
  const uint32_t schedules[] = {0x000, 0x7ff, 0x03f, 0x555, 0x2aa, 0x7c0, 0x001, 0x400, 0x123};
  for (uint32_t schedule : schedules) {
    for (int amplitude : {300, 4000, 32767}) {
      std::uniform_int_distribution<int> uniform(-amplitude, std::min(amplitude, 32767));
      Frame in, got, want;
      for (Complex& x : in) x = Complex{uniform(random), uniform(random)};
      for (int inverse = 0; inverse < 2; ++inverse) {
        const bool got_sat = transform(in, schedule, inverse, got);
        const bool want_sat = reference_transform(in, schedule, inverse, want);
        bool same = got_sat == want_sat;
        for (int p = 0; p < kFftSize; ++p) same &= got[p].re == want[p].re && got[p].im == want[p].im;
        check(same, "bit exact schedule %.0f amplitude %.0f", schedule, amplitude);
      }
    }
  }
}

void test_round_trip() {
  const uint32_t pairs[][2] = {{0x7ff, 0x000}, {0x03f, 0x7c0}, {0x555, 0x2aa}, {0x0f0, 0x70f}, {0x7c0, 0x03f}};
  std::mt19937_64 random(5);
  for (const auto& pair : pairs) {
    std::uniform_int_distribution<int> uniform(-1000, 1000);
    Frame input, spectrum, natural, output;
    for (Complex& x : input) x = Complex{uniform(random), uniform(random)};
    const bool forward_sat = transform(input, pair[0], false, spectrum);
    for (int p = 0; p < kFftSize; ++p) natural[reverse_bits(p)] = spectrum[p];
    const bool inverse_sat = transform(natural, pair[1], true, output);
    double max_error = 0;
    for (int p = 0; p < kFftSize; ++p) {
      const Complex& want = input[reverse_bits(p)];
      max_error = std::max(max_error, std::fabs(static_cast<double>(output[p].re - want.re)));
      max_error = std::max(max_error, std::fabs(static_cast<double>(output[p].im - want.im)));
    }
    const double bound = error_bound(pair[1], error_bound(pair[0], 0, 32767), 32767);
    check(!forward_sat && !inverse_sat, "round trip %.0f then %.0f no saturation", pair[0], pair[1]);
    check(max_error <= bound, "round trip from schedule %.0f error %.2f", pair[0], max_error);
  }
}

void test_twiddles() {
  const std::array<Complex, kFftSize>& w = twiddle_table();
  bool in_range = true;
  double closest_half = 1.0;
  for (int e = 0; e < kFftSize; ++e) {
    in_range &= std::abs(w[e].re) <= 32768 && std::abs(w[e].im) <= 32768;
    const double c = 32768.0 * std::cos(2 * kPi * e / kFftSize);
    const double f = c - std::floor(c);
    if (std::fabs(c - std::round(c)) > 1e-9) closest_half = std::min(closest_half, std::fabs(f - 0.5));
  }
  check(in_range && w[0].re == 32768 && w[512].im == -32768 && w[1024].re == -32768, "twiddle table range");
  // a generator in another language rounds the same unless an entry sits near a half
  check(closest_half > 1e-6, "no twiddle within 1e-6 of a rounding half (closest %.3g)", closest_half);
}

void test_resampler() {
  sacq::SnapshotConfig config;
  config.samples = 2 * kSamplesPerMs;
  Snapshot snapshot;
  snapshot.samples = sacq::generate(config, {}, 31);
  snapshot.filled_banks = 2;
  const uint32_t step = 0x40000000u + 7u * kDopplerStep250Hz;
  Frame out;
  resample_block(snapshot, 1, step, out);
  bool match = true;
  for (int k = 0; k < kFftSize; ++k) {
    const int begin = static_cast<int>(std::ceil(1023.0 * k / 128.0));
    const int end = static_cast<int>(std::ceil(1023.0 * (k + 1) / 128.0));
    long re = 0, im = 0;
    for (int i = begin; i < end; ++i) {
      const uint64_t n = kSamplesPerMs + i;
      const uint64_t phase = (n * step) % (1ULL << 32);
      const int q = static_cast<int>(phase / (1ULL << 29));
      const int v = sacq::sample_value(snapshot.samples[n]);
      re += v * kCosTable[q];
      im -= v * kSinTable[q];
    }
    match &= out[k].re == re && out[k].im == im && std::abs(re) <= 48 && std::abs(im) <= 48;
  }
  check(match, "resampled block against the window sums");

  // code energy of PRN 1 to 32 as the noise constant assumes
  CodeRam code(32);
  double total = 0, lowest = 1e9, highest = 0;
  for (int prn = 1; prn <= 32; ++prn) {
    code.load_bits(prn - 1, sacq::gold_code(prn));
    resample_code(code, prn - 1, out);
    double energy = 0;
    bool real = true;
    for (int k = 0; k < kFftSize; ++k) {
      energy += double(out[k].re) * out[k].re;
      real &= out[k].im == 0 && std::abs(out[k].re) <= 8;
    }
    check(real, "code frame of prn %.0f real and within 8", prn);
    total += energy;
    lowest = std::min(lowest, energy);
    highest = std::max(highest, energy);
  }
  check(std::fabs(total / 32 - 109517) < 1.0, "mean code energy %.1f", total / 32);
  check(lowest == 107804 && highest == 111416, "code energy range %.0f to %.0f", lowest, highest);
  check(std::round(std::ldexp(1.0, 40) / (total / 32)) == kNoiseK, "noise constant from the mean energy %.3f", total / 32);
}

void test_rotation() {
  std::mt19937_64 random(17);
  std::uniform_int_distribution<int> uniform(-20000, 20000);
  Frame signal, code, out;
  for (int k = 0; k < kFftSize; ++k) {
    signal[k] = Complex{uniform(random), uniform(random)};
    code[k] = Complex{uniform(random) / 4, uniform(random) / 4};
  }
  for (int rotation : {-5, -1, 0, 4, 5}) {
    for (uint32_t shift : {0u, 7u, 16u}) {
      const bool sat = spectrum_multiply(signal, code, rotation, shift, out);
      bool match = true, expect_sat = false;
      for (int k = 0; k < kFftSize; ++k) {
        const Cd s(signal[(k + rotation + kFftSize) % kFftSize].re, signal[(k + rotation + kFftSize) % kFftSize].im);
        const Cd p = s * std::conj(Cd(code[k].re, code[k].im));
        const double rails[2] = {p.real(), p.imag()};
        const int32_t got[2] = {out[k].re, out[k].im};
        for (int r = 0; r < 2; ++r) {
          double want = std::floor(std::ldexp(rails[r], -static_cast<int>(shift)) + 0.5);
          if (want > 32767 || want < -32768) expect_sat = true;
          want = std::min(32767.0, std::max(-32768.0, want));
          match &= got[r] == want;
        }
      }
      check(match && sat == expect_sat, "multiply rotation %.0f shift %.0f", rotation, shift);
    }
  }
}

Snapshot make_snapshot(const std::vector<sacq::SignalSpec>& signals, int ms, uint64_t seed, bool noise = true) {
  sacq::SnapshotConfig config;
  config.samples = static_cast<size_t>(ms) * kSamplesPerMs;
  config.noise = noise;
  Snapshot snapshot;
  snapshot.samples = sacq::generate(config, signals, seed);
  snapshot.filled_banks = ms;
  return snapshot;
}

int circular_samples(int a, int b) {
  const int d = ((a - b) % kSamplesPerMs + kSamplesPerMs) % kSamplesPerMs;
  return std::min(d, kSamplesPerMs - d);
}

void test_edge_rows() {
  struct Case {
    int center;
    double doppler;
    int d;
  };
  const Case cases[] = {{0, 5000.0, 10}, {0, -5000.0, -10}, {0, -4500.0, -9}, {0, 4500.0, 9}, {-12, -8000.0, -10}};
  int seed = 200;
  for (const Case& c : cases) {
    CodeRam code(32);
    code.load_bits(3, sacq::gold_code(9));
    const double delay = 3210.0 + 97 * seed % 9000;
    const Snapshot snapshot = make_snapshot({sacq::gps_signal(9, delay, c.doppler, 48.0)}, 2, seed++);
    Job job;
    job.slot = 3;
    job.prn = 9;
    job.center = c.center;
    job.m = 2;
    JobTrace trace;
    run_job(snapshot, code, Config{}, job, JobOptions{}, &trace);
    const RowResult& best = trace.rows[trace.best_row];
    check(best.d == c.d, "edge row at %.0f Hz found in row %.0f", c.doppler, best.d);
    check(circular_samples(trace.coarse_code_phase, static_cast<int>(delay)) <= 8, "edge row code phase off by %.0f",
          circular_samples(trace.coarse_code_phase, static_cast<int>(delay)));
  }
}

void test_code_wrap() {
  CodeRam code(32);
  code.load_bits(0, sacq::gold_code(21));
  const double delays[] = {16366.6, 16367.5, 0.4, 3.2};
  int seed = 300;
  for (double delay : delays) {
    const Snapshot snapshot = make_snapshot({sacq::gps_signal(21, delay, 1250.0, 47.0)}, 4, seed++);
    Job job;
    job.prn = 21;
    JobOptions options;
    options.keep_cells = true;
    JobTrace trace;
    const Record record = run_job(snapshot, code, Config{}, job, options, &trace);
    const int truth = static_cast<int>(std::lround(delay)) % kSamplesPerMs;
    const RowResult& best = trace.rows[trace.best_row];
    const int expected_lag = static_cast<int>(std::lround(delay * 2048.0 / kSamplesPerMs)) % kFftSize;
    const int lag_error = std::min((best.lag - expected_lag + kFftSize) % kFftSize,
                                   (expected_lag - best.lag + kFftSize) % kFftSize);
    check(lag_error <= 1, "wrap delay %.1f lag error %.0f", delay, lag_error);
    check(record.kind() == kKindHit, "wrap delay %.1f is a hit", delay);
    check(circular_samples(record.code_phase(), truth) <= 1, "wrap delay %.1f fine code phase off by %.0f", delay,
          circular_samples(record.code_phase(), truth));
    check(record.doppler() == 5, "wrap delay %.1f fine Doppler %.0f", delay, record.doppler());

    // second peak outside plus or minus 2 bins, circularly, by brute force
    const std::vector<uint32_t>& cells = trace.cells[trace.best_row];
    uint32_t second = 0;
    for (int lag = 0; lag < kFftSize; ++lag) {
      const int distance = std::min((lag - best.lag + kFftSize) % kFftSize, (best.lag - lag + kFftSize) % kFftSize);
      if (distance > 2) second = std::max(second, cells[lag]);
    }
    const int second_distance =
        std::min((best.second_lag - best.lag + kFftSize) % kFftSize, (best.lag - best.second_lag + kFftSize) % kFftSize);
    check(best.second == second && second_distance > 2, "wrap delay %.1f second peak", delay);
  }
}

void test_detector_ties() {
  std::vector<uint32_t> cells(kFftSize, 10);
  // lags 1 and 1024 are arrival positions 1024 and 1: the later lag wins
  cells[1] = 500;
  cells[1024] = 500;
  cells[1025] = 400;
  cells[1026] = 400;
  RowResult row = detect_row(cells);
  check(row.peak == 500 && row.lag == 1024, "equal peaks go to the earliest arrival, lag %.0f", row.lag);
  check(row.second == 500 && row.second_lag == 1, "second peak is the other equal cell, lag %.0f", row.second_lag);
  cells[1] = 10;
  cells[1025] = 450;
  cells[1026] = 440;
  cells[1027] = 400;
  row = detect_row(cells);
  check(row.second == 400 && row.second_lag == 1027, "cells within 2 bins excluded, second lag %.0f", row.second_lag);
  uint64_t sum = 0;
  for (uint32_t c : cells) sum += c;
  check(row.sum == sum, "row sum");

  RowResult a, b;
  a.peak = 300;
  a.sum = 3000;
  a.d = 2;
  b.peak = 200;
  b.sum = 2000;
  b.d = -1;
  check(row_better(b, a) && !row_better(a, b), "equal ratios go to the lower d");
  b.peak = 201;
  check(row_better(b, a), "larger ratio wins");
  check(row_passes(50, 2048 * 100, 128) && !row_passes(49, 2048 * 100, 128), "screen at peak to mean 0.5");
}

void test_rows() {
  const std::vector<int> r1 = job_rows(1), r2 = job_rows(2), r20 = job_rows(20), r21 = job_rows(21);
  check(r1.size() == 1 && r1[0] == 0, "one row");
  check(r2.size() == 2 && r2[0] == 0 && r2[1] == 1, "two rows are d 0 and 1");
  check(r20.front() == -9 && r20.back() == 10, "twenty rows");
  check(r21.front() == -10 && r21.back() == 10, "twenty-one rows");
  check(row_rotation(-9) == -5 && row_rotation(9) == 4 && row_rotation(-10) == -5 && row_rotation(10) == 5,
        "row rotations");
  check(code_rate(0) == (1u << 28), "nominal code rate");
  bool rates = true;
  for (int steps = -140; steps <= 140; ++steps)
    rates &= code_rate(steps) == (1u << 28) + static_cast<int64_t>(std::floor(steps * 10905 / 256.0 + 0.5));
  check(rates, "code rate rounds to nearest");
  bool phases = true;
  for (int lag = 0; lag < kFftSize; ++lag)
    phases &= coarse_code_phase(lag) == static_cast<int>(std::floor(lag * 1023 / 128.0 + 0.5));
  check(phases && coarse_code_phase(2047) == 16360, "coarse code phase rounds to nearest");
  // 250 Hz per step over 1575.42 MHz, in 2^-32 chips per sample at 1/16 chip
  const double per_step = 250.0 / 1575.42e6 * std::ldexp(1.0, 28);
  check(std::fabs(double(code_rate(20)) - std::ldexp(1.0, 28) - 20 * per_step) <= 1.0, "code rate at +5 kHz");
  check(std::fabs(double(code_rate(-20)) - std::ldexp(1.0, 28) + 20 * per_step) <= 1.0, "code rate at -5 kHz");
}

void test_fine_cells() {
  CodeRam code(32);
  code.load_bits(2, sacq::gold_code(14));
  const Snapshot snapshot = make_snapshot({sacq::gps_signal(14, 16360.0, -3200.0, 45.0)}, 2, 41);
  FineResult fine;
  const int start = 16355;
  const int doppler = -13;
  fine_bank(snapshot, code, 2, 2, start, doppler, 0x40000000u, fine);
  const int64_t rate = (int64_t{1} << 28) + ((int64_t{doppler} * 10905 + 128) >> 8);
  const __int128 modulus = static_cast<__int128>(1023) << 32;
  const int cells[][2] = {{0, 0}, {1, 17}, {2, 34}, {1, 5}};
  for (const auto& cell : cells) {
    const int e = cell[0], j = cell[1];
    const uint32_t step = 0x40000000u + static_cast<uint32_t>(doppler + e - 1) * 65600u;
    uint64_t total = 0;
    for (int b = 0; b < 2; ++b) {
      int64_t i_sum = 0, q_sum = 0;
      for (int n = b * kSamplesPerMs; n < (b + 1) * kSamplesPerMs; ++n) {
        __int128 position = static_cast<__int128>(n - start - j) * rate % modulus;
        if (position < 0) position += modulus;
        const int chip = static_cast<int>(position >> 32);
        const int c = 1 - 2 * ((code.slots[2][chip / 32] >> (chip % 32)) & 1);
        const int q = static_cast<int>(((static_cast<uint64_t>(n) * step) & 0xffffffffULL) >> 29);
        const int v = sacq::sample_value(snapshot.samples[n]);
        i_sum += v * kCosTable[q] * c;
        q_sum += -v * kSinTable[q] * c;
      }
      total += static_cast<uint64_t>(i_sum * i_sum + q_sum * q_sum);
    }
    check(fine.sums[e][j] == total, "fine cell row %.0f tap %.0f", e, j);
  }
  uint64_t largest = 0;
  for (auto& row : fine.sums)
    for (uint64_t s : row) largest = std::max(largest, s);
  check(fine.peak == largest, "fine peak is the largest sum");
  check(fine.code_phase == (start + fine.tap) % kSamplesPerMs, "fine code phase wraps");
}

RowResult make_row(int d, uint32_t peak, int lag, uint32_t second, int second_lag, uint64_t sum) {
  RowResult row;
  row.d = d;
  row.peak = peak;
  row.lag = lag;
  row.second = second;
  row.second_lag = second_lag;
  row.sum = sum;
  return row;
}

void test_candidate_order() {
  // peak and second over the row sum: d -1 0.05 and 0.03, d 0 0.04 and 0.03, d 1 0.05 and 0.05, d 2 0.03 and less
  std::vector<RowResult> rows = {make_row(1, 400, 10, 400, 900, 8000), make_row(0, 200, 20, 150, 700, 5000),
                                 make_row(-1, 100, 30, 60, 40, 2000), make_row(2, 120, 50, 119, 1000, 4000)};
  const std::vector<Candidate> peaks = rank_candidates(rows, kRulePeaks);
  check(peaks.size() == 4 && peaks[0].d == -1 && peaks[1].d == 1 && peaks[2].d == 0 && peaks[3].d == 2,
        "peaks ranked by ratio, equal ratios by lower d");
  const std::vector<Candidate> both = rank_candidates(rows, kRulePeaksAndSeconds);
  bool order = both.size() == 8;
  const int want_d[] = {-1, 1, 1, 0, -1, 0, 2, 2};
  const bool want_second[] = {false, false, true, false, true, true, false, true};
  for (int i = 0; order && i < 8; ++i) order &= both[i].d == want_d[i] && both[i].second == want_second[i];
  check(order, "peaks and seconds ranked, within one row the peak first");
  check(both[2].lag == 900 && both[2].cell == 400 && both[4].lag == 40, "candidates carry their own lag and cell");

  // arrival order of the rows must not matter
  bool same = true;
  std::mt19937_64 random(11);
  for (int shuffle = 0; shuffle < 20; ++shuffle) {
    std::shuffle(rows.begin(), rows.end(), random);
    const std::vector<Candidate> again = rank_candidates(rows, kRulePeaksAndSeconds);
    for (int i = 0; i < 8; ++i) same &= again[i].d == both[i].d && again[i].second == both[i].second;
  }
  check(same, "ranking independent of row order");

  // rows of zeros rank below every other row and among themselves by d
  std::vector<RowResult> zeros = {make_row(-2, 1, 10, 0, 500, 100), make_row(-1, 0, 0, 0, 0, 0), make_row(0, 0, 0, 0, 0, 0),
                                  make_row(1, 0, 0, 0, 0, 0), make_row(2, 5, 20, 0, 600, 20)};
  const int want_zero_d[] = {2, -2, -1, 0, 1};
  bool zero_order = true;
  for (int shuffle = 0; shuffle < 20; ++shuffle) {
    std::shuffle(zeros.begin(), zeros.end(), random);
    const std::vector<Candidate> ranked = rank_candidates(zeros, kRulePeaks);
    for (int i = 0; i < 5; ++i) zero_order &= ranked[i].d == want_zero_d[i];
    const RowResult* best_row = &zeros[0];
    for (const RowResult& row : zeros)
      if (row_better(row, *best_row)) best_row = &row;
    zero_order &= best_row->d == 2;
  }
  check(zero_order, "zero rows rank last whatever the arrival order");
  check(!row_passes(0, 0, 1) && row_passes(0, 0, 0), "a zero row passes only a zero screen threshold");

  std::vector<FineResult> fines(4);
  fines[0].peak = 50;
  fines[1].peak = 70;
  fines[2].peak = 70;
  fines[3].peak = 69;
  check(best_fine(fines) == 1, "equal fine peaks go to the lower rank");
  fines[0].peak = 70;
  check(best_fine(fines) == 0, "rank 0 keeps an equal fine peak");
}

// the fine step as it was with one candidate: the best row's cell alone
Record single_candidate_record(const Snapshot& snapshot, const CodeRam& code, const Config& config, const Job& job,
                               const JobTrace& trace) {
  const RowResult& row = trace.rows[trace.best_row];
  const int phase = (1023 * row.lag + 64) >> 7;
  const int start = ((phase - 17) % kSamplesPerMs + kSamplesPerMs) % kSamplesPerMs;
  FineResult fine;
  fine_bank(snapshot, code, static_cast<int>(job.slot), job.m, start, job.center + 2 * row.d, config.if_step, fine);
  const uint64_t noise = noise_figure(row.sum, config);
  bool clipped;
  return make_record(job, fine_hit(fine.peak, noise, config.fine_threshold) ? kKindHit : kKindMiss, trace.sat_flags != 0,
                     false, fine.code_phase, fine.fine_doppler, fine.peak, noise, clipped, 0, row.second, row.second_lag);
}

sacq::SignalTruth trial_snapshot(int prn, uint64_t seed, double cn0, Snapshot& snapshot) {
  sacq::SnapshotConfig config;
  config.samples = 4 * kSamplesPerMs;
  sacq::SignalSpec spec;
  spec.code = sacq::gold_code(prn);
  spec.prn = prn;
  spec.cn0 = cn0;
  std::vector<sacq::SignalTruth> truth;
  snapshot.samples = sacq::generate(config, {spec}, seed, &truth);
  snapshot.filled_banks = 4;
  return truth[0];
}

void test_candidates() {
  // one candidate is the single-cell fine step, bit for bit
  CodeRam code(32);
  int differences = 0, jobs = 0;
  for (int i = 0; i < 6; ++i) {
    const int prn = 2 + 5 * i;
    code.load_bits(i, sacq::gold_code(prn));
    Snapshot snapshot;
    if (i < 3) {
      snapshot = make_snapshot({}, 4, 700 + i);
    } else {
      trial_snapshot(prn, 700 + i, 38.0, snapshot);
    }
    Job job;
    job.slot = i;
    job.prn = prn;
    Config config;
    config.candidates = 1;
    JobTrace trace;
    const Record record = run_job(snapshot, code, config, job, JobOptions{}, &trace);
    const Record old = single_candidate_record(snapshot, code, config, job, trace);
    for (int w = 0; w < kRecordWords; ++w) differences += record.word[w] != old.word[w];
    ++jobs;
    check(trace.candidates.size() == 1 && record.rank() == 0, "one candidate verified, rank %.0f", record.rank());

    // with more candidates, rank 0 is still the same cell and the figures are the largest
    for (int rule : {kRulePeaks, kRulePeaksAndSeconds}) {
      Config more;
      more.rule = rule;
      JobTrace wide;
      const Record best = run_job(snapshot, code, more, job, JobOptions{}, &wide);
      bool largest = wide.candidates.size() == static_cast<size_t>(kMaxCandidates);
      for (const FineResult& fine : wide.fines) largest &= fine.peak <= wide.fine.peak;
      check(largest && wide.fines[0].peak == trace.fine.peak && wide.fines[0].code_phase == trace.fine.code_phase,
            "rule %.0f keeps rank 0 and reports the largest fine peak", rule);
      check(best.rank() == wide.rank && wide.fines[wide.rank].peak == best.peak() &&
                best.code_phase() == wide.fines[wide.rank].code_phase,
            "record carries the winning rank %.0f", wide.rank);

      // the last candidate's bank uses its own window and Doppler
      const Candidate& last = wide.candidates.back();
      FineResult direct;
      fine_bank(snapshot, code, i, 4, fine_start(coarse_code_phase(last.lag)), 2 * last.d, more.if_step, direct);
      bool same = direct.peak == wide.fines.back().peak && direct.start == wide.fines.back().start;
      for (int e = 0; e < kFineRows; ++e)
        for (int j = 0; j < kFineTaps; ++j) same &= direct.sums[e][j] == wide.fines.back().sums[e][j];
      check(same, "last candidate's fine bank at d %.0f lag %.0f", last.d, last.lag);
    }
  }
  check(differences == 0, "one candidate gives the single-cell records of %.0f jobs", jobs);

  // a 40 dB-Hz snapshot whose signal cell is the rank-1 candidate
  Snapshot snapshot;
  const sacq::SignalTruth truth = trial_snapshot(22, 60021, 40.0, snapshot);
  code.load_bits(21, sacq::gold_code(22));
  Job job;
  job.slot = 21;
  job.prn = 22;
  Config one;
  one.candidates = 1;
  JobTrace single, wide;
  const Record missed = run_job(snapshot, code, one, job, JobOptions{}, &single);
  const Record found = run_job(snapshot, code, Config{}, job, JobOptions{}, &wide);
  const int truth_phase = static_cast<int>(std::lround(truth.code_delay)) % kSamplesPerMs;
  const int truth_lag = static_cast<int>(std::lround(truth.code_delay * kFftSize / kSamplesPerMs)) % kFftSize;
  const auto near_truth = [&](int lag) {
    const int distance = (lag - truth_lag + kFftSize) % kFftSize;
    return std::min(distance, kFftSize - distance) <= 2;
  };
  check(!near_truth(wide.candidates[0].lag) && wide.candidates.size() > 1 && near_truth(wide.candidates[1].lag),
        "signal cell is the rank-1 candidate");
  check(circular_samples(missed.code_phase(), truth_phase) > 3, "one candidate misses the signal");
  check(found.kind() == kKindHit && found.rank() == 1 && circular_samples(found.code_phase(), truth_phase) <= 3 &&
            std::fabs(found.doppler() * 250.0 - truth.doppler) <= 250.0,
        "signal found as rank %.0f, code phase off %.0f", found.rank(), circular_samples(found.code_phase(), truth_phase));

  // only the cells a job has
  job.rows = 1;
  Config peaks, seconds;
  peaks.rule = kRulePeaks;
  seconds.rule = kRulePeaksAndSeconds;
  run_job(snapshot, code, peaks, job, JobOptions{}, &wide);
  check(wide.candidates.size() == 1 && wide.rank == 0, "one row, peaks: one candidate");
  run_job(snapshot, code, seconds, job, JobOptions{}, &wide);
  check(wide.candidates.size() == 2 && wide.candidates[1].second && wide.candidates[1].lag == wide.rows[0].second_lag,
        "one row, peaks and seconds: the peak and the second");
  job.threshold = 0xffff;
  const Record screened = run_job(snapshot, code, Config{}, job, JobOptions{}, &wide);
  check(screened.coarse() && screened.rank() == 0 && wide.candidates.empty() && !wide.fine.ran,
        "a screened job verifies no candidate");
}

void test_noise_figure() {
  // noise alone: NOISE must match the fine cell mean M x 16368 x 5 x mean(v^2)
  CodeRam code(32);
  int prn = 1;
  for (uint64_t seed : {501, 502, 503, 504}) {
    code.load_bits(0, sacq::gold_code(prn));
    const Snapshot snapshot = make_snapshot({}, 4, seed);
    Job job;
    job.prn = prn;
    JobTrace trace;
    run_job(snapshot, code, Config{}, job, JobOptions{}, &trace);
    double square = 0;
    for (uint8_t s : snapshot.samples) square += sacq::sample_value(s) * sacq::sample_value(s);
    const double expected = 4.0 * kSamplesPerMs * 5.0 * square / snapshot.samples.size();
    const double error_db = 10 * std::log10(trace.noise / expected);
    check(std::fabs(error_db) < 0.3, "noise figure of prn %.0f off by %.2f dB", prn, error_db);
    prn += 9;
  }
  Config config;
  check(noise_figure(1ULL << 29, config) == kNoiseK, "noise figure shift at the default registers");
  config.prod_shift = 31;
  config.scale_inverse = 0x7ff;
  check(noise_figure(1, config) == kNoiseMax, "noise figure limited to 40 bits");
}

void test_records() {
  CodeRam code(32);
  code.load_bits(4, sacq::gold_code(30));
  const Snapshot snapshot = make_snapshot({sacq::gps_signal(30, 777.0, 600.0, 46.0)}, 4, 61);
  Job job;
  job.seq = 200;
  job.prn = 30;
  job.slot = 4;
  job.rows = 5;
  job.m = 3;
  job.center = 1;
  JobTrace trace;

  job.threshold = 0xffff;
  Record record = run_job(snapshot, code, Config{}, job, JobOptions{}, &trace);
  const RowResult& best = trace.rows[trace.best_row];
  check(record.kind() == kKindMiss && record.coarse() && !trace.fine.ran, "screened job is a coarse miss");
  check(record.peak() == best.peak && record.noise() == (best.sum >> 11), "coarse miss carries peak and sum");
  check(record.word[0] == (30u | (4u << 8) | (1u << 14) | (1u << 17) | (200u << 24)), "coarse miss word 0");
  check(record.word[4] == ((best.second >> 7) << 11 | static_cast<uint32_t>(best.second_lag)),
        "coarse miss carries the best row's second peak");
  check(record.doppler() == 1 + 2 * best.d && record.code_phase() == (1023 * best.lag + 64) / 128,
        "coarse miss cell");

  job.threshold = 0;
  record = run_job(snapshot, code, Config{}, job, JobOptions{}, &trace);
  check(record.kind() == kKindHit && !record.coarse(), "strong signal is a hit");
  check(circular_samples(record.code_phase(), 777) <= 1 && std::abs(record.doppler() * 250 - 600) <= 250,
        "hit cell near truth");
  check(record.peak() == trace.fine.peak && record.noise() == trace.noise, "hit figures");
  check(record.second_lag() == trace.rows[trace.best_row].second_lag &&
            record.second_high() == trace.rows[trace.best_row].second >> 7 && record.second_high() != 0,
        "hit carries the best row's second peak");

  Config strict;
  strict.fine_threshold = 0xffff;
  record = run_job(snapshot, code, strict, job, JobOptions{}, &trace);
  check(record.kind() == kKindMiss && !record.coarse(), "fine test failed is a fine miss");

  Snapshot short_snapshot = snapshot;
  short_snapshot.filled_banks = 2;
  record = run_job(short_snapshot, code, Config{}, job, JobOptions{}, &trace);
  check(record.kind() == kKindCaptureError && record.coarse() && record.word[1] == 0 && record.word[2] == 0 &&
            record.word[3] == 0 && record.word[4] == 0,
        "capture error record");
  short_snapshot.capture_ended = false;
  bool waits = false;
  try {
    run_job(short_snapshot, code, Config{}, job, JobOptions{}, &trace);
  } catch (const std::logic_error&) {
    waits = true;
  }
  check(waits, "a job on banks still being captured is not run");
  record = abort_record(job);
  check(record.word[0] == (30u | (4u << 8) | (2u << 14) | (1u << 17) | (200u << 24)) && record.word[1] == 0 &&
            record.word[4] == 0,
        "abort record");
}

void test_lanes() {
  CodeRam code(32);
  code.load_bits(1, sacq::gold_code(2));
  const Snapshot snapshot = make_snapshot({sacq::gps_signal(2, 9000.0, -1900.0, 44.0)}, 3, 71);
  Job job;
  job.slot = 1;
  job.prn = 2;
  job.m = 3;
  job.rows = 19;
  JobOptions one, two;
  one.keep_frames = two.keep_frames = true;
  two.lanes = 2;
  JobTrace a, b;
  const Record ra = run_job(snapshot, code, Config{}, job, one, &a);
  const Record rb = run_job(snapshot, code, Config{}, job, two, &b);
  bool same = true;
  for (int w = 0; w < kRecordWords; ++w) same &= ra.word[w] == rb.word[w];
  same &= a.candidates.size() == b.candidates.size();
  for (size_t i = 0; same && i < a.candidates.size(); ++i)
    same &= a.candidates[i].d == b.candidates[i].d && a.candidates[i].lag == b.candidates[i].lag;
  check(same, "both builds give the same candidates and record");
  check(a.frames.size() == 1 + 2 * 3 + 19 * 3 && b.frames.size() == a.frames.size(), "frame counts");

  // small build order: code, A forward, even rows, B forward, odd rows
  bool order = a.frames[0].type == kFrameCode;
  for (int i = 1; i <= 3; ++i) order &= a.frames[i].type == kFrameSignal && a.frames[i].set == 0;
  order &= a.frames[4].type == kFrameInverse && a.frames[4].d == -8 && a.frames[4].block == 0;
  order &= a.frames[4 + 9 * 3].type == kFrameSignal && a.frames[4 + 9 * 3].set == 1;
  order &= a.frames.back().d == 9 && a.frames.back().block == 2;
  check(order, "small build frame order");

  // large build: lane 1 holds set B and the odd rows
  bool lanes = true;
  int lane1 = 0;
  for (const FrameOutput& f : b.frames) {
    if (f.lane == 1) {
      ++lane1;
      lanes &= f.set == 1;
    } else {
      lanes &= f.type == kFrameCode || f.set == 0;
    }
  }
  check(lanes && lane1 == 3 + 10 * 3, "large build lanes");
}

void test_detection() {
  CodeRam code(32);
  int hits = 0;
  const int trials = 6;
  for (int trial = 0; trial < trials; ++trial) {
    const int prn = 3 + trial * 4;
    code.load_bits(trial, sacq::gold_code(prn));
    std::vector<sacq::SignalTruth> truth;
    sacq::SnapshotConfig config;
    config.samples = 4 * kSamplesPerMs;
    Snapshot snapshot;
    sacq::SignalSpec spec;
    spec.code = sacq::gold_code(prn);
    spec.prn = prn;
    spec.cn0 = 45.0;
    snapshot.samples = sacq::generate(config, {spec}, 800 + trial, &truth);
    snapshot.filled_banks = 4;
    Job job;
    job.slot = trial;
    job.prn = prn;
    const Record record = run_job(snapshot, code, Config{}, job, JobOptions{}, nullptr);
    const int code_error = circular_samples(record.code_phase(), static_cast<int>(std::lround(truth[0].code_delay)));
    const double doppler_error = std::fabs(record.doppler() * 250.0 - truth[0].doppler);
    if (record.kind() == kKindHit && code_error <= 3 && doppler_error <= 250.0) ++hits;
  }
  check(hits == trials, "45 dB-Hz detections %.0f of %.0f", hits, trials);
}


void test_dpi() {
  // snapshot loaded as RAM words from the harness packing, code as RAM words
  const std::vector<uint8_t> chips = sacq::gold_code(23);
  sacq::SnapshotConfig config;
  config.samples = 3 * kSamplesPerMs;
  const std::vector<uint8_t> samples = sacq::generate(config, {sacq::gps_signal(23, 12345.5, -1300.0, 46.0)}, 91);
  const std::vector<sacq::RamWord> image = sacq::pack_snapshot(samples);

  sacq_model_reset();
  for (size_t word = 0; word < image.size(); ++word)
    sacq_model_set_bank_word(static_cast<int>(word / 256), static_cast<int>(word % 256),
                             static_cast<unsigned>(image[word][0]), static_cast<unsigned>(image[word][0] >> 32),
                             static_cast<unsigned>(image[word][1]), static_cast<unsigned>(image[word][1] >> 32));
  sacq_model_set_filled(3);
  for (int word = 0; word < 32; ++word) {
    unsigned value = 0;
    for (int bit = 0; bit < 32 && word * 32 + bit < 1023; ++bit) value |= static_cast<unsigned>(chips[word * 32 + bit]) << bit;
    sacq_model_set_code_word(5, word, value);
  }
  sacq_model_set_config(0x40000000u, 0x000, 0x000, 0x03f, 0x0707, 0x0613);
  const int kind = sacq_model_run_job(17, 23, 5, -2, 21, 3, 0x0100);

  Snapshot snapshot;
  snapshot.samples = samples;
  snapshot.filled_banks = 3;
  CodeRam code(64);
  code.load_bits(5, chips);
  Job job;
  job.seq = 17;
  job.prn = 23;
  job.slot = 5;
  job.center = -2;
  job.m = 3;
  job.threshold = 0x0100;
  JobTrace trace;
  const Record record = run_job(snapshot, code, Config{}, job, JobOptions{}, &trace);
  bool same = kind == record.kind();
  for (int w = 0; w < kRecordWords; ++w) same &= sacq_model_record_word(w) == record.word[w];
  check(same, "record through the C interface");
  check(sacq_model_frame_count() == 1 + 2 * 3 + 21 * 3 && sacq_model_row_count() == 21, "frames and rows kept");
  bool rows = true;
  for (int r = 0; r < 21; ++r) rows &= sacq_model_row_peak(r) == trace.rows[r].peak;
  check(rows, "row peaks through the C interface");

  bool candidates = sacq_model_rank() == trace.rank && sacq_model_candidate_count() == kMaxCandidates;
  for (int rank = 0; candidates && rank < kMaxCandidates; ++rank) {
    candidates &= sacq_model_candidate_d(rank) == trace.candidates[rank].d &&
                  sacq_model_candidate_lag(rank) == trace.candidates[rank].lag && sacq_model_select_fine(rank) == 0 &&
                  sacq_model_fine_peak_lo() == static_cast<unsigned>(trace.fines[rank].peak) &&
                  sacq_model_fine_code_phase() == trace.fines[rank].code_phase;
  }
  check(candidates && sacq_model_select_fine(kMaxCandidates) == -1, "candidates through the C interface");

  sacq_model_set_candidates(1);
  sacq_model_run_job(17, 23, 5, -2, 21, 3, 0x0100);
  Config one;
  one.candidates = 1;
  const Record single = run_job(snapshot, code, one, job, JobOptions{}, &trace);
  same = sacq_model_candidate_count() == 1 && sacq_model_rank() == 0;
  for (int w = 0; w < 4; ++w) same &= sacq_model_record_word(w) == single.word[w];
  check(same, "one candidate set through the C interface");

  Frame direct;
  resample_block(snapshot, 2, 0x40000000u + 5u * kDopplerStep250Hz, direct);
  sacq_model_step_resample_block(2, 0x40000000u + 5u * kDopplerStep250Hz);
  bool block = true;
  for (int k = 0; k < kFftSize; ++k)
    block &= sacq_model_step_output_re(k) == direct[k].re && sacq_model_step_output_im(k) == direct[k].im;
  check(block, "resampled block from the packed words");
}

}  // namespace

int main() {
  test_transform_impulse_and_tone();
  test_transform_random();
  test_transform_bit_exact();
  test_round_trip();
  test_twiddles();
  test_resampler();
  test_rotation();
  test_edge_rows();
  test_code_wrap();
  test_detector_ties();
  test_rows();
  test_fine_cells();
  test_candidate_order();
  test_candidates();
  test_noise_figure();
  test_records();
  test_lanes();
  test_detection();
  test_dpi();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
