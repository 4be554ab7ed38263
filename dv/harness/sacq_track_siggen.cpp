#include <algorithm>
#include <cstdio>
#include <fstream>
#include <iostream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "sacq_track_signal.h"

namespace {

void usage() {
  std::cerr
      << "usage: track_siggen [options]\n"
         "  --seed N            random seed (1)\n"
         "  --first N           first sample (0)\n"
         "  --samples N         number of samples (16368)\n"
         "  --ms M              number of samples in ms\n"
         "  --sat SPEC          prn=P[,cn0=DBHZ][,doppler=HZ][,rate=HZ/S][,code=CHIPS][,phase=CYCLES]\n"
         "                      [,offset=EPOCH][,bits=+-..][,on=N][,off=N], may repeat\n"
         "  --sigma S           noise standard deviation (1.0)\n"
         "  --threshold T       magnitude threshold in sigma (1.0)\n"
         "  --if HZ             intermediate frequency (4.092e6)\n"
         "  --no-noise          leave out the noise\n"
         "  --out PATH          samples, one byte per sample holding the 2-bit code\n"
         "  --truth PATH        satellite lines and truth lines (default standard output)\n"
         "  --truth-every N     a truth line per satellite every N samples (0, none)\n";
}

sacq::TrackSatellite parse_satellite(const std::string& text) {
  sacq::TrackSatellite satellite;
  std::stringstream stream(text);
  std::string field;
  while (std::getline(stream, field, ',')) {
    const size_t equal = field.find('=');
    const std::string key = field.substr(0, equal);
    const std::string value = equal == std::string::npos ? "" : field.substr(equal + 1);
    if (key == "prn") satellite.prn = std::stoi(value);
    else if (key == "cn0") satellite.cn0 = std::stod(value);
    else if (key == "doppler") satellite.doppler = std::stod(value);
    else if (key == "rate") satellite.doppler_rate = std::stod(value);
    else if (key == "code") satellite.code_phase = std::stod(value);
    else if (key == "phase") satellite.carrier_phase = std::stod(value);
    else if (key == "offset") satellite.bit_epoch_offset = std::stoi(value);
    else if (key == "on") satellite.on_sample = std::stoull(value);
    else if (key == "off") satellite.off_sample = std::stoull(value);
    else if (key == "bits") {
      for (char c : value) {
        if (c == '+' || c == '1') satellite.bits.push_back(1);
        else if (c == '-' || c == '0') satellite.bits.push_back(-1);
        else throw std::runtime_error("bits take + and - (or 1 and 0)");
      }
    } else {
      throw std::runtime_error("unknown satellite field " + key);
    }
  }
  return satellite;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t first = 0;
  uint64_t samples = sacq::kSamplesPerMs;
  uint64_t truth_every = 0;
  sacq::TrackConfig config;
  std::vector<sacq::TrackSatellite> satellites;
  std::string out_path, truth_path;

  try {
    for (int i = 1; i < argc; ++i) {
      const std::string option = argv[i];
      auto value = [&]() -> std::string {
        if (i + 1 >= argc) throw std::runtime_error(option + " needs a value");
        return argv[++i];
      };
      if (option == "--seed") seed = std::stoull(value());
      else if (option == "--first") first = std::stoull(value());
      else if (option == "--samples") samples = std::stoull(value());
      else if (option == "--ms") samples = std::stoull(value()) * sacq::kSamplesPerMs;
      else if (option == "--sat") satellites.push_back(parse_satellite(value()));
      else if (option == "--sigma") config.sigma = std::stod(value());
      else if (option == "--threshold") config.threshold = std::stod(value());
      else if (option == "--if") config.intermediate_frequency = std::stod(value());
      else if (option == "--no-noise") config.noise = false;
      else if (option == "--out") out_path = value();
      else if (option == "--truth") truth_path = value();
      else if (option == "--truth-every") truth_every = std::stoull(value());
      else if (option == "--help" || option == "-h") {
        usage();
        return 0;
      } else {
        throw std::runtime_error("unknown option " + option);
      }
    }

    sacq::TrackSignal signal(config, satellites, seed);

    // one byte per sample, the 2-bit front-end code in bits 1:0
    if (!out_path.empty()) {
      std::ofstream out(out_path, std::ios::binary);
      std::vector<uint8_t> block(1 << 20);
      for (uint64_t done = 0; done < samples; done += block.size()) {
        const size_t count = static_cast<size_t>(std::min<uint64_t>(block.size(), samples - done));
        signal.generate(first + done, count, block.data());
        out.write(reinterpret_cast<const char*>(block.data()), static_cast<std::streamsize>(count));
      }
      if (!out) throw std::runtime_error("cannot write " + out_path);
    }

    std::FILE* truth = truth_path.empty() ? stdout : std::fopen(truth_path.c_str(), "w");
    if (!truth) throw std::runtime_error("cannot write " + truth_path);
    std::fprintf(truth, "seed %llu first %llu samples %llu sigma %.6g threshold %.6g if %.3f noise %d\n",
                 static_cast<unsigned long long>(seed), static_cast<unsigned long long>(first),
                 static_cast<unsigned long long>(samples), config.sigma, config.threshold,
                 config.intermediate_frequency, config.noise ? 1 : 0);
    for (size_t s = 0; s < satellites.size(); ++s) {
      const sacq::TrackSatellite& t = satellites[s];
      std::fprintf(truth,
                   "satellite %zu prn %d cn0 %.3f amplitude %.9e doppler %.6f rate %.6f code %.9f phase %.9f "
                   "offset %d on %llu off %llu\n",
                   s, t.prn, t.cn0, signal.amplitude(static_cast<int>(s)), t.doppler, t.doppler_rate, t.code_phase,
                   t.carrier_phase, t.bit_epoch_offset, static_cast<unsigned long long>(t.on_sample),
                   static_cast<unsigned long long>(t.off_sample));
    }
    if (truth_every > 0) {
      for (uint64_t n = first; n < first + samples; n += truth_every) {
        for (size_t s = 0; s < satellites.size(); ++s) {
          const int index = static_cast<int>(s);
          std::fprintf(truth, "truth %llu %zu code %.9f carrier %.9f doppler %.6f bit %d index %ld\n",
                       static_cast<unsigned long long>(n), s, signal.code_phase(index, n),
                       signal.carrier_phase(index, n), signal.doppler(index, n), signal.bit(index, n),
                       signal.bit_index(index, n));
        }
      }
    }
    if (truth != stdout) std::fclose(truth);
  } catch (const std::exception& error) {
    std::cerr << "track_siggen: " << error.what() << "\n";
    usage();
    return 2;
  }
  return 0;
}
