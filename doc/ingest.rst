Sample ingest and range path
============================

The ingest conditions every stored lane of every chirp, writes the result to
the chirp buffer and offers one range transform per stored chirp and lane
once its half closes. The sequencer feeds these transforms to the two
pipelines, and the cube writer stores the kept bins as tiles of the range
cube.

Lane processing
---------------

Each stored lane of a chirp passes three steps, in this order, separately for
I and for Q. Sample n (0 to N - 1) of the chirp with raw value x gives::

    d = x - mean                         (DC removal, 17 bits)
    b = blank(d)                         (interference blanking)
    y = sat16(rhe(b * w[n], 17))         (range window)

* ``mean`` is the mean of the previous chirp of the same lane: the sum of its
  N raw values shifted right by its n with round-half-even, ``rhe(sum, n)``.
  Every chirp that reaches its Nth valid updates the mean of each lane,
  whether the chirp is stored or not. The valids after an ignored
  ``fe_chirp_start`` do not update it. After reset the
  mean is 0. With ``DC_ENABLE`` at 0, ``mean`` is taken as 0 but is still
  updated.
* ``blank`` is interference blanking, described in the next section. It
  passes d unchanged while ``BLANK_ENABLE`` is 0.
* ``w[n]`` is coefficient ``min(n, N - 1 - n)`` of the frame's range window
  bank, an 18-bit unsigned value with 1.0 at 2\ :sup:`17`. With
  ``RANGE_WINDOW_ENABLE`` at 0, w[n] is 2\ :sup:`17`.

``rhe`` and ``sat16`` are as in the FFT chapter. The 16-bit result y is the
sample that the range transform receives, sign-extended to 24 bits.

Interference blanking
---------------------

Blanking removes short bursts of interference, such as another radar sweeping
through the band, before they spread over every range bin. It zeroes the
samples of a burst and tapers a few samples on each side of it. It works on
each stored lane of a chirp on its own, on the DC-removed values d of samples
0 to N - 1 of that chirp, and it treats I and Q of a sample together.

You turn blanking on with ``INGEST_CTRL.BLANK_ENABLE`` and set its threshold T
(0 to 65,535) with ``INGEST_CTRL.BLANK_THRESHOLD``. Both are part of the
frame's profile, like the other ``INGEST_CTRL`` fields, so they are constant
during a frame.

Sample n of a lane is a burst sample when::

    max(|dI[n]|, |dQ[n]|) > T

The comparison is strict. Because ``|d|`` is at most 65,535, a threshold of 65,535
never finds a burst.

The distance of sample n is the smallest ``|n - m|`` over the burst samples m of
the same chirp and lane. When that chirp and lane have no burst sample, the
distance of every sample is taken as 4. Each part of the sample is then
replaced as follows, with ``rhe`` as in the FFT chapter:

.. list-table::
   :header-rows: 1

   * - Distance
     - Blanked value b
     - Gain
   * - 0
     - 0
     - 0
   * - 1
     - ``rhe(d, 3)``
     - 1/8
   * - 2
     - ``rhe(d, 2)``
     - 1/4
   * - 3
     - ``rhe(d, 1)``
     - 1/2
   * - 4 or more
     - d
     - 1

A burst therefore becomes a run of zeros with a ramp of three samples on each
side. Samples of other chirps and lanes never take part, so a burst at the
start or the end of a chirp has a ramp only on the side inside the chirp.
Because only the nearest burst sample counts, the ramps of two bursts that are
closer than seven samples overlap, and each sample takes the smaller of the two
gains. With ``BLANK_ENABLE`` at 0, b equals d for every sample.

The blanked value b then goes through the range window as described above.

Blanked samples
~~~~~~~~~~~~~~~

A lane sample is blanked when blanking changed its value, that is when b
differs from d in I, in Q or in both. It counts once. Since ``rhe(d, s)``
differs from d for every d other than 0, a sample at a distance of 3 or less is
blanked unless dI and dQ are both 0. Every burst sample is blanked.

Only stored chirps count blanked samples, because the count describes the
data that the range transforms receive. A stored chirp counts the blanked
samples of all N samples of each stored lane, and a dropped chirp counts none,
whatever its causes.

