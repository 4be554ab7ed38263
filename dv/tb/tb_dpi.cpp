#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "sacq_model.h"
#include "sacq_signal.h"

#ifdef VERILATOR
#include "verilated.h"
#endif

namespace {

using sacq_model::CodeRam;
using sacq_model::Config;
using sacq_model::FrameOutput;
using sacq_model::Job;
using sacq_model::JobOptions;
using sacq_model::JobTrace;
using sacq_model::Record;
using sacq_model::RowResult;
using sacq_model::Snapshot;

constexpr int kSamplesPerMs = sacq_model::kSamplesPerMs;
constexpr int kWordsPerBank = 256;
constexpr int kMaxSlots = 64;
constexpr int kTail = 4096;
constexpr double kTrialCn0 = 40.0;

// step kinds, as the testbench package numbers them
enum StepKind {
  kStepReg = 1,
  kStepSlot,
  kStepCapture,
  kStepJob,
  kStepDrain,
  kStepPort,
  kStepReady,
  kStepStarted,
  kStepRank,
  kStepCandidates,
  kStepSecond,
  kStepWait,
  kStepPhase,
  kStepWindow,
  kStepSat,
  kStepSatFlags,
  kStepCoarse
};

struct Step {
  int kind = 0;
  int arg[6] = {0, 0, 0, 0, 0, 0};
};

struct Case {
  std::string path;
  std::map<std::string, long long> values;
  std::vector<Step> steps;
  std::vector<sacq::SignalSpec> signals;
  double sigma = 1.0;
  double quantizer = 1.0;
  double intermediate_frequency = sacq::kIntermediateFrequency;
  int stream_ms = 0;
};

struct TbJob {
  Job job;
  Config config;
  CodeRam code{kMaxSlots};
  int capture = -1;
  bool capture_error = false;
  bool computed = false;
  bool failed = false;
  JobTrace trace;
  std::vector<int> frames[2];
  std::vector<int> rows[2];
};

Case the_case;
bool case_loaded = false;
std::vector<uint8_t> stream;
bool stream_ready = false;
std::vector<sacq::SignalTruth> stream_truth;
int lead = 1;
int build_banks = 4;
int build_lanes = 1;

CodeRam code_mirror(kMaxSlots);

// a detection trial of the model's trial run: trial i has seed BASE + i and PRN 1 + i mod 32
struct Trial {
  int index = -1;
  uint64_t seed = 0;
  int prn = 0;
  Snapshot snapshot;
  sacq::SignalTruth truth;
};
Trial trial;

std::vector<sacq::RamWord> captured;
int capture_count = 0;
std::map<int, std::shared_ptr<Snapshot>> snapshots;
std::map<int, int> snapshot_offsets;
std::vector<TbJob> jobs;

long long option(const std::string& key, long long fallback) {
  auto it = the_case.values.find(key);
  return it == the_case.values.end() ? fallback : it->second;
}

bool parse_int(const std::string& text, long long& value) {
  char* end = nullptr;
  value = std::strtoll(text.c_str(), &end, 0);
  return end && *end == '\0' && !text.empty();
}

int register_address(const std::string& name) {
  static const std::map<std::string, int> names = {
      {"IF_STEP", 0x020},        {"SCALE_CODE", 0x024}, {"SCALE_SIGNAL", 0x028},   {"SCALE_INVERSE", 0x02c},
      {"SHIFTS", 0x030},         {"FINE_THRESHOLD", 0x034}, {"IRQ_ENABLE", 0x010}, {"POWER_FORCE", 0x040},
      {"CAPTURE_LEN", 0x014},    {"CANDIDATES", 0x044}};
  auto it = names.find(name);
  if (it != names.end()) return it->second;
  long long value;
  return parse_int(name, value) ? static_cast<int>(value) : -1;
}

// signal prn P delay D doppler F cn0 C [phase X] [edge N] [signs + - ...] [nodata]
// signal cw doppler F cn0 C [phase X]
bool parse_signal(std::istringstream& words, sacq::SignalSpec& spec, std::string& error) {
  std::string key;
  bool have_prn = false;
  bool carrier = false;
  while (words >> key) {
    if (key == "nodata") {
      spec.data = false;
      continue;
    }
    if (key == "cw") {
      carrier = true;
      continue;
    }
    if (key == "signs") {
      std::string sign;
      while (words >> sign) spec.data_signs.push_back(sign == "-" ? -1 : 1);
      continue;
    }
    std::string text;
    if (!(words >> text)) {
      error = "no value for " + key;
      return false;
    }
    char* end = nullptr;
    const double value = std::strtod(text.c_str(), &end);
    if (!end || *end != '\0') {
      error = "bad value " + text;
      return false;
    }
    if (key == "prn") {
      spec.prn = static_cast<int>(value);
      spec.code = sacq::gold_code(spec.prn);
      have_prn = true;
    } else if (key == "delay") {
      spec.code_delay = value;
    } else if (key == "doppler") {
      spec.doppler = value;
    } else if (key == "cn0") {
      spec.cn0 = value;
    } else if (key == "phase") {
      spec.carrier_phase = value;
    } else if (key == "edge") {
      spec.first_bit_edge = static_cast<long>(value);
    } else {
      error = "unknown signal field " + key;
      return false;
    }
  }
  // a constant code without data bits leaves the bare carrier
  if (carrier) {
    if (have_prn || spec.code_delay || spec.first_bit_edge || !spec.data_signs.empty() || !spec.data) {
      error = "a cw signal takes doppler, cn0 and phase only";
      return false;
    }
    spec.code.assign(sacq::kCodeLength, 0);
    spec.data = false;
    spec.code_delay = 0.0;
    return true;
  }
  if (!have_prn) error = "signal without prn";
  return have_prn;
}

bool parse_fields(std::istringstream& words, const std::vector<std::string>& keys, Step& step,
                  std::string& error) {
  std::map<std::string, long long> found;
  std::string key, text;
  while (words >> key) {
    long long value;
    if (!(words >> text) || !parse_int(text, value)) {
      error = "bad value for " + key;
      return false;
    }
    found[key] = value;
  }
  for (size_t i = 0; i < keys.size(); ++i) {
    auto it = found.find(keys[i]);
    if (it == found.end()) {
      error = "missing " + keys[i];
      return false;
    }
    step.arg[i] = static_cast<int>(it->second);
    found.erase(it);
  }
  if (!found.empty()) {
    error = "unknown field " + found.begin()->first;
    return false;
  }
  return true;
}

// statements that take one integer
const std::map<std::string, StepKind> one_number = {
    {"rank", kStepRank}, {"candidates", kStepCandidates}, {"second", kStepSecond},
    {"wait", kStepWait}, {"phase", kStepPhase},           {"sat", kStepSat},
};

bool parse_line(const std::string& line, std::string& error) {
  std::istringstream words(line);
  std::string head;
  if (!(words >> head)) return true;
  Step step;
  if (head == "signal") {
    sacq::SignalSpec spec;
    if (!parse_signal(words, spec, error)) return false;
    the_case.signals.push_back(spec);
    return true;
  }
  if (head == "reg") {
    std::string name, text;
    long long value;
    if (!(words >> name >> text) || !parse_int(text, value)) {
      error = "reg NAME VALUE";
      return false;
    }
    step.kind = kStepReg;
    step.arg[0] = register_address(name);
    step.arg[1] = static_cast<int>(static_cast<uint32_t>(value));
    if (step.arg[0] < 0) {
      error = "unknown register " + name;
      return false;
    }
  } else if (head == "slot") {
    std::string text;
    long long slot;
    if (!(words >> text) || !parse_int(text, slot)) {
      error = "slot NUMBER prn PRN";
      return false;
    }
    step.kind = kStepSlot;
    if (!parse_fields(words, {"prn"}, step, error)) return false;
    step.arg[1] = step.arg[0];
    step.arg[0] = static_cast<int>(slot);
  } else if (head == "capture") {
    std::string mode;
    long long length;
    std::string text;
    if (!(words >> text >> mode) || !parse_int(text, length)) {
      error = "capture MS frontend|fast|backdoor";
      return false;
    }
    step.kind = kStepCapture;
    step.arg[0] = static_cast<int>(length);
    if (mode == "frontend") step.arg[1] = 0;
    else if (mode == "fast") step.arg[1] = 1;
    else if (mode == "backdoor") step.arg[1] = 2;
    else {
      error = "unknown capture mode " + mode;
      return false;
    }
    if (step.arg[0] > the_case.stream_ms) the_case.stream_ms = step.arg[0];
  } else if (head == "job") {
    step.kind = kStepJob;
    if (!parse_fields(words, {"slot", "prn", "center", "rows", "m", "threshold"}, step, error)) return false;
  } else if (head == "drain") {
    step.kind = kStepDrain;
  } else if (head == "started") {
    step.kind = kStepStarted;
  } else if (one_number.count(head)) {
    step.kind = one_number.at(head);
    std::string text;
    long long value;
    if (!(words >> text) || !parse_int(text, value)) {
      error = head + " N";
      return false;
    }
    step.arg[0] = static_cast<int>(value);
  } else if (head == "window") {
    step.kind = kStepWindow;
    std::string low, high;
    long long first, last;
    if (!(words >> low >> high) || !parse_int(low, first) || !parse_int(high, last) || first > last) {
      error = "window LOW HIGH";
      return false;
    }
    step.arg[0] = static_cast<int>(first);
    step.arg[1] = static_cast<int>(last);
  } else if (head == "sat_flags" || head == "coarse") {
    step.kind = head == "coarse" ? kStepCoarse : kStepSatFlags;
  } else if (head == "port") {
    step.kind = kStepPort;
    if (!parse_fields(words, {"enable"}, step, error)) return false;
  } else if (head == "ready") {
    step.kind = kStepReady;
    if (!parse_fields(words, {"percent"}, step, error)) return false;
  } else if (head == "sigma" || head == "quantizer" || head == "if_hz") {
    double value;
    if (!(words >> value)) {
      error = "bad value for " + head;
      return false;
    }
    if (head == "sigma") the_case.sigma = value;
    else if (head == "quantizer") the_case.quantizer = value;
    else the_case.intermediate_frequency = value;
    return true;
  } else {
    std::string text;
    long long value;
    if (!(words >> text) || !parse_int(text, value)) {
      error = "unknown line";
      return false;
    }
    the_case.values[head] = value;
    return true;
  }
  the_case.steps.push_back(step);
  return true;
}

// the signals are laid out so that the intended snapshot starts at stream sample lead
void make_stream() {
  if (stream_ready) return;
  stream_ready = true;
  lead = static_cast<int>(option("lead", 1));
  const int ms = the_case.stream_ms > 0 ? the_case.stream_ms : static_cast<int>(option("stream_ms", 1));
  sacq::SnapshotConfig config;
  config.samples = static_cast<size_t>(lead) + static_cast<size_t>(ms) * kSamplesPerMs + kTail;
  config.sigma = the_case.sigma;
  config.threshold = the_case.quantizer;
  config.intermediate_frequency = the_case.intermediate_frequency;
  std::vector<sacq::SignalSpec> shifted = the_case.signals;
  for (sacq::SignalSpec& spec : shifted) {
    if (spec.code_delay) spec.code_delay = *spec.code_delay + lead;
    if (spec.first_bit_edge) spec.first_bit_edge = *spec.first_bit_edge + lead;
  }
  std::vector<sacq::SignalTruth> truth;
  stream = sacq::generate(config, shifted, static_cast<uint64_t>(option("seed", 1)), &truth);
  stream_truth = truth;
  for (const sacq::SignalTruth& t : truth) {
    sacq::SignalTruth relative = t;
    relative.code_delay -= lead;
    relative.first_bit_edge -= lead;
    std::printf("tb: signal %s\n", sacq::truth_line(relative).c_str());
  }
}

uint8_t filler(long long index) {
  uint64_t x = static_cast<uint64_t>(index) * 0x9e3779b97f4a7c15ULL + 0x632be59bd9b4e019ULL;
  x ^= x >> 31;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 29;
  return static_cast<uint8_t>(x & 3);
}

TbJob* find_job(int id) {
  if (id < 0 || id >= static_cast<int>(jobs.size())) {
    std::printf("tb: error: no job %d\n", id);
    return nullptr;
  }
  return &jobs[id];
}

int lane_frame_count(const Job& job, int lane) {
  int even = 0, odd = 0;
  for (int d : sacq_model::job_rows(job.rows)) (sacq_model::row_set(d) ? odd : even)++;
  if (build_lanes == 1) return lane ? 0 : 1 + job.m + even * job.m + (odd ? job.m + odd * job.m : 0);
  if (lane == 0) return 1 + job.m + even * job.m;
  return odd ? job.m + odd * job.m : 0;
}

int lane_row_count(const Job& job, int lane) {
  int even = 0, odd = 0;
  for (int d : sacq_model::job_rows(job.rows)) (sacq_model::row_set(d) ? odd : even)++;
  if (build_lanes == 1) return lane ? 0 : even + odd;
  return lane ? odd : even;
}

bool compute(TbJob& job) {
  if (job.computed) return !job.failed;
  job.computed = true;
  if (job.capture_error) {
    bool clipped = false;
    job.trace.record = sacq_model::make_record(job.job, sacq_model::kKindCaptureError, false, true, 0, 0, 0, 0,
                                               clipped);
    return true;
  }
  auto it = snapshots.find(job.capture);
  if (it == snapshots.end()) {
    std::printf("tb: error: job seq %u needs capture %d, whose snapshot was never placed\n", job.job.seq,
                job.capture);
    job.failed = true;
    return false;
  }
  try {
    JobOptions options;
    options.lanes = build_lanes;
    options.keep_frames = true;
    sacq_model::run_job(*it->second, job.code, job.config, job.job, options, &job.trace);
  } catch (const std::exception& error) {
    std::printf("tb: error: model failed on job seq %u: %s\n", job.job.seq, error.what());
    job.failed = true;
    return false;
  }
  for (size_t i = 0; i < job.trace.frames.size(); ++i) job.frames[job.trace.frames[i].lane & 1].push_back(i);
  for (size_t i = 0; i < job.trace.rows.size(); ++i) job.rows[job.trace.rows[i].lane & 1].push_back(i);
  for (int lane = 0; lane < build_lanes; ++lane) {
    if (static_cast<int>(job.frames[lane].size()) != lane_frame_count(job.job, lane) ||
        static_cast<int>(job.rows[lane].size()) != lane_row_count(job.job, lane)) {
      std::printf("tb: error: the model gives lane %d of job seq %u %zu frames and %zu rows, the frame order %d and %d\n",
                  lane, job.job.seq, job.frames[lane].size(), job.rows[lane].size(),
                  lane_frame_count(job.job, lane), lane_row_count(job.job, lane));
      job.failed = true;
      return false;
    }
  }
  return true;
}

const FrameOutput* job_frame(int id, int lane, int frame) {
  TbJob* job = find_job(id);
  if (!job || lane < 0 || lane > 1 || !compute(*job)) return nullptr;
  if (frame < 0 || frame >= static_cast<int>(job->frames[lane].size())) return nullptr;
  return &job->trace.frames[job->frames[lane][frame]];
}

}  // namespace

