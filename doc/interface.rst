Stresa-ACQ interface specification
==================================

Stresa-ACQ is a GPS L1 C/A snapshot acquisition engine. It captures a snapshot of real 2-bit IF samples from the RF front end, searches a queue of satellite codes over 21 Doppler rows by 2,048 code phases with FFT correlation, refines the four best row peaks over 105 serial correlators each, and reports each job as one record. The method is the two-step hybrid search of "An Efficient Signal Acquisition Method for GPS Software-Defined Radio Receivers" (Section III). This document specifies what is seen at the ports and registers, bit-exactly, so that the block can be verified from it. The microarchitecture document describes how the units implement it.

Builds
------

One parameterized top (``sacq_top``) is shipped as two builds with fixed parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``sacq_small``
     - ``sacq_large``
   * - ``BANKS`` (snapshot length in ms, largest M)
     - 4
     - 16
   * - ``LANES`` (transform pipelines)
     - 1
     - 2
   * - ``CODE_SLOTS``
     - 32
     - 64
   * - Job queue entries
     - 32
     - 32
   * - Result FIFO entries
     - 32
     - 32

Both builds have the same ports. Results that depend on the build (the number of lanes) are only the cycle counts: every record, register value and row result is the same in both builds for the same inputs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - Core clock, 360.096 MHz (22 cycles per sample)
   * - ``rst_n``
     - in
     - 1
     - async
     - Core reset, active low
   * - ``fe_clk``
     - in
     - 1
     -
     - Front-end sample clock, 16.368 MHz, asynchronous to ``clk``
   * - ``fe_rst_n``
     - in
     - 1
     - async
     - Front-end reset, active low
   * - ``fe_sample``
     - in
     - 2
     - ``fe_clk``
     - IF sample, bit 1 sign (1 negative), bit 0 magnitude (1 means 3)
   * - ``test_en``
     - in
     - 1
     - static
     - Forces every clock gate open (scan and test)
   * - ``abort``
     - in
     - 1
     - ``clk``
     - Abort request, level, acted on at its rising edge
   * - ``irq``
     - out
     - 1
     - ``clk``
     - Interrupt, active high level
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - ``clk``
     - APB4 slave controls
   * - ``s_apb_paddr``
     - in
     - 14
     - ``clk``
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - ``clk``
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - ``clk``
     - Write strobes, must be all ones
   * - ``s_apb_pprot``
     - in
     - 3
     - ``clk``
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - ``clk``
     - Read data
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - ``clk``
     - APB4 completion and error
   * - ``m_res_valid``
     - out
     - 1
     - ``clk``
     - A hit is offered to the tracking block
   * - ``m_res_ready``
     - in
     - 1
     - ``clk``
     - The tracking block takes the hit
   * - ``m_res_prn``
     - out
     - 8
     - ``clk``
     - PRN tag of the job
   * - ``m_res_seq``
     - out
     - 8
     - ``clk``
     - Job sequence number
   * - ``m_res_code_phase``
     - out
     - 14
     - ``clk``
     - Code phase in samples, 0 to 16,367
   * - ``m_res_doppler``
     - out
     - 16
     - ``clk``
     - Doppler, signed, 250 Hz steps
   * - ``m_res_peak``, ``m_res_noise``
     - out
     - 32
     - ``clk``
     - Peak and noise figures of the record
   * - ``m_res_start_count``
     - out
     - 64
     - ``clk``
     - Front-end sample count of the snapshot's first sample

The result port follows the valid/ready rule: once ``m_res_valid`` is asserted, it and every ``m_res_*`` field stay unchanged until the cycle in which ``m_res_ready`` is high.

Clocks and resets
-----------------

``clk`` and ``fe_clk`` are asynchronous. Each reset is asserted asynchronously and released through a reset synchronizer in its own clock, and the logic behind it uses synchronous reset. A reset pulse of any length, even shorter than one ``fe_clk`` period, is seen by both domains.

