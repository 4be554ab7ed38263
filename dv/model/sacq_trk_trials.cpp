#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "sacq_track_signal.h"
#include "sacq_trk_model.h"

using namespace sacq::trk;
using sacq::Random;
using sacq::TrackConfig;
using sacq::TrackSatellite;
using sacq::TrackSignal;

namespace {

constexpr double kSampleRate = 16.368e6;
constexpr double kStepPerHz = 4294967296.0 / kSampleRate;
constexpr uint64_t kMs = 16368;
constexpr size_t kChunk = 32768;
constexpr uint64_t kHitFirst = 400000;
constexpr int kPrns[kChannels] = {1, 3, 6, 9, 12, 14, 17, 19, 22, 25, 28, 31};

struct Options {
  std::string suite;
  int length_ms = 0;
  uint64_t seed = 80000;
  int count = 0;
  std::vector<std::pair<uint32_t, uint32_t>> registers;
  std::vector<int> levels;
  bool check = false;
  bool verbose = false;
};

// a software start carries the given errors, a hit gets those of the acquisition engine's units
struct Plan {
  TrackSatellite satellite;
  bool software = false;
  bool no_bits = false;
  double code_error_samples = 0.0;
  double doppler_error = 0.0;
  // when set, the signal goes this long after the channel first reads track with PHASE_LOCK, or with
  // track alone when removal_on_track is set
  double removal_ms = 0.0;
  bool removal_on_track = false;
};

struct ChannelLog {
  uint64_t start_sample = 0;
  int64_t lock_sample = -1;
  int64_t phase_lock_sample = -1;
  int64_t loss_sample = -1;
  uint64_t off_sample = UINT64_MAX;
  int64_t sync_sample = -1;
  int position = -1;
  int expected_position = -1;
  int polarity = 0;
  int bit_count = 0;
  int bit_errors = 0;
  int index_errors = 0;
  int dropped = 0;
  long last_index = -1;
  std::vector<std::pair<uint64_t, double>> code_errors;
  std::vector<std::pair<uint64_t, double>> cn0;
};

class Bench {
 public:
  Bench(const Options& options, const std::vector<Plan>& plans, uint64_t seed)
      : options_(options),
        plans_(plans),
        seed_(seed),
        signal_(TrackConfig{}, satellites(plans), seed),
        logs_(plans.size()) {
    buffer_.resize(kChunk);
    model_.record = true;
  }

  static std::vector<TrackSatellite> satellites(const std::vector<Plan>& plans) {
    std::vector<TrackSatellite> list;
    for (const Plan& plan : plans) list.push_back(plan.satellite);
    return list;
  }

  void advance_to(uint64_t target) {
    while (model_.count() < target) {
      const size_t length = static_cast<size_t>(std::min<uint64_t>(kChunk, target - model_.count()));
      signal_.generate(model_.count(), length, buffer_.data());
      model_.run(buffer_.data(), length);
      observe();
    }
  }

  void advance_plain(uint64_t samples) {
    signal_.generate(model_.count(), static_cast<size_t>(samples), buffer_.data());
    model_.run(buffer_.data(), static_cast<size_t>(samples));
  }

  void write(uint32_t address, uint32_t data) {
    model_.write(model_.count(), address, data);
    advance_to(model_.count() + 2);
  }

  uint32_t read(uint32_t address) {
    const uint32_t value = model_.read(model_.count(), address);
    advance_to(model_.count() + 2);
    return value;
  }

  void configure() {
    for (const auto& entry : options_.registers) write(entry.first, entry.second);
  }

  void start();
  void observe();
  void remove(int index, uint64_t sample);

  const std::vector<ChannelLog>& logs() const { return logs_; }
  const TrackSignal& signal() const { return signal_; }
  uint64_t count() const { return model_.count(); }