A dropped chirp can still write part of itself to the chirp buffer. A chirp
dropped with cause NO_BUFFER or TX_SLOT writes nothing. A chirp dropped with
cause SHORT or SPACING after m valids had been taken for it (the valids before
the cut or before the valid that broke the spacing) writes its samples 0 to
m - 4, with the values that the complete chirp would have given them. These
writes are never read, and their blanked samples are discarded when the chirp
ends.

The ingest holds the count of the chirp being written and adds it to
``BLANKED_SAMPLES`` and to the list header of the chirp's frame (bits
159:128) in one step, after the last sample of the chirp is written and
before the range jobs of its half are offered. Header bit 55 is set when the
frame's count is not 0.

Latency
~~~~~~~

Blanking looks three valids ahead, so a sample is written to the chirp buffer
after the third valid that follows it. The last three samples of a chirp are
written after its Nth valid without any further valid, so the look-ahead
moves neither the end of a chirp, which is its Nth valid, nor the close of
its half. The extra delay does not depend on ``BLANK_ENABLE``.

Frame-start answer
------------------

The sequencer decides a frame-start in the cycle after
``ing_seq_frame_start`` and shows its answer (``seq_ing_frame_valid``,
``seq_ing_frame_slot`` and the slot's descriptor) in the cycle after that.
The ingest reads the answer in exactly that cycle, to count the T x L
missing positions of a frame cut before its descriptor is latched, and
latches the descriptor two cycles later. The checker ``mrs_ingest_chk``
asserts in the ingest and top-level testbenches that a new answer (a rising
``seq_ing_frame_valid`` or a new slot) comes only in the cycle the ingest
reads it, that a valid answer in that cycle is a new one, and that the latch
sees the same slot and descriptor. A late answer that repeats the one before
it cannot be seen by the checker, and it changes nothing in the ingest.

The ingest thus depends on the fixed answer cycle of the sequencer, as it
does for its descriptor latch. A frame cut before the answer is read reports
its T x L missing positions to the host counters once the answer is read, but
its ``ing_seq_frame_end`` pulse carries an ``ing_seq_missing`` of 0. The
sequencer does not read ``ing_seq_missing``, because the list header counts
the missing positions from the stored chirps.

Chirp buffer and groups
-----------------------

A frame's chirp positions fill the chirp buffer in groups of G, one group per
half. The ingest alternates halves, starting each frame in the half after the
one it used last. A group closes when its G positions have passed (stored,
dropped or missing) or when the frame ends. A chirp whose ``fe_chirp_start``
finds the next half still in use is dropped with cause NO_BUFFER.

The ingest marks the TX slot of every chirp it takes in a mask of the slots
of the current loop, which is cleared at every frame-start and whenever a
loop begins. A chirp whose slot is already marked, or is T or above, is given
cause TX_SLOT at its ``fe_chirp_start``. The checker ``mrs_ingest_chk``
asserts in the ingest and top-level testbenches that no two stored chirps of
a frame share a loop and a TX slot.

In a DDM frame the ingest ignores ``fe_tx_slot`` and takes every chirp as TX
slot 0. The descriptor of a DDM frame has one TX slot, so chirp l of the frame
is loop l, its channels are the lane ranks (v = r), and no chirp is dropped
with cause TX_SLOT. The mode comes from the frame's descriptor, like the
rest of its profile.

When a half closes, the ingest offers one range job per stored chirp of the
group and per stored lane, in order of chirp and then lane rank. Every range
transform has size N, the frame's range schedule and this descriptor:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``job``
     - ``JobRange``
   * - ``frame``
     - frame slot
   * - ``channel``
     - v = t x R + r, with t the chirp's TX slot and r the lane rank
   * - ``index``
     - loop l of the chirp
   * - ``aux``
     - 0
   * - ``out_shift``
     - ``RANGE_SCHEDULE.OUT_SHIFT``
   * - ``bin_start``, ``bin_count``
     - ``RANGE_BINS``

Range tiles
-----------

The cube writer packs every 16 consecutive kept bins of one range transform
into a tile of 64 bytes and writes it as one 2-beat burst at the range-cube
address of the Memory formats section, using the range cube base of the
frame's descriptor slot. The tiles of one transform are written in order of
k. When K mod 16 is 8, the last tile of each transform holds 8 bins, and its
second beat is written as zeros (interface chapter, section Range tiles).
Bins outside the window are never written, and neither are the tiles of a
dropped or missing chirp.

A range frame is complete when every range transform of the frame has been
written and every write has its response. Only then can the frame's Doppler
pass start.

Formal check of chirp-buffer ownership
--------------------------------------

A half of the chirp buffer is never written while it is being read. A half
is being read from the cycle a read port is granted one of its pairs to the
cycle the banks are accessed for it, and a write in that cycle would take the
bank from the read. Three one-expression assertions state the rule, and a
fourth bounds the wait of a read port at the bank arbitration, in which the
first pair of a slot wins a conflict and otherwise the port that waited last.
All four are bound to the ingest in every simulation:

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertion
   * - ``mrs_ingest_half_write_chk``
     - every chirp-buffer write goes to a half in the writing state
   * - ``mrs_ingest_half_read_chk``
     - every read grant is for a half in the reading state
   * - ``mrs_ingest_half_read_chk``
     - no bank access of a read port meets a write of the same half
   * - ``mrs_ingest_half_read_chk``
     - a read port refused a bank is granted in the next cycle in which it
       asks, so no port is refused two cycles in a row

SymbiYosys proves them on two harnesses in ``dv/formal``, run by
``make formal``. Both proofs are unbounded. They use k-induction with the
``smtbmc`` engine and yices, and each harness asserts the helper invariants
that make the assertions inductive. The helpers are proved together with the
assertions, so the proofs hold in every reachable state and not only in the
first cycles after reset.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checks
     - Harness
     - Induction depth
   * - ``ingest_half_writes``
     - write assertion
     - the whole ingest
     - 4 cycles
   * - ``ingest_half_reads``
     - both read assertions and the bank wait
     - the halves and the job queue, the chirp buffer, both read ports, the
       sequencer range queue and both input engines with their Doppler and
       angle streams
     - 1 cycle

The write proof leaves every input of the ingest free in every cycle: the
front-end samples and strobes, ``END_FRAME``, the ECC injection, the window
coefficients and the frame-start answer, which names one of the three slots.
The sequencer side is free as well, so jobs are taken at any time and any
half and slot is read. Every frame descriptor lies within the profile limits
of the interface chapter (N of 8 to 4,096, 1 to 12 TX slots, ``LOG_LOOPS`` up
to 9 and G not 0), with any lane mask. The chirp-buffer banks and the chirp
records return free data. The helper invariants follow every pass of the
blanking look-ahead on its way to the buffer, through the look-ahead stages,
the flush, the lane engine and its seven pair stages. Each pass names a half
in the writing state, and once that half has closed, its drain counter is
larger than the cycles left until the last write of the pass. The last write
of a chirp comes at most 41 cycles after its Nth valid, against a drain of 47
cycles. The open group of the front end holds its half in the writing state
with no drain running.

The read proof replaces the front end with free acquire, record and close
strobes that keep the front end's rules. Only a free half is acquired, only
the open group of a half records and closes, and a close counts the record of
its own cycle. A group holds up to 2,048 chirps of 1 to 16 lanes, with N of 8
to 4,096, and the drain is the shipped 47 cycles. The writes are free but go
only to a half in its writing state, which the write proof shows for the
whole ingest. Both input engines take free Doppler and angle streams, and the
pipeline advance, the aborted frames and the frame descriptors are free. In
the helper invariants, every range job of a half that has been taken and not
yet read to its last sample holds exactly one token: in the sequencer queue,
in an engine that has not yet requested its slot, in a read port that still
fetches it, or as the last pair of its slot on its way to the consumer. The
counts of jobs taken and slots read of a half differ by its tokens, so a half
with a token is never freed. Further helpers keep the level, flags and
pointers of every FIFO in step, count the pairs in flight of each read port
and order the records of the job emitter.

Because the proofs are unbounded, they take in a whole chirp, its full drain,
the hand-over of its half to the read side and the release of the half. Each
proof failed on a deliberate test bug in a copy of the RTL that is not kept:
the write proof with a drain of 40 cycles, and the read proof with a half
freed before its slots were read. These runs are those of commit 95bf302,
with the harnesses of that commit. Both read ports also run against the
model at N of 8 to 32 in ``test_two_ports_small_slots`` of the ingest unit
testbench.