A core reset (``rst_n`` low) clears every register, the job queue, the result FIFO, the result port and all jobs. The code RAM keeps its contents. From the first ``clk`` edge after ``rst_n`` falls, while the core is in reset and for the release sequence after it, ``s_apb_pready`` and ``m_res_valid`` stay low and ``irq`` is low. The front end stops writing the crossing FIFO and drops any capture until the core is out of reset. The core's crossing logic is released only after the front end confirms that its half of the crossing is clear, so no stale FIFO word can be read after a reset. The release sequence lasts two ``clk`` cycles: the core leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises, and an access held through the reset completes a few cycles later. The capture becomes idle only after the front end has taken the release as well, within 2 ``fe_clk`` cycles and 3 ``clk`` cycles after ``rst_n`` rises (``CAPTURE_IDLE`` reads 1 within about 47 cycles at the rated clocks). Until then ``STATUS`` reads 0 and a capture start is refused. An APB access started in the first cycle after ``s_apb_pready`` can first be high is served normally. The ``abort`` pin is first sampled in the first cycle in which ``s_apb_pready`` can be high, so a pin that rises during the reset or its release sequence acts as a pin held high. Because ``PREADY`` stays low while the core is in reset or releasing, an access that starts earlier simply waits.

A front-end reset (``fe_rst_n`` low) clears the front-end sample counter and ends any running capture. Banks that were complete stay filled, the partial bank is dropped, and, when it ends a running capture, ``ERROR_FLAGS.FE_RESET`` is set. Jobs that need a bank that will now never be filled retire with a capture-error record. A capture start during a front-end reset, or before the front end has confirmed its release, is refused like any start while the capture is not idle. Samples on ``fe_sample`` are ignored while either domain is in reset.

Front-end samples and the snapshot
----------------------------------

One sample is taken at every rising edge of ``fe_clk``. Its value is ``v = (1 - 2 sign) (1 + 2 magnitude)``, so one of +1, +3, -1, -3. A free-running 64-bit counter counts ``fe_clk`` edges from the end of the front-end reset: the sample taken at the third rising edge after ``fe_rst_n`` rises has the count 0. A core reset alone does not disturb the counter. The count of the first captured sample is the snapshot's start count (``START_COUNT``), which is also sent with every hit on the result port.

A capture takes ``CAPTURE_LEN`` ms, that is ``16,368 x CAPTURE_LEN`` consecutive samples, into banks 0 to ``CAPTURE_LEN - 1``. Sample ``n`` of the snapshot (``n = 0`` is the first) is sample ``i = n mod 16,368`` of bank ``n / 16,368``. A bank is filled when all its samples are written. Its ``FILLED`` bit is set within 400 ``fe_clk`` cycles after its last sample. Jobs can be queued and can run while the capture is still filling later banks.

