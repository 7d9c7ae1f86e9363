FFT pipeline and reorder
========================

Each of the two processing pipelines is an ``mrs_fft`` followed by an
``mrs_reorder``. The FFT is a fixed chain of twelve radix-2 single-delay
feedback butterflies that computes transforms of 8 to 4,096 points, chosen per
transform. The reorder turns the bit-reversed FFT output into natural order,
cuts the range-bin window, scales the result to 16-bit I and Q and protects it
with SECDED while it waits to be read.

Chain
-----

The twelve butterflies have feedback delays of 2,048 down to 1 and are grouped
into seven stage positions. A complex multiplier (CM) with its own
quarter-wave twiddle table follows S0 to S4, and a constant rotator follows S5.

.. list-table::
   :header-rows: 1

   * - Position
     - Butterflies (delays)
     - Followed by
   * - S0
     - radix-2 (2,048)
     - CM1, resolution 4,096
   * - S1
     - R2\ :sup:`2` pair (1,024, 512)
     - CM2, resolution 2,048
   * - S2
     - R2\ :sup:`2` pair (256, 128)
     - CM3, resolution 512
   * - S3
     - R2\ :sup:`2` pair (64, 32)
     - CM4, resolution 128
   * - S4
     - R2\ :sup:`2` pair (16, 8)
     - CM5, resolution 32
   * - S5
     - R2\ :sup:`2` pair (4, 2)
     - W8 rotator
   * - S6
     - radix-2 (1)
     - output

A transform of N = 2\ :sup:`n` points enters at the butterfly whose delay is
N/2 and uses every butterfly after it. Every butterfly ahead of the entry
point passes the sample through its delay line unchanged, so every size has the
same latency and transforms of any sizes follow each other with no gap and no
flush. Odd n enters at the first butterfly of a pair and runs pairs down to S5
and then S6. Even n enters at the second butterfly of a pair (S0 for 4,096),
which acts as a plain radix-2 butterfly with a radix-2 twiddle after it.

.. list-table:: Entry position by size
   :header-rows: 1

   * - n
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
   * - Entry butterfly delay
     - 4
     - 8
     - 16
     - 32
     - 64
     - 128
     - 256
     - 512
     - 1,024
     - 2,048
   * - First active position
     - S5
     - S4
     - S4
     - S3
     - S3
     - S2
     - S2
     - S1
     - S1
     - S0

The first active position is ``(13 - n) >> 1``. The shift schedule entry of
every active position is applied, and the entries of inactive positions are
ignored.

A pipeline built for 2\ :sup:`F` points (``FftLogMaxSize`` F) keeps only the
end of the chain, from chain position (12 - F) / 2 to S6, and numbers these
positions from 0. Its position p is therefore chain position
p + (12 - F) / 2. The sequencer moves the schedule fields to the positions of
the build as it tags each sample, so field Sk acts at chain position Sk in
every build. A build takes no transform above 2\ :sup:`F` points, so the
fields ahead of its first position are never active.

Arithmetic
----------

The operations below define the transform bit-exactly. They are written on the
array of the N samples of one transform in stream order, which is the order in
which the samples pass through the chain. All values are integers and all
arithmetic is exact unless a rounding step is named.

Notation:

* ``rhe(v, s)`` is v / 2\ :sup:`s` rounded to the nearest integer, ties to the
  even integer. ``rhe(v, 0) = v``.
* ``sat24(v)`` clamps v to [-2\ :sup:`23`, 2\ :sup:`23` - 1]. A clamp that
  changes the value raises the sample's overflow flag.
* A complex value is a pair (re, im) and each part is rounded and saturated on
  its own. Overflow is raised if either part is clamped.
* ``s[k]`` is the schedule entry of position Sk (0, 1 or 2; the reserved code
  3 acts as 2).

Input samples are 24-bit signed. A 16-bit sample enters sign-extended.

Twiddle table
~~~~~~~~~~~~~

All twiddles come from one quarter-wave table at resolution 4,096::

    T[k] = floor(cos(pi * k / 2048) * 2**17 + 0.5)      for k = 0 .. 1024