 private:
  const Options& options_;
  std::vector<Plan> plans_;
  uint64_t seed_;
  TrackSignal signal_;
  Model model_;
  std::vector<uint8_t> buffer_;
  std::vector<ChannelLog> logs_;
  bool observing_ = false;
};

double wrap_chips(double value) {
  value = std::fmod(value, 1023.0);
  if (value >= 511.5) value -= 1023.0;
  if (value < -511.5) value += 1023.0;
  return value;
}

void Bench::start() {
  const uint32_t if_step = model_.read(model_.count(), kIfStep);
  for (size_t index = 0; index < plans_.size(); ++index) {
    const Plan& plan = plans_[index];
    const int channel = static_cast<int>(index);
    const uint16_t g2 = sacq::g2_initial_state(plan.satellite.prn);
    uint64_t start_sample = 0;
    if (plan.software) {
      // start 4 samples past an epoch, so the replica stays inside chip 0 for any code error
      const uint64_t first = 20000 + 2000 * index;
      const long epoch = signal_.epoch(channel, first) + 1;
      start_sample = signal_.epoch_sample(channel, epoch) + 4;
      const double chips = wrap_chips(signal_.code_phase(channel, start_sample)) + plan.code_error_samples / 16.0;
      const double doppler = signal_.doppler(channel, start_sample) + plan.doppler_error;
      const int64_t step = std::llround(doppler * kStepPerHz);
      write(kStartG2, g2 | (plan.no_bits ? 1u << 16 : 0u));
      write(kStartSampleLo, static_cast<uint32_t>(start_sample));
      write(kStartSampleHi, static_cast<uint32_t>(start_sample >> 32));
      write(kStartCode, static_cast<uint32_t>(std::llround(chips * 4294967296.0)));
      write(kStartCarrier, if_step + static_cast<uint32_t>(step));
      write(kChCmd, static_cast<uint32_t>(channel) | (1u << 8));
    } else {
      // the snapshot began 10 ms before the hit is taken
      advance_to(std::max<uint64_t>(model_.count(), kHitFirst + 1200 * index));
      const uint64_t snapshot = model_.count() - 10 * kMs;
      const long epoch = signal_.epoch(channel, snapshot) + 1;
      uint64_t code_phase = signal_.epoch_sample(channel, epoch) - snapshot;
      if (code_phase >= kMs) code_phase -= kMs;
      Hit hit{static_cast<uint8_t>(plan.satellite.prn), static_cast<uint8_t>(index), static_cast<uint16_t>(code_phase),
              static_cast<int16_t>(std::lround(signal_.doppler(channel, snapshot) / 250.0)), snapshot};
      const uint64_t taken = model_.count();
      model_.hit(taken, hit);
      start_sample = hit_start(snapshot, hit.code_phase, hit.doppler, taken, if_step).start_sample;
      advance_to(model_.count() + 1);
    }
    logs_[index].start_sample = start_sample;
    logs_[index].off_sample = plan.satellite.off_sample;

    // the channel's period 0 is the harness period around its middle
    const long first_period = signal_.epoch(channel, start_sample + kMs / 2);
    logs_[index].expected_position =
        static_cast<int>(((plan.satellite.bit_epoch_offset - first_period) % 20 + 20) % 20);
  }
  observing_ = true;
}

void Bench::observe() {
  Model& m = model_;
  m.dumps.clear();
  m.results.clear();
  m.starts.clear();
  if (!observing_) {
    m.commits.clear();
    m.bits.clear();
    m.ticks.clear();
    return;
  }

  for (const CommitEvent& commit : m.commits) {
    ChannelLog& log = logs_[commit.channel];
    const Plan& plan = plans_[commit.channel];
    const uint64_t removal = commit.sample + static_cast<uint64_t>(std::llround(plan.removal_ms * kMs));
    if (commit.result.track && log.lock_sample < 0) {
      log.lock_sample = static_cast<int64_t>(commit.sample);
      if (plan.removal_ms > 0.0 && plan.removal_on_track) remove(commit.channel, removal);
    }
    if (commit.result.track && commit.result.phase_lock && log.phase_lock_sample < 0) {
      log.phase_lock_sample = static_cast<int64_t>(commit.sample);
      if (plan.removal_ms > 0.0 && !plan.removal_on_track) remove(commit.channel, removal);
    }
    if (commit.result.loss && log.loss_sample < 0) log.loss_sample = static_cast<int64_t>(commit.sample);
    if (commit.result.bit_sync && log.sync_sample < 0) {
      log.sync_sample = static_cast<int64_t>(commit.sample);
      log.position = commit.result.bit_position;
    }
  }
  m.commits.clear();

  for (const BitPush& push : m.bits) {
    const int channel = static_cast<int>(push.entry & 0xf);
    ChannelLog& log = logs_[channel];
    if (push.dropped) ++log.dropped;
    const long index = static_cast<long>(push.entry >> 16);
    if (log.last_index >= 0 && index != ((log.last_index + 1) & 0xffff)) ++log.index_errors;
    log.last_index = index;

    // the bit's last period ends at the epoch UPDATE_LAG before its commit
    const uint64_t epoch = push.count - kUpdateLag;
    const int truth = signal_.bit(channel, epoch - kMs / 2) < 0 ? 1 : 0;
    const int value = (push.entry >> 4) & 1;
    if (log.polarity == 0) log.polarity = value == truth ? 1 : -1;
    if ((value == truth) != (log.polarity == 1)) ++log.bit_errors;
    ++log.bit_count;
  }
  m.bits.clear();

  // the bit FIFO is emptied as software would
  while ((m.read(m.count(), kStatus) >> 16) & 0x3f) {
    m.write(m.count(), kBitPop, 0);
    advance_plain(2);
  }

  if (!m.ticks.empty()) {
    const uint64_t tick = m.ticks.back().count;
    m.ticks.clear();
    for (size_t index = 0; index < plans_.size(); ++index) {
      const int channel = static_cast<int>(index);
      const uint32_t status = m.read(m.count(), channel_address(channel, kMeasStatus));
      if ((status & 3) < 2) continue;
      const uint32_t chip = m.read(m.count(), channel_address(channel, kMeasChip));
      const uint32_t frac = m.read(m.count(), channel_address(channel, kMeasCodeFrac));
      const double replica = chip + frac / 4294967296.0;
      logs_[index].code_errors.push_back({tick, wrap_chips(replica - signal_.code_phase(channel, tick))});
      logs_[index].cn0.push_back({tick, ((status >> 16) & 0xff) / 4.0});
    }
  }
}

// The signal is rebuilt with the satellite's new switch-off. Its noise and every
// satellite depend only on the seed and the sample, so nothing before the
// switch-off changes.
void Bench::remove(int index, uint64_t sample) {
  if (sample <= model_.count()) {
    std::fprintf(stderr, "removal at sample %llu is already past\n", static_cast<unsigned long long>(sample));
    std::exit(2);
  }
  std::vector<TrackSatellite> list = signal_.satellites();
  list[index].off_sample = sample;
  signal_ = TrackSignal(signal_.config(), list, seed_);
  logs_[index].off_sample = sample;
}

// trials
struct Figure {
  std::string name;
  double value;
  std::string target;
  bool pass;
};

std::vector<Figure> figures;

void report(const std::string& name, double value, const std::string& target, bool pass) {
  figures.push_back({name, value, target, pass});
  std::printf("%-44s %10.4f  target %-14s %s\n", name.c_str(), value, target.c_str(), pass ? "met" : "MISSED");
}

TrackSatellite satellite(Random& random, int prn, double cn0, double rate = 0.0) {
  TrackSatellite s;
  s.prn = prn;
  s.cn0 = cn0;
  s.doppler = -4000.0 + 8000.0 * random.uniform();
  s.doppler_rate = rate;
  s.code_phase = 1023.0 * random.uniform();
  s.carrier_phase = random.uniform();
  s.bit_epoch_offset = static_cast<int>(20 * random.uniform()) % 20;
  return s;
}

// one run of the given plans on the signal seed seed + run, for length after each start or until finished holds
template <typename Judge, typename Finished>
void run_plans(const Options& options, int run, const std::vector<Plan>& plans, uint64_t length, Judge judge,
               Finished finished) {
  Bench bench(options, plans, options.seed + static_cast<uint64_t>(run));
  bench.configure();
  bench.start();
  uint64_t end = 0;
  const uint64_t run_length = options.length_ms ? static_cast<uint64_t>(options.length_ms) * kMs : length;
  for (const ChannelLog& log : bench.logs()) end = std::max(end, log.start_sample + run_length);
  while (bench.count() < end && !finished(bench)) bench.advance_to(std::min(end, bench.count() + 50 * kMs));
  for (size_t index = 0; index < plans.size(); ++index) judge(bench, static_cast<int>(index), plans[index]);
  if (options.verbose) std::fprintf(stderr, "run %d seed %llu done\n", run, static_cast<unsigned long long>(options.seed + run));
}

Random run_random(const Options& options, int run) { return Random(options.seed * 1000003ULL + run); }

// runs of up to twelve channels, one satellite each, until trials are done; a run ends early once finished holds
template <typename Make, typename Judge, typename Finished>
void runs(const Options& options, int trials, uint64_t length, Make make, Judge judge, Finished finished) {
  for (int first = 0, run = 0; first < trials; first += kChannels, ++run) {
    const int size = std::min(kChannels, trials - first);
    Random random = run_random(options, run);
    std::vector<Plan> plans;
    for (int index = 0; index < size; ++index) plans.push_back(make(random, index));
    run_plans(options, run, plans, length, judge, finished);
  }
}

template <typename Make, typename Judge>
void runs(const Options& options, int trials, uint64_t length, Make make, Judge judge) {
  runs(options, trials, length, make, judge, [](const Bench&) { return false; });
}

double ms_since(int64_t sample, uint64_t origin) { return (static_cast<double>(sample) - static_cast<double>(origin)) / kMs; }

void pull_in(const Options& options) {
  const int trials = options.count ? options.count : 200;
  int locked = 0;
  std::vector<double> times;
  runs(options, trials, 600 * kMs,
       [](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], 35.0);
         plan.software = true;
         plan.code_error_samples = -3.0 + 6.0 * random.uniform();
         plan.doppler_error = -250.0 + 500.0 * random.uniform();
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         const double time = log.lock_sample < 0 ? 1e9 : ms_since(log.lock_sample, log.start_sample);
         if (time <= 500.0) ++locked;
         times.push_back(time);
         if (options.verbose)
           std::printf("pull-in prn %d code error %.2f doppler error %.1f: lock %.0f ms loss %.0f ms\n", plan.satellite.prn,
                       plan.code_error_samples, plan.doppler_error, time,
                       log.loss_sample < 0 ? -1.0 : ms_since(log.loss_sample, log.start_sample));
       });
  std::sort(times.begin(), times.end());
  std::printf("pull-in: %d of %d locked within 500 ms, median %.0f ms, 95th percentile %.0f ms\n", locked, trials,
              times[times.size() / 2], times[std::min(times.size() - 1, static_cast<size_t>(0.95 * times.size()))]);
  report("pull-in: locked within 500 ms (%)", 100.0 * locked / trials, ">= 95", locked >= 0.95 * trials);
}

