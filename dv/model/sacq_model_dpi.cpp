#include <cstdio>
#include <exception>

#include "sacq_model.h"

using namespace sacq_model;

namespace {

Snapshot snapshot;
CodeRam code(64);
Config config;
JobOptions options{1, true, true};
JobTrace trace;
bool trace_valid = false;

Frame step_input;
Frame step_output;
Frame step_signal_spectrum;
Frame step_code_spectrum;
std::vector<uint32_t> step_cells(kFftSize, 0);
RowResult step_row;
FineResult fine;

bool frame_ok(int frame) { return trace_valid && frame >= 0 && frame < static_cast<int>(trace.frames.size()); }
bool row_ok(int row) { return trace_valid && row >= 0 && row < static_cast<int>(trace.rows.size()); }
bool index_ok(int k) { return k >= 0 && k < kFftSize; }
bool cell_ok(int e, int j) { return e >= 0 && e < kFineRows && j >= 0 && j < kFineTaps; }
bool candidate_ok(int rank) { return trace_valid && rank >= 0 && rank < static_cast<int>(trace.candidates.size()); }

unsigned low(uint64_t value) { return static_cast<unsigned>(value & 0xffffffffu); }
unsigned high(uint64_t value) { return static_cast<unsigned>(value >> 32); }

}  // namespace

extern "C" {

// state
void sacq_model_reset() {
  snapshot = Snapshot{};
  code = CodeRam(64);
  config = Config{};
  options = JobOptions{1, true, true};
  trace = JobTrace{};
  trace_valid = false;
  fine = FineResult{};
}

void sacq_model_set_sample(int n, int sample) {
  if (n < 0 || n >= kMaxBanks * kSamplesPerMs) return;
  if (static_cast<int>(snapshot.samples.size()) <= n) snapshot.samples.resize(n + 1, 0);
  snapshot.samples[n] = static_cast<uint8_t>(sample & 3);
}

void sacq_model_set_bank_word(int bank, int address, unsigned word0, unsigned word1, unsigned word2,
                              unsigned word3) {
  if (bank < 0 || bank >= kMaxBanks || address < 0 || address > 255) return;
  const uint32_t word[4] = {word0, word1, word2, word3};
  snapshot.load_bank_word(bank, address, word);
}

void sacq_model_set_filled(int banks) { snapshot.filled_banks = banks; }

void sacq_model_set_code_word(int slot, int word, unsigned value) {
  if (slot < 0 || slot >= static_cast<int>(code.slots.size()) || word < 0 || word >= kCodeWords) return;
  code.slots[slot][word] = value;
}

void sacq_model_set_config(unsigned if_step, unsigned scale_code, unsigned scale_signal, unsigned scale_inverse,
                           unsigned shifts, unsigned fine_threshold) {
  config.if_step = if_step;
  config.scale_code = scale_code & 0x7ff;
  config.scale_signal = scale_signal & 0x7ff;
  config.scale_inverse = scale_inverse & 0x7ff;
  config.set_shifts(shifts);
  config.fine_threshold = fine_threshold & 0xffff;
}

void sacq_model_set_candidates(int candidates) { config.candidates = static_cast<uint32_t>(candidates); }

void sacq_model_set_lanes(int lanes) { options.lanes = lanes == 2 ? 2 : 1; }

void sacq_model_keep_frames(int keep) { options.keep_frames = keep != 0; }

// whole job, returns the record kind or -1
int sacq_model_run_job(int seq, int prn, int slot, int center, int rows, int m, unsigned threshold) {
  Job job;
  job.seq = static_cast<uint32_t>(seq);
  job.prn = static_cast<uint32_t>(prn);
  job.slot = static_cast<uint32_t>(slot);
  job.center = center;
  job.rows = rows;
  job.m = m;
  job.threshold = threshold & 0xffff;
  try {
    run_job(snapshot, code, config, job, options, &trace);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "sacq_model_run_job: %s\n", error.what());
    trace_valid = false;
    return -1;
  }
  trace_valid = true;
  fine = trace.fine;
  return trace.record.kind();
}

unsigned sacq_model_abort_word0(int seq, int prn, int slot) {
  Job job;
  job.seq = static_cast<uint32_t>(seq);
  job.prn = static_cast<uint32_t>(prn);
  job.slot = static_cast<uint32_t>(slot);
  return abort_record(job).word[0];
}