computed in IEEE double precision. T[0] is 131,072 and T[1024] is 0. The
twiddle W\ :sub:`M`\ :sup:`e` for 0 <= e < M is taken at e' = e x (4096 / M)
with quadrant q = e' >> 10 and r = e' & 1023:

.. list-table::
   :header-rows: 1

   * - q
     - cosine c
     - sine s
   * - 0
     - T[r]
     - T[1024 - r]
   * - 1
     - -T[1024 - r]
     - T[r]
   * - 2
     - -T[r]
     - -T[1024 - r]
   * - 3
     - T[1024 - r]
     - -T[r]

The twiddle is (wr, wi) = (c, -s), that is e\ :sup:`-j 2 pi e / M` scaled by
2\ :sup:`17`. A twiddle part is a sign and an 18-bit magnitude, so 1.0 is exact.
Each CM stores only the part of the table at its own resolution.

Complex multiply
~~~~~~~~~~~~~~~~

``cmul(x, W)`` with x = (xr, xi) and W = (wr, wi) gives::

    re = sat24(rhe(xr*wr - xi*wi, 17))
    im = sat24(rhe(xr*wi + xi*wr, 17))

Multiplication by W\ :sup:`0` = (131072, 0) returns x exactly, so samples that
need no rotation pass every CM unchanged. The W8 rotator computes the same
formula with the W\ :sub:`8` twiddles.

Radix-2 stage
~~~~~~~~~~~~~

``radix2(x, h, s)`` works on blocks of 2h consecutive samples. For each block
and each i in 0 .. h-1, with a = x[i] and b = x[i+h] of that block::

    y[i]   = sat24(rhe(a + b, s))
    y[i+h] = sat24(rhe(a - b, s))

R2\ :sup:`2` pair
~~~~~~~~~~~~~~~~~

``pair(x, M, s)`` works on blocks of M consecutive samples, M >= 8. With h = M/2
and g = M/4, for each block:

1. First butterfly, exact (25 bits): for i in 0 .. h-1, u[i] = x[i] + x[i+h]
   and u[i+h] = x[i] - x[i+h].
2. Rotation by -j, exact: for i in 3g .. M-1, (re, im) of u[i] becomes
   (im, -re).
3. Second butterfly with shift: for each half (base 0 and base h) and each i in
   0 .. g-1, v[base+i] = sat24(rhe(u[base+i] + u[base+i+g], s)) and
   v[base+i+g] = sat24(rhe(u[base+i] - u[base+i+g], s)).
4. Twiddle: for block position p = q x g + t (q in 0 .. 3, t in 0 .. g-1),
   y[p] = cmul(v[p], W\ :sub:`M`\ :sup:`e`) with e = 0, 2t, t, 3t for
   q = 0, 1, 2, 3.

Transform
~~~~~~~~~

A transform of N = 2\ :sup:`n` points with schedule s is computed as:

1. If n is even: x = radix2(x, N/2, s[(13 - n) >> 1]), then for every block
   position p of the array with p >= N/2, x[p] = cmul(x[p],
   W\ :sub:`N`\ :sup:`p - N/2`). The block size for the following pairs is
   M = N/2. If n is odd, M = N.
2. While M >= 8: x = pair(x, M, s[k]) where Sk is the position whose pair
   has delays M/2 and M/4 (M = 2,048 is S1, 512 is S2, 128 is S3, 32 is S4,
   8 is S5), then M = M/4.
3. x = radix2(x, 1, s[6]).

After these steps the sample at stream position m holds frequency bin
bitrev\ :sub:`n`\ (m), the n-bit reversal of m. The result equals
``numpy.fft.fft(input) / 2**S`` up to rounding, where S is the sum of the
schedule entries of the active positions. This sum is the transform's FFT
shift (``mrs_pkg::fft_shift_total``).

A transform overflows when any clamp happens in any of its samples. The FFT
marks the samples at the stage outputs where clamps happen, and the reorder ORs
the flags of all the samples of a transform, so only that OR is specified.

Default schedule
~~~~~~~~~~~~~~~~

The reset schedule shifts nothing in any position. For complex Gaussian noise
12 dB below 16-bit full scale this meets the numeric targets below, and at
4,096 points the noise peaks stay more than 10 dB below the clamp level. When a profile needs headroom, for example strong tones
at 4,096 points, put the shifts in S5 and S6 first. A shift early in the chain
raises the mean rounding error and lowers the SQNR of small signals.

