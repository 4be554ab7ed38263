#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <exception>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "sacq_track_signal.h"
#include "sacq_trk_model.h"

#ifdef VERILATOR
#include "verilated.h"
#endif

namespace {

using sacq::trk::CommitEvent;
using sacq::trk::DumpEvent;
using sacq::trk::Model;
using sacq::trk::Result;
using sacq::trk::StartEvent;

constexpr int kChannels = 12;
constexpr uint64_t kUpdateLag = 4096;
constexpr int kBlock = 4096;
constexpr size_t kCachedBlocks = 16;
constexpr int kPrinted = 40;

// a dump from the epoch to its result
struct Dump {
  DumpEvent event;
  Result result;
  bool requested = false;
  bool taken = false;
  bool answered = false;
  bool stopped = false;
};

struct ChannelState {
  std::deque<Dump> dumps;
  Result last{};
  bool has_last = false;
};

// the committed outcome that a channel must show in one cycle
struct Expected {
  bool lock = false, sync = false, loss = false, bit_valid = false, bit = false;
  uint16_t index = 0;
  int generation = 0;
};

struct Bench {
  std::unique_ptr<Model> model;
  std::unique_ptr<sacq::TrackSignal> signal;
  sacq::TrackConfig config;
  std::vector<sacq::TrackSatellite> satellites;
  uint64_t seed = 1;
  std::map<uint64_t, std::vector<uint8_t>> blocks;
  uint64_t generated_end = 0;
  int64_t base = -1;

  ChannelState channels[kChannels];
  std::map<uint64_t, std::vector<std::pair<int, Expected>>> commits;
  std::deque<StartEvent> starts;
  std::deque<StartEvent> design_starts;
  std::deque<DumpEvent> unpaired_dumps;

  // the model's last dump of each channel and its result
  bool has_dump[kChannels];
  DumpEvent last_dump[kChannels];
  Result last_result[kChannels];

  // the model's busy channels before the sample of each recent count
  std::map<uint64_t, uint32_t> busy_before;

  // satellite of each channel for the bit truth, and the polarity found at its first bit
  int satellite_of[kChannels];
  int polarity[kChannels];
  long truth_bits[kChannels];

  uint64_t checks = 0;
  uint64_t errors = 0;
  uint64_t dumps_checked = 0, results_checked = 0, commits_checked = 0, starts_checked = 0;
  uint64_t bits_pushed = 0, bits_dropped = 0, ticks = 0, stopped_results_missing = 0;
  uint64_t irq_high_cycles = 0;
  uint64_t start_count_notes = 0;
  uint64_t wrong_dumps = 0, wrong_results = 0, wrong_commits = 0, wrong_starts = 0, wrong_irq = 0, wrong_bits = 0;
  Bench() {
    for (int c = 0; c < kChannels; ++c) {
      satellite_of[c] = -1;
      polarity[c] = 0;
      truth_bits[c] = 0;
      has_dump[c] = false;
    }
  }
};

Bench bench;

void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));

void fail(const char* format, ...) {
  ++bench.errors;
  if (bench.errors > static_cast<uint64_t>(kPrinted)) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("tb_trk: error: %s\n", text);
  std::fflush(stdout);
}

// bit errors against the signal are printed whatever the count of other errors
void fail_always(const char* format, ...) __attribute__((format(printf, 1, 2)));

void fail_always(const char* format, ...) {
  ++bench.errors;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("tb_trk: error: %s\n", text);
  std::fflush(stdout);
}

bool check(bool ok) {
  ++bench.checks;
  return ok;
}

void ensure_signal() {
  if (!bench.signal)
    bench.signal = std::make_unique<sacq::TrackSignal>(bench.config, bench.satellites, bench.seed);
}

const std::vector<uint8_t>& block(uint64_t index) {
  auto it = bench.blocks.find(index);
  if (it != bench.blocks.end()) return it->second;
  ensure_signal();
  std::vector<uint8_t> codes(kBlock);
  bench.signal->generate(index * kBlock, kBlock, codes.data());
  bench.generated_end = std::max(bench.generated_end, (index + 1) * kBlock);
  while (bench.blocks.size() >= kCachedBlocks) bench.blocks.erase(bench.blocks.begin());
  return bench.blocks.emplace(index, std::move(codes)).first->second;
}

uint8_t stream_sample(uint64_t index) { return block(index / kBlock)[index % kBlock]; }