// the channel read track and was not lost in the 10 s that followed, all of which the run saw
bool kept_ten_seconds(const Bench& bench, const ChannelLog& log) {
  if (log.lock_sample < 0) return false;
  const uint64_t held = static_cast<uint64_t>(log.lock_sample) + 10000 * kMs;
  return bench.count() >= held && (log.loss_sample < 0 || static_cast<uint64_t>(log.loss_sample) >= held);
}

// lock kept for the 10 s after lock at the given C/N0 and Doppler rate; a loss later than that is
// outside the figure and does not fail the trial
void hold(const Options& options, double cn0, double rate, const char* name, int default_trials) {
  const int trials = options.count ? options.count : default_trials;
  int kept = 0, locked = 0;
  // a lock as late as PULL_IN_TIME after the start still has its 10 s
  runs(options, trials, 13100 * kMs,
       [&](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], cn0, random.uniform() < 0.5 ? -rate : rate);
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         if (kept_ten_seconds(bench, log)) ++kept;
         if (log.lock_sample >= 0) ++locked;
         if (options.verbose)
           std::printf("%s prn %d: lock %.0f ms loss %.0f ms\n", name, plan.satellite.prn,
                       log.lock_sample < 0 ? -1.0 : ms_since(log.lock_sample, log.start_sample),
                       log.loss_sample < 0 ? -1.0 : ms_since(log.loss_sample, log.start_sample));
       });
  std::printf("%s: %d of %d locked after a hit\n", name, locked, trials);
  report(std::string(name) + ": lock kept 10 s (trials)", kept, "all " + std::to_string(trials), kept == trials);
}