extern "C" {

// errors the simulator has counted, after raising its stop limit so that a run reaches its summary;
// -1 where the simulator keeps no such count
int tb_simulator_errors(int limit) {
#ifdef VERILATOR
  VerilatedContext* context = Verilated::threadContextp();
  if (limit > 0) context->errorLimit(limit);
  return context->errorCount();
#else
  (void)limit;
  return -1;
#endif
}

int tb_case_open(const char* path) {
  std::ifstream in(path);
  if (!in) {
    std::printf("tb: error: cannot open %s\n", path);
    return -1;
  }
  the_case = Case{};
  the_case.path = path;
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    ++number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::string error;
    try {
      if (!parse_line(line, error)) {
        std::printf("tb: error: %s:%d: %s\n", path, number, error.c_str());
        return -1;
      }
    } catch (const std::exception& failure) {
      std::printf("tb: error: %s:%d: %s\n", path, number, failure.what());
      return -1;
    }
  }
  case_loaded = true;
  make_stream();
  return 0;
}

int tb_case_value(const char* key, int fallback) { return static_cast<int>(option(key, fallback)); }

int tb_case_steps() { return static_cast<int>(the_case.steps.size()); }

int tb_case_step(int index, int* arg0, int* arg1, int* arg2, int* arg3, int* arg4, int* arg5) {
  if (index < 0 || index >= static_cast<int>(the_case.steps.size())) return 0;
  const Step& step = the_case.steps[index];
  *arg0 = step.arg[0];
  *arg1 = step.arg[1];
  *arg2 = step.arg[2];
  *arg3 = step.arg[3];
  *arg4 = step.arg[4];
  *arg5 = step.arg[5];
  return step.kind;
}