The capture ends normally after its last sample, or early on overflow, abort or a front-end reset. Overflow happens when the crossing FIFO is full when a word must be written, which cannot happen while the core clock runs at its rated frequency. It sets ``ERROR_FLAGS.OVERFLOW`` and ``IRQ_STATUS.OVERFLOW``. The banks not filled by then are never filled.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Bits not listed read as zero and ignore writes, and a range check on a write looks at the field's bits only (a write of 9 to ``CANDIDATES`` sets 1).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - build
     - [7:0] version 2, [12:8] ``BANKS``, [15:13] ``LANES``, [22:16] ``CODE_SLOTS``, [31:24] 0x5A
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``CAPTURE_START`` (write 1, reads 0), [1] ``ABORT`` (write 1, reads 0), [2] ``PORT_ENABLE``
   * - 0x008
     - ``STATUS``
     - RO
     - see text
     - [0] ``CAPTURE_RUNNING``, [1] ``CAPTURE_IDLE``, [2] ``BUSY`` (a job is queued or in flight), [3] ``ABORTING``, [4] ``CAPTURED`` (a capture was started since core reset), [13:8] ``QUEUE_LEVEL`` (queued jobs that have not started), [31:16] ``FILLED`` (bank filled flags)
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``RESULT``, [1] ``IDLE``, [2] ``CAPTURE_DONE``, [3] ``OVERFLOW``, [4] ``ERROR``, [5] ``ABORT_DONE``, [6] ``SATURATION``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``CAPTURE_LEN``
     - RW
     - ``BANKS``
     - [4:0] snapshot length in ms, 1 to ``BANKS``
   * - 0x018
     - ``START_COUNT_LO``
     - RO
     - 0
     - Start count of the current or last capture, bits [31:0]. A capture's count replaces the previous one within 4 ``fe_clk`` cycles after the write that starts it
   * - 0x01C
     - ``START_COUNT_HI``
     - RO
     - 0
     - Start count, bits [63:32]
   * - 0x020
     - ``IF_STEP``
     - RW
     - 0x4000_0000
     - Carrier NCO step for the IF (4.092 MHz)
   * - 0x024
     - ``SCALE_CODE``
     - RW
     - 0x000
     - [10:0] transform scaling schedule of code frames
   * - 0x028
     - ``SCALE_SIGNAL``
     - RW
     - 0x000
     - [10:0] schedule of forward signal frames
   * - 0x02C
     - ``SCALE_INVERSE``
     - RW
     - 0x03F
     - [10:0] schedule of inverse frames
   * - 0x030
     - ``SHIFTS``
     - RW
     - 0x0707
     - [4:0] ``PROD_SHIFT``, [12:8] ``POWER_SHIFT``
   * - 0x034
     - ``FINE_THRESHOLD``
     - RW
     - 0x0628
     - [15:0] fine hit threshold, unsigned, 8 fraction bits
   * - 0x038
     - ``SAT_FLAGS``
     - W1C
     - 0
     - [0] code transform, [1] signal transform, [2] inverse transform, [3] multiply, [4] power, [5] figure clipped
   * - 0x03C
     - ``ERROR_FLAGS``
     - W1C
     - 0
     - [0] ``START_REFUSED``, [1] ``OVERFLOW``, [2] ``FE_RESET``, [3] ``PUSH_REFUSED``, [4] ``POP_EMPTY``, [5] ``CAPTURE_ERROR``
   * - 0x040
     - ``POWER_FORCE``
     - RW
     - 0
     - [6:0] force clock enable per gated unit, [19:16] keep RAM group awake
   * - 0x044
     - ``CANDIDATES``
     - RW
     - 4
     - [2:0] number of candidate cells the fine step verifies, 1 to 4
   * - 0x050
     - ``JOB_CODE``
     - RW
     - 0
     - [5:0] ``SLOT``, [15:8] ``PRN``
   * - 0x054
     - ``JOB_SEARCH``
     - RW
     - 0
     - [7:0] ``CENTER`` (signed, 250 Hz steps), [12:8] ``ROWS``, [20:16] ``M``
   * - 0x058
     - ``JOB_THRESHOLD``
     - RW
     - 0
     - [15:0] coarse screening threshold, unsigned, 8 fraction bits
   * - 0x05C
     - ``JOB_PUSH``
     - WO
     -
     - Any write queues the job held in ``JOB_CODE``, ``JOB_SEARCH`` and ``JOB_THRESHOLD``
   * - 0x060
     - ``RESULT_LEVEL``
     - RO
     - 0
     - [5:0] records in the result FIFO
   * - 0x064
     - ``RESULT_POP``
     - WO
     -
     - Any write removes the head record
   * - 0x070 to 0x080
     - ``RESULT_WORD0`` to ``RESULT_WORD4``
     - RO
     -
     - The head record (see Result records)
   * - 0x2000 to 0x3FFC
     - Code RAM
     - RW
     - none
     - Slot ``s``, word ``w`` at 0x2000 + 128 s + 4 w

After a reset ``STATUS`` reads 0 until the capture becomes idle, and then 0x2. Reads of ``JOB_PUSH`` and ``RESULT_POP`` return 0 without an error. ``CTRL`` and ``STATUS`` bit names are used below without the register name where there is no doubt. The ``POWER_FORCE`` unit order is: 0 capture core side, 1 capture front-end side, 2 resampler, 3 transform, 4 spectrum, 5 detector, 6 fine bank. The RAM groups are: 16 snapshot banks, 17 code RAM, 18 spectrum RAMs, 19 transform and row-buffer RAMs. Forcing changes power only, never a result.

APB access
~~~~~~~~~~

Every access has at least one wait state. A register access completes with ``PREADY`` high in the second cycle of its access phase, and it takes effect at the end of the first cycle of its access phase (the write, a W1C, a push or a pop, and the ``PSLVERR`` decision). The same-cycle rules of this document refer to that cycle. A code RAM access completes within 32 cycles of its access phase while the RAM is awake, and within 40 cycles of its access phase when it was asleep. ``PSLVERR`` is asserted, in the completing cycle, for:

- an address from 0x000 to 0x1FFC not listed above, and a code RAM slot at or above ``CODE_SLOTS`` (reads return 0, writes are ignored),
- a write with ``PSTRB`` other than 0xF (ignored),
- a write of 0 or of more than ``BANKS`` to ``CAPTURE_LEN`` (ignored),
- a write of 0 or of more than 4 to ``CANDIDATES`` (ignored),
- a refused job push (see Job queue),
- a read of ``RESULT_WORD0`` to ``RESULT_WORD4`` or a write of ``RESULT_POP`` with the result FIFO empty (reads return 0, ``ERROR_FLAGS.POP_EMPTY`` is set).