void code_error(const Options& options) {
  const int trials = options.count ? options.count : 24;
  int kept = 0;
  double sum = 0.0;
  long samples = 0;
  runs(options, trials, 11000 * kMs,
       [](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], 35.0);
         return plan;
       },
       [&](Bench& bench, int index, const Plan&) {
         const ChannelLog& log = bench.logs()[index];
         if (log.lock_sample >= 0 && log.loss_sample < 0) ++kept;
         for (const auto& entry : log.code_errors) {
           if (log.lock_sample < 0 || entry.first < static_cast<uint64_t>(log.lock_sample) + 1000 * kMs) continue;
           sum += entry.second * entry.second;
           ++samples;
         }
       });
  const double rms = samples ? std::sqrt(sum / samples) : 1e9;
  std::printf("35 dB-Hz: %ld code error samples from 1 s after lock\n", samples);
  report("35 dB-Hz: RMS code error (chip)", rms, "<= 0.05", samples > 0 && rms <= 0.05);
  report("35 dB-Hz: no loss in 10 s (trials)", kept, "all " + std::to_string(trials), kept == trials);
}

void bits(const Options& options) {
  const int trials = options.count ? options.count : 200;
  int synced = 0, wrong = 0, late = 0;
  long total = 0, errors = 0, index_errors = 0, dropped = 0;
  std::vector<double> sync_times;
  runs(options, trials, 2500 * kMs,
       [](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], 35.0);
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         const bool in_time = log.sync_sample >= 0 && ms_since(log.sync_sample, log.start_sample) <= 2000.0;
         const bool right = log.position == log.expected_position;
         if (in_time && right) ++synced;
         if (log.sync_sample >= 0 && !right) ++wrong;
         if (log.sync_sample < 0 || !in_time) ++late;
         sync_times.push_back(log.sync_sample < 0 ? 1e9 : ms_since(log.sync_sample, log.start_sample));
         total += log.bit_count;
         errors += log.bit_errors;
         index_errors += log.index_errors;
         dropped += log.dropped;
         if (options.verbose)
           std::printf("bits prn %d: sync %.0f ms position %d expected %d, %d bits %d errors\n", plan.satellite.prn,
                       log.sync_sample < 0 ? -1.0 : ms_since(log.sync_sample, log.start_sample), log.position,
                       log.expected_position, log.bit_count, log.bit_errors);
       });
  std::printf("bits: %d wrong millisecond, %d without sync within 2 s, %ld index gaps, %ld dropped entries\n", wrong, late,
              index_errors, dropped);
  std::sort(sync_times.begin(), sync_times.end());
  auto percentile = [&](double p) {
    return sync_times[std::min(sync_times.size() - 1, static_cast<size_t>(p * sync_times.size()))];
  };
  std::printf("bits: time from start to sync (ms): 10%% %.0f, 50%% %.0f, 90%% %.0f, 99%% %.0f, slowest %.0f\n", percentile(0.1),
              percentile(0.5), percentile(0.9), percentile(0.99), sync_times.back());
  report("bits: sync right within 2 s (%)", 100.0 * synced / trials, ">= 99", synced >= 0.99 * trials);
  report("bits: bit errors", errors, "0 in >= 1500", total >= 1500 && errors == 0 && index_errors == 0);
  report("bits: bits checked", total, ">= 1500", total >= 1500);
}

