#include "sacq_track_signal.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <string>

namespace sacq {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr uint64_t kNoiseStream = 1;
constexpr uint64_t kBitStream = 0x100;

// phases are recomputed exactly at every multiple of kSegment samples and
// stepped as polynomials in between, so a sample never depends on where a call starts
constexpr uint64_t kSegment = 4096;
constexpr int kCosineBits = 14;
constexpr int kCosineSize = 1 << kCosineBits;
constexpr int64_t kCosineMask = kCosineSize - 1;
constexpr double kPhaseBias = 1048576.0;
constexpr size_t kChunk = 65536;
constexpr int kMaxPeriods = 8;

constexpr int kGpsDelays[32] = {5,   6,   7,   8,   17,  18,  139, 140, 141, 251, 252,
                                254, 255, 256, 257, 258, 469, 470, 471, 472, 473, 474,
                                509, 512, 513, 514, 515, 516, 859, 860, 861, 862};
constexpr int kSbasDelays[39] = {145, 175, 52,  21,  237, 235, 886, 657, 634, 762,
                                 355, 1012, 176, 603, 130, 359, 595, 68,  386, 797,
                                 456, 499, 883, 307, 127, 211, 121, 118, 163, 628,
                                 853, 484, 289, 811, 202, 1021, 463, 568, 904};
constexpr int kQzssDelays[10] = {339, 208, 711, 189, 263, 537, 663, 942, 173, 900};

uint64_t mix(uint64_t x) { return NoiseStream(x).next(); }

uint64_t stream_seed(uint64_t seed, uint64_t stream, uint64_t index) {
  return mix(mix(mix(seed) ^ stream) + index);
}

long floor_div(long value, long divisor) {
  long q = value / divisor;
  return (value % divisor != 0 && (value < 0) != (divisor < 0)) ? q - 1 : q;
}

long double fraction(long double x) { return x - std::floor(x); }

// G1 and G2 outputs from all ones, stage 10 first
std::vector<uint8_t> lfsr_sequence(bool g2) {
  int stage[10];
  for (int& s : stage) s = 1;
  std::vector<uint8_t> out(kCodeLength);
  for (int t = 0; t < kCodeLength; ++t) {
    out[t] = static_cast<uint8_t>(stage[9]);
    const int feedback = g2 ? stage[1] ^ stage[2] ^ stage[5] ^ stage[7] ^ stage[8] ^ stage[9]
                            : stage[2] ^ stage[9];
    for (int i = 9; i > 0; --i) stage[i] = stage[i - 1];
    stage[0] = feedback;
  }
  return out;
}

// ziggurat of 256 layers for the unit normal (Marsaglia and Tsang, "The
// Ziggurat Method for Generating Random Variables")
constexpr int kLayers = 256;
constexpr double kTail = 3.6541528853610088;
constexpr double kLayerArea = 0.00492867323399;

struct Ziggurat {
  double edge[kLayers + 1];
  double height[kLayers + 1];

  Ziggurat() {
    edge[0] = kLayerArea / std::exp(-0.5 * kTail * kTail);
    edge[1] = kTail;
    for (int i = 1; i < kLayers - 1; ++i)
      edge[i + 1] = std::sqrt(-2.0 * std::log(kLayerArea / edge[i] + std::exp(-0.5 * edge[i] * edge[i])));
    edge[kLayers] = 0.0;
    for (int i = 0; i <= kLayers; ++i) height[i] = std::exp(-0.5 * edge[i] * edge[i]);
  }
};

}  // namespace

