#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <stdexcept>
#include <string>
#include <vector>

#include "sacq_model.h"
#include "sacq_signal.h"

using namespace sacq_model;

namespace {

void usage() {
  std::cerr
      << "usage: sacq_model job --samples PATH [options]\n"
         "       sacq_model fft [--schedule X] [--inverse] < frame\n"
         "       sacq_model trials [options]\n"
         "job options:\n"
         "  --samples PATH       one byte per sample holding the 2-bit code\n"
         "  --filled N           filled banks (default: whole banks in the file)\n"
         "  --prn P              GPS C/A code of PRN P in the job's slot\n"
         "  --code-file PATH     1023 chips as 0 and 1 in the job's slot\n"
         "  --slot S --seq N --center C --rows R --m M --threshold T\n"
         "  --if-step X --scale-code X --scale-signal X --scale-inverse X\n"
         "  --shifts X --fine-threshold X --candidates K --lanes N\n"
         "  --rule peaks|seconds candidates from the row peaks, or the peaks and second peaks\n"
         "  --cells PATH         every row's cells, one row a line: d then 2048 cells by lag\n"
         "  --frames PATH        every frame in arrival order: a header line, then re im per sample\n"
         "fft: 2048 lines of re im in input order in, 2048 lines in arrival order out, then sat 0 or 1\n"
         "trials options:\n"
         "  --count N --first I  trials I to I + N - 1 (200, 0), trial i uses seed BASE + i\n"
         "  --seed BASE          (1000)\n"
         "  --cn0 DBHZ           (40), --noise-only for false alarms\n"
         "  --m M --rows R --threshold T --fine-threshold X --span HZ\n"
         "  --candidates K --rule peaks|seconds\n"
         "  --ranks              candidate rank of the true cell in every miss, and their counts\n"
         "  --bound DIR          per trial, the fine step with one candidate on the true cell, and\n"
         "                       the snapshot in DIR/trial_I.bin for an independent check\n"
         "  --min-rate PERCENT   fail below this share of detections\n"
         "  --max-rate PERCENT   fail above this share of hits (false alarms)\n";
}

uint32_t number(const std::string& text) { return static_cast<uint32_t>(std::stoul(text, nullptr, 0)); }

int rule_number(const std::string& text) {
  if (text == "peaks") return kRulePeaks;
  if (text == "seconds") return kRulePeaksAndSeconds;
  throw std::runtime_error("--rule takes peaks or seconds");
}

int run_fft(int argc, char** argv) {
  uint32_t schedule = 0;
  bool inverse = false;
  for (int i = 2; i < argc; ++i) {
    const std::string option = argv[i];
    if (option == "--schedule" && i + 1 < argc) schedule = number(argv[++i]) & 0x7ff;
    else if (option == "--inverse") inverse = true;
    else throw std::runtime_error("unknown fft option " + option);
  }
  Frame input, output;
  for (int k = 0; k < kFftSize; ++k) {
    long re, im;
    if (!(std::cin >> re >> im)) throw std::runtime_error("fft input needs 2048 lines of re im");
    if (re < -32768 || re > 32767 || im < -32768 || im > 32767) throw std::runtime_error("fft input exceeds 16 bits");
    input[k] = Complex{static_cast<int32_t>(re), static_cast<int32_t>(im)};
  }
  const bool saturated = transform(input, schedule, inverse, output);
  for (const Complex& c : output) std::printf("%d %d\n", c.re, c.im);
  std::printf("sat %d\n", saturated ? 1 : 0);
  return 0;
}

int run_job_command(int argc, char** argv) {
  Config config;
  Job job;
  JobOptions options;
  std::string samples_path, code_path, cells_path, frames_path;
  int prn = 0;
  int filled = -1;

  for (int i = 2; i < argc; ++i) {
    const std::string option = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error(option + " needs a value");
      return argv[++i];
    };
    if (option == "--samples") samples_path = value();
    else if (option == "--filled") filled = std::stoi(value());
    else if (option == "--prn") prn = std::stoi(value());
    else if (option == "--code-file") code_path = value();
    else if (option == "--slot") job.slot = number(value());
    else if (option == "--seq") job.seq = number(value());
    else if (option == "--center") job.center = std::stoi(value());
    else if (option == "--rows") job.rows = std::stoi(value());
    else if (option == "--m") job.m = std::stoi(value());
    else if (option == "--threshold") job.threshold = number(value()) & 0xffff;
    else if (option == "--if-step") config.if_step = number(value());
    else if (option == "--scale-code") config.scale_code = number(value()) & 0x7ff;
    else if (option == "--scale-signal") config.scale_signal = number(value()) & 0x7ff;
    else if (option == "--scale-inverse") config.scale_inverse = number(value()) & 0x7ff;
    else if (option == "--shifts") config.set_shifts(number(value()));
    else if (option == "--fine-threshold") config.fine_threshold = number(value()) & 0xffff;
    else if (option == "--candidates") config.candidates = number(value());
    else if (option == "--rule") config.rule = rule_number(value());
    else if (option == "--lanes") options.lanes = std::stoi(value());
    else if (option == "--cells") cells_path = value();
    else if (option == "--frames") frames_path = value();
    else throw std::runtime_error("unknown job option " + option);
  }
  if (samples_path.empty()) throw std::runtime_error("job needs --samples");