void cn0(const Options& options) {
  const int per_level = options.count ? options.count : 12;
  double worst = 0.0;
  int failures = 0, total = 0;
  std::vector<int> levels = options.levels;
  if (levels.empty())
    for (int level = 30; level <= 45; ++level) levels.push_back(level);
  for (const int level : levels) {
    Options level_options = options;
    level_options.seed = options.seed + 100 * (level - 30);
    double sum = 0.0, level_worst = 0.0;
    int tracking = 0;
    runs(level_options, per_level, 3000 * kMs,
         [&](Random& random, int index) {
           Plan plan;
           plan.satellite = satellite(random, kPrns[index], level);
           return plan;
         },
         [&](Bench& bench, int index, const Plan& plan) {
           const ChannelLog& log = bench.logs()[index];
           double estimates = 0.0;
           int ticks = 0;
           for (const auto& entry : log.cn0) {
             if (entry.first < log.start_sample + 2000 * kMs || entry.first >= log.start_sample + 3000 * kMs) continue;
             estimates += entry.second;
             ++ticks;
           }
           ++total;
           if (ticks < 9) {
             ++failures;
             return;
           }
           const double mean = estimates / ticks;
           if (options.verbose)
             std::printf("cn0 %d dB-Hz prn %d: lock %.0f ms, mean estimate %.2f dB-Hz\n", level, plan.satellite.prn,
                         log.lock_sample < 0 ? -1.0 : ms_since(log.lock_sample, log.start_sample), mean);
           ++tracking;
           sum += mean;
           level_worst = std::max(level_worst, std::fabs(mean - level));
           if (std::fabs(mean - level) > 1.0) ++failures;
         });
    worst = std::max(worst, level_worst);
    std::printf("cn0 %d dB-Hz: %d of %d channels tracking from 2 s to 3 s, mean estimate %.2f dB-Hz, worst %.2f dB off\n",
                level, tracking, per_level, tracking ? sum / tracking : 0.0, level_worst);
  }
  report("C/N0: channels outside 1 dB or not tracking", failures, "0 of " + std::to_string(total), failures == 0);
  report("C/N0: worst error of a tracking channel (dB)", worst, "<= 1", worst <= 1.0);
}

// a loss report is awaited for up to 3 s after each removal
bool removals_reported(const Bench& bench) {
  for (const ChannelLog& log : bench.logs())
    if (log.loss_sample < 0 && (log.off_sample == UINT64_MAX || bench.count() < log.off_sample + 3000 * kMs)) return false;
  return true;
}

// a removal as the channel saw it, from the sample at which it counts as in track
struct RemovalOutcome {
  bool reached;
  bool lost_early;
  bool synced;
  double delay;
};

RemovalOutcome removal_outcome(const ChannelLog& log, int64_t tracked) {
  RemovalOutcome outcome;
  outcome.reached = tracked >= 0 && log.off_sample != UINT64_MAX && static_cast<uint64_t>(tracked) < log.off_sample;
  outcome.lost_early = log.loss_sample >= 0 && static_cast<uint64_t>(log.loss_sample) < log.off_sample;
  outcome.synced = log.sync_sample >= 0 && static_cast<uint64_t>(log.sync_sample) <= log.off_sample;
  outcome.delay = log.loss_sample < 0 ? 1e9 : ms_since(log.loss_sample, log.off_sample);
  return outcome;
}

enum class Removal { kAfterSync, kBeforeSync, kNoBits };

// one kind of removal at one C/N0; a trial that never reads track, is lost before the removal or is
// removed in the wrong synchronization state fails
void loss_case(const Options& options, uint64_t seed, double level, Removal kind) {
  const int trials = options.count ? options.count : 24;
  const char* kind_name = kind == Removal::kAfterSync ? "after sync" : kind == Removal::kBeforeSync ? "before sync" : "no bits";
  const std::string name = "loss " + std::to_string(static_cast<int>(level)) + " dB-Hz " + kind_name + ": ";
  Options case_options = options;
  case_options.seed = seed;
  int in_time = 0, never = 0, early = 0, wrong_state = 0, removed = 0;
  double worst = 0.0;

  runs(case_options, trials, kind == Removal::kAfterSync ? 2000 * kMs : 6500 * kMs,
       [&](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], level);
         if (kind == Removal::kAfterSync) {
           plan.satellite.off_sample = kHitFirst + (1200 + 37 * index) * kMs;
         } else {
           plan.software = true;
           plan.no_bits = kind == Removal::kNoBits;
           plan.code_error_samples = -1.0 + 2.0 * random.uniform();
           plan.doppler_error = -125.0 + 250.0 * random.uniform();
           plan.removal_ms = 5.0 + 20.0 * random.uniform();
         }
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         const int64_t tracked = kind == Removal::kAfterSync ? log.lock_sample : log.phase_lock_sample;
         const auto [reached, lost_early, synced, delay] = removal_outcome(log, tracked);
         const bool state_right = kind == Removal::kAfterSync ? synced : !synced;
         if (!reached) {
           ++never;
         } else if (lost_early) {
           ++early;
         } else {
           ++removed;
           worst = std::max(worst, delay);
           if (!state_right) ++wrong_state;
           if (state_right && delay <= 200.0) ++in_time;
         }
         if (options.verbose)
           std::printf("%sprn %d: track %.0f ms, sync %.0f ms, removal %.0f ms, loss reported %.0f ms after the removal\n",
                       name.c_str(), plan.satellite.prn, tracked < 0 ? -1.0 : ms_since(tracked, log.start_sample),
                       log.sync_sample < 0 ? -1.0 : ms_since(log.sync_sample, log.start_sample),
                       log.off_sample == UINT64_MAX ? -1.0 : ms_since(static_cast<int64_t>(log.off_sample), log.start_sample),
                       delay);
       },
       removals_reported);
  std::printf("%s%d of %d never read track before the removal, %d lost before it, %d removed %s\n", name.c_str(), never,
              trials, early, wrong_state, kind == Removal::kAfterSync ? "before sync" : "after sync");
  report(name + "reported within 200 ms (trials)", in_time, "all " + std::to_string(trials), in_time == trials);
  report(name + "slowest report (ms)", removed ? worst : 1e9, "<= 200", removed > 0 && worst <= 200.0);
  report(name + "never reached track (trials)", never, "0", never == 0);
}

