Stresa-ACQ tracking baseband microarchitecture
==============================================

The tracking baseband is built from six units around one sample stage. Everything but the bus side of the bridge runs on ``fe_clk``. The channels and the loop engine run on gated copies of it, and the registers, the handoff, the power controller and the sample stage run on the free-running clock. The tracking interface specification defines every result, and this document fixes how the units share the work and what passes between them.

.. code-block:: text

                clk domain                 |  fe_clk domain
   APB4 ------> bridge (request/acknowledge)-+--> registers: configuration, commands, measurement latches,
   hit port --> bridge (request/acknowledge)-+--> handoff     bit FIFO, interrupt
                                             |       | start bus (one-hot)          ^ status, measurement,
   fe_sample ------------------------------- +--> sample stage (count, sample)      | events, bit entries
                                             |       v                              |
                                             +--> channel 0 .. 11 -----------------+
                                             |       | dumps, starts, stops  ^ results (shared bus)
                                             +--> loop engine: arbiter, CORDIC, multiplier, state RAM
                                             +--> power: channel and engine clock gates, state RAM sleep

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Clock
   * - Top and sample stage
     - ``sacq_trk``, ``sacq_sample_counter``
     - ``fe_clk``
   * - Bridge
     - ``sacq_trk_bridge``
     - ``clk`` and ``fe_clk``
   * - Registers
     - ``sacq_trk_regs``, ``sacq_trk_bit_fifo``
     - ``fe_clk``
   * - Handoff
     - ``sacq_trk_handoff``, ``sacq_trk_prn_table``
     - ``fe_clk``
   * - Channel
     - ``sacq_trk_channel``, ``sacq_trk_code_gen``
     - gated ``fe_clk``, one gate per channel
   * - Loop engine
     - ``sacq_trk_loop`` and its datapath modules
     - gated ``fe_clk``
   * - Power
     - ``sacq_trk_power``
     - ``fe_clk``

The wrappers of the acquisition engine are shared: ``sacq_reset_sync``, ``sacq_sync``, ``sacq_clock_gate`` and ``sacq_ram_sp``. The widths, fields, register addresses and reset values are in ``rtl/include/sacq_trk_defs.vh``.

Sample stage
------------

``sacq_sample_counter`` is the acquisition engine's counter. The top registers each sample together with the count of that sample, so in every ``fe_clk`` cycle ``sample_reg`` holds the sample whose count is ``count_reg``, and ``count_valid_reg`` is high from the first counted sample on. Every unit reads ``count_reg``. "In the cycle of count ``n``" below means the cycle in which ``count_reg`` is ``n``. A unit's registers during that cycle hold its state before sample ``n``, and the edge that ends the cycle applies sample ``n``.

Bridge
------

The bridge carries each APB access and each hit from ``clk`` to ``fe_clk`` with a four-phase request and acknowledge over held buses, in the same way as the acquisition engine's capture crossing. The bus side holds the address, data and hit fields stable from its request until the acknowledge returns. Each side synchronizes the other side's reset pin, and the bus side completes every access at once with ``PSLVERR`` while its copy of the front-end reset is asserted, as the specification requires.

On the front-end side the bridge drives the register port and the hit port below. It issues a new ``reg_req`` only after the ``reg_resp`` of the previous one, and it holds ``hit_valid`` and the hit fields until ``hit_take``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``reg_req``
     - One-cycle pulse per access. ``reg_write``, ``reg_addr``, ``reg_wdata`` and ``reg_strb_ok`` (``PSTRB`` was 0xF) are stable from this cycle until ``reg_resp``
   * - ``reg_resp``, ``reg_rdata``, ``reg_slverr``
     - One-cycle pulse exactly one cycle after ``reg_req``, with the read data and the error
   * - ``hit_valid`` and the ``hit_*`` fields
     - A hit waits, held until ``hit_take``
   * - ``hit_take``
     - One-cycle pulse from the handoff: it has copied the fields

Accesses alternate between two request and acknowledge pairs (lanes 0 and 1), and both halves start at lane 0 after every hold. An access raises its lane's request once that lane's acknowledge is seen low, so the next access can start while the previous lane still returns to zero. The front-end half serves the lanes in turn. It issues ``reg_req`` when the expected lane's request is seen, loads ``reg_rdata`` and ``reg_slverr`` into held registers at ``reg_resp`` and raises that lane's acknowledge in the same edge. The bus half copies the held answer when it sees the acknowledge and asserts ``PREADY`` in the next cycle. An access therefore never waits for the previous one to return to zero, and back-to-back accesses meet the specification's completion bound.

