Acquisition
===========

The acquisition front (``jsh_acq_front``) captures a snapshot of 1 to 20 ms of
one band's formatted samples into system memory, then reads it back slot by
slot, mixes each slot to baseband and resamples it to 1,024 samples per ms.
The FFT correlator (``jsh_fft_corr``) searches each slot over code phase and
Doppler and writes the four strongest peaks per slot to a result table in
system memory.

Neither unit is built yet. This chapter fixes the rules for a snapshot that
lost samples and for the merge of peaks, which their design and tests must
meet. Register offsets in the acquisition window are assigned when the units
are built.

Capture
-------

A capture starts at a given band sample index and writes consecutive samples
as 8-bit values in 16-beat bursts on AXI ID 0. Between the sample stream and
the AXI master sits a capture buffer of 512 words of 64 bits (4,096 samples).
It absorbs a write stall (no ``AWREADY`` or ``WREADY``) of up to 102 us at
40 MS/s and 204 us at 20 MS/s. A longer stall loses samples.

A snapshot is complete only when every sample from the first to the last was
written without a gap. The capture is aborted, with its cause in
``ACQ_STATUS`` and ``IRQ_ACQ_ERROR`` raised, when any of these happens between
its first and last sample:

* the capture buffer is full when a sample arrives,
* the band's input FIFO drops samples (the sample index jumps),
* the band's time-base generation changes, which covers an ADC reset,
* a write response on ID 0 is not OKAY.

After an abort the unit finishes the bursts whose addresses were already
accepted, as AXI requires, and issues no new ones. A capture that has not
started yet when its start sample is already written is refused with
START_LATE.

Search
------

A search of a snapshot that is not complete (aborted, still running or never
captured since reset) is refused with BAD_ARG, and ``REFUSAL`` records it. The
search reads the snapshot back on AXI ID 3 and processes the slots of its slot
mask one at a time.

Peak merge
----------

Each Doppler row gives its four largest local maxima that pass CFAR. A strong
signal between two rows shows up in several rows and in neighbouring code
cells, and without a merge rule it can fill all four places of its slot and
hide a second signal (for example two antipodal satellites sharing one slot).

When a candidate is merged into the slot's top four, it is treated as the same
signal as a stronger entry when both of these hold:

* the code distance is at most 4 cells (one chip at 2,048 cells per ms),
  measured modulo 2,048,
* the Doppler distance is at most 1,000 Hz (two 500 Hz rows).

Of two such candidates only the stronger is kept, and a weaker candidate never
displaces an entry it merges with. Candidates farther apart in either code or
Doppler are distinct signals. Sidelobes of a strong signal more than 1 kHz
away can still take a place, because the Doppler response of a 1 ms block has
its first sidelobe at -13 dB.

Status
------

``ACQ_STATUS`` holds these fields:

==================  ==========================================================
Field               Meaning
==================  ==========================================================
capture state       0 idle, 1 running, 2 complete, 3 aborted
abort cause         1 buffer full, 2 samples dropped, 3 time base changed,
                    4 write error
search state        0 idle, 1 running, 2 done, 3 aborted
==================  ==========================================================