// a GPS C/A code in a slot; the unused last bit carries a random value
void tb_code_set(int slot, int prn, int spare) {
  if (slot < 0 || slot >= kMaxSlots) return;
  code_mirror.load_bits(slot, sacq::gold_code(prn));
  code_mirror.slots[slot][31] |= static_cast<uint32_t>(spare & 1) << 31;
}

unsigned tb_code_word(int slot, int word) {
  if (slot < 0 || slot >= kMaxSlots || word < 0 || word >= 32) return 0;
  return code_mirror.slots[slot][word];
}

int tb_stream_sample(long long index) {
  if (index < 0) return filler(-index);
  make_stream();
  if (index < static_cast<long long>(stream.size())) return stream[index];
  return filler(index + (1LL << 40));
}

int tb_stream_lead() { return lead; }

void tb_capture_begin() {
  ++capture_count;
  captured.assign(static_cast<size_t>(build_banks) * kWordsPerBank, sacq::RamWord{0, 0});
}

void tb_capture_word(int bank, int addr, long long low, long long high) {
  if (bank < 0 || bank >= build_banks || addr < 0 || addr >= kWordsPerBank) return;
  if (captured.size() != static_cast<size_t>(build_banks) * kWordsPerBank)
    captured.assign(static_cast<size_t>(build_banks) * kWordsPerBank, sacq::RamWord{0, 0});
  captured[static_cast<size_t>(bank) * kWordsPerBank + addr] = {static_cast<uint64_t>(low),
                                                               static_cast<uint64_t>(high)};
}