Expected expected_from(int channel, const Result& result) {
  ChannelState& state = bench.channels[channel];
  Expected e;
  const bool fresh = !state.has_last || state.last.generation != result.generation;
  const bool was_track = fresh ? false : state.last.track;
  const bool was_sync = fresh ? false : state.last.bit_sync;
  e.lock = result.track && !was_track;
  e.sync = result.bit_sync && !was_sync;
  e.loss = result.loss;
  e.bit_valid = result.bit_valid;
  e.bit = result.bit;
  e.index = result.bit_index;
  e.generation = result.generation;
  state.last = result;
  state.has_last = true;
  return e;
}

// model queues into per-channel state, after each sample
void drain() {
  Model& model = *bench.model;
  while (!model.dumps.empty()) {
    bench.unpaired_dumps.push_back(model.dumps.front());
    model.dumps.pop_front();
  }
  while (!bench.unpaired_dumps.empty() && !model.results.empty()) {
    Dump dump;
    dump.event = bench.unpaired_dumps.front();
    dump.result = model.results.front();
    bench.unpaired_dumps.pop_front();
    model.results.pop_front();
    if (dump.event.channel < 0 || dump.event.channel >= kChannels) {
      fail("model dump of channel %d", dump.event.channel);
      continue;
    }
    bench.channels[dump.event.channel].dumps.push_back(dump);
    bench.has_dump[dump.event.channel] = true;
    bench.last_dump[dump.event.channel] = dump.event;
    bench.last_result[dump.event.channel] = dump.result;
  }
  while (!model.commits.empty()) {
    const CommitEvent& commit = model.commits.front();
    if (commit.channel >= 0 && commit.channel < kChannels)
      bench.commits[commit.sample].push_back({commit.channel, expected_from(commit.channel, commit.result)});
    model.commits.pop_front();
  }
  while (!model.bits.empty()) {
    if (model.bits.front().dropped) ++bench.bits_dropped;
    else ++bench.bits_pushed;
    model.bits.pop_front();
  }
  bench.ticks += model.ticks.size();
  model.ticks.clear();
  while (!model.starts.empty()) {
    bench.starts.push_back(model.starts.front());
    model.starts.pop_front();
  }
}

// starts of the design and of the model in order; the design may issue a hit's start before
// the model has made it, so either side waits up to the stepping limit
constexpr uint64_t kStartWait = 1200;

void match_starts(uint64_t n) {
  while (!bench.starts.empty() && !bench.design_starts.empty()) {
    const StartEvent e = bench.starts.front();
    const StartEvent d = bench.design_starts.front();
    bench.starts.pop_front();
    bench.design_starts.pop_front();
    ++bench.starts_checked;
    if (!check(e.channel == d.channel && e.start_sample == d.start_sample && e.code_frac == d.code_frac &&
               e.carrier == d.carrier && e.code_step == d.code_step && e.doppler_step == d.doppler_step &&
               e.g2 == d.g2 && e.software == d.software && (e.count == d.count || !e.software)) &&
        ++bench.wrong_starts)
      fail("start at count %llu: channel %d T %llu F0 %08x C0 %08x R0 %08x doppler %08x g2 %03x software %d; model "
           "count %llu channel %d T %llu F0 %08x C0 %08x R0 %08x doppler %08x g2 %03x software %d",
           static_cast<unsigned long long>(d.count), d.channel, static_cast<unsigned long long>(d.start_sample),
           d.code_frac, d.carrier, d.code_step, d.doppler_step, d.g2, d.software,
           static_cast<unsigned long long>(e.count), e.channel, static_cast<unsigned long long>(e.start_sample),
           e.code_frac, e.carrier, e.code_step, e.doppler_step, e.g2, e.software);
    else if (e.count != d.count) {
      ++bench.start_count_notes;
      std::printf("tb_trk: note: hit start of channel %d issued at count %llu, the model issues it at %llu\n",
                  d.channel, static_cast<unsigned long long>(d.count), static_cast<unsigned long long>(e.count));
    }
  }
  if (!bench.design_starts.empty() && bench.design_starts.front().count + kStartWait < n) {
    fail("channel %d started at count %llu, the model has no start", bench.design_starts.front().channel,
         static_cast<unsigned long long>(bench.design_starts.front().count));
    bench.design_starts.pop_front();
  }
  if (!bench.starts.empty() && bench.starts.front().count + kStartWait < n) {
    fail("model start of channel %d at count %llu never seen", bench.starts.front().channel,
         static_cast<unsigned long long>(bench.starts.front().count));
    bench.starts.pop_front();
  }
}