double NoiseStream::normal() {
  static const Ziggurat z;
  for (;;) {
    const uint64_t bits = next();
    const int layer = static_cast<int>(bits & 0xff);
    const double sign = (bits & 0x100) ? -1.0 : 1.0;
    const double x = static_cast<double>(bits >> 11) * 0x1.0p-53 * z.edge[layer];
    if (x < z.edge[layer + 1]) return sign * x;
    if (layer == 0) {
      double excess, depth;
      do {
        excess = -std::log(1.0 - uniform()) / kTail;
        depth = -std::log(1.0 - uniform());
      } while (2.0 * depth < excess * excess);
      return sign * (kTail + excess);
    }
    const double y = z.height[layer] + uniform() * (z.height[layer + 1] - z.height[layer]);
    if (y < std::exp(-0.5 * x * x)) return sign * x;
  }
}

int g2_delay(int prn) {
  if (prn >= 1 && prn <= 32) return kGpsDelays[prn - 1];
  if (prn >= 120 && prn <= 158) return kSbasDelays[prn - 120];
  if (prn >= 193 && prn <= 202) return kQzssDelays[prn - 193];
  throw std::invalid_argument("no C/A code for prn " + std::to_string(prn));
}

std::vector<uint8_t> code_chips(int prn) {
  const int delay = g2_delay(prn);
  const std::vector<uint8_t> g1 = lfsr_sequence(false);
  const std::vector<uint8_t> g2 = lfsr_sequence(true);
  std::vector<uint8_t> chips(kCodeLength);
  for (int t = 0; t < kCodeLength; ++t)
    chips[t] = g1[t] ^ g2[(t - delay + kCodeLength) % kCodeLength];
  return chips;
}

uint16_t g2_initial_state(int prn) {
  const int shifts = (kCodeLength - g2_delay(prn)) % kCodeLength;
  int stage[10];
  for (int& s : stage) s = 1;
  for (int k = 0; k < shifts; ++k) {
    const int feedback = stage[1] ^ stage[2] ^ stage[5] ^ stage[7] ^ stage[8] ^ stage[9];
    for (int i = 9; i > 0; --i) stage[i] = stage[i - 1];
    stage[0] = feedback;
  }
  uint16_t value = 0;
  for (int i = 0; i < 10; ++i) value = static_cast<uint16_t>((value << 1) | stage[i]);
  return value;
}

TrackSignal::TrackSignal(const TrackConfig& config, std::vector<TrackSatellite> satellites, uint64_t seed)
    : config_(config), satellites_(std::move(satellites)), seed_(seed) {
  const double noise_density = 2.0 * config_.sigma * config_.sigma / kSampleRate;
  for (const TrackSatellite& s : satellites_) {
    if (!(s.code_phase >= 0.0 && s.code_phase < kCodeLength))
      throw std::invalid_argument("code phase must be in [0, 1023)");
    if (s.bit_epoch_offset < 0 || s.bit_epoch_offset > 19)
      throw std::invalid_argument("bit epoch offset must be 0 to 19");
    Channel channel;
    for (uint8_t chip : code_chips(s.prn)) channel.chip_signs.push_back(chip ? -1.0 : 1.0);
    channel.amplitude = std::sqrt(2.0 * std::pow(10.0, s.cn0 / 10.0) * noise_density);
    channel.first_epoch_chips = s.code_phase > 0.0 ? kCodeLength : 0.0;
    channel.bit_stream = stream_seed(seed_, kBitStream, static_cast<uint64_t>(s.prn));
    channels_.push_back(channel);
  }

  cosine_.resize(kCosineSize);
  for (int i = 0; i < kCosineSize; ++i) cosine_[i] = std::cos(kTwoPi * i / kCosineSize);
}

const TrackSignal::Channel& TrackSignal::channel(int satellite) const {
  if (satellite < 0 || satellite >= static_cast<int>(channels_.size()))
    throw std::out_of_range("no satellite " + std::to_string(satellite));
  return channels_[satellite];
}

