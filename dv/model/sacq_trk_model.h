#ifndef SACQ_TRK_MODEL_H
#define SACQ_TRK_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace sacq::trk {

// interface fixed for the testbenches; the model's internals are free

constexpr int kChannels = 12;
constexpr uint64_t kUpdateLag = 4096;
constexpr uint64_t kStartMargin = 8192;
constexpr int kBitFifoDepth = 32;
constexpr int kCodeChips = 1023;
constexpr uint32_t kCodeNominal = 0x10000000u;
constexpr uint32_t kDopplerStep250Hz = 65600;
constexpr uint64_t kPeriodDopplerK = 11155759;
constexpr int64_t kAidK = 43577;
constexpr int kAidShift = 26;
constexpr int64_t kLog2Db = 197283;

// register reset values
constexpr uint32_t kIfStepReset = 0x40000000u;
constexpr uint32_t kPllPullInReset = 0xFFFF8000u;
constexpr uint32_t kPllTrackReset = 0xC0002700u;
constexpr uint32_t kFllGainReset = 0x00002900u;
constexpr uint32_t kDllGainReset = 0x041A0833u;
constexpr uint32_t kLockCfgReset = 0x0022A06Eu;
constexpr uint32_t kLockTimeReset = 0x00500096u;
constexpr uint32_t kPullInCfgReset = 0x78060BB8u;
constexpr uint32_t kCn0CfgReset = 0x010E0008u;
constexpr uint32_t kHitAgeReset = 8184000u;
constexpr uint32_t kMeasPeriodReset = 1636800u;
constexpr uint32_t kFifoCfgReset = 16u;

// register addresses
enum Address : uint32_t {
  kId = 0x000,
  kCtrl = 0x004,
  kStatus = 0x008,
  kIrqStatus = 0x00C,
  kIrqEnable = 0x010,
  kIfStep = 0x014,
  kPllPullIn = 0x018,
  kPllTrack = 0x01C,
  kFllGain = 0x020,
  kDllGain = 0x024,
  kLockCfg = 0x028,
  kLockTime = 0x02C,
  kPullInCfg = 0x030,
  kCn0Cfg = 0x034,
  kHitAge = 0x038,
  kMeasPeriod = 0x03C,
  kFifoCfg = 0x040,
  kFlags = 0x044,
  kDropCounts = 0x048,
  kFifoDrops = 0x04C,
  kStartG2 = 0x050,
  kStartSampleLo = 0x054,
  kStartSampleHi = 0x058,
  kStartCode = 0x05C,
  kStartCarrier = 0x060,
  kChCmd = 0x064,
  kPowerForce = 0x068,
  kBitData = 0x070,
  kBitPop = 0x074,
  kMeasTick = 0x080,
  kMeasCountLo = 0x084,
  kMeasCountHi = 0x088,
  kCountLo = 0x08C,
  kCountHi = 0x090,
  kChannelBase = 0x100,
  kChannelStride = 0x40,
};

enum ChannelOffset : uint32_t {
  kChStatus = 0x00,
  kChSource = 0x04,
  kChStartLo = 0x08,
  kChStartHi = 0x0C,
  kChEndLo = 0x10,
  kChEndHi = 0x14,
  kChCarrier = 0x18,
  kChCode = 0x1C,
  kMeasStatus = 0x20,
  kMeasChip = 0x24,
  kMeasCodeFrac = 0x28,
  kMeasEpochs = 0x2C,
  kMeasBits = 0x30,
  kMeasCycles = 0x34,
  kMeasPhase = 0x38,
  kMeasCarrier = 0x3C,
};

enum IrqBit {
  kIrqLock = 0,
  kIrqBitSync = 1,
  kIrqLoss = 2,
  kIrqMeas = 3,
  kIrqFifoLevel = 4,
  kIrqFifoFull = 5,
  kIrqHitDrop = 6,
  kIrqOverrun = 7,
  kIrqStartError = 8,
};

enum FlagBit {
  kFlagNoChannel = 0,
  kFlagBadPrn = 1,
  kFlagAhead = 2,
  kFlagTooOld = 3,
  kFlagStartLate = 4,
  kFlagStartBusy = 5,
  kFlagFifoFull = 6,
  kFlagPopEmpty = 7,
};

constexpr uint32_t channel_address(int channel, uint32_t offset) {
  return kChannelBase + kChannelStride * static_cast<uint32_t>(channel) + offset;
}

struct Hit {
  uint8_t prn;
  uint8_t seq;
  uint16_t code_phase;
  int16_t doppler;
  uint64_t start_count;
};

