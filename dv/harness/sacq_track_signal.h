#ifndef SACQ_TRACK_SIGNAL_H
#define SACQ_TRACK_SIGNAL_H

#include <cstddef>
#include <cstdint>
#include <vector>

#include "sacq_signal.h"

namespace sacq {

// PRN 1-32 (GPS), 120-158 (SBAS) or 193-202 (QZSS)
// code_phase is in chips and carrier_phase in cycles, both at sample 0. Data
// bit k spans code epochs bit_epoch_offset + 20 (k - 1) to
// bit_epoch_offset + 20 k - 1, where epoch 0 is the first at or after sample 0.
// Bits past the end of the list are drawn from (seed, PRN, bit index).
struct TrackSatellite {
  int prn = 1;
  double cn0 = 40.0;
  double doppler = 0.0;
  double doppler_rate = 0.0;
  double code_phase = 0.0;
  double carrier_phase = 0.0;
  int bit_epoch_offset = 0;
  std::vector<int> bits;
  uint64_t on_sample = 0;
  uint64_t off_sample = UINT64_MAX;
};

struct TrackConfig {
  double sigma = 1.0;
  double threshold = 1.0;
  double intermediate_frequency = kIntermediateFrequency;
  bool noise = true;
};

// splitmix64 counter stream for the noise, used instead of Random because
// its mt19937_64 draw costs about three times as much
class NoiseStream {
 public:
  explicit NoiseStream(uint64_t seed = 0) : state_(seed) {}
  uint64_t next() {
    uint64_t x = (state_ += 0x9e3779b97f4a7c15ULL);
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
    return x ^ (x >> 31);
  }
  double uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }
  double normal();

 private:
  uint64_t state_;
};

// noise is drawn in blocks of kTrackNoiseBlock samples, each from its own
// generator seeded by (seed, block), so any block can be started on its own
constexpr uint64_t kTrackNoiseBlock = kSamplesPerMs;

class TrackSignal {
 public:
  TrackSignal(const TrackConfig& config, std::vector<TrackSatellite> satellites, uint64_t seed);

  // any first is allowed, but a call that does not continue the previous one
  // redraws the noise of its block up to first
  void generate(uint64_t first, size_t count, uint8_t* out);
  void synthesize(uint64_t first, size_t count, double* out);

  // truth at sample n, code and carrier phase continuous, the carrier without the IF
  double code_phase(int satellite, uint64_t n) const;
  double doppler(int satellite, uint64_t n) const;
  double carrier_phase(int satellite, uint64_t n) const;
  int bit(int satellite, uint64_t n) const;
  uint64_t epoch_sample(int satellite, long epoch) const;
  long bit_index(int satellite, uint64_t n) const;
  const std::vector<TrackSatellite>& satellites() const { return satellites_; }

  double amplitude(int satellite) const;
  // code epoch of sample n, -1 before epoch 0
  long epoch(int satellite, uint64_t n) const;
  int bit_value(int satellite, long index) const;
  const TrackConfig& config() const { return config_; }
  uint64_t seed() const { return seed_; }

 private:
  struct Channel {
    std::vector<double> chip_signs;
    double amplitude = 0.0;
    double first_epoch_chips = 0.0;
    uint64_t bit_stream = 0;
  };

  void add_satellite(int satellite, uint64_t first, size_t count, double* out) const;
  void add_noise(uint64_t first, size_t count, double* out);
  const Channel& channel(int satellite) const;

  TrackConfig config_;
  std::vector<TrackSatellite> satellites_;
  std::vector<Channel> channels_;
  uint64_t seed_;
  std::vector<double> cosine_;

  NoiseStream noise_;
  uint64_t noise_next_ = UINT64_MAX;
  std::vector<double> buffer_;
};

std::vector<uint8_t> code_chips(int prn);

// stage 1 is bit 9, so this is the bit reverse of the octal initial G2
// setting in the GPS interface specification tables
uint16_t g2_initial_state(int prn);
int g2_delay(int prn);

}  // namespace sacq

#endif
