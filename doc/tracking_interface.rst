Stresa-ACQ tracking baseband interface specification
====================================================

The tracking baseband (``sacq_trk``) takes the hits of the acquisition engine and keeps up to twelve satellites locked on the live front-end samples. Each channel correlates the samples with early, prompt and late replicas of its code and a carrier replica, one sample per ``fe_clk`` cycle, and dumps its six accumulators at every code epoch. One shared loop engine turns every dump into new carrier and code steps, lock and loss decisions, bit synchronization, data bits and a C/N0 estimate. A channel applies those results at a fixed delay after the epoch they came from, so every value that software can see depends on the samples alone and never on the engine's scheduling. This document specifies what is seen at the ports and registers, bit-exactly, so that the block can be verified from it. The tracking microarchitecture document describes the units.

The block has one build, ``sacq_trk`` with ``CHANNELS = 12``. It runs on the same front end as the acquisition engine and shares its ``fe_clk`` and ``fe_rst_n``, which the integration must guarantee, so that both blocks give every sample the same count.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``CHANNELS``
     - 12
     - Channels
   * - ``UPDATE_LAG``
     - 4,096
     - Samples from the last sample of a dumped code period to the first sample that uses its results
   * - ``START_MARGIN``
     - 8,192
     - Least distance in samples from the count at which a start is accepted to its start sample
   * - ``BIT_FIFO_DEPTH``
     - 32
     - Entries of the bit FIFO
   * - ``GENERATION_W``
     - 4
     - Bits of a channel's generation number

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
     - Bus clock, up to 360.096 MHz, may be stopped while no access or hit is in flight
   * - ``rst_n``
     - in
     - 1
     - async
     - Bus reset, active low
   * - ``fe_clk``
     - in
     - 1
     -
     - Front-end sample clock, 16.368 MHz, asynchronous to ``clk``
   * - ``fe_rst_n``
     - in
     - 1
     - async
     - Front-end reset, active low, held low whenever ``fe_clk`` is stopped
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
   * - ``irq``
     - out
     - 1
     - ``fe_clk``
     - Interrupt, active high level, driven by a register
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - ``clk``
     - APB4 slave controls
   * - ``s_apb_paddr``
     - in
     - 12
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
   * - ``s_hit_valid``
     - in
     - 1
     - ``clk``
     - The acquisition engine offers a hit
   * - ``s_hit_ready``
     - out
     - 1
     - ``clk``
     - The hit is taken
   * - ``s_hit_prn``
     - in
     - 8
     - ``clk``
     - PRN of the hit
   * - ``s_hit_seq``
     - in
     - 8
     - ``clk``
     - Job sequence number of the hit
   * - ``s_hit_code_phase``
     - in
     - 14
     - ``clk``
     - Code phase in samples, 0 to 16,367
   * - ``s_hit_doppler``
     - in
     - 16
     - ``clk``
     - Doppler, signed, 250 Hz steps
   * - ``s_hit_peak``, ``s_hit_noise``
     - in
     - 32
     - ``clk``
     - Peak and noise figures of the hit, not used by the block
   * - ``s_hit_start_count``
     - in
     - 64
     - ``clk``
     - Sample count of the snapshot's first sample

The hit port has the fields of the acquisition engine's result port and follows the valid/ready rule: the source holds ``s_hit_valid`` and every field until the cycle in which ``s_hit_ready`` is high. ``s_hit_ready`` is high for one cycle per hit.

Clocks and resets
-----------------

``clk`` and ``fe_clk`` are asynchronous. Each reset is asserted asynchronously and released through a reset synchronizer in its own clock, and the logic behind it uses synchronous reset. Everything but the bus side of the APB and hit crossings runs on ``fe_clk``: the registers, the channels, the loop engine and the interrupt. Each domain also synchronizes the other domain's reset and holds its half of every crossing while the other domain is in reset.

A front-end reset (``fe_rst_n`` low) stops every channel and clears the sample counter, every register (they return to their reset values), the bit FIFO, the measurement latches and the interrupt. While the bus side's synchronized copy of the front-end reset is asserted, every APB access completes in the first cycle of its access phase with ``PSLVERR`` high and read data 0, an access that was waiting for the front end completes in the same way, and ``s_hit_ready`` stays low. The bus side sees a front-end reset within three ``clk`` cycles of ``fe_rst_n`` falling, while ``clk`` runs. An access whose request reached the front end before its reset may or may not have acted. After ``fe_rst_n`` rises, accesses wait for the front end again as soon as the bus side's copy of its reset is released.

Each reset pin must stay low until both clocks have risen at least twice, so that every synchronizer sees it. The bus clock may instead stay stopped through a front-end reset while no access or hit is in flight. A bus reset (``rst_n`` low) clears the bus side only. The channels keep tracking and every register keeps its value. While the bus side is in reset ``s_apb_pready`` and ``s_hit_ready`` stay low. An APB write or hit that was in flight when ``rst_n`` fell may or may not have acted on the front end. A master or hit source that offers it again after the reset makes it act again, so the integration resets the APB master and the acquisition engine's result port with ``rst_n``. An APB access that starts in the first cycle after the bus side's reset is released is served normally.

The interrupt is a register in the ``fe_clk`` domain, so it never glitches and still rises while ``clk`` is stopped. The system's interrupt controller synchronizes it.

Samples and the count
---------------------

One sample is taken at every rising edge of ``fe_clk``. Its value is ``v = (1 - 2 sign) (1 + 2 magnitude)``, one of +1, +3, -1, -3. A 64-bit counter counts ``fe_clk`` edges from the end of the front-end reset by the acquisition engine's rule: the sample taken at the third rising edge after ``fe_rst_n`` rises has the count 0. Every time in this document is a sample count. "At count ``c``" means in the ``fe_clk`` cycle that takes the sample with count ``c``, and an event "at count ``c``" acts on that sample and every later one.

APB access
----------

An access is carried to the front end by a request and acknowledge handshake on held signals. The access takes effect in one ``fe_clk`` cycle (the write, a W1C, a command, a pop, the read and the ``PSLVERR`` decision), and it completes some ``clk`` cycles later with ``PREADY`` high for one cycle, the read data and ``PSLVERR`` held from the front end. While both clocks run, an access completes within 4 ``fe_clk`` cycles and 6 ``clk`` cycles of its access phase, counted from the end of the front end's release sequence when an access starts before it. The count at which a command took effect is reported by the register it acts on (``CH_END``, ``MEAS_COUNT``), so a testbench can follow every outcome without knowing the crossing delay. A start whose ``START_SAMPLE`` lies within the access's counts of ``N + START_MARGIN`` may be judged either way.

``PSLVERR`` is asserted for:

- any access while the bus side sees the front end in reset (read data 0, nothing acts),
- a write with ``PSTRB`` other than 0xF (ignored),
- a ``CH_CMD`` write that names a channel at or above ``CHANNELS`` (ignored),
- a write of a loop register while a channel is busy (ignored, see Seeding).

