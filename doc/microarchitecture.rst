Stresa-ACQ microarchitecture
============================

The block is split into units that pass frames, commands and results over narrow, registered interfaces. Every unit runs on ``clk`` except the front-end half of the capture, which runs on ``fe_clk``. The widths, fields and constants named here are defined once in ``rtl/include/sacq_defs.vh``.

.. code-block:: text

   fe_clk | clk
   front end -> capture -- async FIFO --> capture core side -> sacq_arb -> snapshot banks (1 per ms)
                                                                 |     \
   APB -> sacq_regs -> code RAM (sacq_code_ram) -------------> resampler   fine bank (sacq_fine)
            |  job queue, result FIFO, result port, irq          |              |
            |                                       lane 0 (and lane 1 in the large build)
            |                                   FFT <- spectrum multiply      |
            |                                    |  \-> spectrum RAMs         |
            |                                    +--> detector (row buffer)   |
            +----- sacq_seq: job start, frame issue, rows, handoff, fine control, retire

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Capture
     - ``sacq_capture`` (``sacq_capture_fe``, ``sacq_capture_core``)
     - Sample counter, start/stop handshake, async FIFO, bank word packing, filled flags, overflow
   * - Snapshot
     - ``sacq_arb``
     - One 256 x 128 RAM per bank, per-bank arbitration (capture writer, coarse reader, fine reader)
   * - Registers
     - ``sacq_regs``, ``sacq_code_ram``
     - APB4 slave, registers, job queue, result FIFO, result port register, irq, code RAM and its arbiter
   * - Sequencer
     - ``sacq_seq`` (``sacq_frame_issue``, ``sacq_row_collect``)
     - Job start, frame order and issue, spectrum scoreboard use, best row and candidates, screen, two-entry handoff, fine control, noise figure, retire, abort
   * - Resampler
     - ``sacq_resampler``
     - Carrier NCOs, 3-bit mixers, accumulate-and-dump, code path
   * - Transform
     - ``sacq_fft`` (one per lane)
     - 2,048-point radix-2^2 single-path delay-feedback FFT, descriptor FIFO, saturation
   * - Spectrum
     - ``sacq_spectrum`` (one per lane)
     - Code spectrum (lane 0), M signal banks, written flags, rotation, conjugate multiply
   * - Detector
     - ``sacq_detector`` (one per lane)
     - Power, row buffer, top-6 list, row result
   * - Fine bank
     - ``sacq_fine``
     - Code NCO, 35-tap delay line, 3 carrier NCOs, 105 complex accumulators, sums, best cell
   * - Power
     - ``sacq_power``
     - Clock enables and RAM sleep from always-on state

Conventions
-----------

Every interface below is in the ``clk`` domain. A valid/ready pair transfers in a cycle where both are high, and the sender holds its data stable while valid waits for ready. The one exception is the record that the retirement stage offers to the result FIFO: an abort turns a record still waiting for ready into that job's aborted record, because the job's record has not been accepted and it must retire as aborted. A "start" is a one-cycle pulse. Frames are 2,048 samples in 2,048 consecutive cycles with ``first`` on the first and ``last`` on the last sample. Every unit with state has a ``flush`` input: while ``flush`` is high the unit drops all work in flight and returns to idle within 16 cycles (the transform within 2,200), and it accepts nothing. The common FIFOs (``sacq_fifo`` and ``sacq_async_fifo``) hold ``s_ready`` low while their write side is in reset or flushed, because a producer can still offer a word then, such as a read response that returns after a flush or a front-end word in the cycle the crossing enters reset. No producer offers such a word again. ``busy`` outputs are high while a unit holds any valid data or pending command, for the power controller and for abort completion. A unit with RAMs has a ``sleep`` input and an ``awake`` output, and must not be given work while ``awake`` is low. Descriptors (``m_tag``, ``m_inverse``, ``m_schedule``) are valid with every sample of a frame.