Writes to read-only registers are ignored without an error. Writing 1 to a W1C bit clears it, and a bit that is set by hardware in the same cycle stays set.

Code RAM
--------

Each slot holds one 1,023-chip BPSK code at 1.023 Mcps (GPS, SBAS or QZSS). Word ``w`` of a slot holds chips 32 w to 32 w + 31, chip ``c`` in bit ``c mod 32``. Bit 31 of word 31 is stored but not used. A chip bit ``b`` has the value ``1 - 2 b``, so a 0 bit is +1. The code RAM has no reset. A write to a slot used by a job in flight is a software error: that job's record content is unspecified, but the job still retires exactly one record and nothing hangs.

Job queue
---------

A write to ``JOB_PUSH`` appends the job held in the staging registers to the queue and gives it the next sequence number (``SEQ``, 0 after core reset, incremented by one modulo 256 for every accepted push). The push is refused with ``PSLVERR`` and ``ERROR_FLAGS.PUSH_REFUSED``, and nothing is queued, when any of these holds:

- no capture has been started since core reset (``CAPTURED`` is 0),
- ``M`` is 0, above ``BANKS``, or above the length of the current or last capture,
- ``ROWS`` is 0 or above 21,
- ``SLOT`` is at or above ``CODE_SLOTS``,
- the queue holds 32 jobs that have not started,
- an abort is in progress.

Jobs start in queue order. A job starts when it is at the head of the queue, its banks 0 to M-1 are filled, and the coarse step can take it (see Ordering). If the capture has ended and one of its banks is not filled, the job retires at once with a capture-error record instead, in order. Configuration registers (``IF_STEP``, the three ``SCALE_*`` registers, ``SHIFTS``, ``FINE_THRESHOLD`` and ``CANDIDATES``) are sampled when a job starts and used for the whole job, both steps included. Writing them during a job affects only later jobs.

Search
------

Rows
~~~~

A job with ``ROWS = R`` searches the rows ``d = -floor((R-1)/2)`` to ``ceil((R-1)/2)``, where row ``d`` is at Doppler ``CENTER + 2 d`` in 250 Hz steps (``d`` counts 500 Hz). Even rows belong to set A and odd rows to set B. A job without odd rows (``ROWS = 1``) runs no set B frames.

Resampling
~~~~~~~~~~

The carrier numerically controlled oscillator of a set has the step ``STEP_A = IF_STEP + CENTER x 65,600`` or ``STEP_B = STEP_A + 2 x 65,600``, modulo 2^32 (65,600 is 250 Hz in NCO units, 250 x 2^32 / 16.368e6 rounded). Its phase at snapshot sample ``n`` is ``n x STEP mod 2^32``, and ``q`` is the phase's top three bits. The 3-bit tables are

.. list-table::
   :header-rows: 1

   * - ``q``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``COS[q]``
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - ``SIN[q]``
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

and the mixed sample is ``(v COS[q], -v SIN[q])``.

Each 1 ms bank is reduced to 2,048 complex samples. Output ``k`` of a bank is the exact sum of the mixed samples ``i = s(k)`` to ``s(k+1) - 1`` of that bank, where ``s(k) = ceil(1,023 k / 128)`` and ``s(2,048) = 16,368``. So every output sums 7 or 8 samples and lies in -48 to 48 per rail.

The code frame of a job reduces its code in the same way without a carrier: sample ``i`` carries chip ``floor(i / 16)``, output ``k`` is the sum of the chip values over the same window (real part -8 to 8, imaginary part 0).

Transform
~~~~~~~~~

The transform is a 2,048-point decimation-in-frequency FFT on 16-bit signed complex samples in 11 radix-2 stages ``s = 0`` to 10, grouped in pairs as radix-2^2. It is specified here by its arithmetic, which the hardware must match bit for bit. Let ``x[0..2047]`` be the frame in input order.

For stage ``s`` the span is ``h = 1024 >> s``. For every ``i`` with ``i mod 2h < h`` the pair ``a = x[i]``, ``b = x[i + h]`` becomes ``x[i] = f(a + b)`` and ``x[i + h] = f(a - b)``. Before that, in the odd stages ``s = 1, 3, 5, 7, 9``, ``b`` is multiplied by ``-j`` (``(re, im)`` becomes ``(im, -re)``) when ``i mod 4h >= 2h``. The sums are exact. ``f`` applies the stage's scaling bit (bit ``s`` of the frame's schedule): when set, each rail ``y`` becomes ``(y + 1) >> 1`` (arithmetic shift). Then each rail is saturated to -32,768 to 32,767.