// truth
namespace {

long double seconds(uint64_t n) { return static_cast<long double>(n) / kSampleRate; }

long double code_phase_exact(const TrackSatellite& s, uint64_t n) {
  const long double t = seconds(n);
  const long double carrier = s.doppler * t + 0.5L * s.doppler_rate * t * t;
  return s.code_phase + static_cast<long double>(kChipRate) * (t + carrier / kCarrierFrequency);
}

long double carrier_phase_exact(const TrackSatellite& s, uint64_t n) {
  const long double t = seconds(n);
  return s.carrier_phase + s.doppler * t + 0.5L * s.doppler_rate * t * t;
}

}  // namespace

double TrackSignal::amplitude(int satellite) const { return channel(satellite).amplitude; }

double TrackSignal::code_phase(int satellite, uint64_t n) const {
  channel(satellite);
  return static_cast<double>(code_phase_exact(satellites_[satellite], n));
}

double TrackSignal::doppler(int satellite, uint64_t n) const {
  channel(satellite);
  const TrackSatellite& s = satellites_[satellite];
  return static_cast<double>(s.doppler + s.doppler_rate * seconds(n));
}

double TrackSignal::carrier_phase(int satellite, uint64_t n) const {
  channel(satellite);
  return static_cast<double>(carrier_phase_exact(satellites_[satellite], n));
}

long TrackSignal::epoch(int satellite, uint64_t n) const {
  const Channel& c = channel(satellite);
  const long period = static_cast<long>(std::floor(code_phase_exact(satellites_[satellite], n) / kCodeLength));
  return period - static_cast<long>(c.first_epoch_chips / kCodeLength);
}

long TrackSignal::bit_index(int satellite, uint64_t n) const {
  return floor_div(epoch(satellite, n) - satellites_.at(satellite).bit_epoch_offset, 20) + 1;
}

int TrackSignal::bit_value(int satellite, long index) const {
  const Channel& c = channel(satellite);
  const std::vector<int>& bits = satellites_[satellite].bits;
  if (index >= 0 && index < static_cast<long>(bits.size())) return bits[index] < 0 ? -1 : 1;
  return (mix(c.bit_stream + static_cast<uint64_t>(index)) >> 63) ? -1 : 1;
}

int TrackSignal::bit(int satellite, uint64_t n) const { return bit_value(satellite, bit_index(satellite, n)); }

uint64_t TrackSignal::epoch_sample(int satellite, long epoch) const {
  const Channel& c = channel(satellite);
  const TrackSatellite& s = satellites_[satellite];
  if (epoch < 0) throw std::invalid_argument("epochs before epoch 0 have no sample");
  const long double target = c.first_epoch_chips + static_cast<long double>(kCodeLength) * epoch;

  // code phase is code_phase + a n + b n^2, solved in the form that keeps precision for small b
  const long double rate = static_cast<long double>(kChipRate) / kSampleRate;
  const long double a = rate * (1.0L + s.doppler / static_cast<long double>(kCarrierFrequency));
  const long double b = rate * s.doppler_rate / (2.0L * kCarrierFrequency * kSampleRate);
  const long double span = target - s.code_phase;
  const long double discriminant = a * a + 4.0L * b * span;
  if (discriminant < 0.0L) throw std::domain_error("code phase never reaches the epoch");
  const long double root = 2.0L * span / (a + std::sqrt(discriminant));
  uint64_t n = root <= 0.0L ? 0 : static_cast<uint64_t>(std::ceil(root));

  while (code_phase_exact(s, n) < target) ++n;
  while (n > 0 && code_phase_exact(s, n - 1) >= target) --n;
  return n;
}

