// paths are relative to the repository root
rtl/common/sacq_async_fifo.v
rtl/common/sacq_clock_gate.v
rtl/common/sacq_fifo.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/common/sacq_reset_sync.v
rtl/common/sacq_sample_counter.v
rtl/common/sacq_sync.v
rtl/capture/sacq_capture.v
rtl/capture/sacq_capture_core.v
rtl/capture/sacq_capture_fe.v
rtl/resampler/sacq_carrier_nco.v
rtl/resampler/sacq_nco_mix.v
rtl/resampler/sacq_resample_window.v
rtl/resampler/sacq_resampler.v
rtl/fft/sacq_fft.v
rtl/fft/sacq_fft_bf.v
rtl/fft/sacq_fft_delay.v
rtl/fft/sacq_fft_delay_ram.v
rtl/fft/sacq_fft_r22.v
rtl/fft/sacq_fft_twiddle.v
rtl/fft/sacq_fft_twiddle_rom.v
rtl/spectrum/sacq_spectrum.v
rtl/detector/sacq_detector.v
rtl/detector/sacq_row_buffer.v
rtl/detector/sacq_top6.v
rtl/fine/sacq_code_nco.v
rtl/fine/sacq_fine.v
rtl/fine/sacq_fine_carrier.v
rtl/fine/sacq_fine_cells.v
rtl/fine/sacq_fine_max.v
rtl/fine/sacq_fine_samples.v
rtl/seq/sacq_arb.v
rtl/seq/sacq_code_ram.v
rtl/seq/sacq_regs.v
rtl/seq/sacq_serial_multiplier.v
rtl/seq/sacq_frame_issue.v
rtl/seq/sacq_row_collect.v
rtl/seq/sacq_retire.v
rtl/seq/sacq_seq.v
rtl/seq/sacq_power.v
rtl/top/sacq_top.v
rtl/top/sacq_large.v