After each odd stage ``s < 10`` every element is multiplied by a twiddle factor. With ``L = 4h``, an element at index ``i`` has ``m = i mod h`` and quarter ``u = (i mod L) / h``. Its exponent is ``e = m x K[u] x (2,048 / L)`` with ``K = {0, 2, 1, 3}``, and it is multiplied by ``W[e]``. The table holds ``W[e] = (round(32,768 cos(2 pi e / 2,048)), round(-32,768 sin(2 pi e / 2,048)))`` with halves rounded away from zero, so its values lie in -32,768 to 32,768 (17 bits). The product of ``(a, b)`` and ``(c, d)`` is ``((a c - b d + 16,384) >> 15, (a d + b c + 16,384) >> 15)``, again saturated to 16 bits per rail. Stage 10 has no twiddle.

After stage 10, ``x[p]`` holds ``X[bitrev11(p)]``, and the transform delivers ``x[0]`` to ``x[2047]`` in that order (arrival order ``p``). Frames go in and out at one sample per cycle, back to back.

An inverse frame swaps the real and imaginary parts of every input sample, runs the same transform, and swaps them again at the output. This gives the unnormalized inverse transform, scaled only by the schedule. Inverse after forward returns the input, times 2,048 and divided by 2 for each scaled stage of either frame, within the rounding of the scaled stages when the scaling is on the inverse side. Every scaled stage rounds halves up, so scaled forward stages leave a small positive bias in every bin, and an unscaled inverse gathers that bias at sample 0, where the error is then far larger than elsewhere.

A frame saturated when any rail of any stage or twiddle product was saturated. The sticky flags ``SAT_FLAGS`` [0] to [2] record saturation by frame type.

Spectra and Doppler rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A code frame's output ``X[k]`` is the code spectrum ``C[k]``. The output of the forward frame of block ``b`` of a set is that set's signal spectrum ``S_b[k]``. For a row with rotation ``r`` (``r = d / 2`` for set A, ``r = (d - 1) / 2`` for set B), the inverse frame of block ``b`` has the input sample ``k`` (``k = 0`` to 2,047)

``P = S_b[(k + r) mod 2,048] x conj(C[k])``, that is ``(Sr Cr + Si Ci, Si Cr - Sr Ci)`` exactly,

scaled by ``PROD_SHIFT = t``: each rail ``y`` becomes ``(y + 2^(t-1)) >> t`` for ``t > 0`` and stays ``y`` for ``t = 0``, then is saturated to 16 bits (``SAT_FLAGS`` [3]). A signal that lies ``r`` kHz above the set's mixing frequency therefore peaks in the row with that ``r``.

Detection
~~~~~~~~~

For an inverse frame's output at arrival position ``p`` (lag ``l = bitrev11(p)``) with rails ``(a, b)``, the power is ``min((a^2 + b^2) >> POWER_SHIFT, 2^24 - 1)`` (``SAT_FLAGS`` [4] when clipped). A row's cell ``F[l]`` is the sum of the powers at lag ``l`` over the job's M blocks, at most 28 bits, so it never wraps.

For each row the detector reports:

- ``SUM``, the sum of all 2,048 cells (39 bits),
- ``PEAK`` and its lag, the largest cell, the earliest in arrival order among equal cells,
- ``SECOND`` and its lag, the largest cell whose circular distance from the peak's lag is more than 2, ties again to the earliest in arrival order.

The best row of a job is the row with the largest ratio ``PEAK / SUM``. Row ``a`` is better than row ``b`` when ``PEAK_a x S_b > PEAK_b x S_a``, or when both products are equal and ``d_a < d_b``, where ``S`` is the row's ``SUM`` or 1 when ``SUM`` is 0. Without the substitution a row of zeros would tie with every row and the order would depend on the order of arrival. The coarse cell is the best row's peak: code phase ``cp = (1,023 l + 64) >> 7`` samples, Doppler ``dc = CENTER + 2 d``. The job passes the coarse screen when ``PEAK x 2^19 >= JOB_THRESHOLD x S`` for the best row (peak to mean at least ``JOB_THRESHOLD / 256``, the mean being ``SUM / 2,048``).

Candidates
~~~~~~~~~~

The fine step verifies up to ``CANDIDATES`` cells of the job, taken from the row results in rank order. Every row offers its ``PEAK`` cell, so the candidates are the best row peaks and lie in different rows. A row's ``SECOND`` is not a candidate.

