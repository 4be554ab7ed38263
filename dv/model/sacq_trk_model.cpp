#include "sacq_trk_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <string>

namespace sacq::trk {

namespace {

constexpr double kPi = 3.141592653589793238462643383279502884;
constexpr int32_t kAtanTable[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
constexpr int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
constexpr int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};

constexpr int kGpsDelays[32] = {5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252,
                                254, 255, 256, 257, 258, 469, 470, 471, 472, 473, 474,
                                509, 512, 513, 514, 515, 516, 859, 860, 861, 862};
constexpr int kSbasDelays[39] = {145, 175, 52,  21,  237, 235, 886, 657, 634, 762,
                                 355, 1012, 176, 603, 130, 359, 595, 68,  386, 797,
                                 456, 499, 883, 307, 127, 211, 121, 118, 163, 628,
                                 853, 484, 289, 811, 202, 1021, 463, 568, 904};
constexpr int kQzssDelays[10] = {339, 208, 711, 189, 263, 537, 663, 942, 173, 900};

int64_t wrap(int64_t value, int bits) {
  const int shift = 64 - bits;
  return static_cast<int64_t>(static_cast<uint64_t>(value) << shift) >> shift;
}

int bit_length(uint64_t value) { return value == 0 ? 0 : 64 - __builtin_clzll(value); }

uint64_t magnitude(int64_t value) { return value < 0 ? 0 - static_cast<uint64_t>(value) : value; }

// mixed sample of each (code, q), code in bits 4:3
struct MixTable {
  int8_t i[32];
  int8_t q[32];
  MixTable() {
    for (int code = 0; code < 4; ++code) {
      const int v = ((code & 2) ? -1 : 1) * ((code & 1) ? 3 : 1);
      for (int phase = 0; phase < 8; ++phase) {
        i[code * 8 + phase] = static_cast<int8_t>(v * kCos[phase]);
        q[code * 8 + phase] = static_cast<int8_t>(-v * kSin[phase]);
      }
    }
  }
};

const MixTable kMix;

uint32_t gain_low(uint32_t value) { return value & 0xffff; }
uint32_t gain_high(uint32_t value) { return value >> 16; }

uint32_t at_least_one(uint32_t value) { return value == 0 ? 1 : value; }

}  // namespace

// arithmetic
Vectored vectoring(int64_t x, int64_t y) {
  // a zero vector has no angle, and 0 keeps the first FLL dump after a start at phi = 0
  if (x == 0 && y == 0) return {0, 0};
  int64_t z = 0;
  if (x < 0) {
    const int64_t old_x = x;
    if (y >= 0) {
      x = y;
      y = -old_x;
      z = 16384;
    } else {
      x = -y;
      y = old_x;
      z = -16384;
    }
  }
  for (int i = 0; i < 14; ++i) {
    int64_t next_x, next_y;
    if (y >= 0) {
      next_x = x + (y >> i);
      next_y = y - (x >> i);
      z += kAtanTable[i];
    } else {
      next_x = x - (y >> i);
      next_y = y + (x >> i);
      z -= kAtanTable[i];
    }
    x = wrap(next_x, 24);
    y = wrap(next_y, 24);
    z = wrap(z, 17);
  }
  return {static_cast<int32_t>(z), static_cast<int32_t>(x)};
}

int32_t divide(int64_t a, int64_t b) {
  if (b == 0) return 0;
  int64_t y = a, z = 0;
  for (int i = 0; i < 16; ++i) {
    if (y >= 0) {
      y -= b >> i;
      z += 1 << (15 - i);
    } else {
      y += b >> i;
      z -= 1 << (15 - i);
    }
    y = wrap(y, 32);
    z = wrap(z, 17);
  }
  return static_cast<int32_t>(z);
}

void scale(int64_t* values, int count) {
  uint64_t all = 0;
  for (int i = 0; i < count; ++i) all |= magnitude(values[i]);
  const int length = bit_length(all);
  for (int i = 0; i < count; ++i) {
    if (length <= 20)
      values[i] = static_cast<int64_t>(static_cast<uint64_t>(values[i]) << (20 - length));
    else
      values[i] >>= (length - 20);
  }
}

const std::array<int32_t, 64>& log_table() {
  static const std::array<int32_t, 64> table = [] {
    std::array<int32_t, 64> t{};
    for (int f = 0; f < 64; ++f) t[f] = static_cast<int32_t>(std::llround(655360.0 * std::log10(1.0 + f / 64.0)));
    return t;
  }();
  return table;
}

int64_t log_db(uint64_t u) {
  const int e = bit_length(u) - 1;
  const uint64_t top = e >= 6 ? u >> (e - 6) : u << (6 - e);
  return kLog2Db * e + log_table()[static_cast<int>(top - 64)];
}

// the bias of the |IP| and IP^2 estimator for a data-modulated prompt in Gaussian noise
const std::array<int16_t, 256>& cn0_bias_table() {
  static const std::array<int16_t, 256> table = [] {
    auto rho = [](double a) {
      const double g = std::sqrt(2.0 / kPi) * std::exp(-a * a / 2.0) + a * std::erf(a / std::sqrt(2.0));
      return 10.0 * std::log10(g * g / (1.0 + a * a - g * g));
    };
    const double lowest = rho(0.0);
    std::array<int16_t, 256> t{};
    for (int i = 0; i < 256; ++i) {
      const double r = 2.0 + (i + 0.5) / 16.0;
      if (r <= lowest) {
        t[i] = -10240;
        continue;
      }
      double low = 0.0, high = 64.0;
      for (int step = 0; step < 200; ++step) {
        const double middle = 0.5 * (low + high);
        if (rho(middle) < r)
          low = middle;
        else
          high = middle;
      }
      const double a = 0.5 * (low + high);
      t[i] = static_cast<int16_t>(std::lround(256.0 * (10.0 * std::log10(a * a / 2.0) - r)));
    }
    return t;
  }();
  return table;
}

int32_t block_error(int64_t ib, int64_t qb) {
  if (ib == 0 && qb == 0) return 16384;
  int64_t pair[2] = {ib < 0 ? -ib : ib, ib < 0 ? -qb : qb};
  scale(pair, 2);
  return std::abs(vectoring(pair[0], pair[1]).angle);
}

int32_t aid(uint32_t doppler_step) {
  return static_cast<int32_t>((static_cast<int64_t>(static_cast<int32_t>(doppler_step)) * kAidK) >> kAidShift);
}

// handoff
int g2_delay(int prn) {
  if (prn >= 1 && prn <= 32) return kGpsDelays[prn - 1];
  if (prn >= 120 && prn <= 158) return kSbasDelays[prn - 120];
  if (prn >= 193 && prn <= 202) return kQzssDelays[prn - 193];
  return -1;
}

int prn_g2_state(int prn) {
  const int delay = g2_delay(prn);
  if (delay < 0) return -1;

  // stage 1 is bit 9; G2 taps 2, 3, 6, 8, 9, 10
  uint32_t g2 = 0x3ff;
  for (int shift = 0; shift < (kCodeChips - delay) % kCodeChips; ++shift) {
    const uint32_t feedback = ((g2 >> 8) ^ (g2 >> 7) ^ (g2 >> 4) ^ (g2 >> 2) ^ (g2 >> 1) ^ g2) & 1;
    g2 = (g2 >> 1) | (feedback << 9);
  }
  return static_cast<int>(g2);
}

std::array<int8_t, kCodeChips> code_from_g2(uint16_t g2_state) {
  std::array<int8_t, kCodeChips> code{};
  uint32_t g1 = 0x3ff;
  uint32_t g2 = g2_state & 0x3ffu;
  for (int j = 0; j < kCodeChips; ++j) {
    const uint32_t bit = (g1 ^ g2) & 1;
    code[j] = static_cast<int8_t>(1 - 2 * static_cast<int>(bit));
    const uint32_t f1 = ((g1 >> 7) ^ g1) & 1;
    const uint32_t f2 = ((g2 >> 8) ^ (g2 >> 7) ^ (g2 >> 4) ^ (g2 >> 2) ^ (g2 >> 1) ^ g2) & 1;
    g1 = (g1 >> 1) | (f1 << 9);
    g2 = (g2 >> 1) | (f2 << 9);
  }
  return code;
}

HitStart hit_start(uint64_t start_count, uint32_t code_phase, int doppler, uint64_t accept_count,
                   uint32_t if_step) {
  using Wide = unsigned __int128;
  HitStart start{};
  start.doppler_step = kDopplerStep250Hz * static_cast<uint32_t>(doppler);
  start.carrier = if_step + start.doppler_step;
  start.code_step = kCodeNominal + static_cast<uint32_t>(aid(start.doppler_step));

  const Wide period = (static_cast<Wide>(16368) << 32) - static_cast<Wide>(static_cast<__int128>(kPeriodDopplerK) * doppler);
  const Wide limit = static_cast<Wide>(accept_count + kStartMargin) << 32;
  Wide epoch = static_cast<Wide>(start_count + code_phase) << 32;
  while (epoch < limit) {
    epoch += period;
    ++start.steps;
  }
  const uint64_t whole = static_cast<uint64_t>(epoch >> 32);
  start.start_sample = (static_cast<uint64_t>(epoch) & 0xffffffffu) ? whole + 1 : whole;
  const uint64_t gap = static_cast<uint64_t>((static_cast<Wide>(start.start_sample) << 32) - epoch);
  start.code_frac = static_cast<uint32_t>((gap * start.code_step) >> 32);
  return start;
}

// loop engine
void Model::loop_seed(LoopState& state, uint32_t doppler_step) { loop_seed(state, doppler_step, false); }

void Model::loop_seed(LoopState& state, uint32_t doppler_step, bool no_bits) {
  state = LoopState{};
  state.w = static_cast<int64_t>(static_cast<int32_t>(doppler_step)) * (int64_t{1} << 24);
  state.no_bits = no_bits;
}

Result Model::loop_dump(LoopState& state, const LoopConfig& config, const DumpEvent& dump) {
  const bool was_track = state.track;
  const bool was_synced = state.synced;
  const int64_t ip = dump.ip, qp = dump.qp;

  // gains of the mode before the dump
  const uint32_t pll = was_track ? config.pll_track : config.pll_pull_in;
  const int64_t k1 = gain_low(pll), k2 = gain_high(pll);
  // a carrier already in phase in pull-in takes the track FLL gain
  const int64_t kf = was_track || state.ok ? gain_high(config.fll_gain) : gain_low(config.fll_gain);
  const int64_t kd = was_track ? gain_high(config.dll_gain) : gain_low(config.dll_gain);
  // the proportional step that the fall of K1 at the switch would drop, moved into W from the pull-in average
  const int64_t ks = was_track ? int64_t{gain_low(config.pll_pull_in)} - int64_t{gain_low(config.pll_track)} : 0;

  // discriminators
  int64_t pll_pair[2] = {ip < 0 ? -ip : ip, ip < 0 ? -qp : qp};
  scale(pll_pair, 2);
  const int64_t theta = vectoring(pll_pair[0], pll_pair[1]).angle;

  int64_t fll_pair[2] = {wrap(state.ip_prev * ip + state.qp_prev * qp, 38),
                         wrap(state.ip_prev * qp - state.qp_prev * ip, 38)};
  // the whole turn early in pull-in, a quarter turn that ignores bit changes after it
  const bool wide = !was_track && !state.no_bits && state.pull_ms < ((config.pull_in_cfg >> 24) & 0xff);
  if (!wide && fll_pair[0] < 0) {
    fll_pair[0] = -fll_pair[0];
    fll_pair[1] = -fll_pair[1];
  }
  scale(fll_pair, 2);
  const int64_t phi = vectoring(fll_pair[0], fll_pair[1]).angle;

  int64_t arms[4] = {dump.ie, dump.qe, dump.il, dump.ql};
  scale(arms, 4);
  if (arms[0] < 0) {
    arms[0] = -arms[0];
    arms[1] = -arms[1];
  }
  if (arms[2] < 0) {
    arms[2] = -arms[2];
    arms[3] = -arms[3];
  }
  const int64_t early = vectoring(arms[0], arms[1]).magnitude;
  const int64_t late = vectoring(arms[2], arms[3]).magnitude;
  const int64_t code_error = divide(early - late, early + late);

  // filters
  state.w = wrap(state.w + k2 * theta + ((kf * phi) * 256) + ((ks * state.average) * 256), 56);
  const uint32_t frequency = static_cast<uint32_t>(state.w >> 24);
  Result result{};
  result.carrier = config.if_step + frequency + static_cast<uint32_t>((k1 * theta) >> 16);
  result.code = kCodeNominal + static_cast<uint32_t>(aid(frequency)) + static_cast<uint32_t>((kd * code_error) >> 16);
  result.generation = dump.generation;

  // average phase error of pull-in
  state.average = was_track ? 0 : static_cast<int32_t>(state.average + ((theta - state.average) >> 5));

  // lock detector on coherent blocks: one period without bits, 10 before sync, the bit after it
  const int m = dump.ms;
  bool block_start, block_end;
  if (state.no_bits) {
    block_start = block_end = true;
  } else if (was_synced) {
    block_start = m == state.best;
    block_end = m == (state.best + 19) % 20;
  } else {
    block_start = m % 10 == 0;
    block_end = m % 10 == 9;
  }
  const bool ten_periods = !state.no_bits && !was_synced;
  if (block_start) {
    state.ib = static_cast<int32_t>(ip);
    state.qb = static_cast<int32_t>(qp);
    state.ab = static_cast<uint32_t>(magnitude(ip));
    state.block_active = true;
  } else if (state.block_active) {
    state.ib = static_cast<int32_t>(wrap(state.ib + ip, 23));
    state.qb = static_cast<int32_t>(wrap(state.qb + qp, 23));
    state.ab = static_cast<uint32_t>((state.ab + magnitude(ip)) & 0x7fffff);
  }

  // prefix extremes of the block's in-phase sum and its first half before sync
  if (ten_periods) {
    if (block_start) {
      state.imax = static_cast<int32_t>(std::max<int64_t>(0, ip));
      state.imin = static_cast<int32_t>(std::min<int64_t>(0, ip));
    } else {
      state.imax = std::max(state.imax, state.ib);
      state.imin = std::min(state.imin, state.ib);
    }
    if (m % 10 == 4) {
      state.ih = state.ib;
      state.qh = state.qb;
    }
  }

  // half sums of the prompt magnitudes without data bits
  if (state.no_bits) {
    if (m % 10 == 0) {
      state.ih = static_cast<int32_t>(magnitude(ip));
      state.qh = static_cast<int32_t>(magnitude(qp));
    } else {
      state.ih = static_cast<int32_t>(state.ih + magnitude(ip));
      state.qh = static_cast<int32_t>(state.qh + magnitude(qp));
    }
  }

  if (block_end && state.block_active) {
    state.block_active = false;
    const int64_t summed = state.ib;

    // a bit change after the fifth period, when that gives the larger sum
    if (ten_periods) {
      const int64_t di = 2 * int64_t{state.ih} - state.ib, dq = 2 * int64_t{state.qh} - state.qb;
      const int64_t ib = state.ib, qb = state.qb;
      if (di * di + dq * dq > ib * ib + qb * qb) {
        state.ib = static_cast<int32_t>(di);
        state.qb = static_cast<int32_t>(dq);
      }
    }
    const int lock_shift = (config.lock_cfg >> 16) & 0xf;
    const int shift = state.no_bits ? std::min(lock_shift + 3, 15) : was_synced ? (config.lock_cfg >> 20) & 0xf : lock_shift;
    const int64_t lock_threshold = config.lock_cfg & 0xff;
    const int64_t loss_threshold = (config.lock_cfg >> 8) & 0xff;
    const int64_t error = int64_t{block_error(state.ib, state.qb)} << 8;
    state.lf = static_cast<int32_t>(wrap(state.lf + ((error - state.lf) >> shift), 24));

    // weak blocks in track restart the filter at a quarter turn
    const bool half_end = m % 10 == 9;
    bool weak = false;
    if (was_track) {
      if (state.no_bits) {
        weak = half_end && 2 * (int64_t{state.ihp} + state.ih) < 3 * (int64_t{state.qhp} + state.qh);
      } else if (ten_periods) {
        // the largest in-phase sum of a sign change after any one period of this block and the one before
        const int64_t window = state.ibp + summed;
        const int64_t high = std::max<int64_t>(state.maxp, int64_t{state.ibp} + state.imax);
        const int64_t low = std::min<int64_t>(state.minp, int64_t{state.ibp} + state.imin);
        const int64_t most = std::max(2 * high - window, window - 2 * low);
        weak = 3 * most < 2 * (int64_t{state.abp} + state.ab);
      } else {
        weak = 2 * magnitude(summed) < state.ab;
      }
    }

    // earlier half of the next window
    if (ten_periods) {
      state.ibp = static_cast<int32_t>(summed);
      state.maxp = state.imax;
      state.minp = state.imin;
      state.abp = state.ab;
    }
    if (state.no_bits && half_end) {
      state.ihp = state.ih;
      state.qhp = state.qh;
    }

    if (weak) state.lf = 1 << 22;
    state.ok = state.lf < lock_threshold << 14;
    state.bad = state.lf > loss_threshold << 14;
  }
  const bool ok = state.ok, bad = state.bad;

  if (!was_track) {
    state.pull_ms = std::min<uint32_t>(state.pull_ms + 1, 65535);
    state.lock_count = ok ? std::min<uint32_t>(state.lock_count + 1, 65535) : 0;
    if (state.lock_count >= at_least_one(gain_low(config.lock_time))) {
      state.track = true;
      state.lock_count = 0;
      state.loss_count = 0;
    } else if (state.pull_ms >= at_least_one(gain_low(config.pull_in_cfg))) {
      result.loss = true;
    }
  } else {
    if (bad)
      state.loss_count = std::min<uint32_t>(state.loss_count + 1, 65535);
    else if (state.loss_count > 0)
      --state.loss_count;
    if (state.loss_count >= at_least_one(gain_high(config.lock_time))) result.loss = true;
  }

  // bit synchronization
  if (was_track && !was_synced && !state.no_bits) {
    if ((ip < 0) != (state.ip_prev < 0)) {
      if (state.histogram[m] < 255) ++state.histogram[m];
      const int h = state.histogram[m];
      if (m == state.best) {
        state.best_count = h;
      } else if (h > state.best_count) {
        state.second = state.best_count;
        state.best = m;
        state.best_count = h;
      } else if (h > state.second) {
        state.second = h;
      }
    }
    // the block in progress straddles the new bit edges, so it is dropped
    if (state.best_count - state.second >= static_cast<int>((config.pull_in_cfg >> 16) & 0xff)) {
      state.synced = true;
      state.block_active = false;
    }
  }

  // data bits
  if (was_synced) {
    if (m == state.best) {
      state.bit_sum = static_cast<int32_t>(ip);
      state.bit_active = true;
    } else if (state.bit_active) {
      state.bit_sum = static_cast<int32_t>(wrap(state.bit_sum + ip, 23));
    }
    if (state.bit_active && m == (state.best + 19) % 20) {
      result.bit_valid = true;
      result.bit = state.bit_sum < 0;
      result.bit_index = state.bit_index;
      state.bit_index = static_cast<uint16_t>(state.bit_index + 1);
    }
  }

  // C/N0
  state.s1 += magnitude(ip);
  state.s2 += static_cast<uint64_t>(ip * ip);
  ++state.cn0_count;
  const int w = std::clamp<int>(config.cn0_cfg & 0xf, 8, 10);
  if (state.cn0_count >= (1u << w)) {
    const uint64_t num = state.s1 * state.s1;
    const uint64_t den = (state.s2 << w) - num;
    if (num == 0) {
      state.cn0 = 0;
    } else if (den == 0) {
      state.cn0 = 255;
    } else {
      const int64_t offset = static_cast<int16_t>(config.cn0_cfg >> 16);
      const int64_t ratio = log_db(num) - log_db(den);
      const int64_t index = std::clamp<int64_t>((ratio - 131072) >> 12, 0, 255);
      const int64_t value =
          (ratio + 256 * int64_t{cn0_bias_table()[index]} + 30 * 65536 + 256 * offset + 8192) >> 14;
      state.cn0 = static_cast<int>(std::clamp<int64_t>(value, 0, 255));
    }
    state.s1 = 0;
    state.s2 = 0;
    state.cn0_count = 0;
  }

  state.ip_prev = static_cast<int32_t>(ip);
  state.qp_prev = static_cast<int32_t>(qp);

  result.track = state.track;
  result.phase_lock = state.ok;
  result.bit_sync = state.synced;
  result.bit_position = state.synced ? state.best : 0;
  result.cn0 = state.cn0;
  return result;
}

// block
Model::Model() { fe_reset(); }

void Model::fe_reset() {
  count_ = 0;
  irq_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  if_step_ = kIfStepReset;
  pll_pull_in_ = kPllPullInReset;
  pll_track_ = kPllTrackReset;
  fll_gain_ = kFllGainReset;
  dll_gain_ = kDllGainReset;
  lock_cfg_ = kLockCfgReset;
  lock_time_ = kLockTimeReset;
  pull_in_cfg_ = kPullInCfgReset;
  cn0_cfg_ = kCn0CfgReset;
  hit_age_ = kHitAgeReset;
  meas_period_ = kMeasPeriodReset;
  fifo_cfg_ = kFifoCfgReset;
  flags_ = 0;
  std::fill(std::begin(drops_), std::end(drops_), 0);
  fifo_drops_ = 0;
  start_g2_ = start_code_ = start_carrier_ = power_force_ = 0;
  start_sample_ = 0;
  meas_tick_ = 0;
  meas_count_ = 0;
  count_hi_ = 0;
  irq_events_ = flag_events_ = fifo_drop_events_ = 0;
  std::fill(std::begin(drop_events_), std::end(drop_events_), 0);
  write_ = Write{};
  hit_pending_ = false;
  stop_channel_ = start_channel_ = -1;
  meas_request_ = false;
  next_tick_ = kMeasPeriodReset;
  issues_.clear();
  fifo_.clear();
  pop_ = false;
  entries_.clear();
  channels_.assign(kChannels, Channel{});
  meas_.assign(kChannels, std::array<uint32_t, 8>{});
}

uint64_t Model::count() const { return count_; }

bool Model::irq() const { return irq_; }

Model::LoopConfig Model::loop_config() const {
  return LoopConfig{if_step_, pll_pull_in_, pll_track_, fll_gain_, dll_gain_, lock_cfg_, lock_time_, pull_in_cfg_, cn0_cfg_};
}

bool Model::channel_idle(int index) const { return channels_[index].state == kIdleState; }

int Model::lowest_free() const {
  for (int index = 0; index < kChannels; ++index)
    if (channel_idle(index) && !channels_[index].reserved) return index;
  return -1;
}

// accesses
void Model::write(uint64_t n, uint32_t address, uint32_t data, bool strobe_ok, bool* slverr) {
  if (n != count_) throw std::logic_error("write at count " + std::to_string(n) + " but the model is at " + std::to_string(count_));
  if (write_.valid) throw std::logic_error("two writes in one cycle");
  bool error = !strobe_ok;
  if (strobe_ok && address == kChCmd && (data & 0xf) >= kChannels) error = true;

  // the loop registers are refused while any channel is busy
  bool busy = false;
  for (int index = 0; index < kChannels; ++index) busy = busy || !channel_idle(index);
  if (strobe_ok && busy && address >= kIfStep && address <= kCn0Cfg && (address & 3) == 0) error = true;
  if (slverr) *slverr = error;
  write_ = Write{true, address, data, strobe_ok && !error};
  write_count_ = n;
}

uint32_t Model::read(uint64_t n, uint32_t address, bool* slverr) {
  if (n != count_) throw std::logic_error("read at count " + std::to_string(n) + " but the model is at " + std::to_string(count_));
  if (slverr) *slverr = false;
  if (address >= kChannelBase && address < kChannelBase + kChannelStride * kChannels && (address & 3) == 0) {
    const int index = static_cast<int>((address - kChannelBase) / kChannelStride);
    return channel_read(index, (address - kChannelBase) % kChannelStride);
  }
  uint32_t busy = 0;
  switch (address) {
    case kId:
      return 0x54000001u | (kChannels << 8);
    case kStatus:
      for (int index = 0; index < kChannels; ++index)
        if (!channel_idle(index)) busy |= 1u << index;
      return busy | (static_cast<uint32_t>(fifo_.size()) << 16);
    case kIrqStatus:
      return irq_status_;
    case kIrqEnable:
      return irq_enable_;
    case kIfStep:
      return if_step_;
    case kPllPullIn:
      return pll_pull_in_;
    case kPllTrack:
      return pll_track_;
    case kFllGain:
      return fll_gain_;
    case kDllGain:
      return dll_gain_;
    case kLockCfg:
      return lock_cfg_;
    case kLockTime:
      return lock_time_;
    case kPullInCfg:
      return pull_in_cfg_;
    case kCn0Cfg:
      return cn0_cfg_;
    case kHitAge:
      return hit_age_;
    case kMeasPeriod:
      return meas_period_;
    case kFifoCfg:
      return fifo_cfg_;
    case kFlags:
      return flags_;
    case kDropCounts:
      return drops_[0] | (drops_[1] << 8) | (drops_[2] << 16) | (drops_[3] << 24);
    case kFifoDrops:
      return fifo_drops_;
    case kStartG2:
      return start_g2_;
    case kStartSampleLo:
      return static_cast<uint32_t>(start_sample_);
    case kStartSampleHi:
      return static_cast<uint32_t>(start_sample_ >> 32);
    case kStartCode:
      return start_code_;
    case kStartCarrier:
      return start_carrier_;
    case kPowerForce:
      return power_force_;
    case kBitData:
      return fifo_.empty() ? 0 : fifo_.front();
    case kMeasTick:
      return meas_tick_;
    case kMeasCountLo:
      return static_cast<uint32_t>(meas_count_);
    case kMeasCountHi:
      return static_cast<uint32_t>(meas_count_ >> 32);
    case kCountLo:
      count_hi_ = static_cast<uint32_t>(n >> 32);
      return static_cast<uint32_t>(n);
    case kCountHi:
      return count_hi_;
    default:
      return 0;
  }
}

void Model::hit(uint64_t n, const Hit& hit) {
  if (n != count_) throw std::logic_error("hit at count " + std::to_string(n) + " but the model is at " + std::to_string(count_));
  if (hit_pending_) throw std::logic_error("two hits in one cycle");
  hit_pending_ = true;
  hit_count_ = n;
  hit_ = hit;
}

uint32_t Model::channel_status(int index) const {
  const Channel& ch = channels_[index];
  uint32_t status = (ch.overrun ? 1u << 5 : 0) | (static_cast<uint32_t>(ch.generation) << 24);
  switch (ch.state) {
    case kIdleState:
      return status;
    case kStarting:
      return status | 1;
    case kStopping:
      return status | 4;
    case kRunning:
      break;
  }
  status |= ch.track ? 3 : 2;
  if (ch.phase_lock) status |= 1u << 3;
  if (ch.bit_sync) status |= 1u << 4;
  status |= static_cast<uint32_t>(ch.position) << 8;
  status |= static_cast<uint32_t>(ch.cn0) << 16;
  return status;
}

uint32_t Model::channel_read(int index, uint32_t offset) const {
  const Channel& ch = channels_[index];
  switch (offset) {
    case kChStatus:
      return channel_status(index);
    case kChSource:
      return ch.g2 | (ch.software ? 1u << 10 : 0) | (ch.no_bits ? 1u << 11 : 0) | (static_cast<uint32_t>(ch.seq) << 16) |
             (static_cast<uint32_t>(ch.prn) << 24);
    case kChStartLo:
      return static_cast<uint32_t>(ch.start_sample);
    case kChStartHi:
      return static_cast<uint32_t>(ch.start_sample >> 32);
    case kChEndLo:
      return static_cast<uint32_t>(ch.end_sample);
    case kChEndHi:
      return static_cast<uint32_t>(ch.end_sample >> 32);
    case kChCarrier:
      return ch.state == kIdleState ? 0 : ch.carrier;
    case kChCode:
      return ch.state == kIdleState ? 0 : ch.code;
    default:
      if (offset >= kMeasStatus && offset <= kMeasCarrier && (offset & 3) == 0)
        return meas_[index][(offset - kMeasStatus) / 4];
      return 0;
  }
}

// the cycle of count n: commands and the hit, the tick, the sample, then the edge
void Model::cycle(uint8_t code) {
  const uint64_t n = count_;
  const bool commands = command_count_ == n;

  if (commands && stop_channel_ >= 0) stop(n, static_cast<int>(stop_channel_));
  if (commands && start_channel_ >= 0) software_start(n, static_cast<int>(start_channel_));
  if (hit_pending_) {
    take_hit(n, hit_);
    hit_pending_ = false;
  }

  bool ticks = meas_period_ != 0 && next_tick_ == n;
  if (ticks) next_tick_ = n + meas_period_;
  if (commands && meas_request_) ticks = true;
  if (ticks) tick(n);
  if (commands) {
    stop_channel_ = start_channel_ = -1;
    meas_request_ = false;
  }

  for (int index = 0; index < kChannels; ++index)
    if (channels_[index].state == kRunning) correlate(index, &code, 1);

  if (write_.valid && write_count_ == n && write_.strobe_ok && write_.address == kBitPop) pop_ = true;
  push_bits(n);

  // the edge: irq from this cycle's registers, then the register updates
  const bool irq_next = (irq_status_ & irq_enable_) != 0;
  if (write_.valid && write_count_ == n) {
    apply_write(n, write_);
    write_ = Write{};
  }
  irq_status_ |= irq_events_;
  flags_ |= flag_events_;
  for (int reason = 0; reason < 4; ++reason) drops_[reason] = std::min<uint32_t>(drops_[reason] + drop_events_[reason], 255);
  fifo_drops_ = std::min<uint32_t>(fifo_drops_ + fifo_drop_events_, 255);
  irq_events_ = flag_events_ = fifo_drop_events_ = 0;
  std::fill(std::begin(drop_events_), std::end(drop_events_), 0);
  irq_ = irq_next;

  for (auto it = issues_.begin(); it != issues_.end();) {
    if (it->count != n) {
      ++it;
      continue;
    }
    Channel& ch = channels_[it->channel];
    const StartEvent& start = it->start;
    ch.state = kStarting;
    ch.reserved = false;
    ch.generation = (ch.generation + 1) & 0xf;
    ch.overrun = false;
    ch.start_sample = start.start_sample;
    ch.g2 = start.g2;
    ch.software = start.software;
    ch.no_bits = start.no_bits;
    ch.prn = it->prn;
    ch.seq = it->seq;
    ch.f0 = start.code_frac;
    ch.c0 = start.carrier;
    ch.r0 = start.code_step;
    ch.carrier = start.carrier;
    ch.code = start.code_step;
    ch.track = ch.phase_lock = ch.bit_sync = false;
    ch.position = ch.cn0 = 0;
    ch.pending = Pending{};
    loop_seed(ch.loop, start.doppler_step, start.no_bits);
    const std::array<int8_t, kCodeChips> chips = code_from_g2(start.g2);
    ch.replica[0] = chips[kCodeChips - 1];
    std::copy(chips.begin(), chips.end(), ch.replica.begin() + 1);
    ch.replica[kCodeChips + 1] = chips[0];
    if (record) starts.push_back(start);
    it = issues_.erase(it);
  }

  count_ = n + 1;
  enter(count_);
}

// state changes at the edge into count n
void Model::enter(uint64_t n) {
  const bool stop_due = command_count_ == n && stop_channel_ >= 0;
  for (int index = 0; index < kChannels; ++index) {
    Channel& ch = channels_[index];
    if (ch.state == kStopping && ch.idle_at == n) ch.state = kIdleState;
    if (ch.state == kStarting && ch.start_sample == n) {
      ch.state = kRunning;
      ch.phase = 0;
      ch.cycles = 0;
      ch.chip = 0;
      ch.frac = ch.f0;
      ch.carrier = ch.c0;
      ch.code = ch.r0;
      ch.epochs = 0;
      std::fill(std::begin(ch.sums), std::end(ch.sums), 0);
    }
    if (ch.state != kRunning || !ch.pending.valid || ch.pending.sample != n) continue;

    // a stop at the commit sample discards the commit
    ch.pending.valid = false;
    if (stop_due && stop_channel_ == index) continue;
    const Result& result = ch.pending.result;
    if (result.track && !ch.track) set_irq(kIrqLock);
    if (result.bit_sync && !ch.bit_sync) {
      set_irq(kIrqBitSync);
      ch.sync_period = ch.pending.period;
    }
    if (result.bit_valid) entries_.push_back({index, static_cast<uint32_t>(index) | (result.bit ? 1u << 4 : 0) |
                                                         (static_cast<uint32_t>(result.bit_index) << 16)});
    if (record) commits.push_back(CommitEvent{index, n, result});
    if (result.loss) {
      set_irq(kIrqLoss);
      ch.state = kIdleState;
      ch.end_sample = n;
      continue;
    }
    ch.carrier = result.carrier;
    ch.code = result.code;
    ch.track = result.track;
    ch.phase_lock = result.phase_lock;
    ch.bit_sync = result.bit_sync;
    ch.position = result.bit_position;
    ch.cn0 = result.cn0;
  }
}

void Model::stop(uint64_t n, int index) {
  Channel& ch = channels_[index];
  if (ch.state == kIdleState || ch.state == kStopping) return;
  ch.state = kStopping;
  ch.end_sample = n;
  ch.idle_at = n + kUpdateLag;
  ch.pending = Pending{};
}

void Model::software_start(uint64_t n, int index) {
  Channel& ch = channels_[index];
  const bool busy = !channel_idle(index) || ch.reserved;
  const bool late = start_sample_ < n + kStartMargin;
  if (busy) set_flag(kFlagStartBusy);
  if (late) set_flag(kFlagStartLate);
  if (busy || late) {
    set_irq(kIrqStartError);
    return;
  }
  ch.reserved = true;
  Issue issue{n + 1, index, StartEvent{}, 0, 0};
  StartEvent& start = issue.start;
  start.channel = index;
  start.count = n + 1;
  start.start_sample = start_sample_;
  start.code_frac = start_code_;
  start.carrier = start_carrier_;
  start.doppler_step = start_carrier_ - if_step_;
  start.code_step = kCodeNominal + static_cast<uint32_t>(aid(start.doppler_step));
  start.g2 = static_cast<uint16_t>(start_g2_ & 0x3ff);
  start.software = true;
  start.no_bits = (start_g2_ >> 16) & 1;
  issues_.push_back(issue);
}

void Model::take_hit(uint64_t n, const Hit& hit) {
  int reason = -1;
  const int g2 = prn_g2_state(hit.prn);
  if (g2 < 0)
    reason = 1;
  else if (hit.start_count > n)
    reason = 2;
  else if (n - hit.start_count > (hit_age_ & 0xffffff))
    reason = 3;
  const int index = reason < 0 ? lowest_free() : -1;
  if (reason < 0 && index < 0) reason = 0;
  if (reason >= 0) {
    static constexpr int kFlagOf[4] = {kFlagNoChannel, kFlagBadPrn, kFlagAhead, kFlagTooOld};
    set_flag(kFlagOf[reason]);
    ++drop_events_[reason];
    set_irq(kIrqHitDrop);
    return;
  }

  const HitStart plan = hit_start(hit.start_count, hit.code_phase & 0x3fffu, hit.doppler, n, if_step_);
  channels_[index].reserved = true;
  Issue issue{hit_issue(n, plan.steps), index, StartEvent{}, hit.prn, hit.seq};
  StartEvent& start = issue.start;
  start.channel = index;
  start.count = issue.count;
  start.start_sample = plan.start_sample;
  start.code_frac = plan.code_frac;
  start.carrier = plan.carrier;
  start.code_step = plan.code_step;
  start.doppler_step = plan.doppler_step;
  start.g2 = static_cast<uint16_t>(g2);
  start.software = false;
  start.no_bits = hit.prn >= 120 && hit.prn <= 158;
  issues_.push_back(issue);
}

void Model::tick(uint64_t n) {
  ++meas_tick_;
  meas_count_ = n;
  set_irq(kIrqMeas);
  if (record) ticks.push_back(Tick{n, meas_tick_});
  for (int index = 0; index < kChannels; ++index) {
    const Channel& ch = channels_[index];
    std::array<uint32_t, 8>& latch = meas_[index];
    latch.fill(0);
    latch[0] = channel_status(index) & 0x00ff1f1fu;
    if (ch.state != kRunning) continue;
    latch[1] = static_cast<uint32_t>(ch.chip);
    latch[2] = ch.frac;
    latch[3] = static_cast<uint32_t>(ch.epochs);
    if (ch.bit_sync) {
      const int64_t position = ch.position;
      const int64_t epochs = static_cast<int64_t>(ch.epochs);
      const int64_t millisecond = ((epochs - position) % 20 + 20) % 20;
      auto floor20 = [](int64_t value) { return value >= 0 ? value / 20 : -((-value + 19) / 20); };
      const int64_t bits = floor20(epochs - position) - floor20(static_cast<int64_t>(ch.sync_period) - position);
      latch[4] = static_cast<uint32_t>(millisecond) | (static_cast<uint32_t>(bits & 0xffffff) << 8);
    }
    latch[5] = ch.cycles;
    latch[6] = ch.phase;
    latch[7] = ch.carrier;
  }
}

void Model::apply_write(uint64_t n, const Write& write) {
  if (!write.strobe_ok) return;
  const uint32_t data = write.data;
  switch (write.address) {
    case kCtrl:
      if (data & 1) {
        meas_request_ = true;
        command_count_ = n + 1;
      }
      break;
    case kIrqStatus:
      irq_status_ &= ~(data & 0x1ff);
      break;
    case kIrqEnable:
      irq_enable_ = data & 0x1ff;
      break;
    case kIfStep:
      if_step_ = data;
      break;
    case kPllPullIn:
      pll_pull_in_ = data;
      break;
    case kPllTrack:
      pll_track_ = data;
      break;
    case kFllGain:
      fll_gain_ = data;
      break;
    case kDllGain:
      dll_gain_ = data;
      break;
    case kLockCfg:
      lock_cfg_ = data & 0xffffff;
      break;
    case kLockTime:
      lock_time_ = data;
      break;
    case kPullInCfg:
      pull_in_cfg_ = data;
      break;
    case kCn0Cfg:
      cn0_cfg_ = data & 0xffff000f;
      break;
    case kHitAge:
      hit_age_ = data & 0xffffff;
      break;
    case kMeasPeriod:
      meas_period_ = data;
      next_tick_ = n + 1 + data;
      break;
    case kFifoCfg:
      fifo_cfg_ = data & 0x3f;
      break;
    case kFlags:
      flags_ &= ~(data & 0xff);
      break;
    case kDropCounts:
      std::fill(std::begin(drops_), std::end(drops_), 0);
      break;
    case kFifoDrops:
      fifo_drops_ = 0;
      break;
    case kStartG2:
      start_g2_ = data & 0x103ff;
      break;
    case kStartSampleLo:
      start_sample_ = (start_sample_ & ~uint64_t{0xffffffff}) | data;
      break;
    case kStartSampleHi:
      start_sample_ = (start_sample_ & 0xffffffffu) | (static_cast<uint64_t>(data) << 32);
      break;
    case kStartCode:
      start_code_ = data;
      break;
    case kStartCarrier:
      start_carrier_ = data;
      break;
    case kChCmd:
      if (data & (1u << 9)) {
        stop_channel_ = data & 0xf;
        command_count_ = n + 1;
      } else if (data & (1u << 8)) {
        start_channel_ = data & 0xf;
        command_count_ = n + 1;
      }
      break;
    case kPowerForce:
      power_force_ = data & 0x3fff;
      break;
    default:
      break;
  }
}

// the bit pop of this cycle acts first, then the entries of the commits at n in channel order
void Model::push_bits(uint64_t n) {
  if (pop_) {
    if (fifo_.empty())
      set_flag(kFlagPopEmpty);
    else
      fifo_.pop_front();
    pop_ = false;
  }
  if (entries_.empty()) return;
  bool pushed = false;
  for (const auto& entry : entries_) {
    const bool dropped = static_cast<int>(fifo_.size()) >= kBitFifoDepth;
    if (dropped) {
      set_flag(kFlagFifoFull);
      set_irq(kIrqFifoFull);
      ++fifo_drop_events_;
    } else {
      fifo_.push_back(entry.second);
      pushed = true;
    }
    if (record) bits.push_back(BitPush{n, entry.second, dropped});
  }
  entries_.clear();
  if (pushed && fifo_.size() >= (fifo_cfg_ & 0x3f)) set_irq(kIrqFifoLevel);
}

// correlation
// the replicas are constant within a half chip, so the mixed samples are summed first and weighted at each
// half-chip boundary
void Model::correlate(int index, const uint8_t* codes, size_t count) {
  Channel& ch = channels_[index];
  uint32_t phase = ch.phase, cycles = ch.cycles, frac = ch.frac;
  const uint32_t carrier = ch.carrier, code = ch.code;
  int chip = ch.chip;
  int32_t ie = ch.sums[0], qe = ch.sums[1], ip = ch.sums[2], qp = ch.sums[3], il = ch.sums[4], ql = ch.sums[5];
  int32_t run_i = 0, run_q = 0;
  const int8_t* replica = ch.replica.data();
  const int8_t* mix_i = kMix.i;
  const int8_t* mix_q = kMix.q;

  auto weigh = [&]() {
    const int half = static_cast<int>(frac >> 31);
    const int32_t prompt = replica[chip + 1];
    const int32_t early = replica[chip + 1 + half];
    const int32_t late = replica[chip + half];
    ie += early * run_i;
    qe += early * run_q;
    ip += prompt * run_i;
    qp += prompt * run_q;
    il += late * run_i;
    ql += late * run_q;
    run_i = run_q = 0;
  };

  for (size_t j = 0; j < count; ++j) {
    const int entry = (codes[j] & 3) * 8 + static_cast<int>(phase >> 29);
    run_i += mix_i[entry];
    run_q += mix_q[entry];

    const uint32_t next_phase = phase + carrier;
    cycles += next_phase < phase;
    phase = next_phase;
    const uint32_t next_frac = frac + code;
    if (((next_frac ^ frac) >> 31) == 0) {
      frac = next_frac;
      continue;
    }
    weigh();
    const bool carry = next_frac < frac;
    frac = next_frac;
    if (carry && ++chip == kCodeChips) {
      chip = 0;
      ch.sums[0] = ie;
      ch.sums[1] = qe;
      ch.sums[2] = ip;
      ch.sums[3] = qp;
      ch.sums[4] = il;
      ch.sums[5] = ql;
      dump(index, count_ + j);
      ie = qe = ip = qp = il = ql = 0;
    }
  }
  weigh();

  ch.phase = phase;
  ch.cycles = cycles;
  ch.frac = frac;
  ch.chip = chip;
  ch.sums[0] = ie;
  ch.sums[1] = qe;
  ch.sums[2] = ip;
  ch.sums[3] = qp;
  ch.sums[4] = il;
  ch.sums[5] = ql;
}

void Model::dump(int index, uint64_t epoch) {
  Channel& ch = channels_[index];
  const DumpEvent event{index, epoch, ch.generation, static_cast<int>(ch.epochs % 20), ch.sums[0], ch.sums[1],
                        ch.sums[2], ch.sums[3], ch.sums[4], ch.sums[5]};
  const Result result = loop_dump(ch.loop, loop_config(), event);
  if (record) {
    dumps.push_back(event);
    results.push_back(result);
  }
  ch.pending = Pending{true, epoch + kUpdateLag, ch.epochs, result};
  ++ch.epochs;
}

// the earliest count from which the quiet path must stop: any count whose cycle or edge does more
// than correlate
uint64_t Model::next_due() const {
  uint64_t due = UINT64_MAX;
  if (write_.valid || hit_pending_ || stop_channel_ >= 0 || start_channel_ >= 0 || meas_request_ || !issues_.empty() ||
      !entries_.empty() || irq_events_ || flag_events_)
    return count_;
  if (meas_period_ != 0) due = std::min(due, next_tick_);
  for (const Channel& ch : channels_) {
    if (ch.state == kStarting) due = std::min(due, ch.start_sample - 1);
    if (ch.state == kStopping) due = std::min(due, ch.idle_at - 1);
    if (ch.state == kRunning && ch.pending.valid) due = std::min(due, ch.pending.sample - 1);
  }
  return due;
}

void Model::quiet(const uint8_t* codes, size_t count) {
  for (int index = 0; index < kChannels; ++index)
    if (channels_[index].state == kRunning) correlate(index, codes, count);
  irq_ = (irq_status_ & irq_enable_) != 0;
  count_ += count;
}

void Model::sample(uint8_t code) { cycle(code); }

void Model::run(const uint8_t* codes, size_t count) {
  size_t done = 0;
  while (done < count) {
    const uint64_t due = next_due();
    if (due <= count_) {
      cycle(codes[done]);
      ++done;
      continue;
    }
    const uint64_t room = std::min<uint64_t>(due - count_, kUpdateLag);
    const size_t length = static_cast<size_t>(std::min<uint64_t>(room, count - done));
    quiet(codes + done, length);
    done += length;
  }
}

}  // namespace sacq::trk
