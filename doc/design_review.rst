Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it (operations meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. Each fault they could show is listed with its fix and the test or run that covers it. A second reading of the plan added the cases R2-1 to R2-4. The later change that verifies several candidate cells in the fine step, at four samples a cycle, was reviewed the same way against the requirements and the changed specification, and its findings are FS-1 to FS-10. Every test named here runs in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Large build, 19 rows. Lane 1 has one row more than lane 0, so the next job's code frame would overwrite the code spectrum while lane 1 still reads it.
     - high
     - The next job starts only after both lanes' last inverse frames have started, and inverse frames wait for the code spectrum's written flag.
     - ``dr01_large`` (19 and 21 rows, M = 2 and 4, back to back, every frame against the model)
   * - DR-02
     - A coarse step shorter than the fine step (1 row, or a stalled port). Two finished coarse results compete for a one-entry handoff.
     - high
     - Two-entry handoff, with an entry reserved when a job starts.
     - ``back_to_back`` (1, 9 and 21 rows in one queue).
   * - DR-03
     - Noise-only job. Coarse noise per cell scales with the resampled code energy (about 109,517) and fine noise with 16,368 samples, so a shift alone is 0.8 dB off.
     - medium
     - The noise figure is one multiply by 2^40 / 109,517 and the shifts that the scaling registers give.
     - ``model_unit`` (noise figure within 0.3 dB of the fine cell mean on four noise-only snapshots) and ``measure_noise`` (the design's ``NOISE`` equals the model's)
   * - DR-04
     - 40 dB-Hz, M = 4. A coarse crossing at a 2% false-alarm threshold detects only about 62%.
     - high
     - The job threshold only screens, and the fine test decides a hit with its own threshold.
     - ``model_detection`` and ``model_false_alarm`` (``make detection``). With four candidates detection is 90.5% against the 95% target, listed in the known issues.
   * - DR-05
     - Row buffer on single-port RAMs. The inverse output arrives bit-reversed, so a split on natural bit 0 puts 1,024 accesses in a row on one half.
     - medium
     - The buffer is addressed in arrival order and split on arrival bit 0, with an odd read-modify-write latency.
     - ``dr05`` (back-to-back rows, M = 1 and 2, every row result against the model).
   * - DR-06
     - Capture core side woken for every FIFO word, so its enable is high 150% to 200% of its valid cycles.
     - medium
     - The core side drains the FIFO in bursts of at least 20 words.
     - ``power_job`` (capture core side enabled in 100.9% of its valid cycles) and the capture checker's assertion that every burst but the last moves at least 20 words
   * - DR-07
     - The tracking block holds ``m_res_ready`` low on a hit while software clears the port enable or aborts.
     - high
     - A record is committed when the result FIFO takes it, and hits are copied to a one-entry port register that holds valid until ready.
     - ``dr07_port``
   * - DR-08
     - Front-end reset alone mid-capture. The write pointer returns to 0 and the core pops stale words.
     - high
     - Each domain holds its half of every crossing in reset while either reset is active, and the core waits for the front end's confirmation.
     - ``dr08`` (each reset alone mid-capture, then a capture and a job checked against the model) and ``reset_first_cycle``
   * - DR-09
     - Abort then a capture start within one ``fe_clk`` period, so two toggles race or cancel.
     - high
     - One request/acknowledge handshake, and a start is refused until the front end has acknowledged the stop.
     - ``dr09`` and ``dr09_four_state``
   * - DR-10
     - RAM sleep following the job. A capture starts with all banks asleep, and a fine step reads banks that the next job put to sleep.
     - high
     - A RAM sleeps only when none of its users needs it, and requests wait until it is awake.
     - The RAM checker (no access while asleep or waking) and the power checker (sleep rules against an independent model of the pending jobs), bound in every top-level test, and ``power_idle``
   * - DR-11
     - Power-up with ``rst_n`` held. The enable logic resets to idle and the gated units never see their reset.
     - high
     - Each domain's reset forces that domain's clock enables on.
     - The power checker (every enable on during reset) and ``dr05_randinit`` (top-level test from a random initial state)
   * - R2-1
     - A core reset while the front-end half of the capture is clock-gated never clears the write pointer, so 60 stale words appear after reset.
     - high
     - A domain's capture clock gate is forced on while either domain's synchronized reset is active (the capture unit's ``fe_hold`` and ``core_hold``).
     - The capture checker (a hold forces the half's enable on) and ``reset_first_cycle``
   * - R2-2
     - A core reset shorter than one ``fe_clk`` period is missed by the front end, which keeps its old pointer and handshake.
     - high
     - The core reset is synchronized into ``fe_clk`` with asynchronous assertion, and the core's crossing stays in reset until the front end confirms that its half is clear.
     - ``dr08`` (a 10-cycle core reset mid-capture).
   * - R2-3
     - A job pushed before the first capture waits for banks, and the capture start is then refused because a job is queued.
     - medium
     - A push before any capture since core reset is refused with ``PSLVERR``.
     - ``smoke`` and ``invalid_push``
   * - R2-4
     - A scaling register changed after job N+1 starts alters job N's last inverse frame and its noise figure.
     - medium
     - Configuration is sampled per job. Each frame carries its own schedule and power shift, and the job carries its shifts, IF step and fine threshold to retirement.
     - ``config_change``
   * - FS-1
     - Four candidates by default. The fine step makes four passes over banks 0 to M-1 and refines cells other than the coarse cell, while the requirements describe one refined cell whose window is centred on the coarse cell.
     - high
     - The single-cell search is kept as ``CANDIDATES`` = 1. The default is 4 because at 40 dB-Hz the coarse maximum is the signal in only about 94% of snapshots. Every candidate is a coarse cell, so the invariant holds for each of them: each candidate's window is centred on its own cell, and rank 0 is the coarse maximum.
     - The sequencer checker (every fine command's window centred on its candidate, rank 0 the best row) and ``candidates_count``
   * - FS-2
     - A row whose ``SUM`` is 0 (``POWER_SHIFT`` = 31) ties with every row, so the order has a cycle and the two builds rank five rows differently.
     - medium
     - Ranking and the screen use ``SUM`` or 1 when ``SUM`` is 0.
     - ``model_unit`` (zero rows in 20 arrival orders) and ``zero_rows`` in both builds
   * - FS-3
     - ``CANDIDATES`` is sampled at job start but had no path to the fine step, so a write during job A changes A's fine step.
     - medium
     - ``cfg_candidates`` travels with the job through the handoff like the other configuration.
     - ``candidates_config``
   * - FS-4
     - ``FINE_THRESHOLD`` is the 98th percentile over 400 noise-only snapshots, so a true false-alarm rate of 2% fails the 200-trial target with a probability of 0.37.
     - medium
     - None. The target is a rate of 2%, the value is estimated on seeds that no target uses, and a higher percentile would cost detection, which already misses its target. The target run gives 1.5%.
     - ``model_false_alarm``
   * - FS-5
     - M = 1 and one candidate. The fine bank's enable is 4,302 cycles against 4,092 sample cycles (105.1%).
     - low
     - The data-valid definition of the Power section counts the dumps draining and the result as data.
     - ``power_job`` in both builds
   * - FS-6
     - The per-PRN budget left out the last job's fine step (192,600 and 102,500 rather than 190,500 and 100,400).
     - low
     - Budget table corrected. Both still meet the requirement.
     - ``measure_throughput`` and ``measure_throughput_large``
   * - FS-7
     - 0x044 and ``RANK`` are new, but the ``ID`` version stayed 1.
     - low
     - Version 2.
     - ``candidates_register``
   * - FS-8
     - A write of 9 or 12 to ``CANDIDATES`` is both a valid field and a value above 4.
     - low
     - A range check looks at the field bits only, as for ``CAPTURE_LEN``.
     - ``candidates_register``
   * - FS-9
     - An abort after rank 1 has become the best so far. The outcome table did not give ``RANK``.
     - low
     - ``RANK`` column added: 0 for every record without a completed fine step.
     - ``abort_candidates``
   * - FS-10
     - Both lanes of the large build report a round's rows in the same cycle, and the list takes one row at a time.
     - low
     - A two-entry row queue ahead of the list. A round brings at most two rows in 2,048 cycles or more.
     - ``dr01_large`` and ``large_m16`` (every record against the model)

Tracking baseband
-----------------

The tracking plan was reviewed in the same way before its specification (TR-01 to TR-05), and the specification, with the design choices it makes beyond the plan, was reviewed once more before its RTL (TS-01 to TS-11). The loop figures of TS-01 to TS-03 came from a per-millisecond Gaussian model of the loop arithmetic, not from the reference model, and the targets are measured on the reference model by ``make tracking``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-01
     - Channel 5 is stopped while its dump waits behind channels 0 to 4, and a hit reuses it for a new PRN at +2 kHz. The engine then writes the old satellite's state back and the new PRN never locks.
     - high
     - The engine is the only writer of the state RAM, starts and stops are engine requests served in order with dumps, a generation number travels with every dump and result, and a stopped channel is idle only ``UPDATE_LAG`` samples after the stop.
     - ``trk_tr01_reuse``
   * - TR-02
     - All twelve epochs in one sample and a tick 1,800 samples later. Half the channels show their new values and half their old, and the transmit time of a channel that completed a bit is 20 ms early.
     - high
     - Every result commits at the epoch plus ``UPDATE_LAG``, bit entries enter by commit sample and then channel, and the channel counts its own epochs, milliseconds in the bit and bits.
     - ``trk_tr02_tick``, ``trk_twelve_channels``
   * - TR-03
     - After a reset of one block alone the counters differ, a hit one day ahead stalls the handoff for 86.4 M cycles, and a software start in the past waits for the counter to wrap.
     - high
     - Both blocks share ``fe_clk`` and ``fe_rst_n``, a hit ahead of the count or older than ``HIT_AGE`` is dropped and counted, and a software start less than ``START_MARGIN`` ahead is refused.
     - ``trk_hit_drops``, ``system_four_satellites``
   * - TR-04
     - The interrupt was synchronized on ``clk``, which may stop while channels run, so a full bit FIFO or a loss never raised it.
     - high
     - ``irq`` is a register in the ``fe_clk`` domain.
     - ``trk_fifo_full``, ``trk_loss`` (``irq`` against the model in every cycle)
   * - TR-05
     - The front end is powered down with its reset held, and a status read holds ``PREADY`` low forever.
     - medium
     - While the bus side sees the front end in reset every access completes at once with ``PSLVERR``, and ``s_hit_ready`` stays low.
     - ``trk_tr05_fe_reset_apb``
   * - TS-01
     - 40 dB-Hz with a 50 Hz/s Doppler rate. The 10 Hz track PLL leaves a 50 degree phase error, every dump reads out of lock and the channel is lost.
     - high
     - Track bandwidth raised to 12.5 Hz in the reset gains, and the defaults chosen on the model.
     - ``make tracking`` (lock at 40 dB-Hz with 50 Hz/s)
   * - TS-02
     - A data bit change during pull-in. The four-quadrant FLL reads a half turn and kicks the frequency by 20 Hz, and the PLL slips.
     - high
     - The FLL pair is negated when the dot product is negative, so it ignores data bits, with a pull range of 250 Hz.
     - ``trk_loop_unit``, ``model_trk_unit``, ``make tracking`` (pull-in)
   * - TS-03
     - The signal is removed. The loss count returned to 0 on every good dump, so the median time to loss was 202 ms at 35 dB-Hz and 272 ms at 45 dB-Hz.
     - high
     - The loss count decays by one on a good dump, the lock filter shift is 4 and ``LOSS_TIME`` is 60 at reset, and the target is stated at 35 and 45 dB-Hz.
     - ``trk_loop_unit``, ``trk_loss``, ``make tracking`` (loss)
   * - TS-04
     - The first dump after a start has a zero previous prompt. ``vector(0, 0)`` summed every arctangent step and kicked the carrier by 11 Hz.
     - medium
     - A zero vector gives angle 0 and magnitude 0.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - TS-05
     - A loop register is written while two channels' dumps wait. The engine's order decides which dump sees the new value, so the model cannot predict it.
     - medium
     - The loop registers can be written only while every channel is idle, and a write otherwise is refused with ``PSLVERR``.
     - ``trk_random`` (loop register writes, refused while channels run), ``system_four_satellites``
   * - TS-06
     - A software start is judged one cycle before a hit is taken, and the hit reserves the same channel before it leaves idle.
     - medium
     - A channel stays reserved from its pick until it is no longer idle.
     - ``model_trk_unit`` (the rule in the model). ``trk_random`` mixes software starts and hits against the model, but the one-cycle case is not directed
   * - TS-07
     - ``PULL_IN_TIME`` lowered below the running count, which never equals it again.
     - low
     - Every limit is a comparison with "at least", and the loop registers are fixed while channels run.
     - ``trk_loop_unit`` (random limits)
   * - TS-08
     - SBAS sends 500 symbols/s, so the 20 ms bit synchronizer would declare a false position and fill the FIFO.
     - low
     - Hits of PRN 120 to 158, and software starts with ``NO_BITS``, start without data bits.
     - ``trk_loop_unit`` (starts without data bits), ``model_trk_unit``
   * - TS-09
     - A write clears ``FIFO_DROPS`` in the cycle of a drop.
     - low
     - The increment wins, so the counter reads 1.
     - Not directed. ``trk_fifo_full`` and ``trk_hit_drops`` clear the counters between drops and compare them with the model
   * - TS-10
     - A bus reset alone after the front end took a hit, with the source not reset, offers the hit again.
     - low
     - The specification states that an access or hit offered again acts again, and that the integration resets the APB master and the result port with ``rst_n``.
     - None, an integration rule
   * - TS-11
     - A QZSS satellite tracked for more than 2^32 ms. The millisecond in the bit taken from the 32-bit epoch count jumps by 4 ms at the wrap.
     - low
     - The millisecond in the bit and ``m`` come from the channel's own modulo-20 counter.
     - None, the wrap takes 49.7 days of simulation

Loop rework
-----------

The lock detector, the C/N0 estimator and the pull-in FLL were changed after the first tracking measurements, and the changed specification was reviewed in the same way before its RTL was written. The reviewer worked the cases with a floating-point model of one channel's dumps, without the DLL, the 2-bit samples and the arithmetic rounding, so the figures below are that model's.

.. list-table::
   :header-rows: 1

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TL-01
     - A data bit edge inside a 10-period block before bit sync. With a bit change near the middle of the block the block sum is noise, and the lock filter jumps by a quarter of a noise reading. At 35 dB-Hz the filter then sits near the lock threshold, lock restarts on about half the bits, and pull-in within 500 ms falls to about 75% after the sample losses.
     - high
     - The block keeps the sum of its first five periods, and at its close takes the sum that a bit change after the fifth period would give when that sum is larger. A bit edge then costs at most half the block's amplitude.
     - ``model_trk_unit`` (both choices and the tie), ``make tracking`` (pull-in)
   * - TL-02
     - The signal is removed from a synchronized channel. With 20-period blocks and the 10-period filter shift, the filter crosses the loss threshold after about five blocks, and with ``LOSS_TIME`` the loss is reported later than 200 ms in about a quarter of the trials.
     - high
     - Blocks of 20 periods filter with their own shift, ``LOCK_CFG.SYNC_SHIFT``, chosen with the other loop values on the model.
     - ``model_trk_unit``, ``make tracking`` (loss)
   * - TL-03
     - Noise only, a channel with data bits. With the provisional values, 20% of noise starts reach track within 3 s.
     - medium
     - The lock settings are chosen on the model with the noise-only lock rate printed beside the targets, and the rate is listed with the measured figures.
     - ``make tracking`` (noise-only lock rate)
   * - TL-04
     - A channel without data bits judges 1 ms blocks. Their mean phase error at 30 dB-Hz is above the lock threshold, so such a channel does not lock at 30 dB-Hz, and a carrier 500 Hz off reads as in phase.
     - medium
     - One-period blocks filter with ``LOCK_SHIFT + 3``. The limits of channels without data bits are stated in the specification and the known issues, because the targets are set for GPS signals with data.
     - ``model_trk_unit`` (one-period blocks)
   * - TL-05
     - Bit sync is declared with a block in progress. The text said the sync dump both closed and discarded the block.
     - medium
     - The sync dump clears the block without closing it, and ``LF``, ``ok`` and ``bad`` keep their values.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - TL-06
     - The provisional ``CN0_OFFSET`` of 0 leaves every estimate about 0.8 dB low, the losses of the 2-bit samples and the 3-bit carrier.
     - medium
     - ``CN0_OFFSET`` is chosen on the model.
     - ``make tracking`` (C/N0)
   * - TL-07
     - The changed specification was ahead of the model, the RTL and the testbench register map.
     - medium
     - The specification, model, RTL and testbench change together, and the register header is checked against the specification's tables.
     - ``sw_trk_regs_header``, ``trk_registers``
   * - TL-08
     - The text said the C/N0 estimator ignores a static phase error, but it uses the in-phase prompt only, so a phase error lowers it by ``20 log10(cos phi)``.
     - low
     - The text states the effect.
     - None, a wording fault
   * - TL-09
     - Two entries of the bias table lie within 0.003 of a rounding step, so a loose root search could give another table than the RTL's.
     - low
     - The rounding and the precision of the root are stated, and the model computes the table itself from the formula.
     - ``model_trk_unit`` (the table against a second search in long double), ``trk_loop_unit``
   * - TL-10
     - The widths of ``S1``, ``S2``, ``num`` and ``den`` were not given, and a short C/N0 window breaks the bias table, which assumes many dumps.
     - low
     - The widths are stated and the window is at least 2^8 dumps.
     - ``model_trk_unit``
   * - TL-11
     - The wide FLL on an SBAS channel, whose 2 ms symbols change on a quarter of the dumps, pushes the frequency toward 125 Hz.
     - low
     - Only starts with data bits take the wide range.
     - ``model_trk_unit``

Loss in track
-------------

The weak tests that report the loss of a channel in track before bit sync and without data bits were reviewed in the same way before their RTL was written. The reviewer worked the cases with a floating-point model of one channel's prompts and its PLL, with the 2-bit and 3-bit losses taken as 0.8 dB and with bit sync not modelled, so the figures below are that model's. LT-01 and LT-02 were found in the first form of the change, which tested a 10-period block with ``3 |IB| < AB`` after the choice of the half-turned sums.

.. list-table::
   :header-rows: 1

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LT-01
     - A channel with data bits in track before bit sync, signal removed at 35 or 45 dB-Hz. Noise makes only 41% of the 10-period blocks weak, so ``bad`` drops out between them and about 9% of the losses are reported after 200 ms (worst about 500 ms).
     - high
     - The test takes the extremes of the block's in-phase prefix sums, which find the one bit edge wherever it falls, and is weak when ``3 M < 2 AB``. In a Monte Carlo of Gaussian prompts noise makes 58% of the blocks weak, and the reference model reports every such loss of ``make tracking`` within 149 ms.
     - ``make tracking`` (loss before bit sync), ``trk_loss_short``
   * - LT-02
     - The same channel at 30 dB-Hz with its bit edge after the second or third period of a block. The half-turned sums keep 0.6 of the amplitude, so 5.6% of the blocks that hold a bit change are weak and the channel can be lost.
     - medium
     - With the prefix extremes the same Monte Carlo reads about 1.2% of the blocks at 30 dB-Hz as weak wherever the edge falls. The reference model on a development seed read 2.2% of its blocks in track before bit sync as weak, slipping channels included, and the hold at 30 dB-Hz stays a listed miss.
     - ``make tracking`` (hold at 30 dB-Hz)
   * - LT-03
     - A channel without data bits at 30 to 33 dB-Hz in track. The ratio of its summed in-phase and quadrature magnitudes lies near the 1.5 of the window test, so a third of the windows are weak and the channel is lost.
     - high
     - None in the rule. Such a channel reaches track only at higher C/N0, because its 1 ms blocks hold the lock filter above ``LOCK_THRESHOLD``, and the limit is listed among the known issues.
     - ``make tracking`` (loss without data bits at 35 and 45 dB-Hz)
   * - LT-04
     - A channel without data bits at ``m = 4``. The text made every dump before bit sync copy the block sums into ``IH`` and ``QH``, which then also hold the window sums, and three readings of the order gave three designs.
     - high
     - Only a channel with data bits that the dump finds not synchronized copies the block sums, and a channel without data bits never does.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - LT-05
     - A dump that closes a 10-period block at ``m = 9`` and synchronizes the channel. "The channel is synchronized" could be read after the dump's bit sync step, which selects the whole-bit test for a 10-period block.
     - medium
     - Each weak test names the channel as the dump finds it.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - LT-06
     - The width of ``IH`` and ``QH`` was not given, and their window sums reach 982,140, so a 20-bit field wraps on a strong input.
     - medium
     - ``IH`` and ``QH`` are 23-bit signed, and ``IMAX`` and ``IMIN`` are held as 21-bit magnitudes.
     - ``trk_loop_unit``

Weak windows and the gain steps
-------------------------------

Two later changes were reviewed in the same way before their RTL was written: the weak tests before bit sync and without data bits moved from 10-period blocks to the 20-period window from ``m = 0`` to ``m = 19``, and ``K1`` moving from the pull-in to the track gain in steps after the switch to track, which was measured and then withdrawn (WS-07). The reviewers worked the cases by hand, over every gain pair for the steps, and with floating-point models of the prompts, and one of them ran a scratch copy of the reference model with the window rule on development seeds. The window replaced the tests of LT-01 and LT-03, and ``IMAX`` and ``IMIN`` are now 22-bit magnitudes.

.. list-table::
   :header-rows: 1

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WS-01
     - A channel with data bits in track before bit sync, signal removed at 35 or 45 dB-Hz. With the window tested once every 20 ms, 7 and 15 of about 4,000 removals each in 2,000 runs of ``lossmix`` on development seeds were still reported after 200 ms (the 10-period rule gave 22 and 17). After one weak window a window of noise that the PLL follows can just pass the test, and its blocks bring the filter back below ``LOSS_THRESHOLD``.
     - high
     - The windows are now tested at every block close, on the closing half and the half before it (OW-01 to OW-03), with the loop state grown to hold the earlier half.
     - ``make tracking`` (``lossmix``, loss before bit sync), ``trk_lossmix_short``, ``trk_loss_short``
   * - WS-02
     - A 30 dB-Hz channel that the rule without weak tests before bit sync keeps for 10 s is lost 260 ms after track under the window rule (one of 144 scratch ``holdmix`` runs, against 128 and 127 kept).
     - medium
     - None. Any test that a 30 dB-Hz signal can meet can lose such a channel. The window meets noise in 89% of the tests and a 30 dB-Hz signal with 20 degrees of slow phase jitter in 0.5%, against 57% and 1.3% for the 10-period block, and the hold at 30 dB-Hz stays a listed miss.
     - ``make tracking`` (hold at 30 dB-Hz, ``holdmix``), ``trk_track30_short``
   * - WS-03
     - A channel without data bits, signal removed at 35 or 45 dB-Hz. The specification said that noise passes a 10-period window too often for the loss to be seen in time, but the 10-period test runs twice as often and so reports a loss sooner (the reviewer's model: slowest 160 ms against 227 ms, and 5 to 7 of 20,000 removals after 200 ms with 20 periods).
     - low
     - The reason given is now the signal that the window keeps (a locked signal at 33 dB-Hz meets the test in 3.3% of 10-period windows and 0.5% of 20-period ones), and the specification says that such a loss is reported later.
     - ``make tracking`` (``lossmix``, loss without data bits), ``trk_lossmix_short``
   * - WS-04
     - The order of the window sums ``IW``, ``IMAX`` and ``IMIN`` and the weak test within one dump was given only for the windows of a channel without data bits.
     - low
     - The window sums are named part of the block step, which acts before the test.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - WS-05
     - ``2 IH < 3 QH`` over 20 full-scale prompts: ``3 QH`` needs 24 bits, and the text did not say that the comparison is without wrap.
     - low
     - The comparison is without wrap, as the other weak tests are.
     - ``model_trk_unit`` (full-scale windows), ``trk_loop_unit``
   * - WS-06
     - The step term of ``K1`` was not placed in the 56-bit wrap of ``W'``, which matters only for a ``W`` near 2^55 after a software start.
     - low
     - The step term was named as a term of the one 56-bit sum. The steps were later withdrawn (WS-07).
     - none, withdrawn
   * - WS-07
     - Each step of ``K1`` that ``W`` takes up acts as extra integral gain. Over 32 steps at the reset gains it is about 3.7 times the track ``K2`` (``omega_n`` about 59 rad/s for 32 ms), and the reference model then lost 2 of the 12 channels of ``trk_track30_short`` shortly after the switch.
     - medium
     - Over 256 dumps the extra gain is under half of the track ``K2``, and on development seeds the 50 Hz/s ramp at 40 dB-Hz kept 144 of 144 and the 30 dB-Hz hold 128 of 144. But during the steps the wider loop follows the noise after a removal, and a loss before bit sync in ``trk_loss_short`` came 280 ms after the removal, a test that had passed. The steps were withdrawn, and the switch now moves the average phase error of pull-in into ``W`` once (OW-06).
     - ``make tracking`` (hold at 40 dB-Hz, loss before bit sync), ``trk_loss_short``

Overlapping windows and the switch transfer
-------------------------------------------

The weak tests before bit sync and without data bits were then moved to every block close, each on the window of 20 periods formed by the closing 10-period block or half and the one before it, and the first dump in track was given the transfer of ``K1``'s step from an average of ``theta`` over about 32 pull-in dumps. The change was reviewed before its RTL by a reviewer who worked the cases by hand and with scripts of a simplified loss model and a brute-force check of ``M`` over every edge position. The figures measured on the reference model come from scratch copies of it on development seeds (70,000 to 77,999).

.. list-table::
   :header-rows: 1

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OW-01
     - The text kept the earlier half "after the weak test", which a dump in pull-in does not have. A channel that reaches track at ``m = 12`` after a pull-in block of ten prompts of +1,000 passes its first window test at ``m = 19`` if the pull-in close kept that block and is weak if it did not.
     - medium
     - Every dump that closes a 10-period block, and every dump with ``m = 9`` or ``m = 19`` of a channel without data bits, keeps the half in pull-in and in track.
     - ``model_trk_unit``, ``trk_loop_unit``
   * - OW-02
     - Weak, pass, pass: after a weak window two passing windows in a row bring the filter below ``LOSS_THRESHOLD`` (4,194,304, 3,209,728, 2,471,296 with ``u = 1,000``), so the text's claim that the next weak window always comes before ``bad`` clears was wrong. Two overlapping windows of noise pass together in 3.0% of cases, and the reviewer's simplified model reported 4 of 10,000 removals after 200 ms when the PLL held ``u`` to half its noise spread.
     - medium
     - The text says that ``bad`` clears only after two windows in a row pass. On the reference model no removal was reported after 200 ms in 800 ``lossmix`` runs (3,200 removals with data bits and 1,600 without, slowest 169.9 and 151.8 ms), where the window tested every 20 periods had reported 8 of the first 1,600 removals with data bits late. The target figures are those of ``make tracking``.
     - ``make tracking`` (``lossmix``, ``loss``), ``trk_lossmix_short``, ``trk_lossmix_nobits``
   * - OW-03
     - Testing every 10 periods doubles the tests that a channel holding lock can meet, and ``loss_count`` turns more false weak windows into losses. The reviewer's model lost 5% instead of 0.25% of channels with data bits at 30 dB-Hz less 2.5 dB within 3 s, and 61.5% instead of 8.5% without data bits at 33 dB-Hz less 1.5 dB within 10 s.
     - medium
     - Measured on the reference model: with data bits the 30 dB-Hz hold kept 133 of 144 against 129 (``track30``) and 40 of 48 against 40 (``holdmix``), so that rule was kept. Without data bits, software starts kept 10 s in 48 of 48 at 34 dB-Hz as before, 45 of 48 at 33 dB-Hz against 48, and 9 of 48 at 32 dB-Hz against 37. Testing at ``m = 9`` only while ``bad`` kept 45 and 19 of 48 and slowed the reports without data bits (slowest 177 against 150 ms), so it was not taken. The hold without data bits below 34 dB-Hz, which no target asks for, is listed among the known issues.
     - ``make tracking`` (hold at 30 dB-Hz, ``holdmix``, no loss at 35 dB-Hz without data bits)
   * - OW-04
     - The new fields (``IBP``, ``MAXP``, ``MINP``, ``ABP``, ``IHP``, ``QHP`` and ``A``, about 150 bits with ``IBP`` in the bits ``IW`` held) do not fit the 14 spare bits of ten words, and the 128-word RAM has 8 free words, not the 12 an eleventh word needs. The microarchitecture and the known issues still described the old window.
     - medium
     - The loop state is twelve 64-bit words per channel on one 256-word RAM, and the microarchitecture and the known issues were changed with the RTL.
     - ``trk_loop_unit``, ``make pnr``
   * - OW-05
     - Noise passes the window test without data bits in about one window of twenty (0.048), not one of nine (0.110, before bit sync).
     - low
     - The text gives both rates.
     - none (explanation only)
   * - OW-06
     - ``theta - A`` can reach 32,769 (``theta = 16,385``, ``A = -16,384``), which wraps in 16 bits and turns the step of ``A`` from +1,024 into -1,024.
     - low
     - ``theta - A`` is formed at 17 bits. ``A`` stays between the extremes of ``theta``, and ``(KS A) << 8`` stays below 2^40, so neither wraps. The transfer kept the 50 Hz/s ramp at 40 dB-Hz in 288 of 288 trials against 279 (``track40``) with the 30 dB-Hz holds above, and averages over 16 and 64 dumps kept the ramp too but kept 38 and 43 of 48 at 30 dB-Hz against 44 for 32 dumps.
     - ``model_trk_unit``, ``make tracking`` (hold at 40 dB-Hz, ``holdmix``), ``trk_holdmix_short``