Peak ``x`` ranks above peak ``y`` when ``x x S_y > y x S_x`` (each against the ``S`` of its own row), or when both products are equal and ``d_x < d_y``. This is the best-row order, a strict order that does not depend on the order in which rows are reported, so both builds choose the same candidates. Rank 0 is always the best row's ``PEAK``, which is the coarse cell. A job with fewer cells in its candidate set than ``CANDIDATES`` verifies only the cells it has.

Fine step
~~~~~~~~~

A job that passes the coarse screen is refined by 105 serial correlators for each candidate, on the same M ms of the snapshot: 3 rows ``e = -1, 0, +1`` by 35 taps ``j = 0`` to 34. For a candidate with lag ``l`` in row ``d``, ``cp = (1,023 l + 64) >> 7`` and ``dc = CENTER + 2 d``, and the window starts at ``s0 = (cp - 17) mod 16,368``, so tap 17 is the candidate's cell. Every candidate is refined exactly as follows, with its own ``s0`` and ``dc``. With ``CANDIDATES`` at 1 the fine step refines the coarse cell alone. The default of 4 is there because at 40 dB-Hz the coarse maximum is the signal in only about 94% of snapshots, so a single cell cannot reach the detection target.

Row ``e`` uses the carrier step ``IF_STEP + (dc + e) x 65,600`` (mod 2^32) with the same phase rule and tables as the resampler. The local code runs at the rate ``R = 2^28 + ((dc x 10,905 + 128) >> 8)`` in units of 2^-32 chip per sample (``>>`` is an arithmetic shift), which is (1/16)(1 + f_d / f_RF) chips per sample with f_RF = 1,575.42 MHz. Tap ``j`` at snapshot sample ``n`` uses the chip ``floor((((n - s0 - j) R) mod (1,023 x 2^32)) / 2^32)``, where the modulo is the non-negative remainder.

For every millisecond ``b`` of the M and every cell, the correlator sums ``I = sum v COS[q_e(n)] c_j(n)`` and ``Q = sum -v SIN[q_e(n)] c_j(n)`` over the 16,368 samples of the millisecond (each within 18 bits), and adds ``I^2 + Q^2`` to the cell's sum (40 bits, never wraps). A candidate's fine peak is its largest sum, the earliest in the order ``e`` ascending then ``j`` ascending among equal sums. The job's fine peak is the largest of its candidates' fine peaks, the lowest rank among equal ones, and that candidate's rank is reported as ``RANK``. It gives the fine code phase ``(s0 + j) mod 16,368`` and the fine Doppler ``dc + e`` with that candidate's ``s0`` and ``dc``. Note that the taps stay continuous across the code-period wrap: a tap with ``s0 + j`` at or above 16,368 follows the formula with the unreduced ``s0 + j``, so with a nonzero ``dc`` its replica is up to 0.4 samples away from the replica of the reduced phase, while the reported phase is reduced.

The noise figure converts the best row's ``SUM`` to fine units: ``NOISE = floor(SUM x 10,039,655 x 2^x)``, limited to 2^40 - 1, with ``x = 2 T + POWER_SHIFT - 62`` and ``T = popcount(SCALE_SIGNAL) + popcount(SCALE_CODE) + PROD_SHIFT + popcount(SCALE_INVERSE)``. The constant is 2^40 divided by the mean energy of a resampled GPS C/A code, 109,516.9 (the sum of squares of the code frame, averaged over PRN 1 to 32, which range from 107,804 to 111,416). With noise alone, a coarse cell then has the mean ``M x 2,048^2 x E x N / (2^(2T) 2^POWER_SHIFT)`` per block energy ``N`` of the mixed samples and code energy ``E``, and a fine cell ``M x 16,368 x N``, so the two figures agree to within the code energy spread.

The job is a hit when ``fine peak x 256 >= FINE_THRESHOLD x NOISE``, and otherwise a miss. With noise alone the fine peak is the refined maximum over the candidates of the 43,008 coarse cells, so the reset value of ``FINE_THRESHOLD`` (0x0628, a ratio of 6.16) is the 98th percentile of that peak over the noise figure, measured on the reference model with M = 4 and ``CANDIDATES`` at its reset value over 400 noise-only snapshots (seeds 90,000 to 90,399, which no target measurement uses).

Result records
--------------