// channels started without data bits on a GPS signal: how many keep track for 10 s after reaching it
void hold_no_bits(const Options& options, uint64_t seed) {
  const int trials = options.count ? options.count : 24;
  Options case_options = options;
  case_options.seed = seed;
  int kept = 0, locked = 0;
  auto finished = [&](const Bench& bench) {
    for (const ChannelLog& log : bench.logs())
      if (log.loss_sample < 0 && (log.lock_sample < 0 || bench.count() < static_cast<uint64_t>(log.lock_sample) + 10000 * kMs))
        return false;
    return true;
  };
  runs(case_options, trials, 13100 * kMs,
       [](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], 35.0);
         plan.software = true;
         plan.no_bits = true;
         plan.code_error_samples = -1.0 + 2.0 * random.uniform();
         plan.doppler_error = -125.0 + 250.0 * random.uniform();
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         if (log.lock_sample >= 0) ++locked;
         if (kept_ten_seconds(bench, log)) ++kept;
         if (options.verbose)
           std::printf("no bits 35 dB-Hz prn %d: lock %.0f ms loss %.0f ms\n", plan.satellite.prn,
                       log.lock_sample < 0 ? -1.0 : ms_since(log.lock_sample, log.start_sample),
                       log.loss_sample < 0 ? -1.0 : ms_since(log.loss_sample, log.start_sample));
       },
       finished);
  std::printf("no bits 35 dB-Hz: %d of %d NO_BITS software starts reached track, %d of them kept it for 10 s (not a target)\n",
              locked, trials, kept);
}

// seeds 10 apart from the suite's own, clear of the C/N0 suite's, which are 100 apart
void loss(const Options& options) {
  const int trials = options.count ? options.count : 24;
  if ((trials + kChannels - 1) / kChannels > 10) {
    std::fprintf(stderr, "loss takes at most 120 trials a case, or its seeds would overlap\n");
    std::exit(2);
  }
  uint64_t seed = options.seed;
  for (const Removal kind : {Removal::kAfterSync, Removal::kBeforeSync, Removal::kNoBits})
    for (const double level : {35.0, 45.0}) loss_case(options, seed += 10, level, kind);
  hold_no_bits(options, seed += 10);
}

// channels started on a satellite that is never on: how many reach track within PULL_IN_TIME
void noise(const Options& options) {
  const int trials = options.count ? options.count : 48;
  int locked = 0;
  runs(options, trials, 3100 * kMs,
       [](Random& random, int index) {
         Plan plan;
         plan.satellite = satellite(random, kPrns[index], 35.0);
         plan.satellite.on_sample = UINT64_MAX;
         plan.software = true;
         return plan;
       },
       [&](Bench& bench, int index, const Plan& plan) {
         const ChannelLog& log = bench.logs()[index];
         if (log.lock_sample >= 0) ++locked;
         if (options.verbose)
           std::printf("noise prn %d: lock %.0f ms loss %.0f ms\n", plan.satellite.prn,
                       log.lock_sample < 0 ? -1.0 : ms_since(log.lock_sample, log.start_sample),
                       log.loss_sample < 0 ? -1.0 : ms_since(log.loss_sample, log.start_sample));
       });
  std::printf("noise: %d of %d channels without a signal reached track within PULL_IN_TIME (%.1f%%)\n", locked, trials,
              100.0 * locked / trials);
}

// GPS PRNs without repeats, drawn at random
std::vector<int> draw_prns(Random& random, int count) {
  std::vector<int> pool;
  for (int prn = 1; prn <= 32; ++prn) pool.push_back(prn);
  for (int index = 0; index < count; ++index) {
    const int left = static_cast<int>(pool.size()) - index;
    const int pick = index + std::min(left - 1, static_cast<int>(left * random.uniform()));
    std::swap(pool[index], pool[pick]);
  }
  pool.resize(count);
  return pool;
}

