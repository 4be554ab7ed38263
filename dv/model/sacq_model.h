#ifndef SACQ_MODEL_H
#define SACQ_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace sacq_model {

constexpr int kFftSize = 2048;
constexpr int kFftStages = 11;
constexpr int kSamplesPerMs = 16368;
constexpr int kCodeChips = 1023;
constexpr int kCodeWords = 32;
constexpr int kMaxBanks = 16;
constexpr int kMaxRows = 21;
constexpr int kFineRows = 3;
constexpr int kFineTaps = 35;
constexpr int kFineHalfWindow = 17;
constexpr int kExcludeBins = 2;
constexpr uint32_t kDopplerStep250Hz = 65600;
constexpr int64_t kCodeDopplerK = 10905;
constexpr uint64_t kNoiseK = 10039655;
constexpr int kNoiseBaseShift = 62;
constexpr uint64_t kRowCellMax = (1ULL << 28) - 1;
constexpr uint64_t kRowSumMax = (1ULL << 39) - 1;
constexpr uint64_t kPowerMax = (1ULL << 24) - 1;
constexpr uint64_t kFineSumMax = (1ULL << 40) - 1;
constexpr uint64_t kNoiseMax = (1ULL << 40) - 1;
constexpr uint64_t kFigureMax = 0xffffffffULL;
constexpr int kMaxCandidates = 4;
constexpr int kRecordWords = 5;
constexpr int kSecondDrop = 7;

enum CandidateRule { kRulePeaks = 0, kRulePeaksAndSeconds = 1 };

extern const int kCosTable[8];
extern const int kSinTable[8];

struct Complex {
  int32_t re = 0;
  int32_t im = 0;
};
using Frame = std::array<Complex, kFftSize>;

enum FrameType { kFrameCode = 0, kFrameSignal = 1, kFrameInverse = 2 };
enum RecordKind { kKindHit = 0, kKindMiss = 1, kKindAbort = 2, kKindCaptureError = 3 };

// SAT_FLAGS bit positions
enum SatBit {
  kSatCode = 0,
  kSatSignal = 1,
  kSatInverse = 2,
  kSatProduct = 3,
  kSatPower = 4,
  kSatFigure = 5
};

struct Config {
  uint32_t if_step = 0x40000000;
  uint32_t scale_code = 0x000;
  uint32_t scale_signal = 0x000;
  uint32_t scale_inverse = 0x03f;
  uint32_t prod_shift = 7;
  uint32_t power_shift = 7;
  uint32_t fine_threshold = 0x0628;
  uint32_t candidates = kMaxCandidates;
  // candidate rule of the model, not a register
  int rule = kRulePeaks;

  void set_shifts(uint32_t shifts) {
    prod_shift = shifts & 0x1f;
    power_shift = (shifts >> 8) & 0x1f;
  }
};

struct Job {
  uint32_t seq = 0;
  uint32_t prn = 0;
  uint32_t slot = 0;
  int center = 0;
  int rows = 21;
  int m = 4;
  uint32_t threshold = 0;
};

// 2-bit sample codes, sample n of the snapshot at index n
struct Snapshot {
  std::vector<uint8_t> samples;
  int filled_banks = 0;
  bool capture_ended = true;

  void load_bank_word(int bank, int address, const uint32_t word[4]);
};

struct CodeRam {
  std::vector<std::array<uint32_t, kCodeWords>> slots;

  explicit CodeRam(int slot_count = 64) : slots(slot_count) {}
  void load_bits(int slot, const std::vector<uint8_t>& chips);
  int chip(int slot, int index) const { return (slots[slot][index >> 5] >> (index & 31)) & 1; }
};

struct RowResult {
  int d = 0;
  int set = 0;
  int rotation = 0;
  int lane = 0;
  uint32_t peak = 0;
  int lag = 0;
  int peak_position = 0;
  uint32_t second = 0;
  int second_lag = 0;
  int second_position = 0;
  uint64_t sum = 0;
  bool power_clipped = false;
  bool passes = false;
};

struct Candidate {
  int row = 0;
  bool second = false;
  int d = 0;
  int lag = 0;
  uint32_t cell = 0;
  uint64_t sum = 0;
};