Every job retires exactly one record, in job order, into the 32-entry result FIFO. A record has five words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - ``PRN``, from the job
   * - 0
     - [13:8]
     - ``SLOT``, from the job
   * - 0
     - [15:14]
     - ``KIND``: 0 hit, 1 miss, 2 aborted, 3 capture error
   * - 0
     - [16]
     - ``SAT``: a frame, product, power or figure of the job saturated
   * - 0
     - [17]
     - ``COARSE``: the fine step did not run
   * - 0
     - [19:18]
     - ``RANK``: the candidate that gave the fine cell, 0 without a fine step
   * - 0
     - [31:24]
     - ``SEQ``, the job's sequence number
   * - 1
     - [13:0]
     - ``CODE_PHASE`` in samples
   * - 1
     - [31:16]
     - ``DOPPLER``, signed, 250 Hz steps
   * - 2
     - [31:0]
     - ``PEAK``
   * - 3
     - [31:0]
     - ``NOISE``
   * - 4
     - [10:0]
     - ``SECOND_LAG``, the lag of the best row's ``SECOND``
   * - 4
     - [31:11]
     - ``SECOND_HIGH``, the best row's ``SECOND`` shifted right by 7 (bits [27:7] of the 28-bit cell)

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``KIND``
     - ``COARSE``
     - ``RANK``
     - ``CODE_PHASE``, ``DOPPLER``
     - ``PEAK``
     - ``NOISE``
     - ``SECOND_HIGH``, ``SECOND_LAG``
   * - Fine test passed
     - 0
     - 0
     - winning candidate
     - fine cell
     - fine peak
     - ``NOISE``
     - best row ``SECOND``
   * - Fine test failed
     - 1
     - 0
     - winning candidate
     - fine cell
     - fine peak
     - ``NOISE``
     - best row ``SECOND``
   * - Coarse screen failed
     - 1
     - 1
     - 0
     - coarse cell
     - best row ``PEAK``
     - best row ``SUM >> 11``
     - best row ``SECOND``
   * - Aborted
     - 2
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Capture error
     - 3
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0

``SAT`` is 0 in aborted and capture-error records.

Word 4 lets software judge the best row's peak against its strongest other code phase, such as a second signal on the same code or a multipath replica. ``SECOND_HIGH`` is in the units of the best row's ``PEAK`` divided by 128, and the second peak's code phase follows from ``SECOND_LAG`` as the coarse cell's does.

``PEAK`` and ``NOISE`` are limited to 2^32 - 1, which sets ``SAT`` and ``SAT_FLAGS`` [5]. A record is committed when the result FIFO accepts it, and ``IRQ_STATUS.RESULT`` is set then. Software reads the head record in ``RESULT_WORD0`` to ``RESULT_WORD4`` and removes it by writing ``RESULT_POP``.

When ``PORT_ENABLE`` is 1, every hit committed to the FIFO is also copied to the result port, which holds it until ``m_res_ready``. A record is copied only when the port is empty, so retirement waits for the port as well as for FIFO space while the port is enabled. Clearing ``PORT_ENABLE`` stops new copies, and a hit already offered stays offered until it is taken or the core is reset. Nothing is dropped: a full FIFO or a stalled port holds back retirement, then the fine step, then the coarse step.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. The status bits are set by these events:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``RESULT``
     - A record is committed
   * - ``IDLE``
     - The last job in flight retires with the queue empty
   * - ``CAPTURE_DONE``
     - A capture ends normally
   * - ``OVERFLOW``
     - A capture overflows
   * - ``ERROR``
     - An error event, also one whose ``ERROR_FLAGS`` bit is already set (clearing ``ERROR`` leaves the flags as they are)
   * - ``ABORT_DONE``
     - An abort completes
   * - ``SATURATION``
     - Any ``SAT_FLAGS`` bit is set

Ordering and concurrency
------------------------