// stream offset whose first 256 samples bank 0 holds, or -1
int tb_capture_locate(int banks) {
  (void)banks;
  make_stream();
  const int words = 4;
  const int limit = static_cast<int>(stream.size()) - kSamplesPerMs;
  for (int offset = 0; offset < limit; ++offset) {
    const std::vector<sacq::RamWord> image = sacq::pack_bank(stream.data() + offset, words * 64);
    bool same = true;
    for (int w = 0; w < words && same; ++w) same = image[w] == captured[w];
    if (same) return offset;
  }
  return -1;
}

int tb_capture_compare(int offset, int banks) {
  make_stream();
  int bad = 0;
  for (int bank = 0; bank < banks; ++bank) {
    const size_t start = static_cast<size_t>(offset) + static_cast<size_t>(bank) * kSamplesPerMs;
    std::vector<uint8_t> samples(kSamplesPerMs);
    for (int i = 0; i < kSamplesPerMs; ++i) samples[i] = static_cast<uint8_t>(tb_stream_sample(start + i));
    const std::vector<sacq::RamWord> image = sacq::pack_bank(samples.data(), kSamplesPerMs);
    for (int w = 0; w < kWordsPerBank; ++w) {
      const sacq::RamWord& seen = captured[static_cast<size_t>(bank) * kWordsPerBank + w];
      if (seen != image[w]) {
        if (++bad <= 4)
          std::printf("tb: bank %d word %d holds %016llx%016llx, the stream %016llx%016llx\n", bank, w,
                      static_cast<unsigned long long>(seen[1]), static_cast<unsigned long long>(seen[0]),
                      static_cast<unsigned long long>(image[w][1]), static_cast<unsigned long long>(image[w][0]));
      }
    }
  }
  return bad;
}

