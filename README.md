# Stresa-ACQ

Stresa-ACQ is a GPS L1 C/A snapshot acquisition engine for a low-power GNSS receiver. It captures a snapshot of 2-bit IF samples from the RF front end, searches a queue of codes over 21 Doppler rows by 2,048 code phases with FFT correlation, refines the four best row peaks over 105 serial correlators each with code-Doppler compensation, and hands each hit to the tracking block. The method is the two-step hybrid search of "An Efficient Signal Acquisition Method for GPS Software-Defined Radio Receivers" (Section III). Its companion, the tracking baseband `sacq_trk`, takes those hits and keeps up to twelve satellites locked on the live samples with carrier, code and bit-sync loops. The RTL is Verilog-2005, with SystemVerilog only in the bound checkers and the testbench, and targets ASAP7 with the core clock at 360.096 MHz and the front-end clock at 16.368 MHz.

This is release 1.1, which holds two blocks: the acquisition engine in its small and large builds (`sacq_small`, `sacq_large`) and the tracking baseband (`sacq_trk`). The figures below are from runs of this RTL, and every missed target is listed in `doc/known_issues.rst` with its figure.

```
 fe_clk | clk
 front end -> capture --async FIFO--> capture core side -> bank arbiter -> snapshot RAM (1 bank per ms)
                                                              |          \
 APB -> registers, code RAM ----------------------------> resampler       fine bank, 4 samples a cycle
          job queue, result FIFO,                   (carrier NCO, 3-bit   (code NCO, 35 taps,
          result port, irq                           mix, A&D to 2,048)    3 carriers, 105 cells)
                                                              |                 |
                                  lane 0 (and lane 1 in the large build)        |
                                  transform <- spectrum multiply, rotation      |
                                      |   \-> code and signal spectra           |
                                      +--> detector (row buffer, peak, mean)    |
                                                              |                 |
                  sequencer: job start, frame order, candidates, handoff, fine control, retire
                  power controller: one clock gate per unit, RAM sleep
                                                                        | result port
 tracking baseband (sacq_trk), fe_clk but for its bus side              v hit port
 APB, hit port -> bridge (request/acknowledge) -> registers, handoff (PRN table, start sample)
 front end -> sample stage -> channel 0 .. 11 (carrier and code NCOs, G1/G2, E/P/L, 6 accumulators)
                                 ^ results at epoch + 4,096     | dumps, starts, stops
                                 +---- loop engine (CORDIC, multiplier, state RAM): PLL, FLL, DLL,
                                       lock and loss, bit sync, data bits, C/N0
```

## Features

- Capture through an asynchronous FIFO with a request/acknowledge start and stop, a 64-bit start count for the tracking handoff, overflow detection, and reset rules that keep each half of the crossing clear while either clock domain is in reset.
- Resampling of each 16,368-sample millisecond to 2,048 complex samples by a 32-bit carrier NCO with 3-bit tables and an exact fractional accumulate-and-dump, eight samples a cycle.
- A 2,048-point radix-2^2 single-path delay-feedback transform, forward and inverse, one sample per cycle with frames back to back, a per-stage scaling schedule for each frame type and sticky saturation flags.
- Doppler rows by circular bin rotation (whole-kHz rows from one set of transforms, half-kHz rows from a second set mixed 500 Hz higher), conjugate multiply with scaling and saturation.
- Detection per row: |R|^2 summed over M ms in a row buffer, the peak, the best peak outside 2 bins of it and the row sum, and the best row by cross-multiplication. The best row's second peak and its lag go into the fifth word of the record.
- Fine search of up to four candidate cells per job (the best row peaks, set by `CANDIDATES`), each over 3 Doppler rows at 250 Hz by 35 code offsets at one-sample spacing, with the code rate scaled by (1 + f_d/f_RF). The bank takes four samples a cycle, so four candidates take the time one took at one sample a cycle. The best fine figure is tested against a noise figure converted from the coarse step, and the record reports the winning candidate's rank.
- A 32-entry job queue, a 32-entry result FIFO, a valid/ready result port, an interrupt and an abort. The fine step of one job overlaps the coarse step of the next.
- One clock gate per unit, enabled only while the unit holds or takes data, and a sleep input per RAM group, raised when no pending job needs it. The ASAP7 fakeram macros have no sleep pin, so the memories themselves never sleep (a known issue). RAM inputs and the data inputs of every gated unit hold their value between transfers, checked by bound assertions.
- Two builds: `sacq_small` (4 ms snapshot, M up to 4, one transform lane, 32 code slots) and `sacq_large` (16 ms, M up to 16, two lanes, 64 code slots).

