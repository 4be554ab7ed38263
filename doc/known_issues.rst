Known issues
============

The open issues of the design and its verification are listed below, one
list item each. An item that names a test as ``test:`` followed by the test
name marks that test as an expected failure of ``make test``.

- ``test:model_detection``: at 40 dB-Hz with M = 4 the reference model detects 178 of 200 snapshots (89.0%) at the default fine threshold, against the 95% target (``make detection``). The coarse maximum misses the signal cell in most of the failures, so the fine step cannot recover them.
- ``test:model_caf_accuracy``: against a NumPy correlation with an exact carrier, the coarse CAF at the true cell differs by up to 0.90 dB (6 of 64 cells above 0.5 dB). The difference comes from the 3-bit carrier tables, whose phase moves in 45 degree steps whenever the NCO step is off the IF (every set B row, and set A with a nonzero centre). Against a NumPy correlation that uses the same 3-bit tables, every cell is within 0.11 dB (the test model_caf_datapath).
