// paths are relative to the repository root
rtl/common/sacq_fifo_checker.sv
rtl/common/sacq_ram_checker.sv
rtl/common/sacq_idle_checker.sv
rtl/common/sacq_idle_sleep_checker.sv
rtl/capture/sacq_capture_checker.sv
rtl/capture/sacq_capture_idle_checker.sv
rtl/resampler/sacq_resampler_checker.sv
rtl/resampler/sacq_resampler_idle_checker.sv
rtl/fft/sacq_fft_checker.sv
rtl/fft/sacq_fft_idle_checker.sv
rtl/spectrum/sacq_spectrum_checker.sv
rtl/spectrum/sacq_spectrum_idle_checker.sv
rtl/detector/sacq_detector_checker.sv
rtl/detector/sacq_detector_idle_checker.sv
rtl/fine/sacq_fine_checker.sv
rtl/fine/sacq_fine_idle_checker.sv
rtl/seq/sacq_seq_checker.sv
rtl/seq/sacq_regs_checker.sv
rtl/seq/sacq_power_checker.sv