The tracking baseband `sacq_trk` has these features:

- Twelve channels, each with a 32-bit carrier NCO and the acquisition engine's 3-bit tables, a 32-bit code NCO at a nominal step of 2^28, a G1/G2 generator whose G2 initial state selects any GPS, SBAS or QZSS L1 C/A code, early, prompt and late replicas half a chip apart and six 18-bit accumulators dumped at every code epoch.
- One loop engine for all channels, with a CORDIC of one step a cycle and one multiplier: a Costas PLL with FLL assistance in pull-in (over the whole turn for its first milliseconds) whose average phase error of pull-in moves into the frequency at the switch to track, a carrier-aided normalized early-minus-late DLL, lock and loss detection on the phase of prompt sums integrated over 10 ms blocks and then over each data bit, with tests in track over each data bit and, before bit sync and without data bits, over 20 ms windows tested every 10 ms that report a removed signal, a histogram bit synchronizer, 20 ms data bits into a 32-entry bit FIFO, and C/N0 in 0.25 dB-Hz steps from an estimator whose noise bias is removed by a constant table. Its per-channel state lives in one single-port RAM.
- Results commit exactly 4,096 samples after the epoch they came from, so every value software sees depends on the samples alone, and a generation number per channel discards the results of a stopped channel.
- A handoff that checks each hit's PRN and age, takes the lowest idle channel and steps the hit's code epoch to a start sample at the Doppler-scaled code period, and software starts and stops by register.
- Measurement ticks that latch every channel's code phase, epoch and bit counts, carrier cycles and phase, with the tick's sample count.
- APB and the hit port carried from the bus clock by request/acknowledge crossings, with an immediate `PSLVERR` while the front end is in reset, and an interrupt register on the front-end clock.
- A clock gate per channel and for the loop engine, and a sleep input for the state RAM, raised while no channel runs (which reaches no pin of the ASAP7 macro).

The acquisition engine's interface, registers and arithmetic are specified in `doc/interface.rst`, its units in `doc/microarchitecture.rst`, and its register header for software is `sw/sacq_regs.h`. The tracking baseband's are `doc/tracking_interface.rst`, `doc/tracking_microarchitecture.rst` and `sw/sacq_trk_regs.h`.

## Running

The test command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator and slang on both builds and the tracking baseband, `make elab` lets synthesis read all three and refuse latches (outside the clock-gate wrapper), loops, undriven and multiply driven nets, and `make test` runs every test of `dv/tests.list`, with the Verilator testbenches built for coverage, and ends with a line `N passed, N failed`. `make coverage` merges the coverage data of those runs (it runs `make test` first), and `make formal` and `make mutants` follow, as described in `dv/coverage`, `dv/formal` and `dv/mutants`. The mutants run their tests on the four-state simulator. A failing test listed in `doc/known_issues.rst` is reported as a known failure and does not fail the run. The tools, their versions and the make include that holds their commands are described in `tools/README.rst`. `.ci/run` installs what is missing and runs the targets of the test command, with the time of each.

| Target | What it does |
| --- | --- |
| `make sim TB=name [SIM=verilator\|fourstate] [SEED=n]` | One testbench on one simulator |
| `make detection` | 200-trial detection and false-alarm runs on the reference model, and the detection bound with one fine candidate on the true cell |
| `make tracking` | The tracking baseband's targets on its reference model: pull-in, tracking at 30 and 40 dB-Hz, code error, bit sync and bit errors, C/N0 and loss, 24 to 200 trials each on seeds 80,000 and up, and the same targets with several signals on one front end (`lossmix`, `holdmix`) (outside CI) |
| `make trk-long` | Long random and bit runs of the tracking testbench against its model, from `dv/tests_long.list` (outside CI) |
| `make thresholds` | The fine threshold's reset value from its own noise-only seeds |
| `make throughput` | Latency and cycles per PRN of both builds |
| `make power` | Clock enables when idle and during a job in both builds |
| `make coverage` | Line, branch and cover point coverage of the RTL over the simulator tests |
| `make formal` | Proofs of the FIFOs and arbiters, a bounded check of the job order, the carrier oscillator proved equal to its unsplit form, the tracking block's bit FIFO, crossings, handoff reservations, generation rule and loop engine arbiter, and the same properties in both simulators |
| `make mutants` | The drawn mutants of `dv/mutants/table.csv` and the reported faults of `dv/mutants/reported.csv` of the units in `MUTANT_UNITS`, each run against its test |
| `make synth` | Both builds and the tracking baseband synthesized for ASAP7, worst slack per clock in `build/synth/` |
| `make pnr` | Both builds and the tracking baseband synthesized, placed and routed at the WC and BC corners, the routed netlists proved against the RTL, the small build's netlist run through the smoke test and a one-row job and the tracking baseband's through its `tr02_tick` and `hit_drops` tests from an unknown state, and the pass criteria read from the reports (outside CI). `PNR_BUILDS` names a part of them |