// the snapshot of the latest capture: banks ms of the stream from offset
void tb_snapshot_place(int offset, int banks) {
  make_stream();
  auto snapshot = std::make_shared<Snapshot>();
  snapshot->samples.resize(static_cast<size_t>(banks) * kSamplesPerMs);
  for (size_t n = 0; n < snapshot->samples.size(); ++n)
    snapshot->samples[n] = static_cast<uint8_t>(tb_stream_sample(static_cast<long long>(offset) + n));
  snapshot->filled_banks = banks;
  snapshot->capture_ended = true;
  snapshots[capture_count] = snapshot;
  snapshot_offsets[capture_count] = offset;
  std::printf("tb: snapshot of capture %d is stream samples %d to %zu\n", capture_count, offset,
              offset + snapshot->samples.size() - 1);
}

long long tb_snapshot_word(int bank, int addr, int half) {
  static int image_capture = -1;
  static std::vector<sacq::RamWord> image;
  auto it = snapshots.find(capture_count);
  if (it == snapshots.end() || bank < 0 || addr < 0 || addr >= kWordsPerBank) return 0;
  if (image_capture != capture_count) {
    image = sacq::pack_snapshot(it->second->samples);
    image_capture = capture_count;
  }
  const size_t index = static_cast<size_t>(bank) * kWordsPerBank + addr;
  return index < image.size() ? static_cast<long long>(image[index][half & 1]) : 0;
}

