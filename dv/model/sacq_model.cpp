#include "sacq_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace sacq_model {

const int kCosTable[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSinTable[8] = {1, 2, 2, 1, -1, -2, -2, -1};

namespace {

constexpr int kTwiddleK[4] = {0, 2, 1, 3};
constexpr int64_t kCodeModulus = static_cast<int64_t>(kCodeChips) << 32;

inline int sample_value(uint8_t code) { return ((code & 2) ? -1 : 1) * ((code & 1) ? 3 : 1); }

int floor_mod(int value, int modulus) {
  const int r = value % modulus;
  return r < 0 ? r + modulus : r;
}

int circular_distance(int a, int b) {
  const int d = floor_mod(a - b, kFftSize);
  return std::min(d, kFftSize - d);
}

}  // namespace

void Snapshot::load_bank_word(int bank, int address, const uint32_t word[4]) {
  const size_t base = static_cast<size_t>(bank) * kSamplesPerMs + static_cast<size_t>(address) * 64;
  for (int i = 0; i < 64; ++i) {
    if (address * 64 + i >= kSamplesPerMs) break;
    const size_t n = base + i;
    if (samples.size() <= n) samples.resize(n + 1, 0);
    samples[n] = static_cast<uint8_t>((word[i / 16] >> (2 * (i % 16))) & 3);
  }
}

void CodeRam::load_bits(int slot, const std::vector<uint8_t>& chips) {
  std::array<uint32_t, kCodeWords>& words = slots.at(slot);
  words.fill(0);
  for (size_t c = 0; c < chips.size() && c < static_cast<size_t>(kCodeChips); ++c)
    words[c >> 5] |= static_cast<uint32_t>(chips[c] & 1) << (c & 31);
}

int bit_reverse11(int value) {
  int result = 0;
  for (int b = 0; b < kFftStages; ++b) result |= ((value >> b) & 1) << (kFftStages - 1 - b);
  return result;
}

int popcount11(uint32_t value) {
  int count = 0;
  for (int b = 0; b < kFftStages; ++b) count += (value >> b) & 1;
  return count;
}

int saturate16(int64_t value, bool& saturated) {
  if (value > 32767) {
    saturated = true;
    return 32767;
  }
  if (value < -32768) {
    saturated = true;
    return -32768;
  }
  return static_cast<int>(value);
}

int64_t round_shift(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

const std::array<Complex, kFftSize>& twiddle_table() {
  static const std::array<Complex, kFftSize> table = [] {
    std::array<Complex, kFftSize> w;
    const double pi = 3.141592653589793238462643383279502884;
    for (int e = 0; e < kFftSize; ++e) {
      const double angle = 2.0 * pi * e / kFftSize;
      // std::round takes halves away from zero
      w[e].re = static_cast<int32_t>(std::round(32768.0 * std::cos(angle)));
      w[e].im = static_cast<int32_t>(std::round(-32768.0 * std::sin(angle)));
    }
    return w;
  }();
  return table;
}

int window_start(int k) { return (kCodeChips * k + 127) / 128; }

void resample_block(const Snapshot& snapshot, int block, uint32_t step, Frame& out) {
  for (Complex& c : out) c = Complex{};
  const size_t base = static_cast<size_t>(block) * kSamplesPerMs;
  if (snapshot.samples.size() < base + kSamplesPerMs) throw std::out_of_range("snapshot too short");
  for (int i = 0; i < kSamplesPerMs; ++i) {
    const uint32_t n = static_cast<uint32_t>(base + i);
    const uint32_t phase = n * step;
    const int q = phase >> 29;
    const int v = sample_value(snapshot.samples[base + i]);
    const int k = (128 * i) / kCodeChips;
    out[k].re += v * kCosTable[q];
    out[k].im -= v * kSinTable[q];
  }
}

void resample_code(const CodeRam& code, int slot, Frame& out) {
  for (Complex& c : out) c = Complex{};
  for (int i = 0; i < kSamplesPerMs; ++i) {
    const int k = (128 * i) / kCodeChips;
    out[k].re += 1 - 2 * code.chip(slot, i >> 4);
  }
}

bool transform(const Frame& in, uint32_t schedule, bool inverse, Frame& out) {
  static thread_local int32_t re[kFftSize];
  static thread_local int32_t im[kFftSize];
  const std::array<Complex, kFftSize>& w = twiddle_table();
  bool saturated = false;

  for (int i = 0; i < kFftSize; ++i) {
    re[i] = inverse ? in[i].im : in[i].re;
    im[i] = inverse ? in[i].re : in[i].im;
  }

  for (int s = 0; s < kFftStages; ++s) {
    const int h = 1024 >> s;
    const bool scale = (schedule >> s) & 1;
    const bool odd = s & 1;
    for (int i = 0; i < kFftSize; ++i) {
      if ((i & (2 * h - 1)) >= h) continue;
      const int64_t a_re = re[i], a_im = im[i];
      int64_t b_re = re[i + h], b_im = im[i + h];
      if (odd && (i & (4 * h - 1)) >= 2 * h) {
        const int64_t t = b_re;
        b_re = b_im;
        b_im = -t;
      }
      int64_t rails[4] = {a_re + b_re, a_im + b_im, a_re - b_re, a_im - b_im};
      if (scale)
        for (int64_t& y : rails) y = (y + 1) >> 1;
      re[i] = saturate16(rails[0], saturated);
      im[i] = saturate16(rails[1], saturated);
      re[i + h] = saturate16(rails[2], saturated);
      im[i + h] = saturate16(rails[3], saturated);
    }

    if (odd && s < kFftStages - 1) {
      const int length = 4 * h;
      const int stride = kFftSize / length;
      for (int i = 0; i < kFftSize; ++i) {
        const int m = i % h;
        const int u = (i % length) / h;
        const int e = m * kTwiddleK[u] * stride;
        if (e == 0) continue;
        const int64_t a = re[i], b = im[i], c = w[e].re, d = w[e].im;
        re[i] = saturate16((a * c - b * d + 16384) >> 15, saturated);
        im[i] = saturate16((a * d + b * c + 16384) >> 15, saturated);
      }
    }
  }

  for (int p = 0; p < kFftSize; ++p) {
    out[p].re = inverse ? im[p] : re[p];
    out[p].im = inverse ? re[p] : im[p];
  }
  return saturated;
}

void to_natural(const Frame& arrival, Frame& natural) {
  for (int p = 0; p < kFftSize; ++p) natural[bit_reverse11(p)] = arrival[p];
}

bool spectrum_multiply(const Frame& signal_spectrum, const Frame& code_spectrum, int rotation,
                       uint32_t prod_shift, Frame& out) {
  bool saturated = false;
  for (int k = 0; k < kFftSize; ++k) {
    const Complex& s = signal_spectrum[floor_mod(k + rotation, kFftSize)];
    const Complex& c = code_spectrum[k];
    const int64_t re = int64_t{s.re} * c.re + int64_t{s.im} * c.im;
    const int64_t im = int64_t{s.im} * c.re - int64_t{s.re} * c.im;
    out[k].re = saturate16(round_shift(re, prod_shift), saturated);
    out[k].im = saturate16(round_shift(im, prod_shift), saturated);
  }
  return saturated;
}

bool accumulate_power(const Frame& arrival, uint32_t power_shift, bool first_block,
                      std::vector<uint32_t>& cells) {
  bool clipped = false;
  cells.resize(kFftSize);
  for (int p = 0; p < kFftSize; ++p) {
    const uint64_t a = static_cast<uint64_t>(int64_t{arrival[p].re} * arrival[p].re);
    const uint64_t b = static_cast<uint64_t>(int64_t{arrival[p].im} * arrival[p].im);
    uint64_t power = (a + b) >> power_shift;
    if (power > kPowerMax) {
      power = kPowerMax;
      clipped = true;
    }
    const int lag = bit_reverse11(p);
    const uint64_t cell = (first_block ? 0 : cells[lag]) + power;
    if (cell > kRowCellMax) throw std::logic_error("row cell wrapped");
    cells[lag] = static_cast<uint32_t>(cell);
  }
  return clipped;
}

RowResult detect_row(const std::vector<uint32_t>& cells) {
  RowResult row;
  uint64_t sum = 0;
  bool have_peak = false;
  for (int p = 0; p < kFftSize; ++p) {
    const int lag = bit_reverse11(p);
    sum += cells[lag];
    if (!have_peak || cells[lag] > row.peak) {
      row.peak = cells[lag];
      row.lag = lag;
      row.peak_position = p;
      have_peak = true;
    }
  }
  row.sum = sum;
  bool have_second = false;
  for (int p = 0; p < kFftSize; ++p) {
    const int lag = bit_reverse11(p);
    if (circular_distance(lag, row.lag) <= kExcludeBins) continue;
    if (!have_second || cells[lag] > row.second) {
      row.second = cells[lag];
      row.second_lag = lag;
      row.second_position = p;
      have_second = true;
    }
  }
  return row;
}

// a row of zeros counts with a sum of 1, so that the order stays strict
static uint64_t ratio_sum(uint64_t sum) { return sum ? sum : 1; }

bool row_passes(uint64_t peak, uint64_t sum, uint32_t threshold) {
  return (peak << 19) >= static_cast<uint64_t>(threshold) * ratio_sum(sum);
}

bool row_better(const RowResult& a, const RowResult& b) {
  const unsigned __int128 left = static_cast<unsigned __int128>(a.peak) * ratio_sum(b.sum);
  const unsigned __int128 right = static_cast<unsigned __int128>(b.peak) * ratio_sum(a.sum);
  if (left != right) return left > right;
  return a.d < b.d;
}

bool candidate_better(const Candidate& a, const Candidate& b) {
  const unsigned __int128 left = static_cast<unsigned __int128>(a.cell) * ratio_sum(b.sum);
  const unsigned __int128 right = static_cast<unsigned __int128>(b.cell) * ratio_sum(a.sum);
  if (left != right) return left > right;
  if (a.d != b.d) return a.d < b.d;
  return !a.second && b.second;
}

std::vector<Candidate> rank_candidates(const std::vector<RowResult>& rows, int rule) {
  std::vector<Candidate> list;
  for (int r = 0; r < static_cast<int>(rows.size()); ++r) {
    const RowResult& row = rows[r];
    list.push_back(Candidate{r, false, row.d, row.lag, row.peak, row.sum});
    if (rule == kRulePeaksAndSeconds) list.push_back(Candidate{r, true, row.d, row.second_lag, row.second, row.sum});
  }
  std::sort(list.begin(), list.end(), candidate_better);
  return list;
}

int coarse_code_phase(int lag) { return (kCodeChips * lag + 64) >> 7; }

int fine_start(int coarse_code_phase) { return floor_mod(coarse_code_phase - kFineHalfWindow, kSamplesPerMs); }

uint32_t carrier_step(uint32_t if_step, int doppler_steps) {
  return if_step + static_cast<uint32_t>(doppler_steps) * kDopplerStep250Hz;
}

uint32_t code_rate(int doppler_steps) {
  const int64_t offset = (int64_t{doppler_steps} * kCodeDopplerK + 128) >> 8;
  return static_cast<uint32_t>((int64_t{1} << 28) + offset);
}

void fine_bank(const Snapshot& snapshot, const CodeRam& code, int slot, int m, int start,
               int doppler, uint32_t if_step, FineResult& result) {
  const int count = m * kSamplesPerMs;
  if (static_cast<int>(snapshot.samples.size()) < count) throw std::out_of_range("snapshot too short");
  result = FineResult{};
  result.ran = true;
  result.start = start;
  result.doppler = doppler;
  result.code_rate = code_rate(doppler);

  // chip of offset t = n - start - j, for t from -(start + 34) up
  const int first_offset = -(start + kFineTaps - 1);
  const int offsets = count - first_offset;
  std::vector<int8_t> chip_value(offsets);
  const int64_t rate = result.code_rate;
  for (int index = 0; index < offsets; ++index) {
    const int64_t t = first_offset + index;
    int64_t position = (t * rate) % kCodeModulus;
    if (position < 0) position += kCodeModulus;
    chip_value[index] = static_cast<int8_t>(1 - 2 * code.chip(slot, static_cast<int>(position >> 32)));
  }

  std::vector<int16_t> mixed_re(count), mixed_im(count);
  for (int e = 0; e < kFineRows; ++e) {
    const uint32_t step = carrier_step(if_step, doppler + e - 1);
    for (int n = 0; n < count; ++n) {
      const int q = (static_cast<uint32_t>(n) * step) >> 29;
      const int v = sample_value(snapshot.samples[n]);
      mixed_re[n] = static_cast<int16_t>(v * kCosTable[q]);
      mixed_im[n] = static_cast<int16_t>(-v * kSinTable[q]);
    }
    for (int j = 0; j < kFineTaps; ++j) {
      // sample n pairs with chip_value[n - start - j - first_offset]
      const int8_t* chips = chip_value.data() + (kFineTaps - 1 - j);
      for (int b = 0; b < m; ++b) {
        int32_t i_sum = 0, q_sum = 0;
        const int begin = b * kSamplesPerMs;
        for (int n = begin; n < begin + kSamplesPerMs; ++n) {
          i_sum += mixed_re[n] * chips[n];
          q_sum += mixed_im[n] * chips[n];
        }
        if (i_sum >= (1 << 17) || i_sum < -(1 << 17) || q_sum >= (1 << 17) || q_sum < -(1 << 17))
          throw std::logic_error("fine accumulator wrapped");
        const uint64_t power = static_cast<uint64_t>(int64_t{i_sum} * i_sum + int64_t{q_sum} * q_sum);
        result.sums[e][j] += power;
      }
      if (result.sums[e][j] > kFineSumMax) throw std::logic_error("fine sum wrapped");
    }
  }

  bool have_peak = false;
  for (int e = 0; e < kFineRows; ++e)
    for (int j = 0; j < kFineTaps; ++j)
      if (!have_peak || result.sums[e][j] > result.peak) {
        result.peak = result.sums[e][j];
        result.row = e;
        result.tap = j;
        have_peak = true;
      }
  result.code_phase = floor_mod(start + result.tap, kSamplesPerMs);
  result.fine_doppler = doppler + result.row - 1;
}

int best_fine(const std::vector<FineResult>& fines) {
  int best = 0;
  for (int rank = 1; rank < static_cast<int>(fines.size()); ++rank)
    if (fines[rank].peak > fines[best].peak) best = rank;
  return best;
}

int total_shift(const Config& config) {
  return popcount11(config.scale_signal) + popcount11(config.scale_code) +
         static_cast<int>(config.prod_shift) + popcount11(config.scale_inverse);
}

uint64_t noise_figure(uint64_t sum, const Config& config) {
  const int x = 2 * total_shift(config) + static_cast<int>(config.power_shift) - kNoiseBaseShift;
  const unsigned __int128 product = static_cast<unsigned __int128>(sum) * kNoiseK;
  unsigned __int128 value;
  if (x >= 0) {
    if (product != 0 && (x >= 64 || (product >> (127 - x)) != 0)) return kNoiseMax;
    value = product << x;
  } else {
    value = -x >= 128 ? 0 : product >> (-x);
  }
  return value > kNoiseMax ? kNoiseMax : static_cast<uint64_t>(value);
}

bool fine_hit(uint64_t fine_peak, uint64_t noise, uint32_t fine_threshold) {
  return static_cast<unsigned __int128>(fine_peak) * 256 >=
         static_cast<unsigned __int128>(fine_threshold) * noise;
}

std::vector<int> job_rows(int rows) {
  std::vector<int> d_values;
  const int low = -((rows - 1) / 2);
  const int high = rows / 2;
  for (int d = low; d <= high; ++d) d_values.push_back(d);
  return d_values;
}

int row_set(int d) { return d & 1; }

int row_rotation(int d) { return (d & 1) ? (d - 1) / 2 : d / 2; }

Record make_record(const Job& job, int kind, bool sat, bool coarse, int code_phase, int doppler,
                   uint64_t peak, uint64_t noise, bool& figure_clipped, int rank, uint32_t second,
                   int second_lag) {
  figure_clipped = peak > kFigureMax || noise > kFigureMax;
  Record record;
  record.word[0] = (job.prn & 0xff) | ((job.slot & 0x3f) << 8) | (static_cast<uint32_t>(kind & 3) << 14) |
                   (static_cast<uint32_t>(sat || figure_clipped) << 16) | (static_cast<uint32_t>(coarse) << 17) |
                   (static_cast<uint32_t>(rank & 3) << 18) | ((job.seq & 0xff) << 24);
  record.word[1] = (static_cast<uint32_t>(code_phase) & 0x3fff) | ((static_cast<uint32_t>(doppler) & 0xffff) << 16);
  record.word[2] = static_cast<uint32_t>(std::min<uint64_t>(peak, kFigureMax));
  record.word[3] = static_cast<uint32_t>(std::min<uint64_t>(noise, kFigureMax));
  record.word[4] = (static_cast<uint32_t>(second_lag) & 0x7ff) | ((second >> kSecondDrop) << 11);
  return record;
}

Record abort_record(const Job& job) {
  bool clipped;
  return make_record(job, kKindAbort, false, true, 0, 0, 0, 0, clipped);
}

namespace {

struct RowWork {
  RowResult result;
  std::vector<uint32_t> cells;
  std::vector<FrameOutput> frames;
};

void run_row(int d, int m, const std::vector<Frame>& spectra, const Frame& code_spectrum,
             const Config& config, bool keep_frames, uint32_t& sat_flags, RowWork& work) {
  const int rotation = row_rotation(d);
  Frame product, output;
  bool clipped = false;
  for (int b = 0; b < m; ++b) {
    const bool product_sat = spectrum_multiply(spectra[b], code_spectrum, rotation, config.prod_shift, product);
    const bool frame_sat = transform(product, config.scale_inverse, true, output);
    clipped |= accumulate_power(output, config.power_shift, b == 0, work.cells);
    if (product_sat) sat_flags |= 1u << kSatProduct;
    if (frame_sat) sat_flags |= 1u << kSatInverse;
    if (keep_frames) {
      FrameOutput frame;
      frame.type = kFrameInverse;
      frame.set = row_set(d);
      frame.block = b;
      frame.d = d;
      frame.schedule = config.scale_inverse;
      frame.saturated = frame_sat;
      frame.product_saturated = product_sat;
      frame.data = output;
      work.frames.push_back(frame);
    }
  }
  if (clipped) sat_flags |= 1u << kSatPower;
  work.result = detect_row(work.cells);
  work.result.d = d;
  work.result.set = row_set(d);
  work.result.rotation = rotation;
  work.result.power_clipped = clipped;
}

}  // namespace

Record run_job(const Snapshot& snapshot, const CodeRam& code, const Config& config, const Job& job,
               const JobOptions& options, JobTrace* trace) {
  JobTrace local;
  JobTrace& t = trace ? *trace : local;
  t = JobTrace{};
  bool clipped = false;

  if (job.m < 1 || job.m > kMaxBanks || job.rows < 1 || job.rows > kMaxRows)
    throw std::invalid_argument("job fields out of range");
  if (job.m > snapshot.filled_banks) {
    if (!snapshot.capture_ended) throw std::logic_error("job waits for banks that the capture is still filling");
    t.record = make_record(job, kKindCaptureError, false, true, 0, 0, 0, 0, clipped);
    return t.record;
  }

  const std::vector<int> d_values = job_rows(job.rows);
  const bool has_odd = job.rows > 1;
  const uint32_t step_a = carrier_step(config.if_step, job.center);
  const uint32_t step_b = step_a + 2 * kDopplerStep250Hz;

  // code frame
  Frame input, output, code_spectrum;
  resample_code(code, static_cast<int>(job.slot), input);
  const bool code_sat = transform(input, config.scale_code, false, output);
  if (code_sat) t.sat_flags |= 1u << kSatCode;
  to_natural(output, code_spectrum);
  FrameOutput code_frame;
  if (options.keep_frames) {
    code_frame.type = kFrameCode;
    code_frame.schedule = config.scale_code;
    code_frame.saturated = code_sat;
    code_frame.data = output;
  }

  // forward frames of both sets
  std::vector<Frame> spectra[2];
  std::vector<FrameOutput> forward[2];
  for (int set = 0; set < (has_odd ? 2 : 1); ++set) {
    spectra[set].resize(job.m);
    for (int b = 0; b < job.m; ++b) {
      resample_block(snapshot, b, set ? step_b : step_a, input);
      const bool sat = transform(input, config.scale_signal, false, output);
      if (sat) t.sat_flags |= 1u << kSatSignal;
      to_natural(output, spectra[set][b]);
      if (options.keep_frames) {
        FrameOutput frame;
        frame.type = kFrameSignal;
        frame.set = set;
        frame.block = b;
        frame.schedule = config.scale_signal;
        frame.saturated = sat;
        frame.data = output;
        forward[set].push_back(frame);
      }
    }
  }

  // rows
  std::vector<int> even_rows, odd_rows;
  for (int d : d_values) (row_set(d) ? odd_rows : even_rows).push_back(d);
  std::vector<RowWork> even_work(even_rows.size()), odd_work(odd_rows.size());
  for (size_t i = 0; i < even_rows.size(); ++i)
    run_row(even_rows[i], job.m, spectra[0], code_spectrum, config, options.keep_frames, t.sat_flags, even_work[i]);
  for (size_t i = 0; i < odd_rows.size(); ++i)
    run_row(odd_rows[i], job.m, spectra[1], code_spectrum, config, options.keep_frames, t.sat_flags, odd_work[i]);

  // arrival order per lane
  auto emit_row = [&](RowWork& work, int lane) {
    work.result.lane = lane;
    work.result.passes = row_passes(work.result.peak, work.result.sum, job.threshold);
    t.rows.push_back(work.result);
    if (options.keep_cells) t.cells.push_back(work.cells);
    for (FrameOutput& frame : work.frames) {
      frame.lane = lane;
      t.frames.push_back(frame);
    }
  };
  if (options.keep_frames) t.frames.push_back(code_frame);
  if (options.lanes == 1) {
    for (FrameOutput& frame : forward[0]) t.frames.push_back(frame);
    for (RowWork& work : even_work) emit_row(work, 0);
    for (FrameOutput& frame : forward[1]) t.frames.push_back(frame);
    for (RowWork& work : odd_work) emit_row(work, 0);
  } else {
    for (int b = 0; b < static_cast<int>(forward[0].size()); ++b) {
      t.frames.push_back(forward[0][b]);
      if (b < static_cast<int>(forward[1].size())) {
        forward[1][b].lane = 1;
        t.frames.push_back(forward[1][b]);
      }
    }
    for (size_t round = 0; round < std::max(even_work.size(), odd_work.size()); ++round) {
      if (round < even_work.size()) emit_row(even_work[round], 0);
      if (round < odd_work.size()) emit_row(odd_work[round], 1);
    }
  }

  // best row and screen
  int best = 0;
  for (int i = 1; i < static_cast<int>(t.rows.size()); ++i)
    if (row_better(t.rows[i], t.rows[best])) best = i;
  t.best_row = best;
  const RowResult& row = t.rows[best];
  t.coarse_code_phase = coarse_code_phase(row.lag);
  t.coarse_doppler = job.center + 2 * row.d;
  t.screen_passed = row_passes(row.peak, row.sum, job.threshold);

  if (!t.screen_passed) {
    t.record = make_record(job, kKindMiss, t.sat_flags != 0, true, t.coarse_code_phase, t.coarse_doppler,
                           row.peak, row.sum >> 11, clipped, 0, row.second, row.second_lag);
  } else {
    t.candidates = rank_candidates(t.rows, config.rule);
    const size_t limit = std::clamp<uint32_t>(config.candidates, 1, kMaxCandidates);
    if (t.candidates.size() > limit) t.candidates.resize(limit);
    if (t.candidates[0].row != best || t.candidates[0].second) throw std::logic_error("rank 0 is not the best row");
    t.fines.resize(t.candidates.size());
    for (size_t rank = 0; rank < t.candidates.size(); ++rank) {
      const Candidate& candidate = t.candidates[rank];
      fine_bank(snapshot, code, static_cast<int>(job.slot), job.m, fine_start(coarse_code_phase(candidate.lag)),
                job.center + 2 * candidate.d, config.if_step, t.fines[rank]);
    }
    t.rank = best_fine(t.fines);
    t.fine = t.fines[t.rank];
    t.noise = noise_figure(row.sum, config);
    t.hit = fine_hit(t.fine.peak, t.noise, config.fine_threshold);
    t.record = make_record(job, t.hit ? kKindHit : kKindMiss, t.sat_flags != 0, false, t.fine.code_phase,
                           t.fine.fine_doppler, t.fine.peak, t.noise, clipped, t.rank, row.second, row.second_lag);
  }
  if (clipped) t.sat_flags |= 1u << kSatFigure;
  return t.record;
}

}  // namespace sacq_model