struct DumpEvent {
  int channel;
  uint64_t epoch;
  int generation;
  int ms;
  int32_t ie, qe, ip, qp, il, ql;
};

// one dump's loop result, the fields of the RES_* word
struct Result {
  uint32_t carrier, code;
  int generation;
  bool track, phase_lock, bit_sync;
  int bit_position;
  int cn0;
  bool loss, bit_valid, bit;
  uint16_t bit_index;
};

// sample = E + UPDATE_LAG; only dumps that commit
struct CommitEvent {
  int channel;
  uint64_t sample;
  Result result;
};

// count = the commit sample
struct BitPush {
  uint64_t count;
  uint32_t entry;
  bool dropped;
};

struct Tick {
  uint64_t count;
  uint32_t number;
};

struct StartEvent {
  int channel;
  uint64_t count;
  uint64_t start_sample;
  uint32_t code_frac, carrier, code_step, doppler_step;
  uint16_t g2;
  bool software;
  bool no_bits;
};


// loop arithmetic steps
struct Vectored {
  int32_t angle;
  int32_t magnitude;
};

Vectored vectoring(int64_t x, int64_t y);
int32_t divide(int64_t a, int64_t b);
void scale(int64_t* values, int count);
int64_t log_db(uint64_t u);
const std::array<int32_t, 64>& log_table();
const std::array<int16_t, 256>& cn0_bias_table();
int32_t block_error(int64_t ib, int64_t qb);
int32_t aid(uint32_t doppler_step);

// handoff
int g2_delay(int prn);
int prn_g2_state(int prn);
std::array<int8_t, kCodeChips> code_from_g2(uint16_t g2);

struct HitStart {
  uint64_t start_sample;
  uint32_t code_frac;
  uint32_t carrier;
  uint32_t code_step;
  uint32_t doppler_step;
  int steps;
};

HitStart hit_start(uint64_t start_count, uint32_t code_phase, int doppler, uint64_t accept_count,
                   uint32_t if_step);

class Model {
 public:
  Model();

  // all state to reset values; the next sample has count 0
  void fe_reset();

  // the next sample (counts 0, 1, 2, ... in order)
  void sample(uint8_t code);
  uint64_t count() const;

  // Bus and hit events name the count of the cycle in which they act on the
  // front end: write and read the register port's reg_req cycle of count n
  // (a read sees the state before sample n, a write changes registers after
  // sample n and its commands act from count n + 1), hit the handoff's
  // hit_take cycle of count n. The caller feeds every sample below n first.
  void write(uint64_t n, uint32_t address, uint32_t data, bool strobe_ok = true, bool* slverr = nullptr);
  uint32_t read(uint64_t n, uint32_t address, bool* slverr = nullptr);
  void hit(uint64_t n, const Hit& hit);

  // the irq register in the current cycle
  bool irq() const;

  // observation queues, appended in order; the caller pops what it has checked
  std::deque<DumpEvent> dumps;
  std::deque<CommitEvent> commits;
  std::deque<Result> results;
  std::deque<BitPush> bits;
  std::deque<Tick> ticks;
  std::deque<StartEvent> starts;

  // loop arithmetic alone, for a testbench of the loop engine
  struct LoopConfig {
    uint32_t if_step, pll_pull_in, pll_track, fll_gain, dll_gain, lock_cfg, lock_time, pull_in_cfg, cn0_cfg;
  };
  struct LoopState;
  static void loop_seed(LoopState& state, uint32_t doppler_step);
  static void loop_seed(LoopState& state, uint32_t doppler_step, bool no_bits);
  static Result loop_dump(LoopState& state, const LoopConfig& config, const DumpEvent& dump);

  // samples in bulk, the same as sample() on each
  void run(const uint8_t* codes, size_t count);

  // count of the start_valid cycle of a hit taken at count n after steps epoch steps
  static uint64_t hit_issue(uint64_t n, int steps) { return n + static_cast<uint64_t>(steps) + 2; }

  // queues are filled only while this is set
  bool record = true;

 private:
  enum ChannelState { kIdleState, kStarting, kRunning, kStopping };

  struct Pending {
    bool valid = false;
    uint64_t sample = 0;
    uint64_t period = 0;
    Result result{};
  };

  struct Channel;

  struct Write {
    bool valid = false;
    uint32_t address = 0;
    uint32_t data = 0;
    bool strobe_ok = true;
  };

  struct Issue {
    uint64_t count;
    int channel;
    StartEvent start;
    uint8_t prn, seq;
  };