struct FineResult {
  bool ran = false;
  int start = 0;
  int doppler = 0;
  uint32_t code_rate = 0;
  uint64_t sums[kFineRows][kFineTaps] = {};
  uint64_t peak = 0;
  int row = 0;
  int tap = 0;
  int code_phase = 0;
  int fine_doppler = 0;
};

struct FrameOutput {
  int lane = 0;
  FrameType type = kFrameCode;
  int set = 0;
  int block = 0;
  int d = 0;
  uint32_t schedule = 0;
  bool saturated = false;
  bool product_saturated = false;
  Frame data;
};

struct Record {
  uint32_t word[kRecordWords] = {0, 0, 0, 0, 0};

  int kind() const { return (word[0] >> 14) & 3; }
  bool sat() const { return (word[0] >> 16) & 1; }
  bool coarse() const { return (word[0] >> 17) & 1; }
  int rank() const { return (word[0] >> 18) & 3; }
  int code_phase() const { return word[1] & 0x3fff; }
  int doppler() const { return static_cast<int16_t>(word[1] >> 16); }
  uint32_t peak() const { return word[2]; }
  uint32_t noise() const { return word[3]; }
  int second_lag() const { return word[4] & 0x7ff; }
  uint32_t second_high() const { return word[4] >> 11; }
};

struct JobOptions {
  int lanes = 1;
  bool keep_frames = false;
  bool keep_cells = false;
};

struct JobTrace {
  std::vector<FrameOutput> frames;
  std::vector<RowResult> rows;
  std::vector<std::vector<uint32_t>> cells;
  int best_row = -1;
  bool screen_passed = false;
  int coarse_code_phase = 0;
  int coarse_doppler = 0;
  std::vector<Candidate> candidates;
  std::vector<FineResult> fines;
  int rank = 0;
  FineResult fine;
  uint64_t noise = 0;
  bool hit = false;
  uint32_t sat_flags = 0;
  Record record;
};

// numeric helpers
int bit_reverse11(int value);
int popcount11(uint32_t value);
int saturate16(int64_t value, bool& saturated);
int64_t round_shift(int64_t value, unsigned shift);
const std::array<Complex, kFftSize>& twiddle_table();

// steps
int window_start(int k);
void resample_block(const Snapshot& snapshot, int block, uint32_t step, Frame& out);
void resample_code(const CodeRam& code, int slot, Frame& out);
bool transform(const Frame& in, uint32_t schedule, bool inverse, Frame& out);
void to_natural(const Frame& arrival, Frame& natural);
bool spectrum_multiply(const Frame& signal_spectrum, const Frame& code_spectrum, int rotation,
                       uint32_t prod_shift, Frame& out);
bool accumulate_power(const Frame& arrival, uint32_t power_shift, bool first_block,
                      std::vector<uint32_t>& cells);
RowResult detect_row(const std::vector<uint32_t>& cells);
bool row_passes(uint64_t peak, uint64_t sum, uint32_t threshold);
bool row_better(const RowResult& a, const RowResult& b);
bool candidate_better(const Candidate& a, const Candidate& b);
std::vector<Candidate> rank_candidates(const std::vector<RowResult>& rows, int rule);
int coarse_code_phase(int lag);
uint32_t carrier_step(uint32_t if_step, int doppler_steps);
uint32_t code_rate(int doppler_steps);
void fine_bank(const Snapshot& snapshot, const CodeRam& code, int slot, int m, int start,
               int doppler, uint32_t if_step, FineResult& result);
int fine_start(int coarse_code_phase);
int best_fine(const std::vector<FineResult>& fines);
int total_shift(const Config& config);
uint64_t noise_figure(uint64_t sum, const Config& config);
bool fine_hit(uint64_t fine_peak, uint64_t noise, uint32_t fine_threshold);

// rows of a job as d values, their set and rotation
std::vector<int> job_rows(int rows);
int row_set(int d);
int row_rotation(int d);

Record make_record(const Job& job, int kind, bool sat, bool coarse, int code_phase, int doppler,
                   uint64_t peak, uint64_t noise, bool& figure_clipped, int rank = 0, uint32_t second = 0,
                   int second_lag = 0);
Record abort_record(const Job& job);
Record run_job(const Snapshot& snapshot, const CodeRam& code, const Config& config, const Job& job,
               const JobOptions& options, JobTrace* trace);

}  // namespace sacq_model

#endif