Jobs pass in order through the queue, the coarse step, a two-entry handoff, the fine step and retirement. The fine step of one job runs while the coarse step of the next job uses the transform. The outcome wherever two requests meet on one resource:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Capture start while a capture runs, the capture is not idle, a job is queued or in flight, or an abort is in progress
     - Refused, ``ERROR_FLAGS.START_REFUSED``, no ``PSLVERR``
   * - Capture start with ``ABORT`` in the same write
     - The abort acts and the start is refused
   * - Push to a full queue, with invalid fields, before any capture, or during an abort
     - Refused with ``PSLVERR`` (see Job queue)
   * - Push to a full queue in the cycle in which the head job starts
     - Refused with ``PSLVERR``, because the queue counts as full until the cycle after the start
   * - Push while the job at the head is waiting for its banks
     - Queued behind it
   * - Configuration register written while a job runs
     - Takes effect for the next job to start
   * - Configuration register written in the cycle in which a job starts
     - The job samples the registers before the write takes effect, so it uses the old value and the write reaches the next job
   * - Code RAM written while a job reads that slot
     - Record content unspecified, exactly one record, no hang
   * - Code RAM access while the resampler or the fine bank reads it
     - APB waits (wait states), the job is not slowed
   * - Read or pop of an empty result FIFO
     - ``PSLVERR``, reads return 0, ``ERROR_FLAGS.POP_EMPTY``
   * - Pop in the same cycle as a record is committed to an empty FIFO
     - The pop is refused as empty (the record is committed after the access)
   * - ``PORT_ENABLE`` cleared with a hit on offer
     - The offered hit stays until taken, later hits are not offered
   * - ``PORT_ENABLE`` cleared in the cycle in which a hit is committed
     - The hit is still copied to the port, because the copy uses the enable of the cycle before the write takes effect
   * - ``abort`` pin and ``CTRL.ABORT`` together
     - One abort
   * - ``abort`` pin high in the first cycle after the core's release sequence
     - No abort until the pin falls and rises again
   * - Abort while an abort is in progress
     - Ignored
   * - Unmapped address
     - ``PSLVERR``, read data 0, write ignored

Abort
-----

An abort, from a rising edge of the ``abort`` pin or a write of ``CTRL.ABORT``, stops the capture and every job. ``ABORTING`` is set, pushes and capture starts are refused, and the transform, spectrum unit, detector and fine bank are flushed, also between two candidates of a fine step. Every job in flight or in the queue retires one aborted record, oldest first, except a job whose record the result FIFO has already accepted. The aborted records are subject to the same FIFO back-pressure as any record. When the last one is committed and the units are idle, ``ABORTING`` clears and ``IRQ_STATUS.ABORT_DONE`` is set. ``ABORT_DONE`` does not wait for the capture, which becomes idle within 8 ``fe_clk`` cycles after the abort, so a capture start in between is refused. With a free FIFO and the port empty or disabled, an abort completes within 8,192 cycles plus 4 cycles per aborted record.

Power
-----

A unit is clocked only while it has work. With no job queued or running and no capture running, every gated unit sees no enabled clock edge. During a job, each unit's clock enable is high in at most 105% of the cycles in which it holds valid data.

A unit holds valid data in a cycle in which a sample, word, product or accumulator value is at its input, in one of its pipeline stages or in one of its delay-line memories. A held command, a wait for a grant, a flag or a frame slot, and a drain with nothing valid are not data. The data-valid cycles are counted at the data ports of each unit, as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Data-valid cycles
   * - Capture, front-end side (``fe_clk`` edges)
     - From the edge that takes the first sample of the snapshot to the crossing FIFO write of its last word
   * - Capture, core side
     - Crossing FIFO reads, and the cycles from the read of the last FIFO word of a bank word to the write of that bank word
   * - Resampler
     - Snapshot and code reads from the accepted request to the read data, and each frame from its start to its last output sample
   * - Transform
     - Every cycle in which a sample has entered and not yet left, which is ``FFT_LATENCY`` cycles after its entry
   * - Spectrum unit
     - Forward-frame samples at its input, and each inverse frame from its start to its last output sample. In the large build lane 0 also counts the inverse frames of lane 1, for which it reads the code spectrum.
   * - Detector
     - Inverse-frame samples at its input and the 13 cycles after each, which hold its pipeline and the row-end search up to the row result
   * - Fine bank
     - Snapshot and code reads from the accepted request to the read data, one cycle per four samples accumulated (``M x 4,092`` a candidate), and the cycles from a candidate's last sample to its result while no later candidate is taking samples

Each SRAM's sleep input is raised between jobs: a snapshot bank's unless the capture is filling it or a job queued or in flight has M above its index, the code RAM's unless a job reads it or an APB access needs it, and those of the transform, spectrum and row-buffer RAMs unless a job is queued or running. An access to a RAM waits until its wake-up delay has passed after the input falls. The sleep input ends at the RAM wrapper, where a memory with a sleep or retention pin is connected. The ASAP7 fakeram macros of both builds have no such pin, so in this PDK the memories themselves never sleep. ``POWER_FORCE`` keeps enables on and sleep inputs low for debug.

A reset must reach every gated unit, so each domain's reset forces that domain's clock enables on. The two halves of the capture are also clocked while either domain's reset is active, because each holds its half of the crossing in reset for the other domain.