// the trial's snapshot, generated as the trial run does, becomes the stream from sample lead on, with filler
// around it; returns the PRN
int tb_trial_select(int index, long long base, int m) {
  lead = static_cast<int>(option("lead", 1));
  trial = Trial{};
  trial.index = index;
  trial.seed = static_cast<uint64_t>(base) + static_cast<uint64_t>(index);
  trial.prn = 1 + index % 32;
  sacq::SnapshotConfig config;
  config.samples = static_cast<size_t>(m) * kSamplesPerMs;
  sacq::SignalSpec spec;
  spec.code = sacq::gold_code(trial.prn);
  spec.prn = trial.prn;
  spec.cn0 = kTrialCn0;
  std::vector<sacq::SignalTruth> truth;
  trial.snapshot.samples = sacq::generate(config, {spec}, trial.seed, &truth);
  trial.snapshot.filled_banks = m;
  trial.truth = truth.at(0);
  stream.assign(static_cast<size_t>(lead) + trial.snapshot.samples.size() + kTail, 0);
  for (size_t n = 0; n < stream.size(); ++n) stream[n] = filler(static_cast<long long>(n) + (1LL << 41));
  std::copy(trial.snapshot.samples.begin(), trial.snapshot.samples.end(), stream.begin() + lead);
  stream_ready = true;
  std::printf("tb: trial %d seed %llu: %s\n", index, static_cast<unsigned long long>(trial.seed),
              sacq::truth_line(trial.truth).c_str());
  return trial.prn;
}

void tb_trial_truth(double* delay, double* doppler) {
  *delay = trial.truth.code_delay;
  *doppler = trial.truth.doppler;
}

// the record of the trial as the trial run computes it, from the model's defaults and the trial's job
int tb_trial_record(int rows, int m, unsigned* word0, unsigned* word1, unsigned* word2, unsigned* word3) {
  *word0 = *word1 = *word2 = *word3 = 0xffffffffu;
  if (trial.index < 0) return -1;
  CodeRam code(kMaxSlots);
  code.load_bits(trial.prn - 1, sacq::gold_code(trial.prn));
  Job job;
  job.seq = static_cast<uint32_t>(trial.index & 0xff);
  job.prn = static_cast<uint32_t>(trial.prn);
  job.slot = static_cast<uint32_t>(trial.prn - 1);
  job.rows = rows;
  job.m = m;
  Record record;
  try {
    record = sacq_model::run_job(trial.snapshot, code, Config{}, job, JobOptions{}, nullptr);
  } catch (const std::exception& error) {
    std::printf("tb: error: model failed on trial %d: %s\n", trial.index, error.what());
    return -1;
  }
  *word0 = record.word[0];
  *word1 = record.word[1];
  *word2 = record.word[2];
  *word3 = record.word[3];
  return 0;
}

void tb_set_build(int banks, int lanes) {
  build_banks = banks;
  build_lanes = lanes == 2 ? 2 : 1;
}

int tb_job_new(int seq, int slot, int prn, int center, int rows, int m, int threshold, unsigned if_step,
               int scale_code, int scale_signal, int scale_inverse, int shifts, int fine_threshold, int candidates) {
  TbJob job;
  job.job.seq = static_cast<uint32_t>(seq) & 0xff;
  job.job.slot = static_cast<uint32_t>(slot) & 0x3f;
  job.job.prn = static_cast<uint32_t>(prn) & 0xff;
  job.job.center = static_cast<int8_t>(center & 0xff);
  job.job.rows = rows;
  job.job.m = m;
  job.job.threshold = static_cast<uint32_t>(threshold) & 0xffff;
  job.config.if_step = if_step;
  job.config.scale_code = static_cast<uint32_t>(scale_code) & 0x7ff;
  job.config.scale_signal = static_cast<uint32_t>(scale_signal) & 0x7ff;
  job.config.scale_inverse = static_cast<uint32_t>(scale_inverse) & 0x7ff;
  job.config.set_shifts(static_cast<uint32_t>(shifts));
  job.config.fine_threshold = static_cast<uint32_t>(fine_threshold) & 0xffff;
  job.config.candidates = static_cast<uint32_t>(candidates) & 7;
  job.code = code_mirror;
  job.capture = capture_count;
  jobs.push_back(std::move(job));
  return static_cast<int>(jobs.size()) - 1;
}