unsigned sacq_model_record_word(int index) {
  return trace_valid && index >= 0 && index < kRecordWords ? trace.record.word[index] : 0;
}

unsigned sacq_model_sat_flags() { return trace_valid ? trace.sat_flags : 0; }

// frames in arrival order, both lanes interleaved
int sacq_model_frame_count() { return trace_valid ? static_cast<int>(trace.frames.size()) : 0; }
int sacq_model_frame_lane(int frame) { return frame_ok(frame) ? trace.frames[frame].lane : -1; }
int sacq_model_frame_type(int frame) { return frame_ok(frame) ? trace.frames[frame].type : -1; }
int sacq_model_frame_set(int frame) { return frame_ok(frame) ? trace.frames[frame].set : -1; }
int sacq_model_frame_block(int frame) { return frame_ok(frame) ? trace.frames[frame].block : -1; }
int sacq_model_frame_row(int frame) { return frame_ok(frame) ? trace.frames[frame].d : 0; }
int sacq_model_frame_saturated(int frame) { return frame_ok(frame) ? trace.frames[frame].saturated : 0; }
int sacq_model_frame_product_saturated(int frame) {
  return frame_ok(frame) ? trace.frames[frame].product_saturated : 0;
}
int sacq_model_frame_re(int frame, int position) {
  return frame_ok(frame) && index_ok(position) ? trace.frames[frame].data[position].re : 0;
}
int sacq_model_frame_im(int frame, int position) {
  return frame_ok(frame) && index_ok(position) ? trace.frames[frame].data[position].im : 0;
}

// rows in emission order
int sacq_model_row_count() { return trace_valid ? static_cast<int>(trace.rows.size()) : 0; }
int sacq_model_row_d(int row) { return row_ok(row) ? trace.rows[row].d : 0; }
int sacq_model_row_lane(int row) { return row_ok(row) ? trace.rows[row].lane : -1; }
unsigned sacq_model_row_peak(int row) { return row_ok(row) ? trace.rows[row].peak : 0; }
int sacq_model_row_lag(int row) { return row_ok(row) ? trace.rows[row].lag : 0; }
unsigned sacq_model_row_second(int row) { return row_ok(row) ? trace.rows[row].second : 0; }
int sacq_model_row_second_lag(int row) { return row_ok(row) ? trace.rows[row].second_lag : 0; }
unsigned sacq_model_row_sum_lo(int row) { return row_ok(row) ? low(trace.rows[row].sum) : 0; }
unsigned sacq_model_row_sum_hi(int row) { return row_ok(row) ? high(trace.rows[row].sum) : 0; }
int sacq_model_row_clipped(int row) { return row_ok(row) ? trace.rows[row].power_clipped : 0; }
int sacq_model_row_passes(int row) { return row_ok(row) ? trace.rows[row].passes : 0; }
unsigned sacq_model_row_cell(int row, int lag) {
  return row_ok(row) && index_ok(lag) && row < static_cast<int>(trace.cells.size()) ? trace.cells[row][lag] : 0;
}

int sacq_model_best_row() { return trace_valid ? trace.best_row : -1; }
int sacq_model_screen_passed() { return trace_valid ? trace.screen_passed : 0; }
int sacq_model_coarse_code_phase() { return trace_valid ? trace.coarse_code_phase : 0; }
int sacq_model_coarse_doppler() { return trace_valid ? trace.coarse_doppler : 0; }
unsigned sacq_model_noise_lo() { return trace_valid ? low(trace.noise) : 0; }
unsigned sacq_model_noise_hi() { return trace_valid ? high(trace.noise) : 0; }
int sacq_model_hit() { return trace_valid ? trace.hit : 0; }

// fine candidates in rank order, the winner's rank
int sacq_model_rank() { return trace_valid ? trace.rank : 0; }
int sacq_model_candidate_count() { return trace_valid ? static_cast<int>(trace.candidates.size()) : 0; }
int sacq_model_candidate_d(int rank) { return candidate_ok(rank) ? trace.candidates[rank].d : 0; }
int sacq_model_candidate_lag(int rank) { return candidate_ok(rank) ? trace.candidates[rank].lag : 0; }
int sacq_model_candidate_second(int rank) { return candidate_ok(rank) ? trace.candidates[rank].second : 0; }

