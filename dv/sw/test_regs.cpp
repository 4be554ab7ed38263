// Checks sw/sacq_regs.h against the register and record tables of the interface specification,
// typed here independently of the header and of the design.
#include "sacq_regs.h"

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <map>
#include <regex>
#include <set>
#include <string>

namespace {

int checks = 0;
int errors = 0;
std::set<std::string> checked;
std::map<std::string, int> mismatches;

void expect(const char *name, uint64_t seen, uint64_t expected, const std::string &where = "") {
  checked.insert(name);
  checks++;
  if (seen != expected) {
    errors++;
    if (++mismatches[name] <= 3)
      std::printf("test_regs: %s%s is 0x%llx, the specification gives 0x%llx\n", name, where.c_str(),
                  static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
  }
}

uint32_t mask(int width) { return width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1u; }

uint32_t random_state = 0x2545F491u;

uint32_t random_word() {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

// an extractor must return bits lsb to lsb + width - 1 of any word
template <typename Extract>
void expect_field(const char *name, Extract extract, int lsb, int width) {
  uint32_t words[] = {0xFFFFFFFFu, 0u, 1u << lsb, 1u << (lsb + width - 1), ~(mask(width) << lsb)};
  for (uint32_t word : words)
    expect(name, static_cast<uint32_t>(extract(word)), (word >> lsb) & mask(width), " of a pattern");
  for (int i = 0; i < 64; i++) {
    uint32_t word = random_word();
    expect(name, static_cast<uint32_t>(extract(word)), (word >> lsb) & mask(width), " of a random word");
  }
}

// the header's own names, so that a definition without a check fails
std::set<std::string> header_names(const char *path) {
  std::set<std::string> names;
  std::ifstream file(path);
  if (!file) {
    std::printf("test_regs: cannot read %s\n", path);
    errors++;
    return names;
  }
  std::regex define("^\\s*#\\s*define\\s+(SACQ_[A-Za-z0-9_]*)");
  std::smatch match;
  for (std::string line; std::getline(file, line);)
    if (std::regex_search(line, match, define)) names.insert(match[1]);
  names.erase("SACQ_REGS_H");
  if (names.empty()) {
    std::printf("test_regs: no definitions found in %s\n", path);
    errors++;
  }
  return names;
}

}  // namespace

#define EXPECT(name, expected) expect(#name, name, expected)
#define EXPECT_BIT(name, bit) expect(#name, name, 1ull << (bit))
#define EXPECT_FIELD(name, lsb, width) expect_field(#name, [](uint32_t word) { return name(word); }, lsb, width)

int main(int argc, char **argv) {
  // addresses
  EXPECT(SACQ_ID, 0x000);
  EXPECT(SACQ_CTRL, 0x004);
  EXPECT(SACQ_STATUS, 0x008);
  EXPECT(SACQ_IRQ_STATUS, 0x00C);
  EXPECT(SACQ_IRQ_ENABLE, 0x010);
  EXPECT(SACQ_CAPTURE_LEN, 0x014);
  EXPECT(SACQ_START_COUNT_LO, 0x018);
  EXPECT(SACQ_START_COUNT_HI, 0x01C);
  EXPECT(SACQ_IF_STEP, 0x020);
  EXPECT(SACQ_SCALE_CODE, 0x024);
  EXPECT(SACQ_SCALE_SIGNAL, 0x028);
  EXPECT(SACQ_SCALE_INVERSE, 0x02C);
  EXPECT(SACQ_SHIFTS, 0x030);
  EXPECT(SACQ_FINE_THRESHOLD, 0x034);
  EXPECT(SACQ_SAT_FLAGS, 0x038);
  EXPECT(SACQ_ERROR_FLAGS, 0x03C);
  EXPECT(SACQ_POWER_FORCE, 0x040);
  EXPECT(SACQ_CANDIDATES, 0x044);
  EXPECT(SACQ_JOB_CODE, 0x050);
  EXPECT(SACQ_JOB_SEARCH, 0x054);
  EXPECT(SACQ_JOB_THRESHOLD, 0x058);
  EXPECT(SACQ_JOB_PUSH, 0x05C);
  EXPECT(SACQ_RESULT_LEVEL, 0x060);
  EXPECT(SACQ_RESULT_POP, 0x064);
  EXPECT(SACQ_RESULT_WORDS, 5);
  for (int word = 0; word < 5; word++)
    expect("SACQ_RESULT_WORD", SACQ_RESULT_WORD(word), 0x070u + 4u * word, " of word " + std::to_string(word));
  EXPECT(SACQ_CODE_RAM, 0x2000);
  for (int slot = 0; slot < 64; slot++)
    for (int word = 0; word < 32; word++)
      expect("SACQ_CODE_WORD", SACQ_CODE_WORD(slot, word), 0x2000u + 128u * slot + 4u * word,
             " of slot " + std::to_string(slot) + " word " + std::to_string(word));

  // ID
  EXPECT_FIELD(SACQ_ID_VERSION, 0, 8);
  EXPECT_FIELD(SACQ_ID_BANKS, 8, 5);
  EXPECT_FIELD(SACQ_ID_LANES, 13, 3);
  EXPECT_FIELD(SACQ_ID_CODE_SLOTS, 16, 7);
  EXPECT(SACQ_ID_MAGIC, 0x5A);
  EXPECT(SACQ_ID_VERSION_VALUE, 2);

  // CTRL and STATUS
  EXPECT_BIT(SACQ_CTRL_CAPTURE_START, 0);
  EXPECT_BIT(SACQ_CTRL_ABORT, 1);
  EXPECT_BIT(SACQ_CTRL_PORT_ENABLE, 2);
  EXPECT_BIT(SACQ_STATUS_CAPTURE_RUNNING, 0);
  EXPECT_BIT(SACQ_STATUS_CAPTURE_IDLE, 1);
  EXPECT_BIT(SACQ_STATUS_BUSY, 2);
  EXPECT_BIT(SACQ_STATUS_ABORTING, 3);
  EXPECT_BIT(SACQ_STATUS_CAPTURED, 4);
  EXPECT_FIELD(SACQ_STATUS_QUEUE_LEVEL, 8, 6);
  EXPECT_FIELD(SACQ_STATUS_FILLED, 16, 16);

  // IRQ_STATUS and IRQ_ENABLE
  EXPECT_BIT(SACQ_IRQ_RESULT, 0);
  EXPECT_BIT(SACQ_IRQ_IDLE, 1);
  EXPECT_BIT(SACQ_IRQ_CAPTURE_DONE, 2);
  EXPECT_BIT(SACQ_IRQ_OVERFLOW, 3);
  EXPECT_BIT(SACQ_IRQ_ERROR, 4);
  EXPECT_BIT(SACQ_IRQ_ABORT_DONE, 5);
  EXPECT_BIT(SACQ_IRQ_SATURATION, 6);

  // reset values
  EXPECT(SACQ_IF_STEP_RESET, 0x40000000);
  EXPECT(SACQ_SCALE_CODE_RESET, 0x000);
  EXPECT(SACQ_SCALE_SIGNAL_RESET, 0x000);
  EXPECT(SACQ_SCALE_INVERSE_RESET, 0x03F);
  EXPECT(SACQ_SHIFTS_RESET, 0x0707);
  EXPECT(SACQ_FINE_THRESHOLD_RESET, 0x0628);
  EXPECT(SACQ_CANDIDATES_RESET, 4);

  // SHIFTS
  EXPECT_FIELD(SACQ_SHIFTS_PROD, 0, 5);
  EXPECT_FIELD(SACQ_SHIFTS_POWER, 8, 5);
  for (uint32_t prod = 0; prod < 32; prod++)
    for (uint32_t power = 0; power < 32; power++)
      expect("SACQ_SHIFTS_MAKE", SACQ_SHIFTS_MAKE(prod, power), (power << 8) | prod,
             " of " + std::to_string(prod) + ", " + std::to_string(power));

  // SAT_FLAGS and ERROR_FLAGS
  EXPECT_BIT(SACQ_SAT_CODE, 0);
  EXPECT_BIT(SACQ_SAT_SIGNAL, 1);
  EXPECT_BIT(SACQ_SAT_INVERSE, 2);
  EXPECT_BIT(SACQ_SAT_MULTIPLY, 3);
  EXPECT_BIT(SACQ_SAT_POWER, 4);
  EXPECT_BIT(SACQ_SAT_FIGURE, 5);
  EXPECT_BIT(SACQ_ERROR_START_REFUSED, 0);
  EXPECT_BIT(SACQ_ERROR_OVERFLOW, 1);
  EXPECT_BIT(SACQ_ERROR_FE_RESET, 2);
  EXPECT_BIT(SACQ_ERROR_PUSH_REFUSED, 3);
  EXPECT_BIT(SACQ_ERROR_POP_EMPTY, 4);
  EXPECT_BIT(SACQ_ERROR_CAPTURE_ERROR, 5);

  // POWER_FORCE, units 0 to 6 and RAM groups 16 to 19
  EXPECT_BIT(SACQ_FORCE_CAPTURE_CORE, 0);
  EXPECT_BIT(SACQ_FORCE_CAPTURE_FRONT_END, 1);
  EXPECT_BIT(SACQ_FORCE_RESAMPLER, 2);
  EXPECT_BIT(SACQ_FORCE_TRANSFORM, 3);
  EXPECT_BIT(SACQ_FORCE_SPECTRUM, 4);
  EXPECT_BIT(SACQ_FORCE_DETECTOR, 5);
  EXPECT_BIT(SACQ_FORCE_FINE, 6);
  EXPECT_BIT(SACQ_AWAKE_SNAPSHOT, 16);
  EXPECT_BIT(SACQ_AWAKE_CODE_RAM, 17);
  EXPECT_BIT(SACQ_AWAKE_SPECTRUM, 18);
  EXPECT_BIT(SACQ_AWAKE_TRANSFORM, 19);

  // CANDIDATES
  EXPECT(SACQ_CANDIDATES_MASK, 0x7);
  EXPECT(SACQ_CANDIDATES_MAX, 4);

  // job staging registers
  for (uint32_t slot = 0; slot < 64; slot++)
    for (uint32_t prn = 0; prn < 256; prn += 5)
      expect("SACQ_JOB_CODE_MAKE", SACQ_JOB_CODE_MAKE(slot, prn), (prn << 8) | slot,
             " of slot " + std::to_string(slot) + " PRN " + std::to_string(prn));
  for (int center = -128; center <= 127; center++)
    for (uint32_t rows = 0; rows < 32; rows += 3)
      for (uint32_t m = 0; m < 32; m += 5)
        expect("SACQ_JOB_SEARCH_MAKE", SACQ_JOB_SEARCH_MAKE(center, rows, m),
               (m << 16) | (rows << 8) | (static_cast<uint32_t>(center) & 0xFFu),
               " of CENTER " + std::to_string(center) + " ROWS " + std::to_string(rows) + " M " +
                   std::to_string(m));
  EXPECT(SACQ_MAX_ROWS, 21);

  // result record
  EXPECT(SACQ_KIND_HIT, 0);
  EXPECT(SACQ_KIND_MISS, 1);
  EXPECT(SACQ_KIND_ABORTED, 2);
  EXPECT(SACQ_KIND_CAPTURE_ERROR, 3);
  EXPECT_FIELD(SACQ_REC_PRN, 0, 8);
  EXPECT_FIELD(SACQ_REC_SLOT, 8, 6);
  EXPECT_FIELD(SACQ_REC_KIND, 14, 2);
  EXPECT_FIELD(SACQ_REC_SAT, 16, 1);
  EXPECT_FIELD(SACQ_REC_COARSE, 17, 1);
  EXPECT_FIELD(SACQ_REC_RANK, 18, 2);
  EXPECT_FIELD(SACQ_REC_SEQ, 24, 8);
  EXPECT_FIELD(SACQ_REC_CODE_PHASE, 0, 14);
  EXPECT_FIELD(SACQ_REC_SECOND_LAG, 0, 11);
  EXPECT_FIELD(SACQ_REC_SECOND_HIGH, 11, 21);
  EXPECT(SACQ_REC_SECOND_SHIFT, 7);
  for (int doppler = -32768; doppler <= 32767; doppler += 7) {
    uint32_t word = (static_cast<uint32_t>(doppler) << 16) | (random_word() & 0xFFFFu);
    expect("SACQ_REC_DOPPLER", static_cast<uint64_t>(static_cast<int64_t>(SACQ_REC_DOPPLER(word))),
           static_cast<uint64_t>(static_cast<int64_t>(doppler)), " of " + std::to_string(doppler));
  }

  // every definition of the header has been checked
  const char *path = argc > 1 ? argv[1] : "sw/sacq_regs.h";
  for (const std::string &name : header_names(path)) {
    checks++;
    if (!checked.count(name)) {
      errors++;
      std::printf("test_regs: %s is defined in %s but has no check\n", name.c_str(), path);
    }
  }

  std::printf("test_regs: %d checks of %zu names, %d errors: %s\n", checks, checked.size(), errors,
              errors == 0 ? "PASSED" : "FAILED");
  return errors == 0 ? 0 : 1;
}