Reads of unlisted addresses return 0 and writes to them or to read-only registers are ignored, without an error. Writing 1 to a W1C bit clears it, and a bit that is set by hardware in the same cycle stays set.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Bits not listed read as zero and ignore writes.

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
     - 0x5400_0C01
     - [7:0] ``VERSION`` (1), [15:8] ``CHANNELS``, [31:24] ``TAG`` (0x54)
   * - 0x004
     - ``CTRL``
     - WO
     -
     - [0] ``MEAS_REQUEST``: writing 1 makes a measurement tick
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [11:0] ``BUSY``, one bit per channel that is not idle, [21:16] ``FIFO_LEVEL``
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``LOCK``, [1] ``BIT_SYNC``, [2] ``LOSS``, [3] ``MEAS``, [4] ``FIFO_LEVEL``, [5] ``FIFO_FULL``, [6] ``HIT_DROP``, [7] ``OVERRUN``, [8] ``START_ERROR``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``IF_STEP``
     - RW
     - 0x4000_0000
     - Carrier step of the IF (4.092 MHz)
   * - 0x018
     - ``PLL_PULL_IN``
     - RW
     - 0xFFFF_8000
     - [15:0] ``K1``, [31:16] ``K2`` in pull-in
   * - 0x01C
     - ``PLL_TRACK``
     - RW
     - 0xC000_2700
     - [15:0] ``K1``, [31:16] ``K2`` in track
   * - 0x020
     - ``FLL_GAIN``
     - RW
     - 0x0000_2900
     - [15:0] ``PULL_IN`` (``KF`` in pull-in), [31:16] ``TRACK`` (``KF`` in track)
   * - 0x024
     - ``DLL_GAIN``
     - RW
     - 0x041A_0833
     - [15:0] ``PULL_IN`` (``KD`` in pull-in), [31:16] ``TRACK`` (``KD`` in track)
   * - 0x028
     - ``LOCK_CFG``
     - RW
     - 0x0022_A06E
     - [7:0] ``LOCK_THRESHOLD`` and [15:8] ``LOSS_THRESHOLD``, in 2^-10 cycle, [19:16] ``LOCK_SHIFT``, [23:20] ``SYNC_SHIFT``
   * - 0x02C
     - ``LOCK_TIME``
     - RW
     - 0x0050_0096
     - [15:0] ``LOCK_TIME``, [31:16] ``LOSS_TIME``, in milliseconds (dumps)
   * - 0x030
     - ``PULL_IN_CFG``
     - RW
     - 0x7806_0BB8
     - [15:0] ``PULL_IN_TIME`` in milliseconds, [23:16] ``BITSYNC_MARGIN``, [31:24] ``FLL_WIDE_TIME`` in milliseconds
   * - 0x034
     - ``CN0_CFG``
     - RW
     - 0x010E_0008
     - [3:0] ``CN0_LOG``, [31:16] ``CN0_OFFSET`` (signed, 1/256 dB)
   * - 0x038
     - ``HIT_AGE``
     - RW
     - 8,184,000
     - [23:0] ``AGE``, the oldest hit taken, in samples (0.5 s)
   * - 0x03C
     - ``MEAS_PERIOD``
     - RW
     - 1,636,800
     - Samples between periodic measurement ticks (100 ms), 0 for none
   * - 0x040
     - ``FIFO_CFG``
     - RW
     - 16
     - [5:0] ``FIFO_THRESHOLD``
   * - 0x044
     - ``FLAGS``
     - W1C
     - 0
     - [0] ``NO_CHANNEL``, [1] ``BAD_PRN``, [2] ``AHEAD``, [3] ``TOO_OLD``, [4] ``START_LATE``, [5] ``START_BUSY``, [6] ``FIFO_FULL``, [7] ``POP_EMPTY``
   * - 0x048
     - ``DROP_COUNTS``
     - RO, write clears
     - 0
     - Dropped hits, each saturating at 255: [7:0] ``NO_CHANNEL``, [15:8] ``BAD_PRN``, [23:16] ``AHEAD``, [31:24] ``TOO_OLD``
   * - 0x04C
     - ``FIFO_DROPS``
     - RO, write clears
     - 0
     - [7:0] ``COUNT`` of bit entries dropped on a full bit FIFO, saturating at 255
   * - 0x050
     - ``START_G2``
     - RW
     - 0
     - [9:0] ``G2`` initial state of a software start, [16] ``NO_BITS`` (start without data bits)
   * - 0x054
     - ``START_SAMPLE_LO``
     - RW
     - 0
     - Start sample of a software start, bits [31:0]
   * - 0x058
     - ``START_SAMPLE_HI``
     - RW
     - 0
     - Start sample, bits [63:32]
   * - 0x05C
     - ``START_CODE``
     - RW
     - 0
     - Code fraction of chip 0 at the start sample, 2^-32 chip
   * - 0x060
     - ``START_CARRIER``
     - RW
     - 0
     - Carrier step of a software start
   * - 0x064
     - ``CH_CMD``
     - WO
     -
     - [3:0] ``CHANNEL``, [8] ``START``, [9] ``STOP``
   * - 0x068
     - ``POWER_FORCE``
     - RW
     - 0
     - [11:0] ``CHANNELS`` forces each channel's clock on, [12] ``ENGINE`` forces the engine's clock on, [13] ``RAM`` keeps the state RAM awake
   * - 0x070
     - ``BIT_DATA``
     - RO
     - 0
     - Head entry of the bit FIFO, 0 when empty
   * - 0x074
     - ``BIT_POP``
     - WO
     -
     - Any write removes the head entry
   * - 0x080
     - ``MEAS_TICK``
     - RO
     - 0
     - Number of measurement ticks since the front-end reset
   * - 0x084
     - ``MEAS_COUNT_LO``
     - RO
     - 0
     - Count of the last tick, bits [31:0]
   * - 0x088
     - ``MEAS_COUNT_HI``
     - RO
     - 0
     - Count of the last tick, bits [63:32]
   * - 0x08C
     - ``COUNT_LO``
     - RO
     - 0
     - Live count at the read, bits [31:0]; the read also copies bits [63:32] for ``COUNT_HI``
   * - 0x090
     - ``COUNT_HI``
     - RO
     - 0
     - Bits [63:32] copied by the last read of ``COUNT_LO``
   * - 0x100 + 0x40 c
     - Channel ``c`` registers
     -
     -
     - See Channel registers

Reads of ``CTRL``, ``CH_CMD`` and ``BIT_POP`` return 0. ``POWER_FORCE`` changes power only, never a result.

Channel registers
~~~~~~~~~~~~~~~~~

