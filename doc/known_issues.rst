Known issues
============

The open issues of the design and its verification are listed below, one
list item each. An item that names a test as ``test:`` followed by the test
name marks that test as an expected failure of ``make test``.

- ``test:model_detection``: at 40 dB-Hz with M = 4 the reference model detects 178 of 200 snapshots (89.0%) at the default fine threshold, against the 95% target (``make detection``). The coarse maximum misses the signal cell in most of the failures, so the fine step cannot recover them. A variant of the model with 5-bit carrier tables in the fine bank was also tried and reached about 91.5%, still short, so it was not adopted. The design has the same arithmetic as the model, so the figure holds for the RTL.
- ``test:model_caf_accuracy``: against a NumPy correlation with an exact carrier, the coarse CAF at the true cell differs by up to 0.90 dB (6 of 64 cells above 0.5 dB). The difference comes from the 3-bit carrier tables, whose phase moves in 45 degree steps whenever the NCO step is off the IF (every set B row, and set A with a nonzero centre). Against a NumPy correlation that uses the same 3-bit tables, every cell is within 0.11 dB (the test model_caf_datapath).
- Synthesis (``make synth``) misses the 2,777 ps clock before repair by 103 ps in the small build (the transform's twiddle partial products, whose operand registers drive some 36 loads) and by 29 ps in the large build (the sequencer's serial multiplier). Two rounds of RTL changes were made (twiddle products split over two stages, the multiplier's carry taken from its running sum), and the synthesis layout estimate after repair meets the clock by 30 ps and 8 ps. The figures move by tens of picoseconds between runs.
- Place and route (``make pnr``), the equivalence check of the routed netlists, and the simulation of a synthesized netlist from an unknown start state are not built yet.
- In the small build the resampler stays clocked while it holds the set B command through the even rows' inverse frames (about 108,600 enabled cycles for 18,432 output samples a job). This meets the 105% rule because a held command counts as data, but the clock runs idle.
- ``OVERFLOW`` cannot be provoked in normal operation, so the overflow path is covered only by the capture designer's unit checks and the capture checker, not by a top-level test.
- Two same-cycle rules of the interface specification have no test: a W1C write in the cycle in which hardware sets the bit, and a pop in the cycle in which a record is committed to an empty FIFO.
- Mutants M13 (the transform's twiddle stage) and M22 (the sequencer's serial multiplier) survive their tests. Both change the reset value of a register that is overwritten before anything reads it, so no test can see them, but the module-level equivalence check compares registers one by one and cannot prove them. Until they are proved, the mutants of ``rtl/fft`` and ``rtl/seq`` are run by ``make mutants MUTANT_UNITS='rtl/fft rtl/seq'`` and not in continuous integration.