.. list-table:: Numeric targets under the default schedule
   :header-rows: 1

   * - Figure
     - Target
   * - SQNR at the 24-bit output, 512 points
     - at least 90 dB
   * - SQNR at the 24-bit output, 4,096 points
     - at least 84 dB
   * - Mean rounding error over 100,000 outputs
     - below 0.02 output LSB

The test input is complex Gaussian noise whose rms magnitude is 12 dB below
32,768, rounded and clamped to 16 bits. SQNR is measured against
``numpy.fft.fft`` in float64 on the same input,
divided by 2\ :sup:`S`. The mean rounding error is the mean of the difference
between the output and that reference, for the real and imaginary parts
separately, at 512 and at 4,096 points. Note that with no shift the sum of the
output errors over all bins of a transform is exactly zero, so this figure is
also measured with one shift in each of S5 and S6, where the output rounding
is seen.

Over a run of transforms offered back to back, a pipeline must take input in
at least 95 % of the cycles from the first input sample to the last, and never
more than 8 idle input cycles between two transforms.

FFT ports
---------

.. list-table:: mrs_fft
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - logic
     - 400 MHz clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous active-low reset, deasserted synchronously
   * - ``ro_fft_advance``
     - in
     - logic
     - advance enable, a flop in the reorder
   * - ``seq_fft_data``
     - in
     - ``fft_cplx_t``
     - input sample
   * - ``seq_fft_tag``
     - in
     - ``fft_tag_t``
     - input tag (overflow is ignored)
   * - ``seq_fft_desc``
     - in
     - ``xform_desc_t``
     - transform descriptor, read with the first sample (``fft_shift`` is
       ignored)
   * - ``fft_ro_data``
     - out
     - ``fft_cplx_t``
     - output sample in bit-reversed order
   * - ``fft_ro_tag``
     - out
     - ``fft_tag_t``
     - output tag with the sample's overflow flag
   * - ``fft_ro_desc``
     - out
     - ``xform_desc_t``
     - descriptor, valid with the first output sample, ``fft_shift`` filled in

The pipeline is free-running. In every cycle in which ``ro_fft_advance`` is 1,
the input presented on ``seq_fft_*`` is taken and every stage moves one place,
including the output. In a cycle in which it is 0, nothing moves, the input is
not taken and the output holds. An output sample is passed to the reorder in
every cycle in which ``ro_fft_advance`` and ``fft_ro_tag.valid`` are both 1.

The input samples of one transform must be taken in consecutive advancing
cycles, from the sample marked first to the sample marked last, with the same
size and schedule on every sample. Between transforms the input may carry any
number of invalid samples. A new transform of any size and schedule may start
in the advancing cycle after the last sample of the previous one. Tags of
invalid samples are ignored. The output tag register is reset to zero, but the
delay lines behind it are not, so after reset the fields of ``fft_ro_tag``
other than ``valid`` are undefined until the pipeline has filled once.

The latency is ``mrs_pkg::FftLatency`` advancing cycles from an input sample to
the output sample at the same stream position, for every size. After reset the
FFT delivers no valid output sample until a valid input has passed through,
whatever the state of its delay-line memories.

Each pipeline keeps the descriptors of the transforms in flight in a FIFO of
``mrs_pkg::DescFifoEntries`` entries, enough for a stream of 8-point transforms
at full rate. The FIFO cannot overflow under the input rules above.

Reorder
-------

Each reorder holds an 8,192-entry ring in two halves of 4,096 entries (ring
addresses 0 to 4,095 and 4,096 to 8,191). A transform's region is the next N
ring addresses after the region of the transform before it, modulo 8,192, and
the first region after reset starts at address 0. The FFT output at stream
position m is written at region base plus m's bit-reversed index. Once all N
samples of a transform are written, the region is read in natural order and
each entry is freed as it is read. Entries of a range transform outside its
window are freed without being read. A region may straddle the two halves or
the end of the ring.