// a software start with errors of the acquisition engine's size, half a sample of code and 125 Hz
Plan hit_like(Random& random, int prn, double cn0, double rate, bool no_bits) {
  Plan plan;
  plan.satellite = satellite(random, prn, cn0, rate);
  plan.software = true;
  plan.no_bits = no_bits;
  plan.code_error_samples = -0.5 + random.uniform();
  plan.doppler_error = -125.0 + 250.0 * random.uniform();
  return plan;
}

std::string time_text(int64_t sample, uint64_t origin) {
  if (sample < 0) return "none";
  char text[32];
  std::snprintf(text, sizeof text, "%.1f ms", ms_since(sample, origin));
  return text;
}

std::string plan_text(int run, const Options& options, const Plan& plan) {
  char text[160];
  std::snprintf(text, sizeof text, "run %d seed %llu prn %d doppler %.0f Hz rate %+.0f Hz/s code error %+.3f samples doppler error %+.1f Hz",
                run, static_cast<unsigned long long>(options.seed + run), plan.satellite.prn, plan.satellite.doppler,
                plan.satellite.doppler_rate, plan.code_error_samples, plan.doppler_error);
  return text;
}

// six static signals on one front end, two with data bits and one started with NO_BITS at each of 35 and
// 45 dB-Hz, each removed 20 to 120 ms after its channel first reads track. A removal passes when its loss is
// reported within 200 ms, with or without bit sync by then. A trial that never reads track or is lost before
// the removal fails its class.
void loss_mix(const Options& options) {
  const int run_count = options.count ? options.count : 100;
  struct Class {
    std::string name;
    double level;
    bool no_bits;
    int trials = 0, removed = 0, in_time = 0, never = 0, early = 0, synced = 0;
    double worst = 0.0;
  };
  std::vector<Class> classes = {{"lossmix 35 dB-Hz bits: ", 35.0, false},
                                {"lossmix 45 dB-Hz bits: ", 45.0, false},
                                {"lossmix 35 dB-Hz no bits: ", 35.0, true},
                                {"lossmix 45 dB-Hz no bits: ", 45.0, true}};
  const std::vector<int> layout = {0, 0, 1, 1, 2, 3};

  for (int run = 0; run < run_count; ++run) {
    Random random = run_random(options, run);
    const std::vector<int> prns = draw_prns(random, static_cast<int>(layout.size()));
    std::vector<Plan> plans;
    for (size_t index = 0; index < layout.size(); ++index) {
      const Class& kind = classes[layout[index]];
      Plan plan = hit_like(random, prns[index], kind.level, 0.0, kind.no_bits);
      plan.removal_ms = 20.0 + 100.0 * random.uniform();
      plan.removal_on_track = true;
      plans.push_back(plan);
    }
    auto judge = [&](Bench& bench, int index, const Plan& plan) {
      Class& kind = classes[layout[index]];
      const ChannelLog& log = bench.logs()[index];
      const auto [reached, lost_early, synced, delay] = removal_outcome(log, log.lock_sample);
      bool pass = false;
      ++kind.trials;
      if (!reached) {
        ++kind.never;
      } else if (lost_early) {
        ++kind.early;
      } else {
        ++kind.removed;
        kind.worst = std::max(kind.worst, delay);
        if (synced) ++kind.synced;
        pass = delay <= 200.0;
        if (pass) ++kind.in_time;
      }
      if (!pass || options.verbose) {
        const int64_t removal = log.off_sample == UINT64_MAX ? -1 : static_cast<int64_t>(log.off_sample);
        std::printf("%s%s %s: track %s, sync %s, removal %s, loss %s", kind.name.c_str(), pass ? "trial" : "failure",
                    plan_text(run, options, plan).c_str(), time_text(log.lock_sample, log.start_sample).c_str(),
                    time_text(log.sync_sample, log.start_sample).c_str(), time_text(removal, log.start_sample).c_str(),
                    time_text(log.loss_sample, log.start_sample).c_str());
        if (reached && !lost_early && log.loss_sample >= 0) std::printf(" (%.1f ms after the removal)", delay);
        std::printf("\n");
      }
    };
    run_plans(options, run, plans, 6500 * kMs, judge, removals_reported);
  }

  for (const Class& kind : classes) {
    std::printf("%s%d removals in %d trials, %d never read track before the removal, %d lost before it, %d synchronized "
                "before it\n",
                kind.name.c_str(), kind.removed, kind.trials, kind.never, kind.early, kind.synced);
    report(kind.name + "reported within 200 ms (trials)", kind.in_time, "all " + std::to_string(kind.trials),
           kind.in_time == kind.trials);
    report(kind.name + "slowest report (ms)", kind.removed ? kind.worst : 1e9, "<= 200",
           kind.removed > 0 && kind.worst <= 200.0);
  }
}