void tb_job_capture_error(int id) {
  TbJob* job = find_job(id);
  if (job) job->capture_error = true;
}

int tb_job_frames(int id, int lane) {
  TbJob* job = find_job(id);
  if (!job || job->capture_error || lane < 0 || lane >= build_lanes) return 0;
  return lane_frame_count(job->job, lane);
}

int tb_job_rows(int id, int lane) {
  TbJob* job = find_job(id);
  if (!job || job->capture_error || lane < 0 || lane >= build_lanes) return 0;
  return lane_row_count(job->job, lane);
}

int tb_job_frame(int id, int lane, int frame, int* kind, int* block, int* row, int* inverse, int* sat) {
  const FrameOutput* out = job_frame(id, lane, frame);
  if (!out) {
    *kind = -1;
    *block = *row = *inverse = *sat = 0;
    return -1;
  }
  *kind = out->type;
  *block = out->block;
  *row = out->d + 10;
  *inverse = out->type == sacq_model::kFrameInverse;
  *sat = out->saturated;
  return 0;
}

void tb_job_sample(int id, int lane, int frame, int index, int* re, int* im) {
  const FrameOutput* out = job_frame(id, lane, frame);
  if (!out || index < 0 || index >= sacq_model::kFftSize) {
    *re = *im = 1 << 20;
    return;
  }
  *re = out->data[index].re;
  *im = out->data[index].im;
}

int tb_job_row(int id, int lane, int row, int* index, int* peak, int* lag, int* second, int* second_lag,
               long long* sum, int* sat) {
  TbJob* job = find_job(id);
  if (!job || lane < 0 || lane > 1 || !compute(*job) || row < 0 ||
      row >= static_cast<int>(job->rows[lane].size())) {
    *index = -1;
    *peak = *lag = *second = *second_lag = *sat = 0;
    *sum = -1;
    return -1;
  }
  const RowResult& r = job->trace.rows[job->rows[lane][row]];
  *index = r.d + 10;
  *peak = static_cast<int>(r.peak);
  *lag = r.lag;
  *second = static_cast<int>(r.second);
  *second_lag = r.second_lag;
  *sum = static_cast<long long>(r.sum);
  *sat = r.power_clipped;
  return 0;
}

int tb_job_record(int id, unsigned* word0, unsigned* word1, unsigned* word2, unsigned* word3) {
  TbJob* job = find_job(id);
  if (!job || !compute(*job)) {
    *word0 = *word1 = *word2 = *word3 = 0xffffffffu;
    return -1;
  }
  *word0 = job->trace.record.word[0];
  *word1 = job->trace.record.word[1];
  *word2 = job->trace.record.word[2];
  *word3 = job->trace.record.word[3];
  return 0;
}

unsigned tb_job_record_word4(int id) {
  TbJob* job = find_job(id);
  if (!job || !compute(*job)) return 0xffffffffu;
  return job->trace.record.word[4];
}

// job identity of word 0 alone, for records that do not need the model
int tb_job_record_fields(int id, unsigned* word0) {
  TbJob* job = find_job(id);
  if (!job) {
    *word0 = 0xffffffffu;
    return -1;
  }
  *word0 = (job->job.prn & 0xff) | ((job->job.slot & 0x3f) << 8) | ((job->job.seq & 0xff) << 24);
  return 0;
}

// fine candidates in rank order; none for a job without a fine step
int tb_job_candidates(int id) {
  TbJob* job = find_job(id);
  if (!job || job->capture_error || !compute(*job)) return 0;
  return static_cast<int>(job->trace.fines.size());
}

int tb_job_candidate(int id, int rank, int* slot, int* m, int* start, int* doppler, unsigned* if_step,
                     long long* peak, int* tap, int* row) {
  TbJob* job = find_job(id);
  *slot = *m = *start = *doppler = *tap = *row = -1;
  *if_step = 0;
  *peak = -1;
  if (!job || job->capture_error || !compute(*job) || rank < 0 || rank >= static_cast<int>(job->trace.fines.size()))
    return -1;
  const sacq_model::FineResult& fine = job->trace.fines[rank];
  *slot = static_cast<int>(job->job.slot);
  *m = job->job.m;
  *start = fine.start;
  *doppler = fine.doppler;
  *if_step = job->config.if_step;
  *peak = static_cast<long long>(fine.peak);
  *tap = fine.tap;
  *row = fine.row;
  return 0;
}