Space is taken when a sample arrives from the FFT, not when the transform is
issued. A write that would land on an entry that has not yet been read waits in
the reorder's skid buffer, and the reorder lowers ``ro_fft_advance`` before the
skid buffer can overflow. The ring fills only when the consumer holds
``ro_sink_ready`` low, so only the consumer's backpressure can hold the
pipeline. While the consumer accepts one sample per cycle, ``ro_fft_advance``
stays 1 for any sequence of sizes.

Transforms leave in the order in which they entered. For a range job
(``job == JobRange``) only bins ``bin_start`` to ``bin_start + bin_count - 1``
are read. ``bin_count`` must be at least 1 and ``bin_start + bin_count`` must
not exceed N. Every other job reads all N bins.

Output scaling and protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each 24-bit output part becomes 16 bits before it is stored::

    out = sat16(rhe(x, out_shift))

where ``sat16`` clamps to [-32,768, 32,767] and ``out_shift`` (0 to 8) comes
from the descriptor. Every sample in which either part clamps is counted by one
pulse on ``ro_host_saturate``, including samples outside a range window,
because the conversion comes before the ring. The stored word is the ``sample_t`` (I in bits
15 to 0) with seven SECDED check bits. When a sample is read for output, a
single-bit error is corrected and counted on ``ro_host_ecc_single``. Entries
outside a range window are never read, so their errors are not counted. A double-bit error is counted on
``ro_host_ecc_double`` and sets ``ecc_error`` in that sample's tag, and the
sample's data is then undefined.

A pulse on ``host_ro_inject[0]`` arms a single-bit error and on
``host_ro_inject[1]`` a double-bit error. The next sample written to the ring
after the arming cycle (the lower stream position when two are written in one
cycle) is stored with bit 0 (single) or bits 0 and 1 (double)
of its 39-bit codeword inverted, and the request is then disarmed. If both are
requested, the double-bit error is injected.

Output tag
~~~~~~~~~~

.. list-table:: xform_tag_t
   :header-rows: 1

   * - Field
     - Value
   * - ``job``, ``frame``, ``channel``, ``index``, ``aux``
     - copied from the transform descriptor
   * - ``bin``
     - natural frequency bin k of this sample
   * - ``size``
     - size code n
   * - ``shift_total``
     - FFT shift plus ``out_shift``, the power of two by which the output is
       smaller than the DFT
   * - ``overflow``
     - OR of the overflow flags of every sample of the transform
   * - ``ecc_error``
     - double-bit error detected on this sample
   * - ``first``, ``last``
     - first and last sample that this transform sends

Reorder ports
~~~~~~~~~~~~~

.. list-table:: mrs_reorder
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - as for the FFT
   * - ``ro_fft_advance``
     - out
     - logic
     - advance enable of the FFT and of its input path, a flop
   * - ``fft_ro_data``, ``fft_ro_tag``, ``fft_ro_desc``
     - in
     -
     - FFT output
   * - ``ro_sink_valid``
     - out
     - logic
     - output sample valid
   * - ``ro_sink_ready``
     - in
     - logic
     - consumer accepts
   * - ``ro_sink_sample``
     - out
     - ``sample_t``
     - 16-bit I and Q
   * - ``ro_sink_tag``
     - out
     - ``xform_tag_t``
     - output tag
   * - ``host_ro_inject``
     - in
     - logic [1:0]
     - arm a single (bit 0) or double (bit 1) error
   * - ``ro_host_saturate``
     - out
     - logic
     - one pulse per sample clamped to 16 bits
   * - ``ro_host_ecc_single``
     - out
     - logic
     - one pulse per corrected read
   * - ``ro_host_ecc_double``
     - out
     - logic
     - one pulse per uncorrectable read

``ro_sink_*`` is a valid/ready handshake. Once ``ro_sink_valid`` is 1 it stays
1 with the same sample and tag until accepted. The output stream carries at most
one sample per cycle and none of a transform's output waits for a later
transform.

Reset
-----

Reset clears every control state of the FFT and the reorder, empties the ring
and the descriptor FIFO and drops every transform in flight. While reset is
asserted ``ro_fft_advance`` and ``ro_sink_valid`` are 0. Memory contents are
not cleared, and no output depends on them until they are written again.

Formal proof
------------

