#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "sacq_signal.h"

namespace {

void usage() {
  std::cerr
      << "usage: sacq_siggen [options]\n"
         "  --seed N            random seed (1)\n"
         "  --ms M              snapshot length in ms (4)\n"
         "  --samples N         snapshot length in samples\n"
         "  --signal SPEC       prn=P[,delay=S][,doppler=HZ][,cn0=DBHZ][,phase=RAD]\n"
         "                      [,edge=S][,nodata][,codefile=PATH], may repeat\n"
         "  --threshold T       magnitude threshold in sigma (1.0)\n"
         "  --span HZ           Doppler span for drawn Doppler (5000)\n"
         "  --no-noise          leave out the noise\n"
         "  --out PATH          samples, one byte per sample holding the 2-bit code\n"
         "  --hex PATH          snapshot RAM image, 32 hex digits per 128-bit word\n"
         "  --truth PATH        truth lines (default standard output)\n";
}

std::vector<uint8_t> read_code_file(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::vector<uint8_t> code;
  char c;
  while (file.get(c))
    if (c == '0' || c == '1') code.push_back(static_cast<uint8_t>(c - '0'));
  if (code.size() != static_cast<size_t>(sacq::kCodeLength))
    throw std::runtime_error(path + " must hold 1023 chips as 0 and 1");
  return code;
}

sacq::SignalSpec parse_signal(const std::string& text) {
  sacq::SignalSpec spec;
  std::string code_path;
  std::stringstream stream(text);
  std::string field;
  while (std::getline(stream, field, ',')) {
    const size_t equal = field.find('=');
    const std::string key = field.substr(0, equal);
    const std::string value = equal == std::string::npos ? "" : field.substr(equal + 1);
    if (key == "prn") spec.prn = std::stoi(value);
    else if (key == "delay") spec.code_delay = std::stod(value);
    else if (key == "doppler") spec.doppler = std::stod(value);
    else if (key == "cn0") spec.cn0 = std::stod(value);
    else if (key == "phase") spec.carrier_phase = std::stod(value);
    else if (key == "edge") spec.first_bit_edge = std::stol(value);
    else if (key == "nodata") spec.data = false;
    else if (key == "codefile") code_path = value;
    else throw std::runtime_error("unknown signal field " + key);
  }
  if (!code_path.empty()) spec.code = read_code_file(code_path);
  else spec.code = sacq::gold_code(spec.prn);
  return spec;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  sacq::SnapshotConfig config;
  std::vector<sacq::SignalSpec> signals;
  std::string out_path, hex_path, truth_path;

  try {
    for (int i = 1; i < argc; ++i) {
      const std::string option = argv[i];
      auto value = [&]() -> std::string {
        if (i + 1 >= argc) throw std::runtime_error(option + " needs a value");
        return argv[++i];
      };
      if (option == "--seed") seed = std::stoull(value());
      else if (option == "--ms") config.samples = std::stoul(value()) * sacq::kSamplesPerMs;
      else if (option == "--samples") config.samples = std::stoul(value());
      else if (option == "--signal") signals.push_back(parse_signal(value()));
      else if (option == "--threshold") config.threshold = std::stod(value());
      else if (option == "--span") config.doppler_span = std::stod(value());
      else if (option == "--no-noise") config.noise = false;
      else if (option == "--out") out_path = value();
      else if (option == "--hex") hex_path = value();
      else if (option == "--truth") truth_path = value();
      else if (option == "--help" || option == "-h") {
        usage();
        return 0;
      } else {
        throw std::runtime_error("unknown option " + option);
      }
    }

    std::vector<sacq::SignalTruth> truth;
    const std::vector<uint8_t> samples = sacq::generate(config, signals, seed, &truth);

    // one byte per sample, the 2-bit front-end code in bits 1:0
    if (!out_path.empty()) {
      std::ofstream out(out_path, std::ios::binary);
      out.write(reinterpret_cast<const char*>(samples.data()), static_cast<std::streamsize>(samples.size()));
      if (!out) throw std::runtime_error("cannot write " + out_path);
    }

    if (!hex_path.empty()) {
      std::FILE* hex = std::fopen(hex_path.c_str(), "w");
      if (!hex) throw std::runtime_error("cannot write " + hex_path);
      for (const sacq::RamWord& word : sacq::pack_snapshot(samples))
        std::fprintf(hex, "%016llx%016llx\n", static_cast<unsigned long long>(word[1]),
                     static_cast<unsigned long long>(word[0]));
      std::fclose(hex);
    }

    std::ofstream truth_file;
    if (!truth_path.empty()) truth_file.open(truth_path);
    std::ostream& truth_out = truth_path.empty() ? std::cout : truth_file;
    truth_out << "seed " << seed << " samples " << config.samples << " threshold " << config.threshold
              << " noise " << (config.noise ? 1 : 0) << "\n";
    for (const sacq::SignalTruth& t : truth) truth_out << sacq::truth_line(t) << "\n";
  } catch (const std::exception& error) {
    std::cerr << "sacq_siggen: " << error.what() << "\n";
    usage();
    return 2;
  }
  return 0;
}
