#include <cstdint>

#include "sacq_model.h"

namespace {

sacq_model::Frame model_input;
sacq_model::Frame model_output;

}  // namespace

extern "C" void tb_fft_model_input(int index, int re, int im) {
  if (index < 0 || index >= sacq_model::kFftSize) return;
  model_input[index].re = re;
  model_input[index].im = im;
}

// returns the frame's saturation flag
extern "C" int tb_fft_model_run(int schedule, int inverse) {
  const bool saturated =
      sacq_model::transform(model_input, static_cast<uint32_t>(schedule) & 0x7ff, inverse != 0, model_output);
  return saturated ? 1 : 0;
}

extern "C" void tb_fft_model_output(int position, int* re, int* im) {
  if (position < 0 || position >= sacq_model::kFftSize) {
    *re = 0;
    *im = 0;
    return;
  }
  *re = model_output[position].re;
  *im = model_output[position].im;
}
