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