The hit crossing has one request and acknowledge pair. The front-end half raises ``hit_valid`` when it sees the request, copies the held fields into registers of its own at the same edge, and raises the acknowledge after ``hit_take``. The copy keeps the handoff's checks and epoch arithmetic, which start from the fields in the take cycle, inside the front-end clock. The bus half pulses ``s_hit_ready`` in the cycle after it sees the acknowledge and lowers the request in the same edge.

Each half synchronizes the other's reset pin with ``sacq_reset_sync``. The front-end hold is asserted while either the front-end reset or the front end's copy of the bus reset is asserted, and the bus hold while the bus reset or the bus side's copy of the front-end reset is asserted. Every term asserts asynchronously. A hold clears that half's requests or acknowledges and its lane pointer, and each half gates the levels it sends with its own hold, so a request or acknowledge falls as soon as any reset asserts and stays low until the register behind it has been cleared. Neither half can then see a stale level, and the APB crossing never waits for the other half to confirm a reset. The front end's request synchronizer is reset by the front-end reset only, so it samples the first request after a bus reset while the front-end half is still held. The hit crossing also waits, after its hold, until the front-end hold has been seen low through a two-stage synchronizer that is reset to the held state, because a hit offered again after a bus reset reloads the held fields.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Front-end reset while an access waits
     - The bus side's copy falls asynchronously, so ``PREADY`` and ``PSLVERR`` are driven in the same cycle with read data 0, and the request is cleared at the next ``clk`` edge
   * - Access while the front end is in reset
     - ``PREADY`` and ``PSLVERR`` in the first cycle of the access phase. These two outputs are combinational from ``PSEL``, ``PENABLE`` and a reset flop
   * - First access after a front-end reset
     - It raises its request as soon as the bus side's copy of the reset is released and waits without an error until the front-end half leaves its hold
   * - Bus reset during an access
     - The front-end half drops its acknowledges and ``hit_valid`` and returns to lane 0. An access or hit already passed to the registers or the handoff has acted
   * - First access after a bus reset
     - Its request is sampled while the front-end half is still held, which ends two ``fe_clk`` edges after the bus reset pin rises, so it completes in the normal time

``hit_valid`` falls without ``hit_take`` only while the front-end half is held for a bus reset. The bus half can offer a new hit once it leaves its hold, and a hit kept across the reset could be taken with fields from both.