bool need_model(const char* what) {
  if (bench.model) return true;
  fail("%s before tb_trk_open", what);
  return false;
}

}  // namespace

extern "C" {

int tb_trk_simulator_errors(int limit) {
#ifdef VERILATOR
  VerilatedContext* context = Verilated::threadContextp();
  if (limit > 0) context->errorLimit(limit);
  return context->errorCount();
#else
  (void)limit;
  return -1;
#endif
}

// signal set-up, before the first block is fetched
void tb_trk_signal_config(double sigma, double threshold, int noise, long long seed) {
  bench.config.sigma = sigma;
  bench.config.threshold = threshold;
  bench.config.noise = noise != 0;
  bench.seed = static_cast<uint64_t>(seed);
  bench.satellites.clear();
  bench.signal.reset();
  bench.blocks.clear();
  bench.generated_end = 0;
}

int tb_trk_satellite(int prn, double cn0, double doppler, double doppler_rate, double code_phase,
                     double carrier_phase, int bit_offset, long long on_sample) {
  if (bench.signal) {
    fail("satellite added after the stream started");
    return -1;
  }
  sacq::TrackSatellite satellite;
  satellite.prn = prn;
  satellite.cn0 = cn0;
  satellite.doppler = doppler;
  satellite.doppler_rate = doppler_rate;
  satellite.code_phase = code_phase;
  satellite.carrier_phase = carrier_phase;
  satellite.bit_epoch_offset = bit_offset;
  satellite.on_sample = static_cast<uint64_t>(on_sample);
  bench.satellites.push_back(satellite);
  return static_cast<int>(bench.satellites.size()) - 1;
}

// switches a satellite off from a stream sample that no block fetched so far holds; returns that sample
long long tb_trk_satellite_off(int satellite, long long from) {
  if (satellite < 0 || satellite >= static_cast<int>(bench.satellites.size())) {
    fail("no satellite %d to switch off", satellite);
    return -1;
  }
  uint64_t off = std::max<uint64_t>(static_cast<uint64_t>(from), bench.generated_end);
  bench.satellites[satellite].off_sample = off;
  bench.signal = std::make_unique<sacq::TrackSignal>(bench.config, bench.satellites, bench.seed);
  for (auto it = bench.blocks.begin(); it != bench.blocks.end();)
    it = (it->first + 1) * kBlock > off ? bench.blocks.erase(it) : std::next(it);
  return static_cast<long long>(off);
}

void tb_trk_open() {
  bench.model = std::make_unique<Model>();
  bench.base = -1;
}

// 2-bit codes of stream samples kBlock * index and on, sample i in bits 2i + 1 and 2i
void tb_trk_block(long long index, uint32_t* codes) {
  const std::vector<uint8_t>& samples = block(static_cast<uint64_t>(index));
  std::memset(codes, 0, kBlock * 2 / 8);
  for (int i = 0; i < kBlock; ++i) codes[i / 16] |= static_cast<uint32_t>(samples[i] & 3) << (2 * (i % 16));
}

int tb_trk_stream_sample(long long index) { return stream_sample(static_cast<uint64_t>(index)); }

// front-end reset: the model restarts, and the stream sample of count 0 is given once known
void tb_trk_fe_reset() {
  if (!need_model("front-end reset")) return;
  bench.model->fe_reset();
  bench.base = -1;
  drain();
  bench.unpaired_dumps.clear();
  bench.design_starts.clear();
  for (ChannelState& state : bench.channels) state = ChannelState{};
  for (bool& seen : bench.has_dump) seen = false;
  bench.busy_before.clear();
  bench.commits.clear();
  bench.starts.clear();
}

void tb_trk_fe_base(long long stream_index) { bench.base = stream_index; }

// epoch of the model's last dump of a channel, -1 without one, and the steps and loss of its result
long long tb_trk_last_dump(int channel, int* carrier, int* code, int* loss) {
  *carrier = 0;
  *code = 0;
  *loss = 0;
  if (channel < 0 || channel >= kChannels || !bench.has_dump[channel]) return -1;
  *carrier = static_cast<int>(bench.last_result[channel].carrier);
  *code = static_cast<int>(bench.last_result[channel].code);
  *loss = bench.last_result[channel].loss;
  return static_cast<long long>(bench.last_dump[channel].epoch);
}

// the model's busy channels before the sample of count n, -1 when not known
int tb_trk_model_busy(long long n) {
  const auto it = bench.busy_before.find(static_cast<uint64_t>(n));
  return it == bench.busy_before.end() ? -1 : static_cast<int>(it->second);
}

long long tb_trk_model_count() { return bench.model ? static_cast<long long>(bench.model->count()) : -1; }

void tb_trk_write(long long n, int address, int data, int strobe_ok, int* slverr) {
  *slverr = 0;
  if (!need_model("write")) return;
  bool error = false;
  try {
    bench.model->write(static_cast<uint64_t>(n), static_cast<uint32_t>(address), static_cast<uint32_t>(data),
                       strobe_ok != 0, &error);
  } catch (const std::exception& what) {
    fail("model refused the write of %08x to %03x at count %lld: %s", data, address, n, what.what());
  }
  *slverr = error;
  const uint32_t word = static_cast<uint32_t>(data);
  if (static_cast<uint32_t>(address) == 0x064 && strobe_ok && (word >> 9 & 1) && (word & 0xf) < kChannels) {
    for (Dump& dump : bench.channels[word & 0xf].dumps) dump.stopped = true;
  }
  drain();
}

int tb_trk_read(long long n, int address, int* slverr) {
  *slverr = 0;
  if (!need_model("read")) return 0;
  bool error = false;
  uint32_t value = 0;
  try {
    value = bench.model->read(static_cast<uint64_t>(n), static_cast<uint32_t>(address), &error);
  } catch (const std::exception& what) {
    fail("model refused the read of %03x at count %lld: %s", address, n, what.what());
  }
  *slverr = error;
  drain();
  return static_cast<int>(value);
}

void tb_trk_hit(long long n, int prn, int seq, int code_phase, int doppler, long long start_count) {
  if (!need_model("hit")) return;
  sacq::trk::Hit hit;
  hit.prn = static_cast<uint8_t>(prn);
  hit.seq = static_cast<uint8_t>(seq);
  hit.code_phase = static_cast<uint16_t>(code_phase);
  hit.doppler = static_cast<int16_t>(doppler);
  hit.start_count = static_cast<uint64_t>(start_count);
  try {
    bench.model->hit(static_cast<uint64_t>(n), hit);
  } catch (const std::exception& what) {
    fail("model refused the hit at count %lld: %s", n, what.what());
  }
  drain();
}

// the sample of count n, then the irq of the next cycle; returns the channels that commit at n
int tb_trk_cycle(long long n, int irq) {
  if (!need_model("sample")) return 0;
  Model& model = *bench.model;
  if (bench.base < 0) {
    fail("sample of count %lld before the stream position of count 0 is known", n);
    return 0;
  }
  if (!check(model.count() == static_cast<uint64_t>(n)))
    fail("model at count %llu, the design at %lld", static_cast<unsigned long long>(model.count()), n);
  bench.busy_before[model.count()] = model.read(model.count(), sacq::trk::kStatus) & 0xfffu;
  while (bench.busy_before.size() > 16) bench.busy_before.erase(bench.busy_before.begin());
  while (model.count() <= static_cast<uint64_t>(n))
    model.sample(stream_sample(static_cast<uint64_t>(bench.base) + model.count()));
  drain();
  match_starts(static_cast<uint64_t>(n));
  const bool expected = model.irq();
  if (!check(expected == (irq != 0)) && ++bench.wrong_irq)
    fail("irq %d in the cycle of count %lld, model %d", irq, n + 1, expected);
  if (irq) ++bench.irq_high_cycles;

  int mask = 0;
  auto it = bench.commits.find(static_cast<uint64_t>(n));
  if (it != bench.commits.end())
    for (const auto& entry : it->second) mask |= 1 << entry.first;

  // outcomes that are due and were never claimed
  while (!bench.commits.empty() && bench.commits.begin()->first < static_cast<uint64_t>(n)) {
    for (const auto& entry : bench.commits.begin()->second)
      fail("channel %d: commit at count %llu never checked", entry.first,
           static_cast<unsigned long long>(bench.commits.begin()->first));
    bench.commits.erase(bench.commits.begin());
  }
  for (int c = 0; c < kChannels; ++c) {
    for (Dump& dump : bench.channels[c].dumps) {
      if (dump.requested || dump.stopped) continue;
      if (dump.event.epoch + 8 < static_cast<uint64_t>(n)) {
        fail("channel %d: dump of epoch %llu not requested by count %lld", c,
             static_cast<unsigned long long>(dump.event.epoch), n);
        dump.requested = dump.taken = dump.answered = true;
      }
    }
    while (!bench.channels[c].dumps.empty()) {
      Dump& head = bench.channels[c].dumps.front();
      const bool late = head.event.epoch + kUpdateLag <= static_cast<uint64_t>(n);
      if (head.answered) {
        bench.channels[c].dumps.pop_front();
      } else if (late && head.stopped) {
        ++bench.stopped_results_missing;
        bench.channels[c].dumps.pop_front();
      } else if (late) {
        fail("channel %d: no result for the dump of epoch %llu by its commit sample", c,
             static_cast<unsigned long long>(head.event.epoch));
        bench.channels[c].dumps.pop_front();
      } else {
        break;
      }
    }
  }
  return mask;
}

// lock, sync, loss, bit_valid, bit in bits 0 to 4
void tb_trk_channel_events(int channel, long long n, int events, int bit_index) {
  if (channel < 0 || channel >= kChannels) return;
  Expected e;
  bool found = false;
  auto it = bench.commits.find(static_cast<uint64_t>(n));
  if (it != bench.commits.end()) {
    auto& list = it->second;
    for (auto entry = list.begin(); entry != list.end(); ++entry) {
      if (entry->first != channel) continue;
      e = entry->second;
      found = true;
      list.erase(entry);
      break;
    }
    if (list.empty()) bench.commits.erase(it);
  }
  const int seen_bit = events >> 4 & 1;
  const int expected_events = e.lock | e.sync << 1 | e.loss << 2 | e.bit_valid << 3 | (e.bit_valid && e.bit) << 4;
  const int seen = events & (events >> 3 & 1 ? 0x1f : 0x0f);
  ++bench.commits_checked;
  if (!check(seen == expected_events && (!e.bit_valid || bit_index == e.index)) && ++bench.wrong_commits)
    fail("channel %d at count %lld: lock %d sync %d loss %d bit_valid %d bit %d index %d; model %s lock %d sync %d "
         "loss %d bit_valid %d bit %d index %d",
         channel, n, events & 1, events >> 1 & 1, events >> 2 & 1, events >> 3 & 1, seen_bit, bit_index,
         found ? "commit" : "no commit", e.lock, e.sync, e.loss, e.bit_valid, e.bit, e.index);
}

void tb_trk_dump(int channel, long long n, int ie, int qe, int ip, int qp, int il, int ql, int generation, int ms) {
  if (channel < 0 || channel >= kChannels) return;
  for (Dump& dump : bench.channels[channel].dumps) {
    if (dump.requested) continue;
    if (dump.stopped && dump.event.generation != generation) {
      dump.requested = dump.taken = dump.answered = true;
      continue;
    }
    dump.requested = true;
    const DumpEvent& e = dump.event;
    ++bench.dumps_checked;
    const long long lag = n - static_cast<long long>(e.epoch);
    if (!check(e.ie == ie && e.qe == qe && e.ip == ip && e.qp == qp && e.il == il && e.ql == ql &&
               e.generation == generation && e.ms == ms && lag >= 1 && lag <= 8) && ++bench.wrong_dumps)
      fail("channel %d dump at count %lld: sums %d %d %d %d %d %d gen %d m %d; model epoch %llu sums %d %d %d %d %d %d "
           "gen %d m %d",
           channel, n, ie, qe, ip, qp, il, ql, generation, ms, static_cast<unsigned long long>(e.epoch), e.ie, e.qe,
           e.ip, e.qp, e.il, e.ql, e.generation, e.ms);
    return;
  }
  fail("channel %d: dump requested at count %lld, the model has none (sums %d %d %d %d %d %d gen %d m %d)", channel, n,
       ie, qe, ip, qp, il, ql, generation, ms);
}

void tb_trk_take(int channel, long long n, int generation, int ms) {
  if (channel < 0 || channel >= kChannels) return;
  for (Dump& dump : bench.channels[channel].dumps) {
    if (!dump.requested || dump.taken) continue;
    if (dump.stopped && (dump.event.generation != generation || dump.event.ms != ms)) {
      dump.taken = dump.answered = true;
      continue;
    }
    dump.taken = true;
    check(true);
    return;
  }
  fail("channel %d: engine took a dump at count %lld that was never requested", channel, n);
}

// result word fields: carrier, code, generation, flags (track, lock, sync, loss, bit_valid, bit in bits 0 to 5),
// position, cn0, index
void tb_trk_result(int channel, long long n, int carrier, int code, int generation, int flags, int position, int cn0,
                   int index) {
  if (channel < 0 || channel >= kChannels) return;
  for (Dump& dump : bench.channels[channel].dumps) {
    if (!dump.taken || dump.answered) continue;
    dump.answered = true;
    const Result& r = dump.result;
    const int expected_flags =
        r.track | r.phase_lock << 1 | r.bit_sync << 2 | r.loss << 3 | r.bit_valid << 4 | (r.bit_valid && r.bit) << 5;
    const int seen_flags = flags & (r.bit_valid ? 0x3f : 0x1f);
    const bool index_matters = r.bit_valid;
    ++bench.results_checked;
    const long long delay = n - static_cast<long long>(dump.event.epoch);
    if (!check(static_cast<uint32_t>(carrier) == r.carrier && static_cast<uint32_t>(code) == r.code &&
               generation == r.generation && seen_flags == expected_flags &&
               (!r.bit_sync || position == r.bit_position) && cn0 == r.cn0 &&
               (!index_matters || static_cast<uint16_t>(index) == r.bit_index)) && ++bench.wrong_results)
      fail("channel %d result at count %lld (epoch %llu): carrier %08x code %08x gen %d flags %02x position %d cn0 %d "
           "index %d; model carrier %08x code %08x gen %d flags %02x position %d cn0 %d index %d",
           channel, n, static_cast<unsigned long long>(dump.event.epoch), static_cast<uint32_t>(carrier),
           static_cast<uint32_t>(code), generation, flags, position, cn0, index, r.carrier, r.code, r.generation,
           expected_flags, r.bit_position, r.cn0, r.bit_index);
    if (!check(delay <= 3072 + 8))
      fail("channel %d: result %lld samples after its epoch, above three quarters of UPDATE_LAG", channel, delay);
    return;
  }
  fail("channel %d: result at count %lld without a dump taken", channel, n);
}

void tb_trk_start(int channel, long long n, int g2, long long start_sample, int code_frac, int carrier, int code_step,
                  int doppler_step, int prn, int seq, int software) {
  (void)prn;
  (void)seq;
  StartEvent e{};
  e.channel = channel;
  e.count = static_cast<uint64_t>(n);
  e.start_sample = static_cast<uint64_t>(start_sample);
  e.code_frac = static_cast<uint32_t>(code_frac);
  e.carrier = static_cast<uint32_t>(carrier);
  e.code_step = static_cast<uint32_t>(code_step);
  e.doppler_step = static_cast<uint32_t>(doppler_step);
  e.g2 = static_cast<uint16_t>(g2);
  e.software = software != 0;
  bench.design_starts.push_back(e);
  match_starts(static_cast<uint64_t>(n));
}

// harness truth: a hit for the satellite seen at count start_count, and its G2 state
void tb_trk_hit_truth(int satellite, long long start_count, int* code_phase, int* doppler) {
  *code_phase = 0;
  *doppler = 0;
  if (bench.base < 0) {
    fail("hit truth asked for while the front end is in reset");
    return;
  }
  ensure_signal();
  const uint64_t first = static_cast<uint64_t>(bench.base + start_count);
  const long epoch = bench.signal->epoch(satellite, first) + 1;
  const uint64_t at = bench.signal->epoch_sample(satellite, std::max(0L, epoch));
  *code_phase = static_cast<int>((at - first) % 16368);
  *doppler = static_cast<int>(std::lround(bench.signal->doppler(satellite, first) / 250.0));
}

int tb_trk_g2(int prn) { return sacq::g2_initial_state(prn); }

// software start values that put the code epoch of the satellite at a sample T at or after count
// from: returns T, with the code fraction at T and the carrier step
long long tb_trk_start_truth(int satellite, long long from, int* code_frac, int* carrier, unsigned if_step) {
  *code_frac = 0;
  *carrier = static_cast<int>(if_step);
  if (bench.base < 0) {
    fail("start truth asked for while the front end is in reset");
    return 0;
  }
  ensure_signal();
  const uint64_t first = static_cast<uint64_t>(bench.base + from);
  const long epoch = std::max(0L, bench.signal->epoch(satellite, first) + 1);
  const uint64_t at = bench.signal->epoch_sample(satellite, epoch);
  const double whole = bench.signal->code_phase(satellite, at);
  const double fraction = whole - 1023.0 * std::floor(whole / 1023.0);
  *code_frac = static_cast<int>(static_cast<uint32_t>(std::fmin(fraction, 0.999999) * 4294967296.0));
  const double step = bench.signal->doppler(satellite, at) / 16.368e6 * 4294967296.0;
  *carrier = static_cast<int>(if_step + static_cast<uint32_t>(static_cast<int64_t>(std::llround(step))));
  return static_cast<long long>(at) - bench.base;
}

// a channel's bit entry against the data bit of its satellite: the bit ended with the epoch
// UPDATE_LAG before its commit, and the 180-degree ambiguity is fixed by the first bit
void tb_trk_bind_satellite(int channel, int satellite) {
  if (channel < 0 || channel >= kChannels) return;
  bench.satellite_of[channel] = satellite;
  bench.polarity[channel] = 0;
  bench.truth_bits[channel] = 0;
}

void tb_trk_bit_truth(int channel, long long commit, int value) {
  if (channel < 0 || channel >= kChannels || bench.satellite_of[channel] < 0) return;
  ensure_signal();
  const int satellite = bench.satellite_of[channel];
  const uint64_t last = static_cast<uint64_t>(bench.base + commit) - kUpdateLag;
  const uint64_t first = last - 20 * 16368 + 1;
  const long index_first = bench.signal->bit_index(satellite, first + 8);
  const long index_last = bench.signal->bit_index(satellite, last - 8);
  if (!check(index_first == index_last) && ++bench.wrong_bits)
    fail_always("channel %d: bit committed at count %lld spans data bits %ld and %ld of the signal", channel, commit,
                index_first, index_last);
  const int truth = bench.signal->bit_value(satellite, index_last) < 0 ? 1 : 0;
  if (bench.polarity[channel] == 0) bench.polarity[channel] = truth == value ? 1 : -1;
  const int expected = bench.polarity[channel] > 0 ? truth : 1 - truth;
  ++bench.truth_bits[channel];
  if (!check(expected == value) && ++bench.wrong_bits)
    fail_always("channel %d: bit %d committed at count %lld, the signal's bit %ld gives %d", channel, value, commit,
                index_last, expected);
}

long long tb_trk_truth_bits(int channel) {
  return channel >= 0 && channel < kChannels ? bench.truth_bits[channel] : 0;
}

long long tb_trk_stat(int which) {
  switch (which) {
    case 0: return static_cast<long long>(bench.checks);
    case 1: return static_cast<long long>(bench.errors);
    case 2: return static_cast<long long>(bench.dumps_checked);
    case 3: return static_cast<long long>(bench.results_checked);
    case 4: return static_cast<long long>(bench.commits_checked);
    case 5: return static_cast<long long>(bench.starts_checked);
    case 6: return static_cast<long long>(bench.bits_pushed);
    case 7: return static_cast<long long>(bench.bits_dropped);
    case 8: return static_cast<long long>(bench.ticks);
    case 9: return static_cast<long long>(bench.stopped_results_missing);
    case 10: return static_cast<long long>(bench.irq_high_cycles);
    case 11: return static_cast<long long>(bench.start_count_notes);
    case 12: return static_cast<long long>(bench.wrong_dumps);
    case 13: return static_cast<long long>(bench.wrong_results);
    case 14: return static_cast<long long>(bench.wrong_commits);
    case 15: return static_cast<long long>(bench.wrong_starts);
    case 16: return static_cast<long long>(bench.wrong_irq);
    case 17: return static_cast<long long>(bench.wrong_bits);
    default: return 0;
  }
}

// outstanding expectations at the end of a run
void tb_trk_final(long long n) {
  for (int c = 0; c < kChannels; ++c)
    for (const Dump& dump : bench.channels[c].dumps)
      if (!dump.stopped && dump.event.epoch + kUpdateLag < static_cast<uint64_t>(n) && !dump.answered)
        fail("channel %d: dump of epoch %llu never answered", c, static_cast<unsigned long long>(dump.event.epoch));
  match_starts(static_cast<uint64_t>(n) + kStartWait + 1);
}

}  // extern "C"
