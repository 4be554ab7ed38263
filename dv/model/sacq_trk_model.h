#ifndef SACQ_TRK_MODEL_H
#define SACQ_TRK_MODEL_H

#include <cstdint>
#include <deque>

namespace sacq::trk {

// interface fixed for the testbenches; the model's internals are free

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
};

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
  static Result loop_dump(LoopState& state, const LoopConfig& config, const DumpEvent& dump);
};

}  // namespace sacq::trk

#endif