// three signals with data bits on one front end, 30 and 35 dB-Hz static and 40 dB-Hz on a Doppler ramp of
// 50 Hz/s of either sign; a channel passes when it reads track and is not lost in the 10 s that follow
void hold_mix(const Options& options) {
  const int run_count = options.count ? options.count : 48;
  struct Class {
    std::string name;
    double level;
    double rate;
    std::string figure;
    int trials = 0, locked = 0, kept = 0;
  };
  std::vector<Class> classes = {{"holdmix 30 dB-Hz", 30.0, 0.0, "lock kept 10 s"},
                                {"holdmix 35 dB-Hz", 35.0, 0.0, "no loss in 10 s"},
                                {"holdmix 40 dB-Hz 50 Hz/s", 40.0, 50.0, "lock kept 10 s"}};
  const uint64_t hold = 10000 * kMs;
  auto finished = [&](const Bench& bench) {
    for (const ChannelLog& log : bench.logs())
      if (log.loss_sample < 0 && (log.lock_sample < 0 || bench.count() < static_cast<uint64_t>(log.lock_sample) + hold))
        return false;
    return true;
  };

  for (int run = 0; run < run_count; ++run) {
    Random random = run_random(options, run);
    const std::vector<int> prns = draw_prns(random, static_cast<int>(classes.size()));
    std::vector<Plan> plans;
    for (size_t index = 0; index < classes.size(); ++index) {
      const bool falling = random.uniform() < 0.5;
      const double rate = falling && classes[index].rate > 0.0 ? -classes[index].rate : classes[index].rate;
      plans.push_back(hit_like(random, prns[index], classes[index].level, rate, false));
    }
    auto judge = [&](Bench& bench, int index, const Plan& plan) {
      Class& kind = classes[index];
      const ChannelLog& log = bench.logs()[index];
      const bool pass = kept_ten_seconds(bench, log);
      ++kind.trials;
      if (log.lock_sample >= 0) ++kind.locked;
      if (pass) ++kind.kept;
      if (!pass || options.verbose)
        std::printf("%s %s %s: track %s, loss %s\n", kind.name.c_str(), pass ? "trial" : "failure",
                    plan_text(run, options, plan).c_str(), time_text(log.lock_sample, log.start_sample).c_str(),
                    time_text(log.loss_sample, log.start_sample).c_str());
    };
    // a track as late as PULL_IN_TIME after the start still has its 10 s
    run_plans(options, run, plans, 13100 * kMs, judge, finished);
  }

  for (const Class& kind : classes) {
    std::printf("%s: %d of %d reached track, %d of them kept it 10 s\n", kind.name.c_str(), kind.locked, kind.trials,
                kind.kept);
    report(kind.name + ": " + kind.figure + " (trials)", kind.kept, "all " + std::to_string(kind.trials),
           kind.kept == kind.trials);
  }
}

uint32_t parse_number(const char* text) { return static_cast<uint32_t>(std::strtoul(text, nullptr, 0)); }

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--count" && i + 1 < argc) {
      options.count = std::atoi(argv[++i]);
    } else if (arg == "--reg" && i + 1 < argc) {
      const char* text = argv[++i];
      const char* equals = std::strchr(text, '=');
      if (!equals) {
        std::fprintf(stderr, "--reg wants ADDRESS=VALUE\n");
        return 2;
      }
      options.registers.push_back({parse_number(text), parse_number(equals + 1)});
    } else if (arg == "--levels" && i + 1 < argc) {
      for (char* text = argv[++i]; *text;) {
        options.levels.push_back(static_cast<int>(std::strtol(text, &text, 10)));
        if (*text == ',') ++text;
        else if (*text) {
          std::fprintf(stderr, "--levels wants a list such as 30,45\n");
          return 2;
        }
      }
    } else if (arg == "--length-ms" && i + 1 < argc) {
      options.length_ms = std::atoi(argv[++i]);
    } else if (arg == "--check") {
      options.check = true;
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (options.suite.empty() && arg[0] != '-') {
      options.suite = arg;
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }

  std::printf("suite %s seed %llu\n", options.suite.c_str(), static_cast<unsigned long long>(options.seed));
  if (options.suite == "pullin")
    pull_in(options);
  else if (options.suite == "track30")
    hold(options, 30.0, 0.0, "30 dB-Hz", 24);
  else if (options.suite == "track40")
    hold(options, 40.0, 50.0, "40 dB-Hz 50 Hz/s", 144);
  else if (options.suite == "code35")
    code_error(options);
  else if (options.suite == "bits")
    bits(options);
  else if (options.suite == "cn0")
    cn0(options);
  else if (options.suite == "loss")
    loss(options);
  else if (options.suite == "noise")
    noise(options);
  else if (options.suite == "lossmix")
    loss_mix(options);
  else if (options.suite == "holdmix")
    hold_mix(options);
  else {
    std::fprintf(stderr, "usage: trk_trials {pullin,track30,track40,code35,bits,cn0,loss,noise,lossmix,holdmix} [--seed N] [--count N] "
                         "[--reg ADDRESS=VALUE] [--levels 30,45] [--check] [--verbose]\n");
    return 2;
  }

  bool pass = true;
  for (const Figure& figure : figures) pass = pass && figure.pass;
  std::printf("%s: %s\n", options.suite.c_str(), pass ? "all targets met" : "targets missed");
  return options.check && !pass ? 1 : 0;
}