The held buses (``reg_*``, ``hit_*`` and the front end's held answer) change only while no request or acknowledge that covers them is seen by the other side, and they are stable at least two cycles of the receiving clock before they are used. The constraints bound these crossing paths by one bus period, which a plain register path meets, so no arithmetic sits on them.

Registers
---------

An access acts in its ``reg_req`` cycle. A read returns the values of that cycle. A write changes a register at the edge that ends the cycle, and every command it makes (``ch_stop``, ``sw_start``, a measurement request) is a registered pulse in the next cycle, so a write in the cycle of count ``N`` acts at count ``N + 1``: a stop processes no sample from ``N + 1`` on, a software start is judged against ``N + 1``, a measurement request ticks at ``N + 1`` and a write of ``MEAS_PERIOD`` places the next periodic tick at ``N + 1 + MEAS_PERIOD``. A W1C write clears bits at the same edge unless an event sets them there.

The measurement bank latches, in the cycle of a tick's count, every channel's ``status`` and ``meas`` buses. The bit FIFO takes the entries of every channel whose ``bit_valid`` is high in one cycle, lowest channel first, in one write at the end of that cycle. ``irq`` is a register loaded every cycle with ``(IRQ_STATUS & IRQ_ENABLE) != 0`` from the status register's current value.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - Configuration outputs
     - The registers ``IF_STEP`` to ``CN0_CFG``, ``HIT_AGE`` and ``POWER_FORCE`` as stored
   * - ``sw_start`` and ``sw_start_*``
     - One-cycle pulse of a ``CH_CMD`` start, with the channel and the ``START_*`` registers
   * - ``sw_refused_busy``, ``sw_refused_late``
     - One-cycle pulses from the handoff when it refuses a software start
   * - ``drop_*``
     - One-cycle pulses from the handoff when it drops a hit, one reason each
   * - ``ch_stop``
     - One-hot one-cycle pulse of a ``CH_CMD`` stop

The response register loads the read data (0 for a write) and the error at the end of the ``reg_req`` cycle. ``PSLVERR`` is raised for a write whose ``reg_strb_ok`` is low, for a ``CH_CMD`` write whose ``CHANNEL`` is 12 or above, and for a write of a loop register while any bit of ``STATUS.BUSY`` is set. A channel is busy while its ``STATE`` is non-zero or its ``STOPPING`` bit is set. Registers with unused bits store the written value masked to their fields, so reads and the configuration outputs show zeros there.

The next periodic tick is held as a 64-bit count. It is reset to ``MEAS_PERIOD``'s reset value, advanced by ``MEAS_PERIOD`` at each periodic tick and set to ``N + 1 + MEAS_PERIOD`` by a write in the cycle of count ``N``. A tick happens in a cycle whose count equals it (while ``MEAS_PERIOD`` is not 0) or in the cycle of a registered measurement request. The measurement bank is a flat set of registers, ``CH_STATUS`` and the ``meas`` bus of every channel, loaded only at a tick and not reset. A flag set by the first tick after the front-end reset makes every ``MEAS_*`` channel register read 0 before it. The read mux decodes the full address in one cycle, and the channel registers select the channel from address bits [9:6] and the word from bits [5:0].

The bit FIFO (``sacq_trk_bit_fifo``) holds 32 entries of 21 bits (channel, bit and index) in flops and expands them to the entry layout at its output. In each cycle a pop is applied first. Each offering channel gets a rank, the number of lower channels offering in the same cycle, and it is written to slot ``write pointer + rank`` when its rank is below the free space after the pop. The rest are counted as dropped. The FIFO reports its level, the head entry (0 when empty), the level event and the number dropped in the cycle.

``DROP_COUNTS`` and ``FIFO_DROPS`` saturate at 255. A clearing write sets a counter to 0 before the increments of the same cycle are added, so a drop in the cycle of the clear leaves the count of that cycle. ``IRQ_STATUS`` and ``FLAGS`` take ``(old & ~cleared) | events``.

``CH_CMD`` with both ``START`` and ``STOP`` makes a stop only. ``sw_start_g2``, ``sw_start_sample``, ``sw_start_code`` and ``sw_start_carrier`` are the ``START_*`` registers as stored, and they cannot change in the cycle of the ``sw_start`` pulse because no other access can act there.

Handoff
-------

The handoff takes a waiting hit when it is idle. In the ``hit_take`` cycle of count ``N`` it looks up the PRN, checks the start count against ``N`` and ``HIT_AGE``, and reserves the lowest channel that is idle and not reserved, or drops the hit. A kept hit then steps its epoch one code period per cycle, computes the code fraction with one 32 by 32 multiply, and issues the start. The reservation ends with the start. A software start (``sw_start`` at count ``N + 1``) is judged in its own cycle and issued in the next, and it is served first when it meets a hit reservation. A channel stays reserved from the cycle in which a hit or software start picks it until ``ch_idle`` falls. The loop registers are refused while any channel is busy, which the registers unit decides from ``STATUS.BUSY``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ch_idle``
     - From each channel: it is idle. It falls in the cycle after ``start_valid``
   * - ``start_valid``
     - One-hot one-cycle pulse that starts a channel
   * - ``start_data``
     - Fields ``START_*_LSB`` of the include file: G2 state, start sample ``T``, code fraction ``F0``, carrier step ``C0``, code step ``R0``, Doppler step ``C0 - IF_STEP``, PRN, sequence number, the software flag and the no-data-bits flag, stable in the ``start_valid`` cycle

``hit_take`` is high in every cycle in which ``hit_valid`` is high and the handoff holds no hit, so the take cycle is the cycle of ``N``. The checks of that cycle are combinational: the PRN table (``sacq_trk_prn_table``, generated from the G2 delays by ``rtl/trk/gen_prn_table.py``), ``s_hit_start_count > N`` and ``N - s_hit_start_count > HIT_AGE`` on the full 64-bit count, and a priority pick of the lowest channel in ``ch_idle & ~reserved``, with the channel of a software start accepted in the same cycle removed. A dropped hit gives one ``drop_*`` pulse in the take cycle, for the first check that failed. A refused software start gives, in its own cycle, ``sw_refused_busy`` when its channel is not idle or is reserved and ``sw_refused_late`` when ``T < N + START_MARGIN``, both when both hold.

The epoch is held as a 64-bit whole part and a 32-bit fraction, so the stepping is exact. Because ``N + START_MARGIN`` is an integer, the epoch reaches it exactly when its whole part does, and only the whole part is compared. Each stepping cycle either ends the stepping or adds one period. The period ``16,368 x 2^32 - 11,155,759 d``, ``C0``, the Doppler step ``65,600 d`` and ``R0`` are formed in the take cycle with constant multipliers, and ``IF_STEP`` is the value of that cycle. In the cycle that ends the stepping, ``T`` is the whole part, plus one when the fraction is not zero, the distance ``T x 2^32 - X`` is the fraction negated modulo 2^32, and ``F0`` is the upper half of that distance times ``R0``. The start bus is loaded at the end of that cycle, so ``start_valid`` is high in the cycle of count ``N + steps + 2``. With ``HIT_AGE`` at its largest value and the shortest period (Doppler +32,767), the stepping takes 1,031 periods.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``stepping_reg``
     - A kept hit is being stepped, and no hit is taken
   * - ``reserved_reg``
     - One bit per channel, set when a hit or software start picks the channel and cleared when its ``ch_idle`` is low
   * - ``epoch_whole_reg``, ``epoch_frac_reg``
     - The epoch ``X`` in 2^-32 sample
   * - ``period_reg``, ``limit_reg``
     - The code period in 2^-32 sample and ``N + START_MARGIN``
   * - ``hit_*_reg``
     - The picked channel, G2 state, PRN, sequence number, no-data-bits flag, ``C0``, Doppler step and ``R0`` of the hit
   * - ``start_valid_reg``, ``start_data_reg``
     - The start bus, loaded only by an accepted software start or a hit issue

A software start accepted in the cycle of count ``N`` loads the start bus at the end of that cycle, with ``R0 = 2^28 + aid(START_CARRIER - IF_STEP)`` formed in the same cycle. A hit ready to issue in that cycle waits one cycle. A PRN from 120 to 158 sets the no-data-bits flag, and a software start is issued with the flag clear because the start port carries no ``NO_BITS`` bit.

Channel
-------

A channel holds its start values, its numerically controlled oscillators, its G1 and G2 registers with a three-chip window (late, prompt, early), six 18-bit accumulators, a dump register, a pending result register, and its counters of epochs, milliseconds in the bit and bits. It is loaded at the edge that ends the cycle of count ``T - 1``, so that in the cycle of count ``T`` it processes sample ``T`` with its start state. A commit's mode, flags, bit position and C/N0 are moved from the pending register into the live registers at the edge that ends the cycle of count ``E + UPDATE_LAG - 1``, and its events and bit entry are pulses in the cycle of the commit sample. Its carrier and code steps load at the edge that ends the commit sample's cycle, and during that cycle the oscillators, ``carrier``, ``code`` and ``meas`` take them from the pending register, so the commit sample uses them.

Toward the loop engine a channel raises one request at a time: ``REQ_START`` from its start until the engine's ``done``, ``REQ_STOP`` from a stop until ``done``, and ``REQ_DUMP`` from an epoch until ``take``. The engine's ``take`` pulse copies the request (the dump word or the seed). A result arrives as a ``res_valid`` pulse with ``res_data`` on the shared bus, and the channel keeps it only when its generation matches and the channel is running, so a result of a stopped or restarted channel is dropped.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``req``, ``req_kind``
     - Request level and kind, held until ``take`` (dump) or ``done`` (start, stop)
   * - ``dump``
     - Fields ``DUMP_*_LSB``: the six sums, the generation and ``m``, stable while a dump is requested
   * - ``seed_doppler``, ``seed_no_bits``
     - ``C0 - IF_STEP`` of the start and its no-data-bits flag, stable while a start is requested
   * - ``take``, ``done``
     - One-cycle pulses from the engine
   * - ``res_valid``, ``res_data``
     - One-cycle pulse and the shared result word (fields ``RES_*``)
   * - ``busy``
     - The channel is not idle or holds a request (its clock must run)
   * - ``idle``
     - The channel is idle, for the handoff's choice of a channel
   * - ``status``, ``source``, ``start_sample``, ``end_sample``, ``carrier``, ``code``
     - ``CH_STATUS``, ``CH_SOURCE``, ``CH_START``, ``CH_END``, ``CH_CARRIER`` and ``CH_CODE`` as the specification gives them, valid in every cycle
   * - ``meas``
     - The measurement fields (``MEAS_*_LSB``) that apply to the sample of the current cycle, zero while the channel is not running
   * - ``lock_event``, ``sync_event``, ``loss_event``, ``overrun_event``
     - One-cycle pulses, the first three in the cycle of the commit sample
   * - ``bit_valid``, ``bit_value``, ``bit_index``
     - A bit entry, pulsed in the cycle of its commit sample

A stopping channel becomes idle at the edge that ends the cycle of count ``N + UPDATE_LAG - 1``, with ``N`` the stop's count. Every output that must read zero while the channel is idle reads zero from its first idle cycle on: ``status``, ``carrier``, ``code`` and ``meas`` through the idle state, the event and bit pulses as described below.

.. list-table::
   :header-rows: 1

   * - State
     - ``STATE``
     - Left at
   * - Idle
     - 0
     - ``start_valid``, or a stop in the cycle of a loss's commit sample, to stopping
   * - Starting
     - 1
     - ``done`` of ``REQ_START``, to armed, or to running when count ``T - 1`` is reached or passed
   * - Armed
     - 1
     - The edge that ends the cycle of count ``T - 1``, to running
   * - Running (pull-in or track)
     - 2 or 3
     - A stop, or a commit with a loss, to idle
   * - Stopping
     - 0, ``STOPPING`` set
     - The end of its lag, to idle

A start loads the start values and the start state of the oscillators (``P = 0``, ``Y = 0``, ``k = 0``, ``F = F0``, ``C = C0``, ``R = R0``) at the edge that ends the ``start_valid`` cycle, and they hold until the channel runs. Entering running at the edge that ends the cycle of count ``T - 1`` then has the same effect as loading them there. The generation advances and ``OVERRUN`` clears at the same edge.

The code generator (``sacq_trk_code_gen``) keeps its G1 and G2 registers one chip ahead of the prompt, so their stage-10 sum is the early chip ``code[k + 1]``, and two flops hold the prompt and late chips. A load takes chip 0 from the initial states, shifts both registers once for chip 1, and forms chip 1,022 (``code[-1]``) from one backward step of the initial states. Every carry of ``F + R`` shifts the window by one chip. The early and late replicas select between the window's chips with ``F >= 2^31``.

The mixer takes the acquisition engine's table signs and doubled entries, so ``i`` and ``q'`` are 4-bit values of magnitude 1, 2, 3 or 6. In the epoch cycle the dump register loads the six sums with that sample included, together with the generation and ``m``, and the accumulators clear.

One 12-bit timer counts ``UPDATE_LAG`` from an epoch to its commit and from a stop to the end of stopping, because a period is far longer than the lag and a stop discards the waiting commit. A result is accepted while a commit is awaited, its generation matches and the channel is running. A result that arrives in the cycle of count ``E + UPDATE_LAG - 1`` is committed directly from the result bus at the end of that cycle. A stop in the cycle of a commit sample discards that commit. It masks the commit's ``lock_event``, ``sync_event``, ``loss_event`` and ``bit_valid``, and it keeps the commit's steps out of the carrier and code registers, so ``carrier`` and ``code`` hold the steps of the previous commit while the channel is stopping. The mode, flags, bit position, C/N0 and bit counters that the commit has loaded are left in place, because they read zero while the channel is stopping or idle and every start clears them. A loss has already made the channel idle in that cycle, so a stop there is accepted as the stop of a running channel: ``idle`` stays low, and the channel is stopping with ``CH_END`` at the commit sample. ``status`` and ``meas`` already show the stopping channel in the cycle of its stop, so a measurement tick at the stop's count latches a channel that is not running.

A stop that finds a start or a dump request waiting leaves it until its ``done`` or ``take`` and raises ``REQ_STOP`` in the next cycle, so a request never changes before it is served. The dump is then answered after the stop and its result is dropped. ``busy`` is high while the channel is not idle or holds a request, so the clock gets no edge in an idle cycle. A loss makes the channel idle at the edge that sets its pulse registers, and they stay set while the clock is stopped. While the channel is idle its pulse outputs are therefore gated with ``count`` equal to ``end_sample``, which the loss set to its commit sample: they show in that cycle only, and the first edge of the next start reloads the registers.

The counters of the measurement advance at every epoch: the epoch count, ``m``, and after bit synchronization the millisecond in the bit and the bit count. The commit that synchronizes the channel sets the millisecond to ``(m - BIT_POSITION) mod 20`` for the current period and the bit count to 1 when that millisecond is 0, and to 0 otherwise. From then on the bit count advances at every epoch that brings the millisecond back to 0.

.. list-table::
   :header-rows: 1

   * - ``OVERRUN`` cause
     - Outcome
   * - An epoch while the previous dump still waits for ``take``
     - The new dump replaces the waiting one
   * - No result at the commit edge
     - The old carrier step, code step and flags stay
   * - ``done`` of the start after count ``T - 1``
     - The channel runs from the cycle after ``done``

Each cause also pulses ``overrun_event``.

Loop engine
-----------

The engine is a sequencer over a shared multiplier, a shared CORDIC and one loop state register, and it serves one request at a time. A dump reads the channel's loop state from the state RAM, runs the discriminators, filters, lock detectors, bit synchronizer, data bits and C/N0 of the specification, writes the state back, and drives the result on the shared bus. A start writes the seeded state, a stop needs no state change because every start seeds the whole state, and both are answered with ``done``.

Each part of the algorithm is a module of its own. It decodes the sequencer's state and step, drives the multiplier's operands in its own steps and returns the next values of its loop state fields with a write enable. The top module selects the one operand set that is issued, because no two parts use the multiplier in the same step. The field positions of the state word are defined once, in ``sacq_trk_loop_state``, and every other module sees the fields by name. The state codes, the shared widths and the factors of the weak tests are in ``rtl/include/sacq_trk_loop_defs.vh``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sacq_trk_loop``
     - Channel selection, copy of the dump word, operand selection for the multiplier, and result register
   * - ``sacq_trk_loop_arb``
     - Round-robin arbiter over the channels' dump, start and stop requests
   * - ``sacq_trk_loop_seq``
     - Sequencer, state RAM wake-up wait and ``busy``
   * - ``sacq_trk_loop_state``
     - Loop state register and its field layout, seeded state, state RAM reader and port
   * - ``sacq_trk_loop_freq``
     - Frequency discriminator: ``cross`` and ``dot`` products, the vectoring operands and ``phi``, and the previous prompt
   * - ``sacq_trk_loop_disc``
     - Phase and code discriminators: scaling and CORDIC operands, ``theta``, ``EM``, ``LM`` and ``D``
   * - ``sacq_trk_loop_filter``
     - Carrier and code filters: ``W'`` with the switch term ``KS A``, carrier step, code step and the average phase error ``A``
   * - ``sacq_trk_loop_lock``
     - Lock and loss: block sums, the prefix extremes of a 10-period block, the halves of 10 periods of ``|IP|`` and ``|QP|`` of a channel without data bits, the products that compare a block with its half-turned form, the block pair for vectoring, the weak tests of a dump in track over the closing half and the half kept before it, ``LF'``, ``ok`` and ``bad``, and the lock and loss counter and the mode through ``sacq_trk_loop_update``
   * - ``sacq_trk_loop_bits``
     - Bit synchronizer and data bits
   * - ``sacq_trk_loop_cn0``
     - ``IP^2``, C/N0 sums and estimate
   * - ``sacq_trk_cn0_table``
     - Bias table ``B``, generated by ``rtl/trk/gen_cn0_table.py``
   * - ``sacq_trk_loop_update``
     - Next values of ``pull_ms``, of the shared lock and loss counter and of the mode
   * - ``sacq_trk_cordic``
     - Vectoring with the zero-vector rule and the quarter-turn pre-rotation, and the 16-step division, one step per cycle
   * - ``sacq_trk_loop_alu``
     - A 25 by 18 bit signed multiplier with a 58-bit accumulator that adds or subtracts the shifted product, one product per cycle
   * - ``sacq_trk_scale``
     - Leading-one detection over up to four values and their common barrel shift to 20 significant bits
   * - ``sacq_trk_log``, ``sacq_trk_log_table``
     - Exponent and table term of ``L(u)``, the table generated by ``rtl/trk/gen_log_table.py``

Requests
~~~~~~~~

The arbiter grants the lowest requesting channel above the one served last, wrapping to channel 0. The grant registers the channel, and the next cycle is the take cycle: ``take`` is high for that channel, the request kind is read and the dump word or the seed is copied. The kind is read in the take cycle and not at the grant, because a stop can replace a waiting dump request in between. A start ends with ``done`` after its state is written, a stop with ``done`` in the cycle after its take, and a dump with ``res_valid`` after its state is written. ``res_data`` holds the last result until the next one. ``busy`` is high from the take cycle to the first idle cycle after the pulse that ends the request, so the clock gate stays open until the pulses have fallen.

The configuration inputs are read directly in every step, since the registers refuse loop register writes while a channel is busy. The bound checker ``sacq_trk_loop_checker`` asserts that they do not move while the engine is busy. It also asserts that at most one of ``take``, ``done`` and ``res_valid`` is high, that ``take`` and ``done`` go only to a requesting channel and ``done`` never answers a dump, that a result comes only for a dump in flight and at most 256 cycles after its take, that no request waits more than 3,072 cycles, that the state RAM is accessed only while awake, that the block vectoring runs exactly on the dumps that close a block, that ``LF`` is written only there and never negative, that ``IBP``, ``MAXP``, ``MINP`` and ``ABP`` are kept exactly on the closes of 10-period blocks of a channel with data bits before bit sync and ``IHP`` and ``QHP`` exactly at ``m = 9`` and ``m = 19`` of a channel without data bits, that only a synchronized dump writes ``bit_sum``, that every dump in track leaves ``A`` at 0, and that a channel enters track with the shared lock and loss counter at 0.

State RAM
~~~~~~~~~

The loop state of a channel is 768 bits, held as twelve 64-bit words in one ``sacq_ram_sp`` of 256 words by 64 bits, which maps to one macro. Word ``w`` of channel ``c`` is at address ``16 c + w``. The engine reads and writes the RAM through ``sacq_ram_access``, so a read returns its word three cycles after the access. The engine keeps the state of the channel in service in one 768-bit register, whose bit ``64 w + b`` is bit ``b`` of word ``w``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [55:0]
     - ``W``
   * - [73:56], [91:74]
     - ``IPp``, ``QPp``
   * - [115:92]
     - ``LF``
   * - [131:116]
     - ``pull_ms``
   * - [147:132]
     - ``lock_count`` in pull-in, ``loss_count`` in track
   * - [148], [149], [150], [151]
     - Track mode, synchronized, no data bits, ``bit_active``
   * - [152], [153], [154]
     - ``ok``, ``bad``, ``block_active``
   * - [159:155], [167:160], [175:168]
     - ``best`` (also ``BIT_POSITION`` once synchronized), ``best_count``, ``second``
   * - [198:176]
     - ``IBP`` before bit sync, ``bit_sum`` after it
   * - [214:199]
     - ``bit_index``
   * - [237:215], [260:238], [283:261], [306:284], [329:307]
     - ``IB``, ``QB``, ``IH``, ``QH``, ``AB``
   * - [357:330], [402:358], [413:403], [421:414]
     - ``S1``, ``S2``, ``cn0_count``, ``CN0``
   * - [443:422], [465:444]
     - ``IMAX``, ``-IMIN``
   * - [487:466], [509:488]
     - ``MAXP``, ``-MINP``
   * - [532:510], [555:533], [578:556]
     - ``ABP``, ``IHP``, ``QHP``
   * - [594:579]
     - ``A``
   * - [607:595]
     - Spare, cleared by the seed
   * - [767:608]
     - Histogram, bin ``m`` at ``608 + 8 m``

Two pairs of fields share their bits, because the state fills the twelve words. ``IBP`` and ``bit_sum`` share bits [198:176], because ``IBP`` is read and written only on dumps that find the channel not synchronized and ``bit_sum`` only on dumps that find it synchronized, and the first synchronized dump with ``m = BIT_POSITION`` loads ``bit_sum`` before any dump reads it, so the ``IBP`` left in the bits is never read. ``lock_count`` and ``loss_count`` share bits [147:132], because ``lock_count`` is used only in pull-in and ``loss_count`` only in track, each stays 0 in the other mode and both return to 0 at the switch to track, so one counter gives the same results. Neither count can be read in a register or a result.

A start seeds ``W``, ``LF = 2^22`` and the no-data-bits flag and clears every other field. The histogram is the highest field and ends at the top of the word, so the bin write of a millisecond above 19, which no channel sends, falls outside the word and is dropped. ``IMAX`` and ``MAXP`` are never negative and ``IMIN`` and ``MINP`` never positive, so all four are held as the specification's 22-bit magnitudes. ``S1`` and ``S2`` are held at 28 and 45 bits, one bit wider than the specification gives, so that 1,024 dumps of the most negative ``IP`` cannot wrap them. ``DI`` and ``DQ`` are formed at 25 bits, because the reference model does not wrap them.

The RAM is clocked by the engine's gated clock, so its wake-up shift register stops with that clock and can still show ``awake`` from before a sleep. A request that finds the engine idle after an idle cycle therefore waits for four clocked cycles of a low ``ram_sleep`` as well as for ``awake``. A request seen in the first idle cycle after a result or ``done`` is granted at once, because ``busy`` held the RAM awake until then.

Dump sequence
~~~~~~~~~~~~~

The reader fetches the twelve words in the twelve cycles after the take while the sequencer runs the phase discriminator, which needs only the dump. The frequency products wait for the last word, which has always arrived by then.

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - Grant, take
     - 2
     - Arbitration, copy of the dump word, start of the state read
   * - PLL
     - 16
     - Negation, scaling and vectoring of (``IP``, ``QP``), ``theta``
   * - Cross
     - 6
     - ``cross`` and ``dot`` from four products
   * - FLL
     - 16
     - Negation, scaling and vectoring of (``dot``, ``cross``), ``phi``
   * - Early, late
     - 32
     - Common scaling of the four arms, then ``EM`` and ``LM``
   * - Divide
     - 18
     - ``D``, and ``KS A`` on the idle multiplier
   * - Products
     - 19
     - Block step (``IB``, ``QB``, ``IH``, ``QH``, ``AB``, ``IMAX``, ``IMIN``, ``block_active``), ``W'`` (with the track ``KF`` when ``ok`` is set in pull-in) and ``A'``, ``C``, ``aid``, ``R``, ``DI^2 + DQ^2 - IB^2 - QB^2`` and ``IP^2``
   * - Block
     - 16
     - Only on the dump that closes a block: negation, scaling and vectoring of the block pair, ``u``, ``LF'`` (or ``2^22`` when the dump is weak, a test of constant multiples of the sums in the cycle that writes ``LF``), ``ok`` and ``bad``, and in the same cycle the keep of the closing half as the earlier half of the next window
   * - Update
     - 1
     - ``pull_ms``, the shared lock and loss counter and the mode, bit synchronizer (which clears ``block_active`` when it synchronizes), data bit, C/N0 sums
   * - C/N0
     - 11
     - Only on the dump that makes an estimate: ``S1^2`` in three products, ``den``, both logarithms, ``r``, then the bias entry and ``CN0``
   * - Write, result
     - 13
     - Twelve word writes, then ``res_valid``

Every wide product is exact. ``aid`` takes two partial products, split at bit 16 of the wide operand, each square of the block comparison takes two, split at bit 12 of the 25-bit ``DI``, ``DQ``, ``IB`` or ``QB``, and ``S1^2`` takes three, split at bit 14. ``KS A`` is one product, because the 17-bit ``KS`` fits the multiplier's 18-bit input and the 16-bit ``A`` its 25-bit input. It is issued in the first cycle of the division, while the CORDIC leaves the multiplier idle, and the accumulator holds it until the first product step adds ``K2 theta``, so the switch term adds no cycle to a dump. The comparison runs on every dump and is used only when a 10-period block closes, so only the block vectoring and the estimate change the length of a dump. A dump occupies the engine for 123 cycles from its grant to its ``res_valid`` cycle, 139 when it closes a block, 134 when it makes an estimate and 150 when it does both, and 4 more when the RAM wait applies. ``res_valid`` therefore comes at most 148 cycles after ``take``. A start occupies 15 cycles and a stop 3, and the next grant can fall in the cycle after. With every channel's dump requested in one cycle the last result comes at most 12 x 150 + 4 = 1,804 cycles later, within the 3,072 cycles that the interface allows, and no dump exceeds 256 cycles. The loop unit testbench prints its longest burst of twelve dumps, 1,803 cycles, and its closing bursts, in which every channel has no data bits so that every dump closes a block, take 1,671 cycles each (``make test TESTS=trk_loop_unit``).

Power
-----

The power controller opens each channel's gate while the channel is busy, in the cycle of its ``start_valid``, while ``POWER_FORCE`` holds its bit, and during the front-end reset. It opens the engine's gate while any channel requests, while the engine is busy, when forced and during reset. The state RAM's sleep input ``ram_sleep`` is raised while no channel is busy, the engine is idle and ``POWER_FORCE`` does not keep it awake. It is combinational from these terms, so it rises in the cycle in which the last of them falls. It drives only the RAM wrapper's wake-up shift register and the engine's wake-up wait, both sampled on the engine's clock, so a glitch between edges has no effect. ``test_en`` opens every gate through the gate's test input.
