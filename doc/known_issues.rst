Known issues
============

The open issues of the design and its verification are listed below, one
list item each. An item that names a test as ``test:`` followed by the test
name marks that test as an expected failure of ``make test``.

- ``test:model_detection``: at 40 dB-Hz with M = 4 the reference model detects 181 of 200 snapshots (90.5%) with four candidates and the default fine threshold 0x0628, against the 95% target (``make detection``). False alarms are 3 of 200 (1.5%). With one candidate it detected 178. Two changes were measured on development seeds (20,000 to 20,199 with signal, 30,000 to 30,199 without) that no target uses: one to four candidates from the row peaks alone or from the peaks and second peaks (177 to 181 of 200), and 3-bit carrier tables of 16 and 32 phases (164 to 175 of 200, because their uneven magnitudes raise the threshold). Choosing the fine Doppler from the three row sums at the winning tap (a parabola on the sums or on their square roots, or a least-squares fit of the 1 ms response) was also tried on the development seeds and changed no outcome. Of the 19 development misses with four candidates, 9 have the right code phase and a fine Doppler 251 to 525 Hz off (three of them have a data bit edge inside a millisecond of the snapshot), 8 are right cells just under the threshold, and 2 have the true cell ranked fifth or later. More candidates cannot reach the first two groups, and the bound of ``model_detection_bound`` below shows that no candidate rule can reach the target. The design's records equal the model's in the ten trials ``trial_000`` to ``trial_180`` (seven detected, the same three missed as by the model).
- ``test:model_detection_bound``: the fine step of this method at M = 4 cannot reach 95% detection at the threshold that holds false alarms to 2%, whatever cells the coarse step offers it. For every target trial one candidate was placed exactly on the true cell (the true code delay rounded to a sample and the true Doppler rounded to 250 Hz) and judged with the default threshold against the noise figure of the trial's own coarse step, as a detection within 3 samples and 250 Hz. The reference model's fine step then detects 183 of 200 (91.5%), and a double-precision NumPy correlation over the same 3 rows by 35 taps and M = 4, with an exact carrier and code rate in place of the 3-bit tables, detects 189 of 200 (94.5%) (``make detection``). The development seeds 20,000 to 20,199 give 182 and 189. The model misses six trials that the exact carrier detects, because of the 3-bit tables, and both miss the same 11. The window on the true cell holds every cell that counts as a detection, so another rule can win a trial that the bound misses only where that window also holds a larger noise cell outside the detection range that the other rule's windows leave out.
- ``test:model_caf_accuracy``: against a NumPy correlation with an exact carrier, the coarse CAF at the true cell differs by up to 0.90 dB (6 of 64 cells above 0.5 dB). The difference comes from the 3-bit carrier tables, whose phase moves in 45 degree steps whenever the NCO step is off the IF (every set B row, and set A with a nonzero centre). Tables of 16 and 32 phases with 3-bit outputs were tried and put 21 and 20 of the 64 cells above 0.5 dB, so the table was kept. Against a NumPy correlation that uses the same 3-bit tables, every cell is within 0.11 dB (the test ``model_caf_datapath``).
- The default ``FINE_THRESHOLD`` is the 98th percentile of the noise-only fine figure over 400 snapshots, so a true false-alarm rate of 2% would exceed 4 of 200 trials with a probability of about 0.37. The target run gives 3 of 200.
- The SRAMs do not sleep. The power controllers raise each RAM group's sleep input between jobs (and the tracking block's while no channel runs), as both interface specifications require, but the input ends in the RAM wrapper ``sacq_ram_sp``, where it drives only the wake-up delay, because none of the ASAP7 fakeram macros that the builds use (``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_128x64``, ``fakeram_256x128``, ``fakeram_256x64``) has a sleep, retention or power-down pin in its model or in the platform's views. Every macro therefore leaks in full between jobs. The final power report of ``make pnr`` gives the macros a leakage of 3.22 mW in the small build's 25, 9.54 mW in the large build's 74 and 0.129 mW in the tracking block's one, at both corners, because every fakeram Liberty view gives 128.9 uW whatever the macro's size, which is a placeholder rather than a figure of a real memory. The sleep input is taken straight from the busy terms in the tracking block, so a memory whose sleep pin acts between clock edges would need it registered. The arrays of up to 4,096 bits are flops, which have no sleep either. A memory with a sleep or retention pin is connected to the wrapper's ``sleep`` input.
- The fakeram macros have one Liberty view (0.7 V, 25 C), which ``make pnr`` uses at both the WC and the BC corner, so the macros' own timing is not corner-accurate.
- The equivalence check of ``make pnr`` runs with its control rule off because the block has two clocks, so glitches on clocks, clock-gate enables and resets and the clock-domain crossings are not checked by it.
- The netlist simulation runs the smoke test and the ``one_row`` case on the small build's synthesized netlist only, without cell delays. Its one job with a fine step has one row and M = 1, and its 1 ms capture runs at the testbench's fast front-end clock, so set B frames, accumulation over several milliseconds, more than one fine candidate and a capture at 16.368 MHz do not run through a netlist. There the testbench compares register reads, records and result port hits with the model, but not transform frames, row results or fine results, because their monitors bind to RTL modules that the flat netlist lacks. The large build's netlist and the routed netlists are not simulated. A routed netlist would need the delays of its clock tree (an SDF file written after extraction), because without delays its clock buffers can let a register take data from the same edge. This was reasoned, not tried.
- The port delays of the constraints are assumed budgets (40% of the period for the maximum, 5% for the minimum input and 0 for the minimum output), not figures from an integrator.
- The snapshot and code RAM read ports hold their last returned word in a register per port, which the resampler's checker asserts in simulation, but synthesis removes these registers (none is left in the netlists of ``make synth``), because every reader takes the read data only with its ``rvalid``. In the netlist a port's read data therefore follows the banks' read registers between returns, and the hold saves no toggling there unless the registers are kept.
- The front-end sample pin ``fe_sample`` is outside the operand-hold rule, because the front end drives a new sample on every ``fe_clk`` edge.
- The hold checkers of the gated units sample on each unit's own gated clock, so a change of an input while that clock is stopped is seen only at the unit's next edge. The RAM checker skips the first edge after power-up, which the users' access registers need to leave their power-up state.
- The idle checkers of the gated units compare control registers and counters with their next values, but take a data register through the flag that loads it, so they would also fire on a load of an unchanged value while the clock is stopped. They do not see the access registers of the spectrum unit's RAMs and of the row buffer or the read registers of those RAMs, which are covered only through the units' ``busy`` terms and pipeline flags, nor the fine code oscillator's word window and word FIFO. They are off while the unit's reset is asserted, and they run only in the top-level testbench.
- The transform testbench now drives held inputs between frames, because the hold rule requires them, so it no longer shows that the transform ignores its inputs between frames.
- The random tests retire 63, 61 and 70 records in ``random_s1``, ``random_s2`` and ``random_large_s3``, of which 60, 54 and 63 are normal results (95%, 89% and 90%), 2, 7 and 7 are aborted and 1, 0 and 0 are capture errors (``make test``). ``random_s2`` and ``random_large_s3`` retire no capture-error record and have no front-end reset inside a capture. During traffic they write no configuration register but ``CANDIDATES``, never clear ``PORT_ENABLE`` and never write the code RAM, and they capture at the fast front-end clock only, so these cases rest on the directed tests.
- Mutants M05, M11 and M49 are waived with the reasons in ``dv/mutants/dispositions.txt``.
- The mutant runner counts a mutant as killed whenever its test's simulator run ends with an error after a good build. It does not look for a failed check of the testbench in the log, so a simulator crash or a testbench that fails to load would also count as a kill. The log of R01 shows its kill by the testbench's read-back of ``SAT_FLAGS`` after a W1C (``python3 dv/mutants/run.py R01``). The logs of the drawn rows were not read for this.
- The tracking power controller ``sacq_trk_power`` is built from continuous assignments only, which line and branch coverage do not count, so ``make coverage`` says nothing of it. Its outputs are checked in every cycle by ``trk_power``.
- A clean clone of the continuous-integration run (``.ci/run``) took 12 min 42 s and about 80 min of CPU time on the eight-core machine (``make lint`` 14 s, ``make elab`` 1 s, ``make test coverage`` 413 s, ``make formal`` 177 s, ``make mutants`` 156 s), with both blocks' tests, proofs and mutants. Held to two cores with ``taskset -c 0,1`` on a loaded machine, a run without the tracking block took 60 minutes, so on a two-core machine the run is above the half-hour aim. Most of its time is the Verilator runs with coverage and their builds.
- The top-level testbench checks ``s_apb_pready`` low only at the clk edges at which a reset synchronizer must still hold the logic in reset (from the first edge after ``rst_n`` falls to the first edge after it rises), not through the whole release sequence that the interface specification gives, and it does not check when ``CAPTURE_IDLE`` first reads 1 after a core reset. It checks ``m_res_valid`` and ``irq`` low from the same edge until the first access after the release completes, because both need a register write. The specification names no output that is quiet during a front-end reset, and the testbench checks none.
- The top-level testbench types its register map from the interface specification, but the bound monitors still follow the design's include file for the frame descriptor fields and the fine bank's tap width, and the power monitor for the capture's FIFO and bank word packing, because no document gives these internal layouts bit by bit. The transform and fine bank testbenches include the design's file whole, and the fine bank testbench uses its ``IF_STEP`` reset value as stimulus only.
- The register header ``sw/sacq_regs.h`` has no field macros for ``CAPTURE_LEN``, the ``SCALE_*`` registers, ``FINE_THRESHOLD``, ``JOB_THRESHOLD`` and ``RESULT_LEVEL``. Every definition it has agrees with the specification (``sw_regs_header``).
- One run of ``random_large_s3`` on a heavily loaded machine ended with exit status 2 and an empty simulator log, with no message from the simulator or from make. Its rerun, and the same test in the continuous-integration run, passed with identical figures. The cause was not found.
- ``test:trk_track30_short`` ``test:trk_holdmix_short``: at 30 dB-Hz the reference model keeps lock for 10 s after a hit in 19 of 24 trials (``make tracking``), against all of them, and ``trk_track30_short`` keeps 10 of 12. 21 of the 24 reach track within ``PULL_IN_TIME`` and 2 of those are lost within 10 s of their lock. In ``holdmix`` (three signals on one front end, software starts with a hit's errors) the 30 dB-Hz channels keep lock in 42 of 48 trials, 47 of which reached track (``make tracking``), and ``trk_holdmix_short`` keeps 10 of 12 while its 35 dB-Hz and 50 Hz/s channels keep 12 of 12. The losses of ``trk_track30_short`` come 3.9 and 9.7 s after the switch to track, not at it, and the effect of the weak windows and of the switch transfer on the 30 dB-Hz hold is given in rows OW-03 and OW-06 of the design review. On the development seeds the channels that never reached track had their phase lock broken by the 1 ms FLL, which is noisy at 30 dB-Hz at its 10 Hz pull-in gain, and the losses followed runs of half-cycle slips.
- ``test:trk_cn0_short``: the 1 s mean of ``CN0`` is within 1 dB for 189 of 192 channels from 30 to 45 dB-Hz (``make tracking``), one 30 dB-Hz channel does not track from 2 to 3 s, and the worst tracking channel is 1.150 dB off (at 32 dB-Hz, 1.08 dB at 45 dB-Hz). The short run at 30 and 45 dB-Hz has 2 of 24 channels outside, the worst 3.70 dB low at 30 dB-Hz (``make test TESTS=trk_cn0_short``). A channel that reaches track late at 30 dB-Hz spends part of the estimate's 256-dump windows out of phase and reads low, and at 44 and 45 dB-Hz the estimates read 0.5 to 0.6 dB low on average against less than 0.25 dB from 33 to 40 dB-Hz, an error that depends on the level and that one ``CN0_OFFSET`` cannot remove. ``CN0_LOG`` of 8, 9 and 10 at the reset offset were tried on the development seeds and left 4, 4 and 5 of 192 channels outside.
- A channel without data bits (SBAS hits and software starts with ``NO_BITS``) judges lock on 1 ms blocks, whose mean phase error at 30 dB-Hz lies above ``LOCK_THRESHOLD``, so such a channel locks only at higher C/N0, and a carrier 500 Hz off reads as in phase for it. In track its weak test reads the ratio of its summed in-phase and quadrature magnitudes over 20 periods every 10 periods, which a channel that holds lock at 33 dB-Hz and below meets often enough to be lost (row OW-03 of the design review gives the holds measured at 32 to 35 dB-Hz), and such a channel that fades to 30 dB-Hz is lost. At 35 dB-Hz the software starts with ``NO_BITS`` on GPS signals of ``make tracking`` reached track in 24 of 24 and kept it for 10 s in 24 of 24. No trial of ``make tracking`` measures a channel without data bits below 35 dB-Hz, or an SBAS signal with its 500 symbols per second. The C/N0 estimate of every channel reads low by ``20 log10(cos phi)`` under a phase error ``phi`` (0.46 dB at the 18 degrees of a 50 Hz/s ramp), which the 30 to 45 dB-Hz trials, all static, do not see.
- A channel started without any signal reaches track within ``PULL_IN_TIME`` in 7 of 48 trials (14.6%, ``make tracking``), because the 150 ms ``LOCK_TIME`` that holds the pull-in at 35 dB-Hz to 98% lets the lock filter of noise alone dip below ``LOCK_THRESHOLD`` for long enough. With 200 ms it was 2 of 48 on the development seeds, but pull-in within 500 ms fell to 94.5% there. The other tracking targets are met by ``make tracking``, with the figures given among the measured results of the README.
- ``test:system_four_satellites_cn0_35``: the system test with every satellite at 35 dB-Hz (signal seed 7003) fails in acquisition, before any tracking loop runs. The small build's jobs (21 rows, M = 4) end in a coarse miss for all four satellites, one of them 5 samples and 155 Hz from the truth but under the threshold, so no hit crosses the port and no channel starts (0 of 4 detected, ``make test``, test ``system_four_satellites_cn0_35``). The acquisition engine's detection target is set at 40 dB-Hz, where the reference model detects 90.5% of snapshots, and one snapshot of 4 ms cannot be expected to detect at 35 dB-Hz. The test therefore says nothing about the tracking loops at 35 dB-Hz, which only the reference model's runs of ``make tracking`` measure.
- The tracking baseband's netlist runs (``make pnr``) are two tests on the synthesized netlist without cell delays: ``tr02_tick`` (seed 306), a software start that runs about 125 ms of samples to lock with twelve measurement ticks, and ``hit_drops`` (seed 304), which offers 527 hits and makes twelve software starts but runs no dump. Bit sync, data bits, loss, a channel started from a hit and more than one tracking channel do not run through a netlist. The testbench's model is fed by monitors bound into the units, which the flat netlist lacks, so the RTL runs beside the netlist from the same pins and its monitors give the model the front-end cycle of every access and hit and the dumps, results and commits. The dumps and results that the model checks are therefore the RTL's, while the read data, ``PSLVERR``, ``PREADY``, ``s_hit_ready`` and ``irq`` that the testbench checks against the model are the netlist's, and are also compared with the RTL's in every cycle. With one register bit of the loop filter's carrier step tied to 0 in a copy of the netlist, ``tr02_tick`` failed on register reads that differ from the model and from the RTL, and with one bit of the bridge's copy of the hit's PRN tied to 0, ``hit_drops`` failed on 5. The routed netlist is not simulated.
- The tracking testbench's cover point ``c_overrun`` is never hit and is excluded from ``make coverage``. The specification makes an overrun a fault of the design: a dump still waiting at its channel's next epoch, a result missing at its commit sample or a seeding unfinished at its start sample. The engine served twelve dumps of one cycle within 1,803 cycles (``make test TESTS=trk_loop_unit``), far inside a code period of 16,368 samples, and a start sample lies at least 8,192 samples after the start is judged, so no stimulus at the ports reaches it.
- ``make formal`` proves the tracking block's bit FIFO, crossings, handoff reservations, generation rule and engine arbiter with the cuts and assumptions listed in ``dv/formal/README.rst``. The crossings' latency, accesses and hits that start before the crossing is quiet after a reset, and the engine's time from a take to its answer (whose proof did not finish within 15 minutes) are checked in simulation only. The crossing proofs assume that each reset is held for two rising edges of both clocks, as the interface specification requires. Without that assumption the hit crossing's proof found a hit taken twice by the handoff and a second ``s_hit_ready`` after the source had withdrawn the hit, so a shorter reset pulse is outside the design's rules. A front-end reset while ``clk`` is stopped, which the specification allows with no access or hit in flight, is not in the proofs.
- A tracking measurement after more than 2^32 ms of tracking is specified but not tested. ``MEAS_EPOCHS`` counts the epochs since the start sample, so a channel must track for 2^32 code periods, about 7.0 x 10^13 front-end cycles (49.7 days of signal). The specification gives no way to preload the sample count or a channel's epoch count, the count restarts from 0 at every front-end reset, and a start at a large sample count only leaves the channel armed until the count reaches it. ``MEAS_BITS`` wraps later still, and ``MEAS_CYCLES`` after no fewer than 2^32 samples (262 s of signal at the largest carrier step), which is also beyond a simulation run. Hits with the Doppler -32,768 and 32,767, whose steps wrap, are tested in ``trk_doppler_limits``.