``make formal`` proves with SymbiYosys that every sample accepted by the FFT
leaves it exactly once, at the same stream position, with its tag and with the
descriptor of its own transform. It checks the sample flow of the reorder up to
a bounded depth. The
proofs run on reduced builds of the same RTL, which you select with parameters
of ``mrs_fft`` and ``mrs_reorder``. The shipped build keeps the defaults, and
the unit testbench runs every reduced build against the model (see Reduced
builds in simulation).

.. list-table:: mrs_fft parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Proof value
     - Meaning
   * - ``LogMaxSize``
     - 12
     - 4
     - log2 of the largest transform, an even value from 4 to 12
   * - ``DescEntries``
     - ``mrs_pkg::DescFifoEntries``
     - 8
     - entries of the descriptor FIFO

With ``LogMaxSize`` 4 the pipeline keeps chain positions S4 to S6 as its
positions 0 to 2 (section Chain). Position 0 is a radix-2 butterfly with a
delay of 8 in a RAM line and a 16-point twiddle table, position 1 is one
R2\ :sup:`2` pair that ends in the eighth-turn rotator, and sizes 8 and 16 are
accepted. The latency is 34 advancing cycles. In the numbering of the build,
the first active position of a size-n transform is
``(LogMaxSize + 1 - n) >> 1`` and the FFT shift sums the schedule entries of
the tag up to position ``LogMaxSize / 2``.

The harness ``mrs_fft_flow_fv`` leaves ``ro_fft_advance``, the data, the tag
and the reset free in every cycle. It assumes only that reset is asserted in
the first cycle and that the input follows the rules of the FFT ports section.
It gives the followed slot a descriptor with every bit set and every other slot
a descriptor of zeros. The FFT stores and forwards descriptors without reading
them, apart from the ``fft_shift`` field it fills in, so a descriptor paired
with the wrong transform shows up as a wrong value on the followed one.

The properties are one-expression assertions in the bound checker
``mrs_fft_flow_chk``. The checker follows one input slot, which the prover
picks at any advancing cycle after reset, whether the slot holds a valid sample
or not. Exactly ``Latency`` advancing cycles later the output slot must carry
the same valid, first and last flags, size and schedule. Every output slot is
therefore the input slot of one latency earlier, so a valid sample is neither
lost, duplicated nor invented, keeps its place in the stream and leaves within
the latency.

For the descriptors the checker keeps one bit per advancing cycle of the
latency and two cycles beyond, set where a valid first sample entered. The
descriptor FIFO must push when such a sample leaves the input register and pop
when it reaches the output register, hold one descriptor for every first sample
in between and keep the followed descriptor at the place from its head that
equals the number of first samples ahead of the followed one. The checker reads
the FIFO's counts, output stage and RAM for this.

.. list-table:: Properties of mrs_fft_flow_chk
   :header-rows: 1

   * - Assertion
     - Statement
     - Proof
   * - ``a_flow_slot_tag``
     - the followed slot leaves after ``Latency`` advancing cycles with its
       flags, size and schedule
     - ``fft_flow``
   * - ``a_flow_fill_ahead``
     - the fill counter is never behind the age of the followed slot, which
       makes the slot property inductive
     - ``fft_flow``
   * - ``a_flow_first_in``
     - a descriptor is pushed exactly when a valid first sample leaves the
       input register
     - ``fft_flow``
   * - ``a_flow_first_out``
     - a descriptor is popped exactly when a valid first sample reaches the
       output register, ``Latency`` - 1 advancing cycles after it entered
     - ``fft_flow``
   * - ``a_flow_first_apart``
     - two valid first samples are at least 8 advancing cycles apart
     - ``fft_flow``
   * - ``a_flow_slot_desc``
     - a followed first sample leaves with the descriptor it entered with,
       ``fft_shift`` filled in
     - ``fft_flow_desc``
   * - ``a_flow_desc_count``
     - the FIFO holds one descriptor for every valid first sample between the
       push and the pop
     - ``fft_flow_desc``
   * - ``a_flow_desc_ready``
     - the FIFO has a descriptor at its output whenever one is popped
     - ``fft_flow_desc``
   * - ``a_flow_desc_staged``
     - the FIFO output is valid while a first sample is in the last 4 advancing
       cycles before its pop
     - ``fft_flow_desc``
   * - ``a_flow_desc_settled``
     - 3 advancing cycles after the last pop the output stage holds the first
       two descriptors, or all if there are fewer, and no RAM read is in flight
     - ``fft_flow_desc``
   * - ``a_flow_desc_fifo``
     - the FIFO level, RAM count, addresses and output stage agree
     - ``fft_flow_desc``
   * - ``a_flow_desc_ahead``
     - while the followed first sample is inside, the number of descriptors
       ahead of its own equals the number of first samples ahead of it
     - ``fft_flow_desc``
   * - ``a_flow_desc_mark``
     - the followed descriptor is in the input register, at that place in the
       FIFO or in the output register, by the age of its sample
     - ``fft_flow_desc``
   * - ``a_flow_track_age``
     - the age of the followed slot is from 1 to ``Latency``
     - ``fft_flow_desc``
   * - ``a_flow_first_own``
     - a followed first sample has its own bit set
     - ``fft_flow_desc``