## Measured results

Each figure names the make target that measured it. The targets are the customer's.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency of one PRN, 21 rows, M = 4, four candidates, job start to record, small / large build | at most 300,000 / 180,000 cycles | 258,327 / 168,215 cycles | `make throughput` |
| Cycles per PRN over a 32-PRN queue, 21 rows, M = 4, four candidates, small / large build | at most 220,000 / 115,000 | 192,584.7 / 102,472.7 | `make throughput` |
| Enabled clock cycles of the gated units in 10,000 idle cycles after reset, a capture, a job and an abort, both builds | none | none | `make power` |
| Enable cycles over data-valid cycles (counted from each unit's data ports) of each gated unit during a job, M = 1, 4 and 16, both builds | at most 105% | at most 103.4% (capture core side, M = 1), the resampler 100.0% | `make power` |
| Detection at 40 dB-Hz, M = 4, 200 trials (code phase within 3 samples, Doppler within 250 Hz) | at least 95% | 90.5% (181 of 200), reference model | `make detection` |
| False alarms with noise only, 200 trials, default threshold | at most 2% | 1.5% (3 of 200), reference model | `make detection` |
| Detection of the same 200 trials with one fine candidate on the true cell, reference model / NumPy correlation with an exact carrier | none (95% needed to reach the detection target) | 91.5% (183 of 200) / 94.5% (189 of 200) | `make detection` |
| Records of ten of those trials through the small build's RTL against the model | equal | equal (7 detected, the same 3 missed) | `make test TESTS='trial_000 ... trial_180'` |
| Second peak in word 4 of the record, two signals of one PRN and a signal with a weaker copy, both builds, against the model | equal | equal (4 records each) | `make test TESTS='record_second record_second_large'` |
| Coarse CAF at the true cell against a NumPy double-precision correlation with the same 3-bit carrier tables | within 0.5 dB | within 0.11 dB (64 cells) | `make test TESTS=model_caf_datapath` |
| The same against an exact carrier | within 0.5 dB | up to 0.90 dB (6 of 64 cells above 0.5 dB) | `make test TESTS=model_caf_accuracy` |
| Line and branch coverage of the RTL (both blocks) over the simulator tests, and the cover points | at least 90% each | 99.5% of lines (4,532 of 4,554), 99.3% of branches (2,544 of 2,563), no line exclusions. The acquisition builds alone: 99.6% (2,833 of 2,845) and 99.5% (1,486 of 1,494), the tracking baseband alone: 99.4% (1,699 of 1,709) and 99.0% (1,058 of 1,069). 40 of 41 cover points hit (22 of the acquisition engine, 18 of the tracking baseband), the tracking point `c_overrun` excluded because no stimulus at the ports can cause an overrun | `make coverage` |
| Proofs of the FIFOs, the arbiters, the job order and the tracking block | every task proved | 31 tasks pass: 18 property tasks (unbounded for the FIFOs, the arbiters' control, the carrier oscillator's miter and every tracking proof, 10 cycles for the arbiters' read data, 24 cycles for the job order, which reach only capture-error and abort retirements) and 13 cover tasks that reach the checked cases | `make formal` |
| Mutants (deliberate test bugs), 30 drawn rows of the acquisition engine, 30 of the tracking baseband and 1 reported fault of the acquisition engine | every one killed, proved equivalent or waived (at most two per block) | acquisition engine 25 killed, 3 proved equivalent, 2 waived, and the reported fault R01 killed by `sat_forward`; tracking baseband 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Worst setup slack before repair at 2,777 ps, small / large build | 0 or more | +148.3 ps / +127.5 ps | `make synth` |
| Worst setup slack in the synthesis layout estimate, small / large build | 0 or more | +56 ps / +23 ps | `make synth` |
| Cells after layout (without fill and tap cells), area, macros, small / large build | none set | 207,619 cells, 58,554 um2, 25 macros (4 fakeram_256x128, 5 fakeram7_2048x39, 12 fakeram7_256x32, 3 fakeram_256x64, 1 fakeram7_128x64) / 326,660 cells, 192,734 um2, 74 macros (16 fakeram_256x128, 34 fakeram7_2048x39, 16 fakeram7_256x32, 6 fakeram_256x64, 2 fakeram7_128x64) | `make pnr` |
| Worst setup slack after layout, WC / BC corner, small / large build | 0 or more | +615.9 / +1,020.8 ps (small), +104.3 / +912.0 ps (large) | `make pnr` |
| Worst hold slack after layout, WC / BC corner, small / large build | 0 or more | +44.5 / +10.2 ps (small), +41.7 / +8.5 ps (large) | `make pnr` |
| Routed nets and router DRC violations, both builds | all routed, none | 220,173 and 346,587 nets, none unrouted, 0 violations | `make pnr` |
| Routed netlist against its RTL, both builds | proved equal | both proved equal (25 and 74 macros compared at their pins) | `make pnr` |
| Leakage of the RAM macros, which have no sleep pin and so leak between jobs, small / large build | none set | 3.22 / 9.54 mW (128.9 uW per macro in the fakeram Liberty views, at both corners) | `make pnr` |
| Smoke test and one-row job (`one_row` case) on the small build's synthesized netlist from an unknown state, records and hit against the model, control outputs known after reset | passes | passes (2 records, 1 hit) | `make pnr` |

The tracking baseband's own targets are those of its specification. Its statistics run on its bit-exact reference model, on seeds that did not choose the reset values, and its testbench checks the RTL against the same model.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Worst setup slack before repair, `clk` at 2,777 ps / `fe_clk` at 61,095 ps | 0 or more | +242.0 ps / +564.4 ps (86,693 cells) | `make synth` |
| Cells after layout (without fill and tap cells), area, macros | none set | 91,630 cells, 13,213 um2, 1 macro (fakeram_256x64, the loop engine's state RAM) | `make pnr PNR_BUILDS=sacq_trk` |
| Worst setup slack after layout, WC / BC corner | 0 or more | +365.9 / +459.9 ps | `make pnr PNR_BUILDS=sacq_trk` |
| Worst hold slack after layout, WC / BC corner | 0 or more | +59.6 / +16.7 ps | `make pnr PNR_BUILDS=sacq_trk` |
| Routed nets and router DRC violations | all routed, none | 95,965 nets, none unrouted, 0 violations | `make pnr PNR_BUILDS=sacq_trk` |
| Routed netlist against its RTL | proved equal | proved equal (the macro compared at its pins) | `make pnr PNR_BUILDS=sacq_trk` |
| Leakage of the state RAM macro, which has no sleep pin | none set | 0.129 mW | `make pnr PNR_BUILDS=sacq_trk` |
| `tr02_tick` and `hit_drops` tests on the synthesized netlist from an unknown state, outputs against the model and the RTL, control outputs known after reset | passes | both pass (123 dumps and results and 12 ticks / 527 hits, no mismatch) | `make pnr PNR_BUILDS=sacq_trk` |
| Dumps of twelve channels with their epochs in one cycle, each closing a lock block and making a C/N0 estimate, served by the loop engine | within 3,072 cycles (three quarters of 4,096) | 1,803 cycles | `make test TESTS=trk_loop_unit` |
| Pull-in at 35 dB-Hz, code error up to 3 samples, Doppler error up to 250 Hz, 200 trials | track within 500 ms in 95% | 98.0% (196 of 200), median 269 ms, 95th percentile 469 ms | `make tracking` |
| Lock kept for 10 s at 30 dB-Hz, 24 trials | every trial | 19 of 24 (21 reached track) | `make tracking` |
| Lock kept for 10 s at 40 dB-Hz with 50 Hz/s, 144 trials | every trial | 144 of 144 | `make tracking` |
| Lock kept for 10 s with three signals on one front end and software starts with a hit's errors (`holdmix`), 48 trials each: 30 dB-Hz, 40 dB-Hz with 50 Hz/s, and no loss at 35 dB-Hz | every trial | 42 of 48 at 30 dB-Hz (47 reached track), 48 of 48 at 40 dB-Hz, 48 of 48 at 35 dB-Hz | `make tracking` |
| RMS code tracking error at 35 dB-Hz | at most 0.05 chip | 0.0137 chip | `make tracking` |
| Bit sync at the right millisecond within 2 s at 35 dB-Hz, 200 trials | 99% | 100% (200 of 200, none at a wrong millisecond), 50% within 561 ms, 99% within 914 ms, slowest 1,154 ms | `make tracking` |
| Bit errors at 35 dB-Hz | none in 1,500 bits | none in 19,024 bits | `make tracking` |
| C/N0 within 1 dB, mean over 2 to 3 s after the start, 30 to 45 dB-Hz, 192 channels | every channel | 189 of 192 (one 30 dB-Hz channel not tracking), worst 1.150 dB | `make tracking` |
| Loss reported within 200 ms of the switch-off from a channel in track, 24 trials at 35 / 45 dB-Hz each: after bit sync, before bit sync, without data bits | every trial | 24 of 24 in every case, slowest 122.7 / 117.2 ms after bit sync, 121.3 / 143.8 ms before it, 112.0 / 114.6 ms without data bits | `make tracking` |
| Loss reported within 200 ms with six signals on one front end, each removed 20 to 120 ms after its channel reaches track (`lossmix`), 200 removals before bit sync with data bits and 100 without at 35 / 45 dB-Hz each | every removal | 200 / 200 with data bits (slowest 157.5 / 145.6 ms), 100 / 100 without (slowest 131.6 / 136.2 ms) | `make tracking` |
| No loss in 10 s at 35 dB-Hz, 24 trials | every trial | 24 of 24 | `make tracking` |
| Engine clock enable over its cycles with a request or a result, `trk_power` | at most 105% | 100.8% (15,639 of 15,512) | `make power` |
| Clock edges of idle channels, `trk_power` | none | none in 9,233,833 idle-channel cycles | `make power` |
| State RAM sleep input low with no channel busy and the engine idle, `trk_power` | never | none of 15,850 cycles (the macro itself has no sleep pin) | `make power` |
| Channels that reach track with no signal, 48 trials | none set | 7 of 48 (14.6%) | `make tracking` |
| Every dump, result, commit, bit entry, register read and measurement latch of the tracking testbench against the model | equal | equal in every `trk_*` testbench test | `make test` |
| Four satellites acquired by the small build, handed over, locked and decoded | every hit tracked, bits equal to the signal's | 4 of 4 with no bit error on two signal seeds. With every satellite at 35 dB-Hz (third seed) the small build at M = 4 acquires none of the four, so nothing reaches the tracking block (a known issue) | `make test TESTS='system_four_satellites system_four_satellites_seed2 system_four_satellites_cn0_35'` |

Every transform output, row result, fine command and result, and record of the top-level tests matches the bit-exact reference model. The misses above are listed in `doc/known_issues.rst` with their causes. `make pnr` runs outside continuous integration and lays out each build whole, from `syn/config.mk` and `syn/constraints.sdc`, because the router takes even the large build through in about 13 minutes on four cores. The reduced sizes that the requirements allow past 40,000 cells are therefore not used.

The tracking baseband, with 86,693 cells after synthesis and 91,630 after layout, is also past 40,000 cells, and `make pnr` lays it out whole as well, from the same `syn/config.mk` with `syn/constraints_trk.sdc`, because its layout takes about three minutes on four cores.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL by unit (the tracking baseband in `rtl/trk/`), the shared includes, the bound checkers, the behavioural RAM models for simulation and the file lists `sacq_small.f`, `sacq_large.f`, `sacq_trk.f`, `checkers.f` and `trk_checkers.f` |
| `dv/` | The signal harness, the reference model, the testbenches, the test cases and the test list |
| `doc/` | Interface specification, microarchitecture, design review and known issues |
| `sw/` | Register headers |
| `syn/` | Constraints and the place-and-route configuration |
| `tools/` | The make include of the flow tools, the synthesis script and notes |