  Snapshot snapshot;
  std::ifstream file(samples_path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot open " + samples_path);
  snapshot.samples.assign(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
  for (uint8_t& sample : snapshot.samples) sample &= 3;
  snapshot.filled_banks = filled >= 0 ? filled : static_cast<int>(snapshot.samples.size() / kSamplesPerMs);

  CodeRam code(64);
  if (job.slot >= code.slots.size()) throw std::runtime_error("slot out of range");
  if (!code_path.empty()) {
    std::ifstream chips_file(code_path);
    if (!chips_file) throw std::runtime_error("cannot open " + code_path);
    std::vector<uint8_t> chips;
    char c;
    while (chips_file.get(c))
      if (c == '0' || c == '1') chips.push_back(static_cast<uint8_t>(c - '0'));
    if (chips.size() != static_cast<size_t>(kCodeChips)) throw std::runtime_error(code_path + " must hold 1023 chips");
    code.load_bits(static_cast<int>(job.slot), chips);
  } else if (prn > 0) {
    code.load_bits(static_cast<int>(job.slot), sacq::gold_code(prn));
  } else {
    throw std::runtime_error("job needs --prn or --code-file");
  }
  job.prn = static_cast<uint32_t>(prn);

  options.keep_cells = !cells_path.empty();
  options.keep_frames = !frames_path.empty();
  JobTrace trace;
  const Record record = run_job(snapshot, code, config, job, options, &trace);

  for (const RowResult& row : trace.rows)
    std::printf("row %d lane %d peak %u lag %d second %u second_lag %d sum %" PRIu64 " clipped %d passes %d\n", row.d,
                row.lane, row.peak, row.lag, row.second, row.second_lag, row.sum, row.power_clipped ? 1 : 0,
                row.passes ? 1 : 0);
  if (!trace.rows.empty())
    std::printf("best d %d code_phase %d doppler %d screen %d\n", trace.rows[trace.best_row].d,
                trace.coarse_code_phase, trace.coarse_doppler, trace.screen_passed ? 1 : 0);
  for (size_t rank = 0; rank < trace.candidates.size(); ++rank)
    std::printf("candidate %zu d %d lag %d %s %u fine peak %" PRIu64 " code_phase %d doppler %d\n", rank,
                trace.candidates[rank].d, trace.candidates[rank].lag, trace.candidates[rank].second ? "second" : "peak",
                trace.candidates[rank].cell, trace.fines[rank].peak, trace.fines[rank].code_phase,
                trace.fines[rank].fine_doppler);
  if (trace.fine.ran)
    std::printf("rank %d fine start %d rate %u peak %" PRIu64 " row %d tap %d code_phase %d doppler %d noise %" PRIu64
                " hit %d\n",
                trace.rank, trace.fine.start, trace.fine.code_rate, trace.fine.peak, trace.fine.row, trace.fine.tap,
                trace.fine.code_phase, trace.fine.fine_doppler, trace.noise, trace.hit ? 1 : 0);
  std::printf("sat_flags 0x%02x\n", trace.sat_flags);
  std::printf("record %08x %08x %08x %08x %08x\n", record.word[0], record.word[1], record.word[2], record.word[3],
              record.word[4]);

  if (!cells_path.empty()) {
    std::FILE* out = std::fopen(cells_path.c_str(), "w");
    if (!out) throw std::runtime_error("cannot write " + cells_path);
    for (size_t r = 0; r < trace.rows.size(); ++r) {
      std::fprintf(out, "%d", trace.rows[r].d);
      for (uint32_t cell : trace.cells[r]) std::fprintf(out, " %u", cell);
      std::fprintf(out, "\n");
    }
    std::fclose(out);
  }
  if (!frames_path.empty()) {
    std::FILE* out = std::fopen(frames_path.c_str(), "w");
    if (!out) throw std::runtime_error("cannot write " + frames_path);
    for (const FrameOutput& frame : trace.frames) {
      std::fprintf(out, "frame lane %d type %d set %d block %d d %d schedule 0x%03x sat %d product_sat %d\n",
                   frame.lane, frame.type, frame.set, frame.block, frame.d, frame.schedule, frame.saturated ? 1 : 0,
                   frame.product_saturated ? 1 : 0);
      for (const Complex& c : frame.data) std::fprintf(out, "%d %d\n", c.re, c.im);
    }
    std::fclose(out);
  }
  return 0;
}


int circular_distance(double a, double b) {
  double d = std::fmod(a - b, kSamplesPerMs);
  if (d < 0) d += kSamplesPerMs;
  return static_cast<int>(std::ceil(std::min(d, kSamplesPerMs - d) - 1e-9));
}

// rank of the first candidate within 2 bins of the true lag, in a row at most 500 Hz from the true Doppler
int true_rank(const std::vector<Candidate>& list, int center, const sacq::SignalTruth& truth) {
  const int lag = static_cast<int>(std::lround(truth.code_delay * kFftSize / kSamplesPerMs)) % kFftSize;
  for (size_t rank = 0; rank < list.size(); ++rank) {
    const int distance = (list[rank].lag - lag + kFftSize) % kFftSize;
    const bool near_lag = std::min(distance, kFftSize - distance) <= kExcludeBins;
    if (near_lag && std::fabs(250.0 * (center + 2 * list[rank].d) - truth.doppler) <= 500.0)
      return static_cast<int>(rank);
  }
  return -1;
}

int run_trials(int argc, char** argv) {
  int count = 200, first = 0;
  uint64_t base = 1000;
  double cn0 = 40.0, span = 5000.0, min_rate = -1.0, max_rate = -1.0, quantile = -1.0;
  bool noise_only = false, ranks = false;
  std::string bound_folder;
  int bound_detections = 0;
  const int rank_bins = 6;
  int rank_counts[2][rank_bins] = {};
  Config config;
  Job job;
  for (int i = 2; i < argc; ++i) {
    const std::string option = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error(option + " needs a value");
      return argv[++i];
    };
    if (option == "--count") count = std::stoi(value());
    else if (option == "--first") first = std::stoi(value());
    else if (option == "--seed") base = std::stoull(value());
    else if (option == "--cn0") cn0 = std::stod(value());
    else if (option == "--noise-only") noise_only = true;
    else if (option == "--m") job.m = std::stoi(value());
    else if (option == "--rows") job.rows = std::stoi(value());
    else if (option == "--threshold") job.threshold = number(value()) & 0xffff;
    else if (option == "--fine-threshold") config.fine_threshold = number(value()) & 0xffff;
    else if (option == "--span") span = std::stod(value());
    else if (option == "--min-rate") min_rate = std::stod(value());
    else if (option == "--max-rate") max_rate = std::stod(value());
    else if (option == "--quantile") quantile = std::stod(value());
    else if (option == "--candidates") config.candidates = number(value());
    else if (option == "--rule") config.rule = rule_number(value());
    else if (option == "--ranks") ranks = true;
    else if (option == "--bound") bound_folder = value();
    else throw std::runtime_error("unknown trials option " + option);
  }

  CodeRam code(64);
  int hits = 0, detections = 0;
  std::vector<double> ratios;
  for (int trial = first; trial < first + count; ++trial) {
    const int prn = 1 + trial % 32;
    code.load_bits(prn - 1, sacq::gold_code(prn));
    sacq::SnapshotConfig signal_config;
    signal_config.samples = static_cast<size_t>(job.m) * kSamplesPerMs;
    signal_config.doppler_span = span;
    sacq::SignalSpec spec;
    spec.code = sacq::gold_code(prn);
    spec.prn = prn;
    spec.cn0 = cn0;
    std::vector<sacq::SignalSpec> signals;
    if (!noise_only) signals.push_back(spec);
    std::vector<sacq::SignalTruth> truth;
    Snapshot snapshot;
    snapshot.samples = sacq::generate(signal_config, signals, base + trial, &truth);
    snapshot.filled_banks = job.m;

    job.seq = static_cast<uint32_t>(trial & 0xff);
    job.prn = static_cast<uint32_t>(prn);
    job.slot = static_cast<uint32_t>(prn - 1);
    JobTrace trace;
    const Record record = run_job(snapshot, code, config, job, JobOptions{}, &trace);
    const bool hit = record.kind() == kKindHit;
    hits += hit;
    const double ratio = trace.noise ? static_cast<double>(trace.fine.peak) / trace.noise : 0.0;

    if (noise_only) {
      ratios.push_back(ratio);
      if (hit)
        std::printf("false alarm trial %d seed %" PRIu64 " prn %d code_phase %d doppler %d peak/noise %.3f rank %d\n",
                    trial, base + trial, prn, record.code_phase(), record.doppler(), ratio, record.rank());
      continue;
    }
    const sacq::SignalTruth& t = truth[0];
    int true_ranks[2] = {-1, -1};
    if (ranks) {
      for (int rule = 0; rule < 2; ++rule) {
        true_ranks[rule] = true_rank(rank_candidates(trace.rows, rule), job.center, t);
        const bool late = true_ranks[rule] < 0 || true_ranks[rule] >= rank_bins - 1;
        ++rank_counts[rule][late ? rank_bins - 1 : true_ranks[rule]];
      }
    }
    if (!bound_folder.empty()) {
      // one candidate on the true cell, against the noise figure of this trial's coarse step
      const int true_phase = ((static_cast<int>(std::lround(t.code_delay)) % kSamplesPerMs) + kSamplesPerMs) %
                             kSamplesPerMs;
      const int true_doppler = static_cast<int>(std::lround(t.doppler / 250.0));
      FineResult bound;
      fine_bank(snapshot, code, static_cast<int>(job.slot), job.m, fine_start(true_phase), true_doppler,
                config.if_step, bound);
      const uint64_t noise = noise_figure(trace.rows[trace.best_row].sum, config);
      const bool bound_hit = fine_hit(bound.peak, noise, config.fine_threshold);
      const bool bound_detected = bound_hit && circular_distance(bound.code_phase, t.code_delay) <= 3 &&
                                  std::fabs(bound.fine_doppler * 250.0 - t.doppler) <= 250.0;
      bound_detections += bound_detected;
      const std::string path = bound_folder + "/trial_" + std::to_string(trial) + ".bin";
      std::FILE* out = std::fopen(path.c_str(), "wb");
      if (!out || std::fwrite(snapshot.samples.data(), 1, snapshot.samples.size(), out) != snapshot.samples.size())
        throw std::runtime_error("cannot write " + path);
      std::fclose(out);
      std::printf("bound trial %d seed %" PRIu64 " prn %d delay %.4f doppler %.4f m %d if_step %u threshold %u"
                  " start %d center %d noise %" PRIu64 " peak %" PRIu64 " code_phase %d fine_doppler %d hit %d"
                  " detected %d\n",
                  trial, base + trial, prn, t.code_delay, t.doppler, job.m, config.if_step, config.fine_threshold,
                  bound.start, true_doppler, noise, bound.peak, bound.code_phase, bound.fine_doppler,
                  bound_hit ? 1 : 0, bound_detected ? 1 : 0);
    }
    const int code_error = circular_distance(record.code_phase(), t.code_delay);
    const double doppler_error = std::fabs(record.doppler() * 250.0 - t.doppler);
    const bool detected = hit && code_error <= 3 && doppler_error <= 250.0;
    detections += detected;
    if (!detected) {
      std::printf("miss trial %d seed %" PRIu64 " prn %d delay %.2f doppler %.1f: kind %d code_phase %d (off %d)"
                  " doppler %d (off %.0f Hz) peak/noise %.3f coarse d %d rank %d",
                  trial, base + trial, prn, t.code_delay, t.doppler, record.kind(), record.code_phase(), code_error,
                  record.doppler(), doppler_error, ratio, trace.rows[trace.best_row].d, record.rank());
      if (ranks) std::printf(" true rank %d (peaks) %d (peaks and seconds)", true_ranks[0], true_ranks[1]);
      std::printf("\n");
    }
  }

  if (ranks && !noise_only)
    for (int rule = 0; rule < 2; ++rule) {
      std::printf("true cell rank, %s:", rule == kRulePeaks ? "peaks" : "peaks and seconds");
      for (int bin = 0; bin < rank_bins - 1; ++bin) std::printf(" %d: %d", bin, rank_counts[rule][bin]);
      std::printf(" later or none: %d\n", rank_counts[rule][rank_bins - 1]);
    }

  bool ok = true;
  if (noise_only && quantile >= 0) {
    // the smallest 8.8 threshold above the quantile of peak/noise
    std::sort(ratios.begin(), ratios.end());
    const size_t index = std::min(ratios.size() - 1, static_cast<size_t>(std::ceil(quantile * ratios.size())) - 1);
    const double value = ratios[index];
    const unsigned threshold = static_cast<unsigned>(std::floor(value * 256.0)) + 1;
    std::printf("peak/noise quantile %.3f over %d noise-only trials: %.3f, threshold 0x%04x\n", quantile, count,
                value, threshold);
  }
  if (noise_only) {
    const double rate = 100.0 * hits / count;
    std::printf("false alarms %d of %d (%.1f%%) at fine threshold %.3f, M = %d, %u candidates\n", hits, count, rate,
                config.fine_threshold / 256.0, job.m, config.candidates);
    if (max_rate >= 0) ok = rate <= max_rate;
  } else {
    const double rate = 100.0 * detections / count;
    std::printf("detected %d of %d (%.1f%%) at %.1f dB-Hz, M = %d, fine threshold %.3f, %u candidates\n", detections,
                count, rate, cn0, job.m, config.fine_threshold / 256.0, config.candidates);
    if (min_rate >= 0) ok = rate >= min_rate;
    if (!bound_folder.empty())
      std::printf("bound, one candidate on the true cell: %d of %d (%.1f%%)\n", bound_detections, count,
                  100.0 * bound_detections / count);
  }
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  const std::string command = argv[1];
  try {
    if (command == "fft") return run_fft(argc, argv);
    if (command == "job") return run_job_command(argc, argv);
    if (command == "trials") return run_trials(argc, argv);
    if (command == "--help" || command == "-h") {
      usage();
      return 0;
    }
    throw std::runtime_error("unknown command " + command);
  } catch (const std::exception& error) {
    std::cerr << "sacq_model: " << error.what() << "\n";
    return 2;
  }
}