Both proofs run on the 16-point build and are unbounded. ``fft_flow`` runs abc
pdr. ``fft_flow_desc`` runs k-induction of depth 10 with smtbmc and yices. It
takes ``a_flow_first_in``, ``a_flow_first_out`` and ``a_flow_first_apart`` as
assumptions, cuts the sample pipeline at its last stage and leaves out the two
slot properties, all of which ``fft_flow`` proves, so together the two proofs
cover every assertion of the table. The descriptor properties need
k-induction, because abc pdr does not close them.

The FFT proofs leave out the sample values and the overflow flag, which the
testbenches check against the model, and the full-size build, whose stage count
and delays come from the same generate loop with larger values.

In simulation the same checker is bound to every ``mrs_fft``. There it follows
slots picked by a fixed LFSR, about one in four of the advancing cycles in
which it is free, and it also runs the implication form of each property.

Reorder proof
~~~~~~~~~~~~~

.. list-table:: mrs_reorder parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Proof value
     - Meaning
   * - ``LogMaxSize``
     - 12
     - 3
     - log2 of the largest transform
   * - ``Entries``
     - ``mrs_pkg::ReorderEntries``
     - 16
     - ring entries, a power of two of at least twice the largest transform

The region store keeps at least eight records whatever the ring size, because
it holds back a margin of four. In the proof build the ring holds two 8-point
regions, so the third transform already wraps around it.

The harness ``mrs_reorder_flow_fv`` leaves the FFT output, ``ro_sink_ready`` and
the reset free. It assumes the FFT output follows the input rules of the FFT
ports section, that sizes are 8 points and that every range window keeps the
rule of the reorder section. It also sets ``host_ro_inject`` to 0. The bound
checker ``mrs_reorder_flow_chk`` follows one transform from its first input
sample to its last output sample and one sample of it, both picked by the
prover. The harness gives that sample a marked value and every other sample
the value 0, and names only the followed transform (``frame``, ``channel``,
``index``, ``aux``), leaving 0 in the others. The reorder steers samples by
their tags and descriptors alone, so other values reach no further control.

.. list-table:: Properties of mrs_reorder_flow_chk and the harness
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_ro_flow_no_phantom``
     - no sample leaves while no transform is inside
   * - ``a_ro_flow_scaled``
     - the followed sample reaches the scaler output four cycles after it is
       taken
   * - ``a_ro_flow_once``
     - the followed transform sends the bin of the followed sample at most once
   * - ``a_ro_flow_tag``
     - that bin carries the transform's job, frame, channel, index, aux and size
   * - ``a_ro_flow_sample``
     - that bin carries the scaled value of the followed sample and no ECC error
   * - ``a_ro_flow_leaves``
     - the transform's last sample comes after that bin exactly when the window
       keeps it
   * - ``a_only_followed_marked``
     - no other output sample carries the mark or data that was never written
       (harness only)

``reorder_flow_bmc34`` checks these with abc bmc3 for 34 cycles from reset.
The first transform can enter 3 cycles after reset and its first output sample
can leave 29 cycles after reset, so the check covers the first outputs of the
first transform only, and the ring is not wrapped within the bound. The third
transform is the first to wrap the 16-entry ring and the fifth the second, and
the first output of the fifth cannot leave before about cycle 61.
A window across the two halves of the ring is not possible in this build,
because every 8-point region fills one half. The bound is the proof's own and
is not a property of the design.