Operands are held while they carry nothing. The address, data and enable inputs of every RAM and the data inputs of the gated units keep their value in every cycle without a transfer on them, so idle logic and idle RAM pins do not toggle. A value may change only in a cycle that carries a transfer, and it then stays until the next one. A sender meets it by loading its output registers only with a transfer, and a RAM user by giving each RAM its own access registers (``sacq_ram_access``, described under Memories), so that RAMs never share a moving address or data register.

.. list-table::
   :header-rows: 1

   * - Port
     - Transfer
   * - RAM ``addr`` and ``we`` (``sacq_ram_sp``)
     - ``ce``
   * - RAM ``wdata``
     - ``ce`` and ``we``
   * - Transform output at the spectrum unit (``s_*``)
     - ``s_valid`` (forward samples)
   * - Inverse frame fields at the spectrum unit (``frame_*``)
     - ``frame_start``
   * - Code spectrum at the lane 1 spectrum unit (``s_code_re``, ``s_code_im``)
     - The cycle in which lane 1 registers its own signal read data
   * - Transform output at the detector (``s_*``)
     - ``s_valid`` (inverse samples)
   * - Front-end word into the capture FIFO
     - FIFO write valid
   * - FIFO word into the capture core half
     - FIFO ``m_valid``
   * - Capture bank writes (``m_wr_bank``, ``m_wr_addr``, ``m_wr_data``)
     - ``m_wr_valid``
   * - Transform input (``s_*`` at ``sacq_fft``)
     - ``s_valid``
   * - Transform output sets (``m_forward_*``, ``m_inverse_*``)
     - That set's own valid

The front-end sample pin is outside the rule, because the front end drives a new sample in every ``fe_clk`` cycle. The checkers sample each port on its unit's own clock, so a change while that clock is stopped is seen at its next edge. The RAM checker has no reset and checks every cycle, and the unit checkers skip the first cycle after a reset or a flush of their unit.

Frame issue
-----------

Producers (the resampler for code and forward frames, the spectrum unit for inverse frames) drive the transform input through a multiplexer selected by the producer's valid, because exactly one producer is active per lane at a time. In cycles without a valid sample the lane repeats its last sample, so the transform input holds between frames. A producer raises ``ready`` when it can deliver a whole frame without a gap. After a start pulse in cycle ``t``, it drives the frame in cycles ``t + LAT`` to ``t + LAT + 2,047``, with ``LAT = RESAMPLER_LATENCY`` or ``SPECTRUM_LATENCY``. The sequencer starts the next frame so that its first sample follows the previous frame's last sample, which keeps the transform busy in every cycle across rows and jobs. Every start carries the frame's descriptor (``TAG_*`` fields), its inverse flag and its 11-bit schedule, which the producer loads into its output register with the frame's first sample and holds there through its last.

The frame order of a job is, per lane:

- small build: the code frame, set A's forward frames for blocks 0 to M-1, the inverse frames of every even row (d ascending, blocks 0 to M-1 each), then, when the job has odd rows, set B's forward frames and the inverse frames of every odd row,
- large build: the code frame on lane 0, then the forward frames of blocks 0 to M-1 on both lanes at once (lane 0 set A, lane 1 set B, from one resampler pass with two mixers), then inverse frames in rounds: round ``i`` gives lane 0 its ``i``-th even row and lane 1 its ``i``-th odd row, blocks 0 to M-1, both lanes started in the same cycle. A lane without an ``i``-th row stays idle in that round.

Spectrum banks are written at the transform output, long after their frame entered, and read at the transform input. Each bank (and the code spectrum) has a written flag in the spectrum unit. The sequencer clears a bank's flag when it starts the forward frame that will rewrite it, and the spectrum unit sets it when that frame's last output sample is written. An inverse frame starts only when the flags of its bank and of the code spectrum are set, in every lane that takes part. Because frames enter the transform in order, a bank is only rewritten after every frame that reads it has entered.

A job starts when it is at the head of the queue with its banks filled, a handoff entry can be reserved, and the previous job's last inverse frame has been started on every lane. Its configuration is sampled then and kept per job: the schedule and the power shift travel with each frame, and the shifts, IF step, fine threshold and candidate count travel with the job through the handoff to the fine step and retirement.