// samples
void TrackSignal::add_satellite(int satellite, uint64_t first, size_t count, double* out) const {
  const TrackSatellite& s = satellites_[satellite];
  const Channel& c = channels_[satellite];
  const uint64_t begin = std::max(first, s.on_sample);
  const uint64_t end = std::min(first + count, s.off_sample);
  if (begin >= end) return;

  const long double if_ratio = static_cast<long double>(config_.intermediate_frequency) / kSampleRate;
  const double c2 = s.doppler_rate / (2.0 * kSampleRate * kSampleRate);
  const double k2 = kChipRate * s.doppler_rate / (2.0 * kCarrierFrequency * kSampleRate * kSampleRate);
  const long first_epoch = static_cast<long>(c.first_epoch_chips / kCodeLength);
  const double* chips = c.chip_signs.data();
  const double* cosine = cosine_.data();

  for (uint64_t start = begin / kSegment * kSegment; start < end; start += kSegment) {
    // exact state at the segment start
    const long double code = code_phase_exact(s, start);
    const long double period = std::floor(code / kCodeLength);
    const double d0 = static_cast<double>(code - period * kCodeLength);
    const double c0 = static_cast<double>(
        fraction(fraction(if_ratio * start) + fraction(carrier_phase_exact(s, start))));
    const double frequency = s.doppler + s.doppler_rate * static_cast<double>(seconds(start));
    const double c1 = (config_.intermediate_frequency + frequency) / kSampleRate;
    const double k1 = kChipRate * (1.0 + frequency / kCarrierFrequency) / kSampleRate;

    // data sign of each code period the segment reaches
    const double last = static_cast<double>(kSegment);
    const int periods = static_cast<int>((d0 + last * (k1 + last * k2)) / kCodeLength) + 2;
    if (periods > kMaxPeriods || k1 <= 0.0) throw std::domain_error("code rate out of range");
    double weight[kMaxPeriods];
    for (int m = 0; m < periods; ++m) {
      const long epoch = static_cast<long>(period) + m - first_epoch;
      const long index = floor_div(epoch - s.bit_epoch_offset, 20) + 1;
      weight[m] = c.amplitude * bit_value(satellite, index);
    }

    const uint64_t j0 = std::max(begin, start) - start;
    const uint64_t j1 = std::min(end, start + kSegment) - start;
    double* sample = out + (start - first);
    for (uint64_t j = j0; j < j1; ++j) {
      const double step = static_cast<double>(j);
      const double phase = c0 + step * (c1 + step * c2);
      const int64_t angle = static_cast<int64_t>((phase + kPhaseBias) * kCosineSize + 0.5) & kCosineMask;
      const int chip = static_cast<int>(d0 + step * (k1 + step * k2));
      const int m = chip / kCodeLength;
      sample[j] += weight[m] * chips[chip - m * kCodeLength] * cosine[angle];
    }
  }
}

void TrackSignal::add_noise(uint64_t first, size_t count, double* out) {
  const uint64_t end = first + count;
  uint64_t n = first;
  while (n < end) {
    const uint64_t block = n / kTrackNoiseBlock;
    if (n != noise_next_ || n % kTrackNoiseBlock == 0) {
      noise_ = NoiseStream(stream_seed(seed_, kNoiseStream, block));
      for (uint64_t k = block * kTrackNoiseBlock; k < n; ++k) noise_.normal();
    }
    const uint64_t stop = std::min(end, (block + 1) * kTrackNoiseBlock);
    for (; n < stop; ++n) out[n - first] += config_.sigma * noise_.normal();
    noise_next_ = n;
  }
}

void TrackSignal::synthesize(uint64_t first, size_t count, double* out) {
  std::fill(out, out + count, 0.0);
  for (int i = 0; i < static_cast<int>(satellites_.size()); ++i) add_satellite(i, first, count, out);
  if (config_.noise) add_noise(first, count, out);
}

void TrackSignal::generate(uint64_t first, size_t count, uint8_t* out) {
  const double threshold = config_.threshold * config_.sigma;
  for (size_t done = 0; done < count; done += kChunk) {
    const size_t size = std::min(kChunk, count - done);
    buffer_.resize(size);
    synthesize(first + done, size, buffer_.data());
    const std::vector<uint8_t> codes = quantize(buffer_, threshold);
    std::copy(codes.begin(), codes.end(), out + done);
  }
}

}  // namespace sacq
