// paths are relative to the repository root
-f rtl/models/models.f
rtl/common/sacq_async_fifo.v
rtl/common/sacq_clock_gate.v
rtl/common/sacq_fifo.v
rtl/common/sacq_ram_sp.v
rtl/common/sacq_reset_sync.v
rtl/common/sacq_sync.v
rtl/fft/sacq_fft.v
rtl/fft/sacq_fft_bf.v
rtl/fft/sacq_fft_delay.v
rtl/fft/sacq_fft_delay_ram.v
rtl/fft/sacq_fft_r22.v
rtl/fft/sacq_fft_twiddle.v
rtl/fft/sacq_fft_twiddle_rom.v
rtl/common/sacq_fifo_checker.sv
rtl/common/sacq_ram_checker.sv
rtl/fft/sacq_fft_checker.sv
dv/tb/fft/tb_fft.sv