Channel ``c`` (0 to 11) has sixteen read-only registers at 0x100 + 0x40 c + offset. The first eight show the channel now, the last eight the measurement latched at the last tick.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x00
     - ``CH_STATUS``
     - [1:0] ``STATE`` (0 idle, 1 starting or armed, 2 pull-in, 3 track), [2] ``STOPPING``, [3] ``PHASE_LOCK``, [4] ``BIT_SYNC``, [5] ``OVERRUN``, [12:8] ``BIT_POSITION``, [23:16] ``CN0``, [27:24] ``GENERATION``
   * - 0x04
     - ``CH_SOURCE``
     - [9:0] ``G2`` initial state, [10] ``SOFTWARE`` (started by ``CH_CMD``), [11] ``NO_BITS``, [23:16] ``SEQ`` of the hit, [31:24] ``PRN`` of the hit (both 0 for a software start)
   * - 0x08
     - ``CH_START_LO``
     - Start sample of the last start, bits [31:0]
   * - 0x0C
     - ``CH_START_HI``
     - Start sample, bits [63:32]
   * - 0x10
     - ``CH_END_LO``
     - Count at which the channel last stopped, bits [31:0]
   * - 0x14
     - ``CH_END_HI``
     - Bits [63:32] of the same
   * - 0x18
     - ``CH_CARRIER``
     - Carrier step in use
   * - 0x1C
     - ``CH_CODE``
     - Code step in use
   * - 0x20
     - ``MEAS_STATUS``
     - ``CH_STATUS`` bits [4:0], [12:8] and [23:16] at the tick
   * - 0x24
     - ``MEAS_CHIP``
     - [9:0] ``CHIP``, the prompt chip at the tick
   * - 0x28
     - ``MEAS_CODE_FRAC``
     - Prompt code fraction at the tick, 2^-32 chip
   * - 0x2C
     - ``MEAS_EPOCHS``
     - Code epochs since the start sample
   * - 0x30
     - ``MEAS_BITS``
     - [4:0] ``MS``, the millisecond in the bit, [31:8] ``COUNT`` of bits started since bit sync
   * - 0x34
     - ``MEAS_CYCLES``
     - Whole carrier cycles since the start sample, modulo 2^32
   * - 0x38
     - ``MEAS_PHASE``
     - Carrier phase at the tick, 2^-32 cycle
   * - 0x3C
     - ``MEAS_CARRIER``
     - Carrier step in use at the tick

``STATE`` reads 0 while the channel is stopping. ``CH_STATUS`` fields other than ``STATE``, ``STOPPING``, ``OVERRUN`` and ``GENERATION`` read 0 while the channel is idle, starting, armed or stopping. ``CH_CARRIER`` and ``CH_CODE`` read 0 while the channel is idle. While the channel is starting or armed, ``CH_CARRIER`` and ``CH_CODE`` hold ``C0`` and ``R0``, and while it is stopping, the steps committed before the stop.

Channel states
--------------

A channel is idle after the front-end reset. A start (from a hit or from ``CH_CMD``) makes it starting: it holds the start's G2 initial state, start sample ``T``, code fraction ``F0``, carrier step ``C0`` and code step ``R0``, advances its generation number by one (modulo 16), clears ``OVERRUN`` and asks the loop engine to seed its loop state. Once the engine has done so it is armed. At count ``T`` it starts in pull-in. The loop results move it from pull-in to track, and a loss stop, decided by the engine, makes it idle again at the commit sample. A software stop makes a starting, armed or tracking channel stopping at once. It then correlates nothing, and it becomes idle exactly ``UPDATE_LAG`` samples after the stop, by which time the engine has retired it. Only an idle channel can be started.

Channel correlation
-------------------

While a channel runs (pull-in or track), it processes every sample from count ``T`` on. Its state before the sample with count ``n`` is the carrier phase ``P`` (32 bits, 2^-32 cycle), the carrier cycle count ``Y`` (32 bits), the prompt chip ``k`` (0 to 1,022), the code fraction ``F`` (32 bits, 2^-32 chip), the carrier step ``C`` and the code step ``R``. At count ``T`` they are ``P = 0``, ``Y = 0``, ``k = 0``, ``F = F0``, ``C = C0`` and ``R = R0``.

The code is the C/A code of the G2 initial state ``g``. The G1 register (polynomial 1 + x^3 + x^10) starts with all ten stages at one and the G2 register (1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10) with the stages 1 to 10 set from bits 9 to 0 of ``g``. Chip ``j`` is the exclusive or of the stage-10 outputs after ``j`` shifts, so chip 0 comes from the initial states, and a chip bit ``b`` has the value ``c = 1 - 2 b``. Let ``code[j]`` be that value for ``j`` taken modulo 1,023.

With ``q`` the top three bits of ``P`` and the acquisition engine's 3-bit tables (``COS = 2, 1, -1, -2, -2, -1, 1, 2`` and ``SIN = 1, 2, 2, 1, -1, -2, -2, -1`` for ``q = 0`` to 7), the mixed sample is ``(i, q') = (v COS[q], -v SIN[q])``. The replicas are

- prompt ``code[k]``,
- early ``code[k + 1]`` when ``F >= 2^31``, otherwise ``code[k]``,
- late ``code[k]`` when ``F >= 2^31``, otherwise ``code[k - 1]``,

so early and late lie half a chip either side of the prompt. The six accumulators ``IE, QE, IP, QP, IL, QL`` add ``i`` and ``q'`` times each replica. A code period holds 16,367 to 16,369 samples for any code step within 5 kHz of Doppler, and every product is at most 6, so each sum fits in 18 bits and never wraps.

After the sample, ``P`` becomes ``(P + C) mod 2^32`` and ``Y`` increases by one when that sum carried. ``F + R`` is formed in 33 bits, ``F`` takes its low 32 bits and, when it carried, ``k`` advances by one, from 1,022 to 0. The sample at which ``k`` moves from 1,022 to 0 is the last sample of a code period, and its count is that period's epoch ``E``. At every epoch the channel dumps the six sums including that sample, clears the accumulators for the next sample, and counts the epoch. The first period after a start is period 0, and the dump of period ``p`` carries ``m = p mod 20``, which the channel keeps in a counter of its own so that it never depends on the 32-bit epoch count.

Results of the dump of period ``p`` apply from count ``E + UPDATE_LAG`` (the commit sample): that sample and all later ones use the new carrier step ``C`` and code step ``R``, and the channel's mode, flags, bit position and C/N0 change there. Every commit of a channel falls inside the period after the dumped one, because a period is far longer than ``UPDATE_LAG``.

Loop engine arithmetic
----------------------

The engine holds for each channel a loop state that a start seeds and every dump updates. The results below are defined by integer arithmetic, with ``>>`` an arithmetic (flooring) shift, products exact, and every named quantity held at the width given so that nothing saturates or wraps except where said.

Seeding
~~~~~~~