The time of abc bmc3 grows by a factor of about 1.5 to 2 for each cycle past
the first output, so the depth of two wraps is out of reach. abc pdr does
not close these properties either, on this build or on a build with
16-point transforms and a 32-entry ring, where a window can cross the ring
halves. At commit 4f90bcc abc bmc3 took 54 s for the 34th cycle alone, and
abc pdr stalled at frame 21 on this build and at frame 28 on the larger one,
each after 5 minutes of processor time.

A second harness, ``reorder_sample``, drives the reorder alone from free
inputs and tries to prove the same by k-induction with helper invariants over
the ring pointers and the followed sample. It does not close within the time
limit of ``make formal`` and runs by name only. The verification chapter,
section Reorder sample proof, gives its state.

In simulation the checker follows about one transform in four and a sample
picked by its LFSR, with the real sample values. It stops comparing data after
the first ``host_ro_inject`` pulse, because a double-bit error leaves the data
undefined.

Reduced builds in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench of the FFT and reorder builds each reduced size of the
proofs again and compares every FFT output sample and every reorder output
sample and tag field with the model. The model keeps its full-size schedule,
and the testbench moves the entries to the positions of the build as the
sequencer does (section Chain).

.. list-table:: Reduced builds in make test
   :header-rows: 1

   * - Group
     - Build
     - Stream
   * - ``reduced``
     - ``mrs_fft`` of 16 points with 8 descriptor entries, ``mrs_reorder`` of
       16 points with 32 ring entries
     - 240 mixed 8- and 16-point transforms, ready and 40 % ready, range
       windows across the ring halves and the ring end over four passes of
       the ring, a long consumer stall
   * - ``reduced8``
     - ``mrs_fft`` of 16 points with 8 descriptor entries, ``mrs_reorder`` of
       8 points with 16 ring entries
     - 240 8-point transforms, ready and 40 % ready, range windows at the first
       and last bins and across the transform halves, a long consumer stall

You run the proofs from the repository root with ``make formal``. It runs
``sby`` on every ``dv/formal/*.sby`` file except ``reorder_sample``,
``FORMAL_JOBS`` (half of ``JOBS``, at least 1) at a time, each within
``FORMAL_TIMEOUT`` (600) seconds,
and prints every result with its engine and depth. You run
``reorder_sample`` by name (``make formal FORMAL_PROOFS=reorder_sample``).
Each file holds one task. The target fails unless every
proof reports PASS. A time-out, an undecided proof, a missing result, a proof
with no assertion left or a bounded abc bmc3 run that stopped short of its depth
counts as a failure. This version of sby cannot convert the counterexample
traces of abc pdr, so you rerun a failing property with abc bmc3 or smtbmc in
bmc mode to see the trace.

Known limits
------------

The fields of ``fft_ro_tag`` other than ``valid`` come from delay lines that
are not reset, so after reset they are undefined until the pipeline has filled
once. The reorder reads them only with ``valid`` set. ``make gate
BLOCK=mrs_fft`` holds every input at zero, ``ro_fft_advance`` included, so the
output tag register keeps its reset value and the check passes. In a
gate-level run of the 16-point netlist in which ``ro_fft_advance`` rose as
reset was released, those fields were unknown for 33 cycles while ``valid``
stayed known and 0. That run is not kept. A zero tag sent until the fill count is done
would keep the fields known, but it made ``fft_flow`` take 437 and 603 s in two
runs, against 170 and 175 s without it, and the second run passed the 600 s
limit of ``make formal``. The tag of every invalid sample cannot be cleared
instead, because ``mrs_fft_flow_chk`` follows the tags of invalid slots too.

Two parts of the pipeline were checked once outside the repository, and no
make target repeats these checks:

* The RAM delay line was compared with a shift register by a bounded proof of
  16 steps at a length of 6.
* The shared round-and-clamp stage of the complex multiplier was proved equal
  to the separate stages it replaced, with Yosys and at one resolution. The
  same proof for the W8 rotator was undecided after 900 s.

The FFT testbench compares every output of every size with the model, and
these parts with it.