// samples from the job's snapshot start to the next code epoch of the case signal with the job's PRN, or -1
// without exactly one such signal
double tb_job_true_phase(int id) {
  TbJob* job = find_job(id);
  if (!job) return -1.0;
  auto offset = snapshot_offsets.find(job->capture);
  if (offset == snapshot_offsets.end()) return -1.0;
  const sacq::SignalTruth* match = nullptr;
  for (const sacq::SignalTruth& truth : stream_truth) {
    if (truth.prn != static_cast<int>(job->job.prn)) continue;
    if (match) return -1.0;
    match = &truth;
  }
  if (!match) return -1.0;
  const double period = kSamplesPerMs / (1.0 + match->doppler / sacq::kCarrierFrequency);
  double phase = std::fmod(match->code_delay - offset->second, period);
  if (phase < 0.0) phase += period;
  return phase;
}

// the winning fine tap's s0 + j before the reduction, or -1 without a fine step
int tb_job_fine_window(int id) {
  TbJob* job = find_job(id);
  if (!job || job->capture_error || !compute(*job) || job->trace.fines.empty()) return -1;
  return job->trace.fine.start + job->trace.fine.tap;
}

int tb_job_sat_flags(int id) {
  TbJob* job = find_job(id);
  if (!job || !compute(*job)) return -1;
  return static_cast<int>(job->trace.sat_flags);
}

void tb_job_describe(int id) {
  TbJob* job = find_job(id);
  if (!job || !compute(*job)) return;
  const JobTrace& t = job->trace;
  std::printf("tb: job seq %u prn %u slot %u center %d rows %d m %d threshold 0x%04x\n", job->job.seq,
              job->job.prn, job->job.slot, job->job.center, job->job.rows, job->job.m, job->job.threshold);
  if (job->capture_error) return;
  if (t.best_row >= 0) {
    const RowResult& best = t.rows[t.best_row];
    std::printf("tb:   best row d %d peak %u lag %d sum %llu, coarse phase %d doppler %d, screen %s\n", best.d,
                best.peak, best.lag, static_cast<unsigned long long>(best.sum), t.coarse_code_phase,
                t.coarse_doppler, t.screen_passed ? "passed" : "failed");
  }
  for (size_t rank = 0; rank < t.fines.size() && rank < t.candidates.size(); ++rank) {
    const sacq_model::Candidate& c = t.candidates[rank];
    const sacq_model::FineResult& f = t.fines[rank];
    std::printf("tb:   candidate %zu: d %d lag %d %s cell %u, fine start %d doppler %d peak %llu row %d tap %d\n", rank,
                c.d, c.lag, c.second ? "second" : "peak", c.cell, f.start, f.doppler,
                static_cast<unsigned long long>(f.peak), f.row, f.tap);
  }
  if (t.fine.ran || t.screen_passed)
    std::printf("tb:   fine rank %d start %d peak %llu row %d tap %d phase %d doppler %d noise %llu %s\n", t.rank,
                t.fine.start, static_cast<unsigned long long>(t.fine.peak), t.fine.row, t.fine.tap, t.fine.code_phase,
                t.fine.fine_doppler, static_cast<unsigned long long>(t.noise), t.hit ? "hit" : "miss");
  std::printf("tb:   sat flags 0x%02x\n", t.sat_flags);
}

// mean of the fine sums of every candidate and the unclipped noise figure of a job, or -1 when the fine
// step did not run
double tb_job_fine_mean(int id, long long* noise) {
  *noise = 0;
  TbJob* job = find_job(id);
  if (!job || !compute(*job) || job->trace.fines.empty()) return -1.0;
  double total = 0.0;
  for (const sacq_model::FineResult& fine : job->trace.fines)
    for (const auto& row : fine.sums)
      for (uint64_t sum : row) total += static_cast<double>(sum);
  *noise = static_cast<long long>(job->trace.noise);
  return total / (sacq_model::kFineRows * sacq_model::kFineTaps * job->trace.fines.size());
}

}  // extern "C"