A start with carrier step ``C0`` seeds ``W = sign_extend(C0 - IF_STEP mod 2^32) << 24`` (56 bits), the previous prompt ``IPp = QPp = 0``, the lock filter ``LF = 2^22`` (a quarter turn) with ``ok = bad = 0``, no block in progress (``block_active = 0``, ``IB = QB = IH = QH = AB = IMAX = IMIN = 0``), no earlier half of a window (``IBP = MAXP = MINP = ABP = IHP = QHP = 0``), the average phase error ``A = 0``, the counters ``pull_ms = lock_count = loss_count = 0``, mode pull-in, the bit synchronizer cleared (histogram, ``best``, ``best_count``, ``second`` all 0, not synchronized), the bit state cleared (``bit_active = 0``, ``bit_index = 0``) and the C/N0 sums ``S1 = S2 = 0`` with ``cn0_count = 0`` and ``CN0 = 0``. It also records whether the start has data bits. The loop registers (``IF_STEP``, ``PLL_PULL_IN``, ``PLL_TRACK``, ``FLL_GAIN``, ``DLL_GAIN``, ``LOCK_CFG``, ``LOCK_TIME``, ``PULL_IN_CFG`` and ``CN0_CFG``) can be written only while every channel is idle. A write while any channel is busy is refused with ``PSLVERR`` and changes nothing, so every dump of a run uses the same values and the results never depend on the order in which the engine serves the channels.

The code step of a start is ``R0 = 2^28 + aid(C0 - IF_STEP)``, with ``aid(d) = (sign_extend(d) x 43,577) >> 26`` for a 32-bit difference ``d`` read as signed. 43,577 is 2^26 / 1,540 rounded, so ``aid`` scales a carrier Doppler step to the code Doppler step.

Vectoring
~~~~~~~~~

``vector(x, y)`` returns an angle ``z`` in units of 2^-16 cycle (65,536 per turn) and a magnitude ``x_N``. Its inputs are integers already scaled to at most 21 bits (see Scaling). When ``x = y = 0`` it returns ``z = 0`` and ``x_N = 0``. Otherwise, when ``x < 0`` it first turns the vector by a quarter: with ``y >= 0``, ``(x, y)`` becomes ``(y, -x)`` and ``z = 16,384``, and with ``y < 0`` it becomes ``(-y, x)`` and ``z = -16,384``. Otherwise ``z = 0``. Then for ``i = 0`` to 13, with ``A = 8,192, 4,836, 2,555, 1,297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1`` (``round(65,536 atan(2^-i) / 2 pi)``):

- when ``y >= 0``: ``x' = x + (y >> i)``, ``y' = y - (x >> i)``, ``z' = z + A[i]``,
- otherwise: ``x' = x - (y >> i)``, ``y' = y + (x >> i)``, ``z' = z - A[i]``,

with both updates from the old ``x`` and ``y``. ``x`` and ``y`` are 24-bit signed values and ``z`` is 17-bit signed. ``x_N`` is ``x`` after the last step.

``divide(a, b)`` for ``b > 0`` and ``|a| <= b`` returns a quotient in Q15: with ``y = a`` and ``z = 0``, for ``i = 0`` to 15, when ``y >= 0``: ``y' = y - (b >> i)``, ``z' = z + 2^(15 - i)``, otherwise ``y' = y + (b >> i)``, ``z' = z - 2^(15 - i)``. The result is ``z`` (17-bit signed). ``y`` is 32-bit signed. ``divide(a, 0)`` is 0.

Scaling
~~~~~~~

``scale(list)`` shifts every value of a list by one common amount so that the largest magnitude has exactly 20 significant bits. With ``B`` the bit length of the OR of the values' magnitudes (0 when all are 0), each value ``u`` becomes ``u << (20 - B)`` when ``B <= 20`` and ``u >> (B - 20)`` otherwise.

Discriminators
~~~~~~~~~~~~~~

For a dump with sums ``IE, QE, IP, QP, IL, QL``:

- PLL: with ``(a, b) = (IP, QP)``, negated both when ``IP < 0``, ``theta = z`` of ``vector(scale(a, b))``. It lies within a quarter turn.
- FLL: ``cross = IPp QP - QPp IP`` and ``dot = IPp IP + QPp QP`` (signed, 38 bits), and ``phi = z`` of ``vector(scale(a, b))`` with ``(a, b) = (dot, cross)``. In pull-in, while ``pull_ms`` (before this dump's increment) is below ``FLL_WIDE_TIME`` and the start has data bits, the pair is taken as it is, so ``phi`` covers the whole turn and the FLL pulls in errors of up to 500 Hz, but a data bit change between the two dumps reads as a half turn. A channel without data bits never takes the wide range, because SBAS symbols change far more often than GPS bits. Otherwise the pair is negated both when ``dot < 0``, so ``phi`` lies within a quarter turn, ignores a data bit change and pulls in errors of up to 250 Hz. At the edge of either range the sign of ``phi`` follows the sign of ``cross``, as ``vector`` defines it (a zero ``cross`` with a negative ``dot`` reads as a positive half turn in the wide range). After a start the first dump has ``IPp = QPp = 0``, so ``phi = 0``.
- DLL: ``(ie, qe, il, ql) = scale(IE, QE, IL, QL)``, with ``(ie, qe)`` negated both when ``ie < 0`` and ``(il, ql)`` likewise. ``EM`` and ``LM`` are the magnitudes ``x_N`` of ``vector(ie, qe)`` and ``vector(il, ql)``, and ``D = divide(EM - LM, EM + LM)``.

Loop filters
~~~~~~~~~~~~

The gains are those of the mode that the channel had before this dump (``PLL_PULL_IN``, ``FLL_GAIN.PULL_IN`` and ``DLL_GAIN.PULL_IN`` in pull-in, the track ones in track), all unsigned 16-bit. A channel in pull-in whose ``ok`` is set before this dump takes ``FLL_GAIN.TRACK`` for ``KF``, because the noise of the 1 ms frequency discriminator at the pull-in gain can throw a carrier that is already in phase out of lock while ``lock_count`` runs up to ``LOCK_TIME``.

- ``W' = W + K2 theta + ((KF phi) << 8) + ((KS A) << 8)``, 56-bit signed, with ``KS = 0`` on a dump that finds the channel in pull-in and otherwise ``KS`` the ``K1`` of ``PLL_PULL_IN`` less the ``K1`` of ``PLL_TRACK`` (17-bit signed).
- ``C = (IF_STEP + (W' >> 24) + ((K1 theta) >> 16)) mod 2^32``.
- ``R = (2^28 + aid((W' >> 24) mod 2^32) + ((KD D) >> 16)) mod 2^32``.
- A dump that finds the channel in pull-in then sets ``A' = A + ((theta - A) >> 5)`` (``theta - A`` formed at 17 bits, ``A`` 16-bit signed, which never wraps because it stays between the extremes of ``theta``), and a dump that finds it in track sets ``A' = 0``.

The proportional gain falls from ``PLL_PULL_IN`` to ``PLL_TRACK`` at the switch to track. Under a Doppler rate the loop holds a steady phase error (about 18.5 degrees at 50 Hz/s in pull-in), and the proportional part of the carrier step that this error carries would be lost with the gain, which the narrower track loop answers with a slip. ``A`` averages ``theta`` over about the last 32 dumps of pull-in, so the first dump in track moves that part into ``W``, with the noise of one dump reduced by the average, and the later dumps in track add nothing.

``W`` counts 2^-24 of a carrier step, and one carrier step is 2^32 / 16.368e6 Hz, about 1/262.4 Hz. The reset values of the gains, the lock and loss settings, ``PULL_IN_CFG`` and ``CN0_CFG`` were chosen on the reference model over development seeds (70,000 to 77,999) that no target run uses. A second-order PLL of noise bandwidth ``B`` and damping ``zeta`` has ``K1 = 2 zeta omega_n x 262.4`` and ``K2 = omega_n^2 x 0.001 x 262.4 x 256`` with ``omega_n = B / 0.53`` for ``zeta = 0.707``, a first-order FLL has ``KF = 4 B x 262.4`` and a first-order DLL ``KD = 4 B x 2^32 / 16.368e6``. In pull-in the reset PLL gains put ``K2`` at its largest value (``omega_n`` about 31 rad/s) with ``zeta`` about 2.0. In track they give ``omega_n`` about 27 rad/s and ``zeta`` about 0.7, which holds a Doppler rate of 50 Hz/s at 40 dB-Hz with a narrower noise bandwidth for 30 dB-Hz. The FLL has 10 Hz in pull-in and none in track, and the DLL 2 Hz and 1 Hz. A channel enters track after its filtered phase error has stayed below 39 degrees for 150 ms and is lost after a net 80 dumps above 56 degrees, both filter shifts are 2, bit sync needs a margin of 6, the wide FLL range lasts 120 ms, and the C/N0 estimate is made every 256 ms with an offset of 1.05 dB. A longer ``LOCK_TIME`` makes a channel without a signal less likely to reach track but slows the pull-in at 35 dB-Hz.

Lock and loss
~~~~~~~~~~~~~

The lock detector works on the prompt summed coherently over a block of periods, because the squares of 1 ms sums cannot tell lock from noise at low C/N0. Which dumps form a block depends on the channel as the dump finds it:

.. list-table::
   :header-rows: 1

   * - Channel
     - A block starts at the dump with
     - and ends at the dump with
   * - Without data bits
     - every ``m`` (a block of one period)
     - every ``m``
   * - With data bits, not synchronized
     - ``m = 0`` or ``m = 10``
     - ``m = 9`` or ``m = 19``
   * - Synchronized
     - ``m = BIT_POSITION``
     - ``m = (BIT_POSITION + 19) mod 20``

A dump that starts a block sets ``IB = IP``, ``QB = QP``, ``AB = |IP|`` and ``block_active = 1``. Any other dump adds ``IP`` to ``IB``, ``QP`` to ``QB`` and ``|IP|`` to ``AB`` while ``block_active`` (``IB`` and ``QB`` 23-bit signed, ``AB`` 23-bit unsigned). For a channel with data bits that the dump finds not synchronized, the dump with ``m = 4`` or ``m = 14`` also copies the new ``IB`` and ``QB`` into ``IH`` and ``QH`` (the sums of the block's first five periods), and every dump keeps, in its block step, the extremes of the block's in-phase prefix sums: a dump that starts a block sets ``IMAX = max(0, IP)`` and ``IMIN = min(0, IP)``, and any other dump sets ``IMAX = max(IMAX, IB)`` and ``IMIN = min(IMIN, IB)`` with the new ``IB`` (``IH`` and ``QH`` 23-bit signed; ``IMAX`` is never negative and ``IMIN`` never positive, and both are held as 22-bit magnitudes). The weak test of such a channel spans the window of 20 periods formed by the closing block and the block before it. Every dump that closes a 10-period block, in pull-in or in track, then keeps the block's ``IB`` as summed (before the choice below), ``IMAX``, ``IMIN`` and ``AB`` as ``IBP``, ``MAXP``, ``MINP`` and ``ABP``, at the same widths, after its weak test if it has one. A dump that ends a block while ``block_active`` closes it and clears ``block_active``. The block step of a dump acts before its bit synchronization step. The dump that synchronizes the channel (see Bit synchronization) then clears ``block_active`` without closing the block in progress, so ``LF``, ``ok`` and ``bad`` keep their values, and the first synchronized block starts at the next ``m = BIT_POSITION``. A dump that both ends a block and synchronizes the channel closes that block first. A block of a channel with data bits therefore holds exactly 10 or 20 periods, and the first block after a start begins with period 0.

A 10-period block may hold a data bit edge at an unknown period. When it closes, its sums are compared with the sums that a bit change after the fifth period would give, ``DI = 2 IH - IB`` and ``DQ = 2 QH - QB``, and when ``DI^2 + DQ^2 > IB^2 + QB^2`` the block takes ``(IB, QB) = (DI, DQ)`` (48-bit unsigned squares, 24-bit signed ``DI`` and ``DQ``). A bit edge then costs at most half of the block's amplitude, and on noise alone the choice by magnitude leaves the phase error as evenly spread as before. Blocks of 1 and 20 periods are taken as they are.

When a block closes, with ``(a, b) = (IB, QB)`` negated both when ``IB < 0``, ``u = |z|`` of ``vector(scale(a, b))``, the block's phase error in 2^-16 cycle (0 to 16,384), or ``u = 16,384`` when ``IB = QB = 0``. With ``s = LOCK_SHIFT`` for a block of 10 periods, ``s = SYNC_SHIFT`` for a block of 20 periods and ``s = min(LOCK_SHIFT + 3, 15)`` for a block of one period, the lock filter becomes ``LF' = LF + (((u << 8) - LF) >> s)`` (24-bit signed, never negative). A block that closes on a weak dump sets ``LF' = 2^22`` instead. Only a dump that finds the channel in track can be weak, and it is weak when

- the dump finds the channel synchronized and the block it closes has ``2 |IB| < AB`` (``IB`` as summed, before any negation),
- the dump finds a channel with data bits not synchronized, closes a block of 10 periods and has ``3 M < 2 (ABP + AB)``, with the window's in-phase sum ``IW = IBP + IB`` (``IB`` as summed) and ``M = max(2 max(MAXP, IBP + IMAX) - IW, IW - 2 min(MINP, IBP + IMIN))`` (``M`` is never negative, and ``3 M`` and ``2 (ABP + AB)`` are compared without wrap),
- the channel has no data bits, the dump has ``m = 9`` or ``m = 19`` and ``2 (IHP + IH) < 3 (QHP + QH)`` after this dump's window step (compared without wrap).

A channel without data bits uses ``IH`` and ``QH`` for sums over the halves of 10 periods from ``m = 0`` to ``m = 9`` and from ``m = 10`` to ``m = 19``, and never copies block sums into them: a dump with ``m = 0`` or ``m = 10`` sets ``IH = |IP|`` and ``QH = |QP|``, and every other dump adds ``|IP|`` to ``IH`` and ``|QP|`` to ``QH``. The window step acts before the weak test of the same dump. Every dump with ``m = 9`` or ``m = 19``, in pull-in or in track, then keeps ``IH`` and ``QH`` as ``IHP`` and ``QHP``, at the same widths, so that the test spans the window of 20 periods formed by the half and the half before it. Then ``ok = LF' < LOCK_THRESHOLD x 2^14`` and ``bad = LF' > LOSS_THRESHOLD x 2^14``. Dumps that close no block keep ``LF``, ``ok`` and ``bad``. ``PHASE_LOCK`` is ``ok``. The filter starts at a quarter turn, so a channel needs several blocks in phase before ``ok`` is set, and noise alone holds ``u`` near an eighth of a turn on average. ``LOCK_THRESHOLD`` must be below ``LOSS_THRESHOLD`` for the two to form a hysteresis. The 20-period blocks of a synchronized channel come half as often, and ``SYNC_SHIFT`` sets their own time constant, so that a loss is seen quickly. Noise spreads ``u`` evenly over a quarter turn, so the angle alone tells a lost signal from a weak one only after several blocks. A whole data bit whose in-phase sum is below half its summed magnitudes is noise or lies more than 60 degrees off in phase, so that test sets the filter to a quarter turn at once. Before synchronization any 20 consecutive periods hold at most one bit edge, at an unknown period. ``M`` is the largest in-phase sum that a sign change after any one period of the window gives, so it keeps the whole amplitude of the window wherever the edge falls, and the test can take two thirds. Without data bits the sign of the prompt over a window is not known, so the window compares the summed magnitudes of the in-phase and quadrature prompts, whose ratio noise holds near one. Both tests span 20 periods because a signal that holds lock meets them over ten periods often enough to be lost, at 30 dB-Hz before synchronization and at 33 dB-Hz without data bits. A weak dump sets ``bad``, which holds until the filter has come back below ``LOSS_THRESHOLD``, so noise that makes most windows weak keeps ``loss_count`` rising. Noise passes a window in about one case of nine before synchronization and one of twenty without data bits, and noise that the PLL follows holds ``u`` below an eighth of a turn, so two blocks that pass can bring the filter back below ``LOSS_THRESHOLD``. The windows are therefore tested every 10 periods and overlap by half, so that at the reset ``LOCK_CFG`` ``bad`` clears only after two windows in a row pass. The tests run only in track, so they never delay a pull-in. A channel without data bits judges 1 ms blocks, whose phase error at 30 dB-Hz is larger than ``LOCK_THRESHOLD`` on average, so such channels lock only at higher C/N0, and a carrier 500 Hz off reads as in phase for them.

In pull-in, ``pull_ms`` increases by one (saturating at 65,535), and ``lock_count`` increases by one when ``ok`` and returns to 0 otherwise. When ``lock_count`` reaches ``LOCK_TIME`` the mode becomes track (``lock_count`` and ``loss_count`` return to 0). Otherwise, when ``pull_ms`` reaches ``PULL_IN_TIME``, the channel is lost. In track, ``loss_count`` increases by one when ``bad`` and decreases by one, down to 0, otherwise, and the channel is lost when it reaches ``LOSS_TIME``. Every counter saturates at 65,535, "reaches" means "is at least", and a register value of 0 for these times acts as 1.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

Bit synchronization runs on dumps that find the channel already in track and not yet synchronized, unless the start was made without data bits. SBAS signals (PRN 120 to 158) carry 500 symbols per second, which a 20 ms synchronizer cannot frame, so a hit of those PRNs starts its channel without data bits, and so does a software start with ``START_G2.NO_BITS`` set. Such a channel tracks and measures but never synchronizes, and it pushes no bit entries. When ``IP`` and ``IPp`` differ in sign (a value is negative or not), the histogram bin ``m`` of the dump increases by one, saturating at 255. Then, with ``h`` the new value of bin ``m``: when ``m = best``, ``best_count = h``; otherwise when ``h > best_count``, ``second = best_count``, ``best = m`` and ``best_count = h``; otherwise when ``h > second``, ``second = h``. So ``best`` is the first bin to reach the highest count and ``second`` is the highest count of the other bins. When ``best_count - second >= BITSYNC_MARGIN`` after this update, the channel is synchronized with ``BIT_POSITION = best``: a data bit starts with every period ``p`` for which ``p mod 20 = best``. The margin is tested on every dump on which the synchronizer runs, with or without a sign change.

Data bits
~~~~~~~~~

On dumps that find the channel already synchronized: when ``m = BIT_POSITION``, ``bit_sum = IP`` and ``bit_active = 1``. Otherwise, when ``bit_active``, ``bit_sum`` adds ``IP`` (23-bit signed). When ``bit_active`` and ``m = (BIT_POSITION + 19) mod 20``, the bit is complete: its entry is the channel, the bit ``bit_sum < 0`` and the index ``bit_index``, and ``bit_index`` increases by one modulo 2^16. The first bit is therefore the first whole bit after synchronization, with index 0.

C/N0
~~~~

Every dump adds ``|IP|`` to ``S1`` and ``IP^2`` to ``S2`` and counts ``cn0_count``. When ``cn0_count`` reaches ``2^w`` with ``w = min(max(CN0_LOG, 8), 10)``, the estimate is made and ``S1``, ``S2`` and ``cn0_count`` return to 0. The estimator compares the mean magnitude of the in-phase prompt with its mean power, which ignores data bits. A phase error ``phi`` lowers it by ``20 log10(cos phi)`` dB (0.46 dB at 18 degrees). ``S1`` and ``S2`` are 27 and 44 bits wide. With ``num = S1^2`` and ``den = (S2 << w) - S1^2`` (54-bit, never negative), ``CN0`` becomes 0 when ``num = 0``, 255 when ``den = 0`` and ``num > 0``, and otherwise

``r = L(num) - L(den)``

``CN0 = clamp((r + 256 B[i] + 30 x 65,536 + 256 x CN0_OFFSET + 8,192) >> 14, 0, 255)`` with ``i = clamp((r - 131,072) >> 12, 0, 255)``

in steps of 0.25 dB-Hz. ``L(u)`` is ``10 log10(u)`` in units of 2^-16 dB: with ``e`` the index of the highest set bit of ``u`` and ``f`` the six bits below it (``floor(u x 2^(6 - e)) - 64``), ``L(u) = 197,283 e + T[f]`` with ``T[f] = round(655,360 log10(1 + f / 64))``. ``CN0`` keeps its value between estimates and reads 0 before the first one.

``B`` is a constant table of 256 signed 16-bit entries in 1/256 dB that removes the estimator's bias. For a prompt ``I = A d + n`` with a data sign ``d`` and Gaussian noise ``n`` of variance 1, ``E|I| = g(A) = sqrt(2 / pi) exp(-A^2 / 2) + A erf(A / sqrt(2))`` and ``E[I^2] = 1 + A^2``, so ``r`` tends to ``rho(A) = 10 log10(g(A)^2 / (1 + A^2 - g(A)^2))`` dB, while the carrier to noise density in one period is ``10 log10(A^2 / 2)`` dB. ``rho`` rises from 2.43 dB at ``A = 0`` and approaches ``10 log10(A^2)``. For entry ``i`` let ``r_i = 2 + (i + 0.5) / 16`` dB. When ``r_i`` is at most ``rho(0)``, ``B[i] = -10,240`` (-40 dB). Otherwise ``A_i`` is the root of ``rho(A_i) = r_i`` and ``B[i] = round(256 (10 log10(A_i^2 / 2) - r_i))``, rounded half away from zero, with the root found in double precision to within 10^-12. The entries approach -771 (-3.01 dB) from below, and ``i`` saturates at 255 (``r`` of 18 dB, about 45 dB-Hz before ``CN0_OFFSET``), where the remaining bias is below 0.01 dB. ``CN0_OFFSET`` takes up the losses of the 2-bit samples and the 3-bit carrier, which the table does not model.

Outcome of a dump
~~~~~~~~~~~~~~~~~

Each dump's results are committed together at its commit sample: ``C``, ``R``, the mode, ``PHASE_LOCK``, ``BIT_SYNC`` and ``BIT_POSITION``, ``CN0``, a loss stop and a bit entry. The previous prompt becomes ``IPp = IP``, ``QPp = QP``. A lost channel stops at the commit sample: that sample is not processed, ``CH_END`` takes its count, and the bit entry of the same dump, if any, is still pushed.

Starts
------

Hits
~~~~

A hit taken by the block at count ``N`` (its acceptance) is checked in this order, and the first failing check drops it:

#. ``PRN`` is not in the table below: ``BAD_PRN``.
#. ``s_hit_start_count > N``: ``AHEAD``.
#. ``N - s_hit_start_count > HIT_AGE``: ``TOO_OLD``.
#. No channel is idle and unreserved: ``NO_CHANNEL``. A channel is reserved from the cycle in which a hit or a software start picks it until it is no longer idle.

A dropped hit sets its flag in ``FLAGS``, its counter in ``DROP_COUNTS`` and ``IRQ_STATUS.HIT_DROP``. Every hit is taken, dropped or not, so the acquisition engine's result port never stalls for long.

A hit that passes reserves the lowest-numbered idle channel at ``N``. With ``S`` the start count, ``p`` the code phase and ``d`` the Doppler of the hit, the carrier step is ``C0 = (IF_STEP + 65,600 d) mod 2^32``. The hit's code epoch lies at sample ``S + p`` and recurs with the period ``16,368 x 2^32 - 11,155,759 d`` in units of 2^-32 sample (the code period at the Doppler ``250 d`` Hz, with 11,155,759 = 16,368 x 250 / 1,575.42e6 x 2^32 rounded). The epoch ``X`` (in 2^-32 sample) starts at ``(S + p) x 2^32`` and advances by one period at a time until ``X >= (N + START_MARGIN) x 2^32``. The start sample is ``T = ceil(X / 2^32)`` and the code fraction is ``F0 = ((T x 2^32 - X) x R0) >> 32``, the code advance from the epoch to that sample. The channel is started with ``T``, ``F0``, ``C0``, ``R0`` and the G2 initial state of the PRN, ``CH_SOURCE`` records the PRN and the hit's ``SEQ``, a PRN from 120 to 158 starts without data bits (see Bit synchronization), and the hit's ``s_hit_peak`` and ``s_hit_noise`` are not used. The stepping takes one cycle per period stepped, at most 1,100 cycles for any ``HIT_AGE``, during which the next hit waits with ``s_hit_ready`` low. With ``k`` periods stepped, the channel is starting from count ``N + k + 3``, and it counts as reserved until then.

The G2 initial state of a PRN is the state of the G2 register after ``(1,023 - delay) mod 1,023`` shifts from all ones, read with stage 1 as bit 9, where the delays are

.. list-table::
   :header-rows: 1

   * - PRN
     - G2 delays in chips
   * - 1 to 32 (GPS)
     - 5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258, 469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862
   * - 120 to 158 (SBAS)
     - 145, 175, 52, 21, 237, 235, 886, 657, 634, 762, 355, 1,012, 176, 603, 130, 359, 595, 68, 386, 797, 456, 499, 883, 307, 127, 211, 121, 118, 163, 628, 853, 484, 289, 811, 202, 1,021, 463, 568, 904
   * - 193 to 202 (QZSS)
     - 339, 208, 711, 189, 263, 537, 663, 942, 173, 900

Software starts and stops
~~~~~~~~~~~~~~~~~~~~~~~~~

A ``CH_CMD`` write with ``START`` at count ``N`` starts channel ``CHANNEL`` with ``T = START_SAMPLE``, ``F0 = START_CODE``, ``C0 = START_CARRIER``, ``R0 = 2^28 + aid(C0 - IF_STEP)`` and ``START_G2``. It is refused, with nothing started, when the channel is not idle or is reserved (``FLAGS.START_BUSY``), or when ``T < N + START_MARGIN`` (``FLAGS.START_LATE``), and a refusal sets ``IRQ_STATUS.START_ERROR``. A start that is both gives both flags. An accepted start makes the channel starting from count ``N + 2``. A write with ``STOP`` at count ``N`` stops a starting, armed or tracking channel: it processes no sample from count ``N`` on, ``CH_END`` takes ``N``, every dump not yet committed is discarded, and the channel is stopping until count ``N + UPDATE_LAG``, when it becomes idle. A stop of an idle or stopping channel has no effect. A write with both bits set acts as a stop alone.

Bit FIFO
--------

The bit FIFO holds 32 entries. An entry is pushed at its commit sample. Entries committed at the same sample enter in channel order, lowest first, and an entry that finds the FIFO full is dropped, which sets ``FLAGS.FIFO_FULL`` and ``IRQ_STATUS.FIFO_FULL`` and counts in ``FIFO_DROPS``. A pop in the same cycle acts first, so a full FIFO then takes one entry. ``IRQ_STATUS.FIFO_LEVEL`` is set in each cycle in which an entry is pushed and the level after the push is at least ``FIFO_THRESHOLD``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [3:0]
     - ``CHANNEL``
   * - [4]
     - ``BIT``, 1 when the bit's prompt sum is negative
   * - [31:16]
     - ``INDEX``, the bit's index since the channel's start, modulo 2^16

A pop of an empty FIFO sets ``FLAGS.POP_EMPTY`` and changes nothing else. The navigation message's 180-degree ambiguity is left to software.

Measurements
------------

A measurement tick happens at the counts ``M_PERIOD``, ``2 M_PERIOD`` and so on after the front-end reset, with ``M_PERIOD`` the value of ``MEAS_PERIOD``, and at the count at which ``CTRL.MEAS_REQUEST`` is written. A write of ``MEAS_PERIOD`` at count ``N`` places the next periodic tick at ``N + 1 + MEAS_PERIOD``, and a value of 0 stops periodic ticks. Two ticks at one count are one tick. A tick at count ``n`` increments ``MEAS_TICK``, stores ``n`` in ``MEAS_COUNT``, sets ``IRQ_STATUS.MEAS`` and latches, for every channel, the values that apply to the sample with count ``n``:

- ``MEAS_STATUS`` from ``CH_STATUS``,
- ``MEAS_CHIP`` and ``MEAS_CODE_FRAC`` from ``k`` and ``F``,
- ``MEAS_EPOCHS``, the number of epochs at counts below ``n`` since the start,
- ``MEAS_BITS``, 0 before bit sync is committed, and after it, with ``p`` the period that holds sample ``n`` (the unbounded ``MEAS_EPOCHS``), the millisecond in the bit ``(p - BIT_POSITION) mod 20`` in [4:0] and in [31:8] the number of periods ``p'`` with ``p' mod 20 = BIT_POSITION`` from the period after the synchronizing dump up to ``p`` (modulo 2^24),
- ``MEAS_CYCLES`` and ``MEAS_PHASE`` from ``Y`` and ``P``,
- ``MEAS_CARRIER`` from ``C``.

A channel that is not running at count ``n`` latches 0 in every field except ``MEAS_STATUS``, which holds its state. A tick at a commit sample sees the committed values, and a tick at a start sample sees ``k = 0``, ``F = F0``, ``P = 0`` and ``MEAS_EPOCHS = 0``. The latched set stays until the next tick, so software reads ``MEAS_TICK`` before and after the channel registers to detect an overwrite.

Interrupts
----------

``irq`` is the register ``(IRQ_STATUS & IRQ_ENABLE) != 0``, one ``fe_clk`` cycle after the status and enable it reflects. A status bit is set at the end of the ``fe_clk`` cycle of its event, so an event at count ``c`` (a commit sample or a tick) reads in ``IRQ_STATUS`` from count ``c + 1`` and raises ``irq`` from count ``c + 2``. The status bits are set by these events:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``LOCK``
     - A channel's mode becomes track at a commit sample
   * - ``BIT_SYNC``
     - A channel's bit synchronization is committed
   * - ``LOSS``
     - A channel is lost at a commit sample
   * - ``MEAS``
     - A measurement tick
   * - ``FIFO_LEVEL``
     - See Bit FIFO
   * - ``FIFO_FULL``
     - A bit entry is dropped
   * - ``HIT_DROP``
     - A hit is dropped
   * - ``OVERRUN``
     - A channel sets ``OVERRUN``
   * - ``START_ERROR``
     - A software start is refused

Same-cycle outcomes
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A software start and a hit reserve in one cycle
     - The software start takes its channel first, and the hit reserves the lowest channel still idle
   * - A software start of a channel that a hit has reserved
     - Refused, ``START_BUSY``
   * - A stop at a channel's epoch or commit sample
     - The stop acts, and the dump or commit is discarded
   * - A stop of a channel that a hit has reserved but not yet started
     - No effect, and the hit's start follows
   * - A tick at a commit or start sample
     - The tick sees the committed values, or the start values
   * - A periodic tick and ``MEAS_REQUEST`` at one count
     - One tick
   * - A push and a pop in one cycle
     - The pop acts first
   * - Entries of several channels at one commit sample
     - Pushed in channel order, and the highest channels are dropped first when the FIFO fills
   * - A W1C write and a new event on one bit
     - The bit stays set
   * - A write of a loop register while a channel is busy
     - Refused with ``PSLVERR``
   * - A write that clears ``DROP_COUNTS`` or ``FIFO_DROPS`` in the cycle of a drop
     - The counter reads 1 afterwards
   * - A software start judged in the cycle before a hit is taken
     - The judged channel counts as reserved until it is no longer idle, so the hit takes another channel

Faults of the design
--------------------

Two conditions cannot happen in a correct design and are covered by bound assertions. A channel that reaches an epoch while its previous dump is still waiting for the engine replaces the waiting dump, and a channel whose results have not arrived by their commit sample keeps its old values, and in both cases it sets ``OVERRUN``. A start whose engine seeding has not finished by its start sample is started when the seeding finishes, and also sets ``OVERRUN``. With every channel's epoch in one cycle the engine finishes all twelve dumps within three quarters of ``UPDATE_LAG``.

Power
-----

A channel's clock runs only while it is not idle or is being started, and the loop engine's clock only while it holds a request or a result. The state RAM's sleep input is raised while no channel is busy and the engine is idle, and the engine waits for the RAM's wake-up delay after it falls. The ASAP7 fakeram macro of the state RAM has no sleep or retention pin, so in this PDK the input reaches no memory pin and the RAM itself never sleeps. Each domain's reset forces its clock gates on, so every gated unit sees the synchronous reset. The inputs of an idle unit hold still. ``POWER_FORCE`` and ``test_en`` keep gates open.

Targets
-------

These are the block's own specification figures. Statistics are measured on the bit-exact reference model, on seeds other than those used to choose defaults, and a set of runs through the RTL must equal the model. The tracking, bit, C/N0 and loss figures are measured from hits, whose code phase and Doppler carry the rounding of the acquisition engine's units (half a sample and 125 Hz).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Channels
     - 12 at once, every dump served within ``UPDATE_LAG``
   * - Pull-in, 35 dB-Hz, static, code error up to 3 samples and Doppler error up to 250 Hz
     - Phase lock (track) within 500 ms in at least 95% of 200 trials
   * - Tracking
     - Lock kept for 10 s at 30 dB-Hz, and at 40 dB-Hz with a Doppler rate of 50 Hz/s; RMS code tracking error at most 0.05 chip at 35 dB-Hz
   * - Bits, 35 dB-Hz
     - Bit sync at the right millisecond within 2 s in at least 99% of 200 trials, and no bit error in 1,500 bits
   * - C/N0, 30 to 45 dB-Hz
     - Within 1 dB of the truth, averaged over the second from 2 to 3 s after the start
   * - Loss
     - Reported within 200 ms after the signal is removed from a channel in track, before or after its bit sync, with or without data bits, at 35 and at 45 dB-Hz, and no loss in 10 s at 35 dB-Hz
   * - Power
     - No enabled clock on an idle channel, the engine's enable high for no more than 105% of its busy cycles, the state RAM asleep with no channel running
   * - Timing
     - ``fe_clk`` 16.368 MHz and ``clk`` 360.096 MHz in ASAP7