  void cycle(uint8_t code);
  void quiet(const uint8_t* codes, size_t count);
  void correlate(int index, const uint8_t* codes, size_t count);
  void dump(int index, uint64_t epoch);
  void enter(uint64_t n);
  void take_hit(uint64_t n, const Hit& hit);
  void software_start(uint64_t n, int index);
  void stop(uint64_t n, int index);
  void tick(uint64_t n);
  void apply_write(uint64_t n, const Write& write);
  void push_bits(uint64_t n);
  bool channel_idle(int index) const;
  int lowest_free() const;
  uint64_t next_due() const;
  uint32_t channel_status(int index) const;
  uint32_t channel_read(int index, uint32_t offset) const;
  LoopConfig loop_config() const;
  void set_irq(int bit) { irq_events_ |= 1u << bit; }
  void set_flag(int bit) { flag_events_ |= 1u << bit; }

  uint64_t count_ = 0;
  bool irq_ = false;

  // registers
  uint32_t irq_status_ = 0, irq_enable_ = 0, if_step_ = 0;
  uint32_t pll_pull_in_ = 0, pll_track_ = 0, fll_gain_ = 0, dll_gain_ = 0;
  uint32_t lock_cfg_ = 0, lock_time_ = 0, pull_in_cfg_ = 0, cn0_cfg_ = 0;
  uint32_t hit_age_ = 0, meas_period_ = 0, fifo_cfg_ = 0, flags_ = 0;
  uint32_t drops_[4] = {0, 0, 0, 0};
  uint32_t fifo_drops_ = 0;
  uint32_t start_g2_ = 0, start_code_ = 0, start_carrier_ = 0, power_force_ = 0;
  uint64_t start_sample_ = 0;
  uint32_t meas_tick_ = 0;
  uint64_t meas_count_ = 0;
  uint32_t count_hi_ = 0;

  // events of the current cycle
  uint32_t irq_events_ = 0, flag_events_ = 0;
  uint32_t drop_events_[4] = {0, 0, 0, 0};
  uint32_t fifo_drop_events_ = 0;

  // commands and accesses of future cycles
  Write write_;
  uint64_t write_count_ = 0;
  bool hit_pending_ = false;
  uint64_t hit_count_ = 0;
  Hit hit_{};
  int64_t stop_channel_ = -1, start_channel_ = -1;
  bool meas_request_ = false;
  uint64_t command_count_ = 0;
  uint64_t next_tick_ = 0;
  std::vector<Issue> issues_;

  // bit FIFO
  std::deque<uint32_t> fifo_;
  bool pop_ = false;
  std::vector<std::pair<int, uint32_t>> entries_;

  std::vector<Channel> channels_;
  std::vector<std::array<uint32_t, 8>> meas_;
};

struct Model::LoopState {
  int64_t w = 0;
  int32_t ip_prev = 0, qp_prev = 0;
  int32_t lf = 1 << 22;
  bool ok = false, bad = false;
  bool block_active = false;
  int32_t ib = 0, qb = 0;
  uint32_t ab = 0;
  int32_t ih = 0, qh = 0;
  int32_t imax = 0, imin = 0;
  int32_t ibp = 0, maxp = 0, minp = 0;
  uint32_t abp = 0;
  int32_t ihp = 0, qhp = 0;
  int32_t average = 0;
  uint32_t pull_ms = 0, lock_count = 0, loss_count = 0;
  bool track = false;
  std::array<uint8_t, 20> histogram{};
  int best = 0, best_count = 0, second = 0;
  bool synced = false;
  bool no_bits = false;
  bool bit_active = false;
  int32_t bit_sum = 0;
  uint16_t bit_index = 0;
  uint64_t s1 = 0, s2 = 0;
  uint32_t cn0_count = 0;
  int cn0 = 0;
};

struct Model::Channel {
  ChannelState state = kIdleState;
  bool reserved = false;
  int generation = 0;
  bool overrun = false;

  // committed loop outputs
  bool track = false, phase_lock = false, bit_sync = false;
  int position = 0, cn0 = 0;
  uint64_t sync_period = 0;

  // start values and source
  uint64_t start_sample = 0, end_sample = 0, idle_at = 0;
  uint16_t g2 = 0;
  bool software = false, no_bits = false;
  uint8_t prn = 0, seq = 0;
  uint32_t f0 = 0, c0 = 0, r0 = 0;

  // oscillators and sums
  uint32_t phase = 0, cycles = 0, frac = 0, carrier = 0, code = 0;
  int chip = 0;
  uint64_t epochs = 0;
  int32_t sums[6] = {0, 0, 0, 0, 0, 0};
  std::array<int8_t, kCodeChips + 2> replica{};

  LoopState loop;
  Pending pending;
};

}  // namespace sacq::trk

#endif