Interfaces
----------

Capture (``sacq_capture``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``cap_start``, ``cap_stop``
     - in
     - 1
     - Start (ignored unless ``cap_idle``), stop (abort)
   * - ``cap_len``
     - in
     - 5
     - Snapshot length in ms, sampled with an accepted start
   * - ``cap_idle``
     - out
     - 1
     - No capture or handshake in progress and the crossing is out of reset
   * - ``cap_running``
     - out
     - 1
     - Capture accepted and words still expected
   * - ``cap_filled``
     - out
     - ``BANKS``
     - Bank complete, cleared by an accepted start
   * - ``cap_done``, ``cap_overflow``, ``cap_fe_reset``
     - out
     - 1
     - Pulses: normal end, overflow, ended by a front-end reset
   * - ``cap_start_count``, ``cap_count_valid``
     - out
     - 64, 1
     - Start count of the current or last capture
   * - ``m_wr_valid``, ``m_wr_ready``, ``m_wr_bank``, ``m_wr_addr``, ``m_wr_data``
     - out/in
     - 1, 1, 4, 8, 128
     - Bank word writes to ``sacq_arb``
   * - ``test_en``, ``force_core``, ``force_fe``
     - in
     - 1
     - Clock gates forced open (test, and ``POWER_FORCE`` bits 0 and 1)

Snapshot banks (``sacq_arb``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three ports: ``s_wr_*`` from the capture (highest priority), ``s_crs_*`` for the resampler and ``s_fin_*`` for the fine bank (lowest). A read port has ``valid``, ``ready``, ``bank`` (4 bits), ``addr`` (8 bits) and returns ``rvalid`` with ``rdata`` (128 bits) exactly ``BANK_READ_LATENCY + 1`` (3) cycles after the accepted request, in order. Between returns a port holds its last word (zero after reset) in its own 128-bit register, because a bank's read register also serves the other reader. Requests to different banks in one cycle are all granted. Sample ``k`` of a bank word sits in bits ``[2k+1:2k]``, bit ``2k+1`` being the sign, and word 255 holds 48 samples with zeros above them. ``sleep`` has one bit per bank, and a request to a sleeping or waking bank waits.

Code RAM (``sacq_code_ram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two read ports, ``s_rs_*`` (resampler) and ``s_fin_*`` (fine bank), each with ``valid``, ``ready``, ``slot`` (6 bits) and ``word`` (5 bits), returning ``rvalid`` and ``rdata`` (32 bits) 3 cycles after the grant, in order. Each port, the APB one included, holds its last word (zero after reset) in its own register between returns. The APB port from ``sacq_regs`` has the lowest priority.

Resampler (``sacq_resampler``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_cmd_valid``, ``s_cmd_ready``
     - in/out
     - 1
     - One command per frame (or per pair of frames in the large build)
   * - ``s_cmd_code``, ``s_cmd_slot``, ``s_cmd_block``
     - in
     - 1, 6, 4
     - Code frame from a slot, or forward frames of a bank
   * - ``s_cmd_step_a``, ``s_cmd_step_b``
     - in
     - 32
     - Carrier steps of set A and set B
   * - ``frame_ready``, ``frame_start``
     - out/in
     - 1
     - Whole frame available, start pulse
   * - ``frame_tag_a``, ``frame_tag_b``, ``frame_schedule``
     - in
     - ``TAG_W``, ``TAG_W``, 11
     - Descriptors with the start (lane 0, lane 1)
   * - ``m_valid``, ``m_first``, ``m_last``
     - out
     - 1
     - Output frame timing
   * - ``m_re_a``, ``m_im_a``, ``m_re_b``, ``m_im_b``, ``m_tag_a``, ``m_tag_b``, ``m_schedule``
     - out
     - 16, ..., 11
     - Lane 0 and lane 1 samples and descriptors
   * - read ports to ``sacq_arb`` and ``sacq_code_ram``
     -
     -
     - As above

Within a pass the blocks come in order from 0, so the carrier phase runs on from block to block, and it restarts at ``n = 0`` with block 0.

Each carrier oscillator (``sacq_carrier_nco``, one per set) keeps one 32-bit phase per window position, 0 to 7 steps apart, and advances them all by 8 steps per output (7 at the short window of every 128th output). The increment is chosen a cycle ahead from the walk's next state and is zero while the walk stands. Each phase is split into two 16-bit halves so that a stage holds one 16-bit carry chain: the low half runs one cycle ahead, adding the increment of the next cycle, and registers its carry, and the high half adds that carry and the registered high half of the increment, so it holds the phase of the current cycle. A restart loads the high half with the position's multiple of the step and the low half with that multiple plus the next increment (8 steps, or none when the walk does not advance), with the carry of that sum formed from multiples of the step up to 15. The outputs are the top three bits of each high half, cycle for cycle those of an unsplit 32-bit accumulator, which ``make formal`` proves by a miter against the earlier form (``dv/formal/miter_carrier_nco.sv``).

Transform (``sacq_fft``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_valid``, ``s_first``
     - in
     - 1
     - Input sample, first sample of a frame
   * - ``s_re``, ``s_im``
     - in
     - 16
     - Input sample
   * - ``s_tag``, ``s_inverse``, ``s_schedule``
     - in
     - ``TAG_W``, 1, 11
     - Descriptor, read with ``s_first``
   * - ``m_forward_valid``, ``m_forward_first``, ``m_forward_last``
     - out
     - 1
     - Forward frame output timing
   * - ``m_forward_index``
     - out
     - 11
     - Arrival position ``p``
   * - ``m_forward_re``, ``m_forward_im``
     - out
     - 16
     - Output sample
   * - ``m_forward_tag``
     - out
     - ``TAG_W``
     - Descriptor of the frame
   * - ``m_forward_sat``
     - out
     - 1
     - With ``m_forward_last``, the frame saturated
   * - ``m_inverse_valid`` ... ``m_inverse_sat``
     - out
     - as above
     - The same set for inverse frames

Forward frames leave on the ``m_forward_*`` set, which feeds the spectrum unit, and inverse frames on the ``m_inverse_*`` set, which feeds the detector. A set loads only with the samples of its own frames and keeps its last sample, with its ``first``, ``last`` and ``sat`` flags, until its next frame, so every field is read with its own valid. At most one set is valid in a cycle. The pipeline advances every cycle while it holds valid data, so gaps between frames are allowed and a frame leaves ``FFT_LATENCY`` (2,095) cycles after it entered, at one sample per cycle. There is no back-pressure. ``flush`` and ``busy`` as in Conventions.

The input ports hold between samples. In each lane ``sacq_top`` passes the sample of whichever producer is valid and otherwise repeats the last sample from a copy register, because the idle producer's outputs still move (the spectrum unit returns its outputs to zero after a frame, and the lane 1 resampler outputs change with frames that lane 1 does not take).

The latency is the input and output registers, the 2,047 cycles of the delay lines, one cycle for each of the 11 butterflies and 7 for each of the 5 twiddle multipliers. A twiddle multiplier forms the product of ``(a, b)`` and ``(c, d)`` from three real products, ``re = c (a + b) - b (c + d)`` and ``im = c (a + b) + a (d - c)``, which are exact in integers, so the result is the specified one. It takes one cycle for the table, one for the signs, one for the operand sums, one for the partial products, one for the products, one for the sums and one for rounding and saturation. Each operand register feeds one multiply, which keeps its fan-out low enough for the clock.

The input register and the data registers of the butterflies and twiddle multipliers load only with a valid sample, so they hold while no sample comes. The delay lines shift in every cycle in which the pipeline advances. Between its accesses a delay-line RAM sees the address and write enable of its last access and the data of its last write, through reset and flush alike. A flush leaves the RAM pointers where they are, because the delay does not depend on them. ``busy`` stays high for one cycle after the pipeline stops, because a delay-line RAM loads its read register at the edge after its last read.

Spectrum (``sacq_spectrum``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Parameters ``BANKS`` and ``HAS_CODE`` (1 on lane 0). Inputs: the forward output set of the lane's transform, ``clear_bank`` (``BANKS`` bits) and ``clear_code`` pulses from the sequencer, and the inverse frame start: ``frame_start``, ``frame_active`` (this lane produces a frame), ``frame_block``, ``frame_rotation`` (signed 4 bits), ``frame_prod_shift`` (5 bits), ``frame_tag``, ``frame_schedule`` and ``export_code`` (lane 1 takes part in the frame). Outputs: ``bank_written``, ``code_written``, the frame (``m_valid``, ``m_first``, ``m_last``, ``m_re``, ``m_im``, ``m_tag``, ``m_schedule``) and ``m_sat`` with ``m_last`` (a product saturated).

Lane 0 reads its code spectrum whenever either lane runs an inverse frame. In frames started with ``export_code``, which ``sacq_top`` drives from lane 1's ``frame_active``, it exports the read data on ``m_code_re`` and ``m_code_im``, and in other frames these keep the last exported word. Lane 1 takes the word on ``s_code_re`` and ``s_code_im`` in the cycle its own signal read data is registered, which is the same cycle because both lanes start together. ``export_code`` is low on lane 1 and in the small build.

Detector (``sacq_detector``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes the lane's transform output (inverse frames only) and the power shift from the frame's descriptor. For every row it emits ``m_row_valid`` (one cycle, no ready) with ``m_row_index`` (``d + 10``), ``m_row_job``, ``m_row_peak`` (28), ``m_row_lag`` (11), ``m_row_second`` (28), ``m_row_second_lag`` (11), ``m_row_sum`` (39) and ``m_row_sat`` (a power of the row clipped), 13 cycles after the row's last sample.

Fine bank (``sacq_fine``)
~~~~~~~~~~~~~~~~~~~~~~~~~

One command is one candidate: ``s_cmd_valid``, ``s_cmd_ready``, ``s_cmd_slot``, ``s_cmd_m``, ``s_cmd_start`` (``s0``, 14 bits), ``s_cmd_doppler`` (``dc``, 16 bits signed), ``s_cmd_if_step`` (32). Result ``m_res_valid``, ``m_res_ready``, ``m_res_peak`` (40), ``m_res_tap`` (6), ``m_res_row`` (2: 0 for ``e = -1``), one per command and in command order. Read ports to ``sacq_arb`` and ``sacq_code_ram``.

The bank takes ``FINE_PARALLEL`` (4) consecutive samples a cycle, a quarter of a chip. The code oscillator produces four chips a cycle into a delay line of ``FINE_LINE`` (38) chips, and sample k of a group meets tap j at line position 3 - k + j. Four rate steps stay below one chip, so a step crosses at most one chip edge and the oscillator keeps only the code word of the current chip and the word after it. Its pre-roll is ``FINE_PREROLL`` (9) steps of four chips ahead of sample 0, two chips more than tap 34 needs, and the two oldest chips leave the line unused. The chip crossings of a step are registered by the step before it, as the carries of that step's phase plus 5 to 8 times the rate, and are cleared where that step itself crosses at 4 times the rate. Eight rate steps also stay below one chip, so a step that crosses at 4 times the rate leaves no crossing to the next. The crossings of the first step come from the start phase -f, which crosses at sample k where k times the rate reaches f (never for f = 0). Chip selection and the word window therefore start from registers. The rate and its multiples up to 8 are computed when a command loads. The three carrier oscillators each produce four phases a cycle from 2, 3 and 4 times their step, which are computed when a command loads. Every one of the 105 cells adds the four signed products of its row's mixed samples and its taps' chips in a registered pre-add (within +-24) ahead of its accumulator. A bank word holds 16 groups of four samples (12 in the last word of a bank), so a group never straddles two words or two banks. A millisecond of one candidate takes 4,092 cycles. After each millisecond the accumulators are copied into a shadow chain and squared through one multiplier pair (105 cycles) while the next millisecond accumulates, so the input never stalls at a dump.

The bank accepts the next command once the previous command's last group has been taken and none of its reads is outstanding. The candidates of a job therefore follow each other with only the command setup and the pre-roll between them, while the last dump and the result of the previous candidate drain. Results leave one per command and in command order from a single result register, and the result of command c must be taken before command c + 1 reaches its own. The sample reader holds the bank word in use and requests up to two more ahead, so a read that waits behind the resampler costs no cycle. Read addresses and the code slot change only when a new request is raised, the result only when its valid rises, and the cell operands only with a valid group. With reads granted at once, a candidate takes M x 4,092 + 23 to 28 cycles from one acceptance to the next, and its result follows M x 4,092 + 138 cycles after acceptance (``make test TESTS=fine``).

Registers and sequencer (``sacq_regs``, ``sacq_seq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sacq_regs`` holds the job queue (a ``sacq_fifo``) and the result FIFO, and ``sacq_seq`` pops jobs and pushes records. The result FIFO is two ``sacq_fifo`` instances pushed and popped together, one for words 0 to 3 and one for word 4, because 32 records of five words (5,120 bits) exceed the 4,096 bits that synthesis keeps in flops as one array. A bound checker requires both to agree on valid, ready and level.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (at ``sacq_seq``)
     - Width
     - Meaning
   * - ``s_job_valid``, ``s_job_ready``
     - in/out
     - 1
     - Head of the job queue
   * - ``s_job_seq``, ``s_job_prn``, ``s_job_slot``, ``s_job_center``, ``s_job_rows``, ``s_job_m``, ``s_job_threshold``
     - in
     - 8, 8, 6, 8, 5, 5, 16
     - Job fields
   * - ``cfg_if_step``, ``cfg_scale_code``, ``cfg_scale_signal``, ``cfg_scale_inverse``, ``cfg_prod_shift``, ``cfg_power_shift``, ``cfg_fine_threshold``, ``cfg_candidates``
     - in
     - 32, 11, 11, 11, 5, 5, 16, 3
     - Live configuration, sampled at job start
   * - ``cap_filled``, ``cap_running``
     - in
     - ``BANKS``, 1
     - From the capture unit
   * - ``abort_req``
     - in
     - 1
     - Pulse, already combined from the pin edge and ``CTRL.ABORT`` and ignored during an abort
   * - ``m_rec_valid``, ``m_rec_ready``
     - out/in
     - 1
     - Record to retire
   * - ``m_rec_word0`` to ``m_rec_word4``
     - out
     - 32
     - Record words as in the interface specification
   * - ``busy``, ``aborting``, ``abort_done``
     - out
     - 1
     - A job in flight, an abort in progress, pulse when the abort completes
   * - ``sat_event``
     - out
     - 6
     - Pulses that set ``SAT_FLAGS`` bits 0 to 5
   * - ``capture_error``
     - out
     - 1
     - Pulse, a capture-error record retired

The row collector keeps, for each handoff entry, the candidate list: up to four row peaks in rank order, each with its lag, row index, peak and row ``SUM``. Every reported row offers its peak, which enters below the last listed cell and moves up one place for every listed cell it ranks above, one comparison at a time through the collector's two serial multipliers, while each cell it passes moves down one place. A cell moved below the fourth place is dropped. Rows wait in a two-entry queue, because both lanes of the large build report a round's rows in the same cycle, and each row is absorbed in under 100 cycles, well within the 2,048 cycles or more in which a round brings at most two rows. The list's first entry is the best row's peak, which gives the screen and the noise figure. Beside the list each entry keeps one second peak, the high 21 bits of ``SECOND`` and its lag, written whenever a row enters the first place, because only that row can end as the best row. The retirement stage puts it in word 4 of every hit, miss and coarse-miss record. The fine control issues one fine command per candidate in rank order, up to the job's ``CANDIDATES``, keeps the best result (a later candidate replaces it only with a strictly larger peak), and retires the record from that candidate's ``s0`` and ``dc`` with its rank. A flush between two candidates ends the fine step like a flush at any other time.

During an abort the sequencer pops every queued job and retires an aborted record for it after those of the jobs in flight. ``sacq_regs`` copies a record with ``KIND`` hit to the result port when ``PORT_ENABLE`` is set, and asserts ``m_rec_ready`` only when the FIFO has space and, with the port enabled, the port register is empty. The APB side of the code RAM is a request port (``valid``, ``ready``, ``write``, ``slot``, ``word``, ``wdata``) with a read response (``rvalid``, ``rdata``).

Power (``sacq_power``)
~~~~~~~~~~~~~~~~~~~~~~

Each gated unit (resampler, fine bank, and per lane the transform, spectrum unit and detector) is clocked through its own ``sacq_clock_gate``. The power controller runs on the free clock and computes each enable as the OR of the unit's ``busy``, its incoming work, ``flush``, the ``POWER_FORCE`` bit and the core reset, so a unit is clocked in the cycles in which it holds or takes valid data. Incoming work is, for a transform the valid sample at its input, for a spectrum unit a forward frame at its transform's output, an inverse frame start or a flag clear, for a detector an inverse frame at its transform's output, and for the fine bank a command. Forward frames are routed to the spectrum unit and inverse frames to the detector, so each is clocked only for its own frames.

The resampler takes ``active`` in place of ``busy``. It accepts the next command as soon as its current frame has left the start delay, reads words of the new frame until its eight-word buffer is full, and then holds the command until the sequencer starts the frame. In the small build it holds set B's first command through the inverse frames of the even rows, and in both builds a code frame waits for the previous job's last inverse frame to start. ``active`` is high only while a word fetch is about to begin, a start travels to the window walk, the walk runs or the three stages behind it hold samples. The resampler's incoming work is an accepted command, a frame start, a granted read request and returned read data, so it is not clocked while it holds a command, waits for a start or a grant, or has reads in flight. The gating moves no frame start.

A bound idle checker per gated unit and per capture half (``sacq_*_idle_checker``) runs on the ungated clock and asserts that in every cycle in which the unit's enable is low, none of its registers would change if the unit were clocked. It compares each control register and counter with its next value, takes a data register through the valid or load flag that loads it, and requires a RAM's sleep input to have held for the ``WAKE_CYCLES`` (4) edges that the RAM's wake-up timer counts.

.. list-table::
   :header-rows: 1

   * - Resampler, one job of 21 rows, M = 4 (``make power``)
     - Output samples
     - Enabled cycles
   * - Small build (9 frames)
     - 18,432
     - 18,458
   * - Large build (5 frames)
     - 10,240
     - 10,258

Operands are held steady while a unit is idle. The resampler keeps its samples and descriptors from one frame to the next, and a read address moves on to the next word only with a grant. The sequencer changes the resampler's command fields only when it offers a command, and the frame descriptors only with a start. The transform input takes the spectrum unit's frame while that is valid and the resampler's outputs otherwise, so the held values never reach a frame. The bank arbiter and the code RAM keep each read port's last returned word in a register of that port, so a port's read data changes only with a return (in the RTL: synthesis removes these registers, because every reader takes the data only with its valid, as ``doc/known_issues.rst`` says). The resampler's checker asserts each of these rules at its own clock edges.

The capture gates its own halves. The front-end half clocks its packing and FIFO writes only while a capture is writing. The core half keeps the handshake, flags and the write-pointer synchronizer on the free clock and clocks the FIFO reads and bank writes in bursts, from a FIFO level of 24 words or when every remaining word of the capture is in the FIFO. Both halves are also clocked while either domain's reset holds the crossing.

A RAM's sleep input is raised when none of its users needs it. The controller keeps a FIFO of the pushed jobs' M values and, per bank, a count of the jobs queued or in flight that need it. A snapshot bank is awake while the capture is filling it, a pending job needs it or a request waits for it. The code RAM is awake while a job is queued or running or an APB access needs it. The lane RAMs are awake while a job is queued or running, and spectrum banks above the largest pending M sleep. A job starts only when every lane reports ``awake``, because the transform takes its first frame without back-pressure. Each RAM wrapper counts its wake-up time in edges of its unit's gated clock, so the controller clocks the lane units for ``WAKE_CYCLES`` edges after every change of their sleep inputs. A core reset sets those inputs and can be shorter than the wake-up time, so the count starts in reset and runs on after the release.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Small
     - Large
     - Shape and macro
   * - Snapshot banks
     - 4
     - 16
     - 256 x 128, one ``fakeram_256x128`` each
   * - Code RAM
     - 1,024 x 32
     - 2,048 x 32
     - single port
   * - Code spectrum
     - 1
     - 1
     - 2,048 x 32, ``fakeram7_2048x39``
   * - Signal spectra
     - 4
     - 2 x 16
     - 2,048 x 32, ``fakeram7_2048x39``
   * - Row buffer
     - 1
     - 2
     - two 1,024 x 28 halves split on arrival bit 0
   * - Transform delay lines
     - 1 set
     - 2 sets
     - 1,024, 512 and 256 words as double-width single-port RAMs, the rest in flops

Every RAM sits behind ``sacq_ram_sp``, which keeps arrays of up to 4,096 bits in flops, maps larger ones onto the ASAP7 fakeram macros, registers the read data (read latency 2), and has a sleep input with a wake-up delay. The input drives only the delay's shift register, because the ASAP7 fakeram macros have no sleep, retention or power-down pin, and it is where a memory with such a pin is connected. A single macro takes the held inputs as they are. Where the array is tiled, the inputs of a tile are forced to zero while the held address selects another tile.

The spectrum unit, the row buffer, the bank arbiter and the code RAM reach each of their RAMs through ``sacq_ram_access``, which holds the access registers in front of one ``sacq_ram_sp``. The user presents an access with ``access``, ``write``, ``addr`` and ``wdata``, and the registers apply it to the RAM in the next cycle, so read data returns three cycles after the access was presented. The RAM enable follows ``access`` and is cleared while ``clear`` is high. The write enable and the address load only with an access, and the write data only with a write. These three registers have no reset, so the RAM pins hold between accesses and through a reset, and an access presented in the cycle before ``clear`` rises still completes. ``clear`` does not stop a load, so every user keeps ``access`` low while its own ``clear`` is high. The transform delay lines drive their RAMs directly, because they hold the inputs of the last access without a register stage.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Function
   * - ``clear``
     - in
     - clears the RAM enable register
   * - ``access``, ``write``
     - in
     - an access in the next cycle, and whether it writes
   * - ``addr``, ``wdata``
     - in
     - address and write data of that access
   * - ``rdata``
     - out
     - read data of ``sacq_ram_sp``
   * - ``ram_ce``, ``ram_we``, ``ram_addr``, ``ram_wdata``
     - out
     - the registered RAM inputs, for the user's own logic (the row buffer reads ``ram_ce`` and ``ram_we``, the other users leave them open; the formal properties of the access registers are bound inside the wrapper)
   * - ``sleep``, ``awake``
     - in, out
     - as on ``sacq_ram_sp``

.. list-table::
   :header-rows: 1

   * - User
     - ``clear``
   * - Signal and code spectra (``sacq_spectrum``)
     - reset or flush
   * - Row buffer halves (``sacq_row_buffer``)
     - reset or flush
   * - Snapshot banks (``sacq_arb``)
     - reset
   * - Code RAM (``sacq_code_ram``)
     - reset

Budgets
-------

At 360.096 MHz the cycle is 2.777 ns. A stage holds at most one 16 x 17 multiply or two 32-bit additions, and RAM read data is registered before use.

.. list-table::
   :header-rows: 1

   * - One PRN, 21 rows, M = 4
     - Small
     - Large
   * - Frames per lane
     - 93
     - 49
   * - Transform cycles
     - 190,464
     - 100,352
   * - Fine step cycles, four candidates (4 x M x 4,092 plus dumps)
     - 65,679 (``make test TESTS=power_job``)
     - about 65,700
   * - Job latency (requirement)
     - about 259,000 (300,000)
     - about 169,000 (180,000)
   * - Per PRN averaged over 32 jobs, with the last fine step (requirement)
     - about 192,600 (220,000)
     - about 102,500 (115,000)