// makes a candidate's fine bank the one that the fine functions below read
int sacq_model_select_fine(int rank) {
  if (!candidate_ok(rank)) return -1;
  fine = trace.fines[rank];
  return 0;
}

// fine bank, from the last job's winner, the selected candidate or the last fine step
int sacq_model_fine_ran() { return fine.ran; }
int sacq_model_fine_start() { return fine.start; }
unsigned sacq_model_fine_rate() { return fine.code_rate; }
unsigned sacq_model_fine_sum_lo(int e, int j) { return cell_ok(e, j) ? low(fine.sums[e][j]) : 0; }
unsigned sacq_model_fine_sum_hi(int e, int j) { return cell_ok(e, j) ? high(fine.sums[e][j]) : 0; }
unsigned sacq_model_fine_peak_lo() { return low(fine.peak); }
unsigned sacq_model_fine_peak_hi() { return high(fine.peak); }
int sacq_model_fine_row() { return fine.row; }
int sacq_model_fine_tap() { return fine.tap; }
int sacq_model_fine_code_phase() { return fine.code_phase; }
int sacq_model_fine_doppler() { return fine.fine_doppler; }

// single steps on the step buffers
void sacq_model_step_set_input(int k, int re, int im) {
  if (index_ok(k)) step_input[k] = Complex{re, im};
}
int sacq_model_step_output_re(int k) { return index_ok(k) ? step_output[k].re : 0; }
int sacq_model_step_output_im(int k) { return index_ok(k) ? step_output[k].im : 0; }

int sacq_model_step_resample_block(int block, unsigned step) {
  try {
    resample_block(snapshot, block, step, step_output);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "sacq_model_step_resample_block: %s\n", error.what());
    return -1;
  }
  return 0;
}

int sacq_model_step_resample_code(int slot) {
  if (slot < 0 || slot >= static_cast<int>(code.slots.size())) return -1;
  resample_code(code, slot, step_output);
  return 0;
}

int sacq_model_step_transform(unsigned schedule, int inverse) {
  return transform(step_input, schedule & 0x7ff, inverse != 0, step_output);
}

void sacq_model_step_set_signal_spectrum(int k, int re, int im) {
  if (index_ok(k)) step_signal_spectrum[k] = Complex{re, im};
}
void sacq_model_step_set_code_spectrum(int k, int re, int im) {
  if (index_ok(k)) step_code_spectrum[k] = Complex{re, im};
}

int sacq_model_step_multiply(int rotation, unsigned prod_shift) {
  return spectrum_multiply(step_signal_spectrum, step_code_spectrum, rotation, prod_shift & 0x1f, step_output);
}

// the step input holds one inverse frame in arrival order
int sacq_model_step_power(unsigned power_shift, int first_block) {
  try {
    return accumulate_power(step_input, power_shift & 0x1f, first_block != 0, step_cells);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "sacq_model_step_power: %s\n", error.what());
    return -1;
  }
}

void sacq_model_step_detect() { step_row = detect_row(step_cells); }
unsigned sacq_model_step_cell(int lag) { return index_ok(lag) ? step_cells[lag] : 0; }
unsigned sacq_model_step_peak() { return step_row.peak; }
int sacq_model_step_lag() { return step_row.lag; }
unsigned sacq_model_step_second() { return step_row.second; }
int sacq_model_step_second_lag() { return step_row.second_lag; }
unsigned sacq_model_step_sum_lo() { return low(step_row.sum); }
unsigned sacq_model_step_sum_hi() { return high(step_row.sum); }

int sacq_model_step_fine(int slot, int m, int start, int doppler, unsigned if_step) {
  try {
    fine_bank(snapshot, code, slot, m, start, doppler, if_step, fine);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "sacq_model_step_fine: %s\n", error.what());
    return -1;
  }
  return 0;
}

unsigned sacq_model_step_noise_lo(unsigned sum_lo, unsigned sum_hi) {
  return low(noise_figure((static_cast<uint64_t>(sum_hi) << 32) | sum_lo, config));
}
unsigned sacq_model_step_noise_hi(unsigned sum_lo, unsigned sum_hi) {
  return high(noise_figure((static_cast<uint64_t>(sum_hi) << 32) | sum_lo, config));
}

}  // extern "C"
