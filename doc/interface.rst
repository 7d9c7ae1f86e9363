Interface
=========

``mrs_top`` takes the decimated samples of the front end, is controlled
through an APB4 register port with one interrupt, and writes and reads the
radar cubes and the detection list in system memory through an AXI4 master.
Everything that you can see at these ports is specified here. The FFT and
reorder units have their own port tables in the chapter on the FFT pipeline.

Ports
-----

The block has one clock of 400 MHz and one reset. Every port except ``rst_n``
is synchronous to ``clk``, and the design chapter, section Timing
constraints, gives the input and output delays that the block is timed
against. The Reset column gives the value of an output while the internal
reset is asserted (see Reset). An output without a reset value is qualified
by a valid or ready signal of its own interface, and you must not use it
while that signal is 0. Only ``apb_pready`` and ``apb_pslverr`` depend
combinationally on inputs (``apb_psel``, ``apb_penable`` and ``apb_pwrite``).
Every other output is driven from a flop or is constant.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Reset
     - Meaning
   * - ``clk``
     - in
     - 1
     -
     - clock
   * - ``rst_n``
     - in
     - 1
     -
     - asynchronous active-low reset
   * - ``irq``
     - out
     - 1
     - 0
     - level interrupt, the OR of the enabled bits of ``IRQ_STATUS``

.. list-table:: Front end
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_valid``
     - in
     - 1
     - one sample on every lane
   * - ``fe_i``
     - in
     - ``IngestNumLanes`` x 16
     - in-phase sample per lane, two's complement, lane l in bits 16 l + 15
       to 16 l (``fe_i[l]``)
   * - ``fe_q``
     - in
     - ``IngestNumLanes`` x 16
     - quadrature sample per lane, packed as ``fe_i``
   * - ``fe_frame_start``
     - in
     - 1
     - one-cycle pulse that starts a frame
   * - ``fe_chirp_start``
     - in
     - 1
     - one-cycle pulse that starts a chirp
   * - ``fe_tx_slot``
     - in
     - 4
     - TX slot of the chirp, sampled with ``fe_chirp_start``

.. list-table:: Host port (APB4 slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Reset
     - Meaning
   * - ``apb_psel``
     - in
     - 1
     -
     - select
   * - ``apb_penable``
     - in
     - 1
     -
     - access phase
   * - ``apb_pwrite``
     - in
     - 1
     -
     - write
   * - ``apb_paddr``
     - in
     - 16
     -
     - byte address
   * - ``apb_pwdata``
     - in
     - 32
     -
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     -
     - write strobes, ignored, so every write writes the whole word
   * - ``apb_pprot``
     - in
     - 3
     -
     - protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - none
     - read data, qualified by ``apb_pready`` in a read
   * - ``apb_pready``
     - out
     - 1
     - 0
     - ready
   * - ``apb_pslverr``
     - out
     - 1
     - 0
     - error response, 1 only together with ``apb_pready``

.. list-table:: Memory port (AXI4 master)
   :header-rows: 1

   * - Channel
     - Outputs (reset 0)
     - Inputs
   * - AW
     - ``axi_awid`` (4), ``axi_awaddr`` (64), ``axi_awlen`` (8), ``axi_awsize``
       (3), ``axi_awburst`` (2), ``axi_awlock``, ``axi_awcache`` (4),
       ``axi_awprot`` (3), ``axi_awqos`` (4), ``axi_awvalid``
     - ``axi_awready``
   * - W
     - ``axi_wdata`` (256), ``axi_wstrb`` (32), ``axi_wlast``, ``axi_wvalid``
     - ``axi_wready``
   * - B
     - ``axi_bready``
     - ``axi_bid`` (4), ``axi_bresp`` (2), ``axi_bvalid``
   * - AR
     - ``axi_arid`` (4), ``axi_araddr`` (64), ``axi_arlen`` (8),
       ``axi_arsize`` (3), ``axi_arburst`` (2), ``axi_arlock``,
       ``axi_arcache`` (4), ``axi_arprot`` (3), ``axi_arqos`` (4),
       ``axi_arvalid``
     - ``axi_arready``
   * - R
     - ``axi_rready``
     - ``axi_rid`` (4), ``axi_rdata`` (256), ``axi_rresp`` (2),
       ``axi_rlast``, ``axi_rvalid``

The widths in parentheses are in bits (1 where none is given). Every output of
the port is 0 while the internal reset is asserted, and a payload output has no
meaning while its valid is 0. Every burst is INCR with a size of 32 bytes
(``axsize`` = 5), ID 0, lock 0, cache 4'b0011, protection 0 and QoS 0, so every
response carries ID 0. Every write beat has all 32 strobes set. Write bursts
have one or two beats (see Memory formats), and read bursts have at most 16
beats, as the chapters on detection and angle processing describe. No burst
crosses a 512-byte boundary, so none crosses a 4 KiB boundary. At most 128
write bursts and 32 read bursts are outstanding. ``axi_bready`` and
``axi_rready`` rise at the third clock edge after ``rst_n`` rises, one edge
after the internal reset ends (see Reset), and never drop, because read space
is reserved when a burst is issued.

A write burst raises ``axi_awvalid`` and the ``axi_wvalid`` of its first beat
in the same cycle, so write data never comes before its address. The slave
can take AW and W in either order, and the next burst is offered only when
both the address and the last beat of the previous one have been taken. The
block ignores ``axi_bid`` and ``axi_rid`` and gives each write response and
each read beat to the oldest outstanding burst of its channel. Because every
burst has ID 0, the slave must return B responses and R bursts in the order
of the addresses, as AXI requires for one ID.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Values
     - Meaning
   * - ``FftLogMaxSize``
     - 12
     - 4, 6, 8, 10 or 12
     - log2 of the largest transform of both pipelines
   * - ``AngleLogMaxAzimuth``
     - 8
     - 3 to 8
     - log2 of the largest azimuth transform
   * - ``IngestNumLanes``
     - 16
     - 4, 8 or 16
     - receive lanes of the ingest, and the width of ``fe_i`` and ``fe_q``
       in samples

A build with any other value reports an error at elaboration. This chapter
describes the block at the default parameters. Smaller values serve only the
reduced ``mrs_top`` of the netlist test in the design chapter (section
Top-level test on a netlist) and the test of the stage-shift fields on a
reduced build in the verification chapter (section Test plan).

The Doppler, azimuth and elevation transforms run on the same pipelines as
the range transform, so a reduced build also lowers the largest profile sizes
in the table below, and the commit check refuses a set that exceeds them (see
Registers). A size whose default reset value is above the largest value of
the build resets to that largest value instead, so a reduced build comes out
of reset with a valid set. Frames that start before the first commit use this
reset set of the build. With ``FftLogMaxSize`` at 8 and
``AngleLogMaxAzimuth`` at 3, for example, ``ANGLE_CTRL`` resets to
0x0000_0330 and ``CHIRP_PROFILE`` keeps its default reset value. A build with
fewer lanes refuses a lane mask with a bit at or above ``IngestNumLanes``. At
the default parameters the limits and reset values are those of the shadowed
profile table, and no other field or limit depends on the parameters.

.. list-table:: Profile sizes that follow the parameters
   :header-rows: 1

   * - Field
     - Largest value
     - Reset value
   * - ``RANGE_LOG_SIZE`` n
     - ``FftLogMaxSize``
     - 8, or ``FftLogMaxSize`` when smaller
   * - ``BIN_COUNT`` K
     - 2\ :sup:`FftLogMaxSize`
     - 2\ :sup:`n` with n at its reset value
   * - ``LOG_LOOPS``
     - 9, or ``FftLogMaxSize`` when smaller
     - 4
   * - ``AZIMUTH_LOG_SIZE``
     - ``AngleLogMaxAzimuth``, or ``FftLogMaxSize`` when smaller
     - 6, or the largest value when smaller
   * - ``ELEVATION_LOG_SIZE``
     - 5, or ``FftLogMaxSize`` when smaller
     - 3

Front end
---------

A frame begins with ``fe_frame_start``. Each chirp begins with
``fe_chirp_start`` and ``fe_tx_slot``, followed by N cycles with ``fe_valid``
set. Every lane is sampled on ``fe_valid``, and only the lanes in the frame's
lane mask are stored. Any two ``fe_valid`` cycles must be at least 8 cycles
apart (the first at cycle t, the next at t + 8 or later), whatever chirp they
belong to, because the datapath takes two lanes per cycle. The first
``fe_chirp_start`` of a frame must come at least 8 cycles after its
``fe_frame_start``. A ``fe_chirp_start`` 1 to 7 cycles after it breaks this
rule, and whether it is then taken as the first position or ignored and counted
in ``EXTRA_CHIRPS`` is not specified. While ``CTRL.ENABLE`` is 0 every
front-end input is ignored. A write to ``ENABLE`` acts on the inputs from the
cycle after its access cycle, so an input in the access cycle itself is taken
or ignored by the old value.

Clearing ``ENABLE`` in the middle of a frame pauses the front end and does
not end the frame. The frame stays in range processing, a chirp in progress
stays open, and both continue with the inputs that come once ``ENABLE`` is
set again. The frame ends as usual after its T x L positions, at the next
``fe_frame_start`` or on ``END_FRAME``. ``END_FRAME`` acts whatever
``ENABLE`` holds, so to stop in the middle of a frame, write ``END_FRAME``
with ``ENABLE`` at 0. The chirp in progress is then dropped as SHORT and the
positions not reached count as MISSING.

The chirps of a frame arrive loop by loop. The block counts chirp positions:
position p belongs to loop ``p / T`` and its TX slot comes from
``fe_tx_slot``. The channel index of lane rank r (the position of the lane
among the set bits of the lane mask, counted from bit 0) in TX slot t is
v = t x R + r, where R is the number of lanes in the mask. A frame has T x L
chirp positions.

A chirp ends at its Nth valid. Valids after the Nth and before the next
``fe_chirp_start`` are discarded and counted in ``EXTRA_SAMPLES``, and the
chirp is kept. A chirp is dropped when one or more of these causes apply to
it:

* the next chirp-buffer half in turn is still in use at its
  ``fe_chirp_start``, because the halves alternate and a chirp never takes
  the other half (cause NO_BUFFER),
* the next ``fe_chirp_start``, ``fe_frame_start`` or an ``END_FRAME`` command
  comes before its Nth valid (cause SHORT),
* its TX slot is T or above, or equals the TX slot of an earlier chirp of
  the same loop (cause TX_SLOT),
* one of its valids up to its Nth valid or its cut comes less than 8 cycles
  after the valid before it (cause SPACING). The valid before it can belong
  to the same chirp, to the previous chirp, or be an extra or discarded
  valid, and every ``fe_valid`` seen while ``CTRL.ENABLE`` is 1 since reset
  counts. The first valid of a chirp 7 cycles after the last valid of the
  previous chirp therefore drops the new chirp, and the previous chirp is
  kept,
* the frame ends before its position is reached (cause MISSING, one count per
  missing position).

A dropped chirp counts once in ``CHIRPS_DROPPED`` and raises
``IRQ_STATUS.CHIRP_DROP``, and every cause that applies to it is recorded in
``DROP_CAUSE``. A short chirp with a TX slot of T or above, for example, sets
both SHORT and TX_SLOT, and a chirp that finds no free half also records any
of the other causes. The causes point to different faults (buffer load,
front-end timing, TX-slot set-up), so no cause hides another from the host.

For TX_SLOT, every earlier chirp of the loop counts, whether it was stored or
dropped, and the cause therefore depends only on the sequence of
``fe_tx_slot`` values. The earlier chirp keeps its range tiles. A slot that no
chirp of the loop carried stays clear in the frame's chirp map, and the
Doppler pass uses zero for it.

A frame ends after its T x L chirp positions, at the next ``fe_frame_start``,
or on ``CTRL.END_FRAME``, whichever comes first. A dropped or missing chirp
leaves its range tiles unwritten and is recorded in the frame's chirp map, so
the Doppler pass uses zero in its place and the list header marks the frame.
A ``fe_chirp_start`` beyond the T x L positions of a frame, or outside a frame,
is ignored and counted in ``EXTRA_CHIRPS``. Every valid that belongs to no
chirp is discarded and counted in ``EXTRA_SAMPLES``: valids beyond the Nth,
valids outside a frame and valids after an ignored chirp-start. A valid in the
same cycle as ``fe_chirp_start`` is the first sample of the new chirp, and a
valid in the same cycle as ``fe_frame_start`` belongs to the new frame and to
no chirp. A frame-start in the cycle of a chirp's Nth valid therefore cuts
that chirp short (cause SHORT) and the valid is counted in
``EXTRA_SAMPLES``. A ``fe_chirp_start`` in the same cycle as
``fe_frame_start`` is ignored and counted in ``EXTRA_CHIRPS``, and the valids
that follow it are counted in ``EXTRA_SAMPLES``.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses in the 64 KiB
space of ``apb_paddr``.

.. list-table:: Address map
   :header-rows: 1

   * - Byte addresses
     - Contents
   * - 0x0000 to 0x0028
     - control and status
   * - 0x0100 to 0x0144, 0x0150 to 0x0188
     - shadowed profile
   * - 0x0200 to 0x0254
     - counters
   * - 0x4000 to 0x7FFC
     - range window banks
   * - 0x8000 to 0x8FFC
     - Doppler window banks
   * - 0x9000 to 0x9FFC
     - calibration banks, channels 0 to 191 of each
   * - 0xA000 to 0xAFFC
     - virtual-array map banks, channels 0 to 191 of each

Every other address is unmapped, 0x0148 and 0x014C included. An access
whose address is unmapped or not word-aligned, a write to a read-only
register and a write to a table bank that is busy return ``apb_pslverr`` and
change nothing. No other access returns ``apb_pslverr``, so a read of
``ERR_INJECT``, a read of a busy bank, a write of 0 to ``COMMIT`` and a write
to any counter complete normally. A read that returns ``apb_pslverr`` has
``apb_prdata`` at 0. Bits outside the fields of a register or table entry
are reserved. A write ignores them and a read returns 0.

Writes take effect at the end of the access cycle in which ``apb_pready``
is 1. A register access completes in its first access cycle, except a
profile write, which is a write to a shadow register or to ``COMMIT``. A
profile write always takes one wait state and completes in its second access
cycle, or later when it meets a frame-start (see Requests that meet). A table
read takes at most one wait state, whatever the units read at the time, and a
table write never waits.

Access codes: RW read and write, RO read only, WO write only (reads 0), W1C
write 1 to clear, W1S write 1 to set, WC any write clears, SH shadowed (taken
by a frame only after a commit). A read of a shadow register returns the
value last written to it, not the profile of a frame in flight.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D52_5350
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - major [31:16], minor [15:0]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ENABLE [0]; END_FRAME [8], write 1 to end the frame in range
       processing, reads 0; ABORT_POST [9], write 1 to abort the frame in
       post-processing, reads 0
   * - 0x00C
     - ``COMMIT``
     - W1S
     - 0
     - PENDING [0]: write 1 to commit the shadow set
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - RANGE_ACTIVE [0], a frame is in range processing; POST_ACTIVE [1], a
       frame is in post-processing; FRAMES_LIVE [3:2], frames that hold a
       descriptor slot (0 to 3)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - see the interrupt table
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x01C
     - ``BANK_BUSY``
     - RO
     - see text
     - range window [1:0], Doppler window [7:4], calibration [11:8], array
       map [15:12], one bit per bank
   * - 0x020
     - ``ERR_INJECT``
     - WO
     - 0
     - SINGLE [0], DOUBLE [1], CHIRP_BUFFER [4], REORDER_0 [5], REORDER_1 [6]
   * - 0x024
     - ``FRAME_NUMBER``
     - RO
     - 0
     - number of the last frame started
   * - 0x028
     - ``ABORTED_FRAME``
     - RO
     - 0
     - number of the last frame aborted, while waiting or in post-processing

``COMMIT.PENDING`` is set by writing 1 and cleared when a frame-start takes
the shadow set, when the set is refused, and by any write to a shadow
register. A host therefore writes every shadow register it wants to change and
then sets ``COMMIT``. A frame-start without a pending commit keeps the profile
of the previous frame. A frame uses the set it took at its frame-start in
every phase, post-processing included, so a later commit never changes a
frame in flight. ``END_FRAME`` ends the frame in range processing as
described under Front end. It acts only while a frame takes input, from its
``fe_frame_start`` until its last position or the next ``fe_frame_start``.
At any other time it has no effect and counts nothing, for example after the
last position of a frame that is still in range processing. ``ABORT_POST``
aborts the frame in post-processing as described under Errors, and has no
effect when no frame is in its Doppler, CFAR and peak or angle pass. Because
``CTRL`` is one RW word, write ``END_FRAME`` and ``ABORT_POST`` together with
``ENABLE`` set, or the same write stops the front end.

``FRAME_NUMBER`` reads 0 both after reset and after the first frame-start,
because frames are numbered from 0 (see Memory formats). The number is 32
bits wide and wraps from 2\ :sup:`32` - 1 to 0.

``STATUS`` follows the descriptor slots with a fixed delay. In the cycles
below, t is the cycle of a ``fe_frame_start`` that is taken, b the cycle of
the B handshake that ends a frame's range processing, and h the cycle of the
B handshake of a list header. A read sees the new value when its access
cycle is the cycle given or later.

.. list-table:: ``STATUS`` timing
   :header-rows: 1

   * - Field
     - Sets
     - Clears
   * - RANGE_ACTIVE
     - t + 5
     - b + 6, when no other frame is in range processing
   * - POST_ACTIVE
     - b + 7 when the frame's Doppler pass starts at once, otherwise h + 7
       with h the header handshake of the frame before it
     - h + 6
   * - FRAMES_LIVE
     - counts the new frame from t + 5
     - drops the frame from b + 6 (range-only frame) or h + 6

A frame aborted while waiting hands its slot to the new frame, so
FRAMES_LIVE does not change, and a frame that is not taken changes no field.
When a frame waits behind the frame in post-processing, POST_ACTIVE reads 0
in cycle h + 6 only. ``IRQ_STATUS.FRAME_DONE`` reads 1 from b + 7 (range-only
frame) or h + 7, so a host that sees FRAME_DONE also sees the frame gone from
``STATUS``.

The other words that a frame-start changes follow it in the same way. For a
``fe_frame_start`` in cycle t, taken or not, ``FRAME_NUMBER`` reads its
number from t + 4. When the frame-start takes or refuses a pending commit,
``COMMIT`` reads 0 from t + 5, and a refusal shows in ``CONFIG_ERRORS`` and
``IRQ_STATUS.CONFIG_ERROR`` from t + 6. When it aborts a waiting frame,
``ABORTED_FRAME`` reads the number of that frame from t + 4, and
``FRAMES_ABORTED`` and ``IRQ_STATUS.FRAME_OVERRUN`` show the abort from
t + 6. An ``ABORT_POST`` command that acts in cycle c and aborts a frame
shows in ``ABORTED_FRAME`` from c + 1 and in ``FRAMES_ABORTED`` and
FRAME_OVERRUN from c + 3.

A write to ``ERR_INJECT`` arms an error for the next word written to each
selected buffer (the chirp buffer, the reorder ring of pipeline 0 or 1) after
the write. SINGLE inverts bit 0 of the 39-bit codeword and DOUBLE bits 0 and
1, and DOUBLE wins if both are set. The register always reads 0. A buffer
holds at most one armed error. A second write that selects a buffer before its
armed error has been used adds no error, and the armed error becomes DOUBLE if
either write set DOUBLE. An error is found and counted only when its word is
read. A reorder ring never reads the samples outside the range-bin window of a
range transform, and the chirp buffer never reads the samples that a dropped
chirp wrote (see the ingest chapter), so an error that lands on one of them is
not counted.

.. list-table:: Interrupts (``IRQ_STATUS`` and ``IRQ_ENABLE`` bits)
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - FRAME_DONE
     - a frame's list header has its write response, or every range write of
       a range-only frame has its response
   * - 1
     - CHIRP_DROP
     - a chirp is dropped or missing
   * - 2
     - AXI_WRITE_ERROR
     - a write response is not OKAY
   * - 3
     - AXI_READ_ERROR
     - a read response is not OKAY
   * - 4
     - ECC_DOUBLE
     - a double-bit error is read from a protected buffer
   * - 5
     - LIST_OVERFLOW
     - a frame finds more than 4,096 peaks
   * - 6
     - FRAME_OVERRUN
     - a frame is aborted, while waiting or by ``ABORT_POST``
   * - 7
     - CONFIG_ERROR
     - a committed set is refused
   * - 8
     - ECC_SINGLE
     - a single-bit error is corrected
   * - 9
     - FFT_OVERFLOW
     - a transform clamps
   * - 10
     - EXTRA_SAMPLES
     - a valid is discarded and counted in ``EXTRA_SAMPLES``, or a
       chirp-start is ignored and counted in ``EXTRA_CHIRPS``

An event sets its bit in ``IRQ_STATUS`` whatever ``IRQ_ENABLE`` holds, so
setting the enable of a bit that is already set raises ``irq``. A W1C write
and a new event on the same bit in the same cycle leave the bit set. ``irq``
is a flop that follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later. A
write to either register with access cycle a changes the register from
a + 1 and ``irq`` from a + 2, and an event that sets a bit raises ``irq``
one cycle after the bit reads 1.

Every event of a frame sets its bit and updates its counter before the
frame's FRAME_DONE is raised, so a host that handles FRAME_DONE finds the
frame's errors already recorded. This includes an error response to the list
header itself. It raises AXI_WRITE_ERROR at least two cycles before
FRAME_DONE and counts in ``AXI_WRITE_ERRORS``, but the header cannot carry it
in its own bit 50.

A chirp-start outside a frame with no valids after it sets
``IRQ_STATUS.EXTRA_SAMPLES`` and counts one ``EXTRA_CHIRPS``, and the
``EXTRA_SAMPLES`` counter does not change.

.. list-table:: Shadowed profile (all RW and SH)
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x100
     - ``LANE_MASK``
     - 0x0000_000F
     - MASK [15:0], lanes stored
   * - 0x104
     - ``CHIRP_PROFILE``
     - 0x0000_0438
     - RANGE_LOG_SIZE n [3:0] (3 to 12), TX_SLOTS T [7:4] (1 to 12),
       LOG_LOOPS [11:8] (4 to 9)
   * - 0x108
     - ``RANGE_BINS``
     - 0x0100_0000
     - BIN_START [11:0], BIN_COUNT K [28:16] (8 to 4,096, a multiple of 8)
   * - 0x10C
     - ``GROUP``
     - 0x0003_0010
     - GROUP_CHIRPS G [11:0], GROUP_COUNT [28:16]
   * - 0x110
     - ``RANGE_SCHEDULE``
     - 0x0008_0000
     - stage shifts S0 [1:0] to S6 [13:12] (0 to 2, positions as in the
       FFT chapter, section Chain), OUT_SHIFT [19:16] (0 to 8)
   * - 0x114
     - ``DOPPLER_SCHEDULE``
     - 0x0008_0000
     - as ``RANGE_SCHEDULE``
   * - 0x118
     - ``AZIMUTH_SCHEDULE``
     - 0x0008_0000
     - as ``RANGE_SCHEDULE``
   * - 0x11C
     - ``ELEVATION_SCHEDULE``
     - 0x0008_0000
     - as ``RANGE_SCHEDULE``
   * - 0x120
     - ``INGEST_CTRL``
     - 0x0000_0001
     - DC_ENABLE [0], RANGE_WINDOW_ENABLE [1], DOPPLER_WINDOW_ENABLE [2],
       BLANK_ENABLE [3], BLANK_THRESHOLD [31:16]
   * - 0x124
     - ``TABLE_SELECT``
     - 0
     - RANGE_WINDOW_BANK [0], DOPPLER_WINDOW_BANK [5:4], CALIBRATION_BANK
       [9:8], ARRAY_MAP_BANK [13:12]
   * - 0x128
     - ``CFAR_CTRL``
     - 0x0000_0002
     - MODE [0] (0 cell averaging, 1 ordered statistic), DOPPLER_ENABLE [1]
   * - 0x12C
     - ``CFAR_RANGE_WINDOW``
     - 0x0008_0208
     - TRAIN [5:0] (1 to 32), GUARD [11:8] (0 to 8), RANK [22:16] (1 to
       2 x TRAIN)
   * - 0x130
     - ``CFAR_RANGE_OFFSET``
     - 0x0000_0300
     - OFFSET [15:0], unsigned Q8.8
   * - 0x134
     - ``CFAR_DOPPLER_WINDOW``
     - 0x0008_0208
     - as ``CFAR_RANGE_WINDOW``
   * - 0x138
     - ``CFAR_DOPPLER_OFFSET``
     - 0x0000_0300
     - as ``CFAR_RANGE_OFFSET``
   * - 0x13C
     - ``ANGLE_CTRL``
     - 0x0000_0360
     - ENABLE [0], AZIMUTH_LOG_SIZE [7:4] (3 to 8), ELEVATION_LOG_SIZE [11:8]
       (3 to 5)
   * - 0x140
     - ``PHASE_STEP``
     - 0
     - STEP [23:0], round(2\ :sup:`24` / (T x L))
   * - 0x144
     - ``FRAME_CTRL``
     - 0x0000_0001
     - POST_ENABLE [0]: run the Doppler, detection and angle passes
   * - 0x150, 0x154
     - ``RANGE_CUBE_BASE_0``
     - 0
     - address [31:12] in the low word, [63:32] in the high word
   * - 0x158, 0x15C
     - ``RANGE_CUBE_BASE_1``
     - 0
     - as above
   * - 0x160, 0x164
     - ``RANGE_CUBE_BASE_2``
     - 0
     - as above
   * - 0x168, 0x16C
     - ``DOPPLER_CUBE_BASE``
     - 0
     - as above
   * - 0x170, 0x174
     - ``LIST_BASE_0``
     - 0
     - as above
   * - 0x178, 0x17C
     - ``LIST_BASE_1``
     - 0
     - as above
   * - 0x180
     - ``DDM_CTRL``
     - 0x0000_0120
     - ENABLE [0] (1 for a DDM frame), LOG_BANDS m [6:4] (1 to 4, M =
       2\ :sup:`m` sub-bands), TX_COUNT T [11:8] (1 to 12, below M)
   * - 0x184
     - ``DDM_BANDS_LO``
     - 0
     - bands B0 [3:0] to B7 [31:28], band b\ :sub:`t` of transmitter t in
       bits 4 t + 3 to 4 t
   * - 0x188
     - ``DDM_BANDS_HI``
     - 0
     - bands B8 [3:0] to B11 [15:12], band b\ :sub:`t` of transmitter t in
       bits 4 t - 29 to 4 t - 32

Bits [11:0] of every base register read 0. Every base resets to 0, so write
the bases and commit them before the first frame. A frame with
``POST_ENABLE`` at 0 is a range-only frame: it is done when every write of
its range cube has its response, ``FRAME_DONE`` is raised then, and no list
is written. The reset profile is 4 lanes, 256 points, 3 TX slots and 16
loops with all 256 bins kept, groups of 16 chirps, DC removal on, both
windows off, no FFT shift and an output shift of 8, in TDM mode. It names
bank 0 of every table, so bank 0 stays busy until a committed set names other
banks. Load a window into bank 1, name it in ``TABLE_SELECT`` with the window
enabled and commit, and bank 0 becomes free from the next frame on.

A pending commit is checked at the frame-start that would take it. The set is
refused, ``CONFIG_ERRORS`` counted and ``IRQ_STATUS.CONFIG_ERROR`` raised, and
the previous profile kept, when any of these holds (R is the number of lanes in
the mask, N = 2\ :sup:`n`, L = 2\ :sup:`LOG_LOOPS`):

* a field is outside its range above, or above the largest size of a
  reduced build (see Parameters), or the lane mask is 0 or has a bit at or
  above ``IngestNumLanes``, where the fields of ``DDM_CTRL`` and the band
  table count only in a DDM set and ``TX_SLOTS`` only in a TDM set,
* R x N > 16,384, or G x R x N > 16,384, or G = 0,
* G x GROUP_COUNT differs from T x L,
* BIN_START + K > N, or K x L > 65,536,
* a stage shift field is 3,
* ``POST_ENABLE`` and ``ANGLE_CTRL.ENABLE`` are set and the populated rows
  of the named array-map bank (the distinct rows of its enabled entries)
  times the azimuth size exceed 4,096.
* the GUARD of ``CFAR_DOPPLER_WINDOW`` is floor((L - 1) / 2) or more, so
  the cyclic Doppler window has no training cell (L = 16 with GUARD 7 or 8).
* ``DDM_CTRL.ENABLE`` is set and the set breaks a limit of a DDM frame, as
  the chapter on Doppler-division MIMO gives in section Profile. In a DDM
  frame T is 1 and V is R in the rules above, whatever ``TX_SLOTS`` holds, so
  the range of ``TX_SLOTS`` is not checked. The K x L rule is replaced by
  K x L / M <= 65,536, and the Doppler window rule takes L / M in place of L.

The Doppler window rule holds whatever ``POST_ENABLE`` and
``CFAR_CTRL.DOPPLER_ENABLE`` hold, like the field ranges. A Doppler window
whose GUARD + TRAIN reaches past floor((L - 1) / 2) is not refused. It uses
fewer training cells per side, as the detection chapter gives in section
CFAR.

A refused set stays in the shadow registers and ``COMMIT.PENDING`` reads 0,
so a second commit of the same set is refused again at the next frame-start.
Correct the fields and commit once more. Setting ``COMMIT`` while it is
pending leaves it pending.

G must divide T x L, so no chirp group is shorter than the others. The host
chooses G as the largest divisor of T x L with G x R x N <= 16,384. Note that
a smaller G can drop chirps at a change of profile: when a frame of short
chirps follows a frame of long ones, its second group needs the half that
still holds the last group of the long frame, and that group takes G x R x N /
2 cycles of the pipelines. A chirp that finds no free half is dropped with
cause NO_BUFFER, even though the load of either frame is low.

.. list-table:: Counters (WC, reset 0)
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0x200
     - ``CHIRPS_STORED``
     - chirps stored for range processing, every chirp of a frame that is not
       dropped
   * - 0x204
     - ``CHIRPS_DROPPED``
     - chirps dropped or missing
   * - 0x208
     - ``DROP_CAUSE``
     - sticky causes NO_BUFFER [0], SHORT [1], TX_SLOT [2], SPACING [3],
       MISSING [4], every cause of every dropped chirp (any write clears)
   * - 0x20C
     - ``EXTRA_SAMPLES``
     - discarded valids that belong to no chirp
   * - 0x210
     - ``EXTRA_CHIRPS``
     - ignored chirp-starts
   * - 0x214
     - ``AXI_WRITE_ERRORS``
     - write responses not OKAY
   * - 0x218
     - ``AXI_READ_ERRORS``
     - read beats with a response not OKAY
   * - 0x21C, 0x220
     - ``FIRST_WRITE_ERROR_ADDR``
     - burst address of the first failing write since the count was cleared,
       low and high word
   * - 0x224, 0x228
     - ``FIRST_READ_ERROR_ADDR``
     - address of the first failing read burst since the count was cleared
   * - 0x22C
     - ``ECC_SINGLE``
     - corrected single-bit errors
   * - 0x230
     - ``ECC_DOUBLE``
     - double-bit errors
   * - 0x234
     - ``FFT_OVERFLOWS``
     - transforms that clamped
   * - 0x238
     - ``OUTPUT_SATURATIONS``
     - output samples of every transform (range, Doppler, azimuth and
       elevation) with a part clamped to 16 bits at the output conversion,
       those outside the range-bin window included
   * - 0x23C
     - ``FRAMES_DONE``
     - frames that raised FRAME_DONE
   * - 0x240
     - ``FRAMES_ABORTED``
     - frames aborted
   * - 0x244
     - ``CONFIG_ERRORS``
     - refused commits
   * - 0x248
     - ``LIST_OVERFLOWS``
     - frames whose list was truncated at 4,096 records
   * - 0x24C
     - ``BUSY_CYCLES_0``
     - cycles in which pipeline 0 took a valid input sample
   * - 0x250
     - ``BUSY_CYCLES_1``
     - the same for pipeline 1
   * - 0x254
     - ``BLANKED_SAMPLES``
     - lane samples of stored chirps changed by interference blanking

Counters saturate at 2\ :sup:`32` - 1. A clearing write and an event in the
same cycle leave the counter at the count of that event, which is 1 for a
single event and the blanked samples of one chirp for ``BLANKED_SAMPLES``. A
read returns the value before any event of the same cycle.

``FIRST_WRITE_ERROR_ADDR`` captures the burst address of the first failing
write after ``AXI_WRITE_ERRORS`` was last cleared, and keeps it until the next
write to ``AXI_WRITE_ERRORS``. That write sets the address to 0 and re-arms the
capture, and a failing write counted in the same cycle is captured as the first
of the new count. A write to either word of ``FIRST_WRITE_ERROR_ADDR`` sets
both words to 0 and does not re-arm the capture, so they read 0 until
``AXI_WRITE_ERRORS`` is cleared and another write fails.
``FIRST_READ_ERROR_ADDR`` and ``AXI_READ_ERRORS`` work the same way.

.. list-table:: Table windows (RW)
   :header-rows: 1

   * - Address
     - Table
     - Banks
     - Entry
   * - 0x4000 + 0x2000 x b + 4 x k
     - range window, k = 0 to 2,047
     - 2
     - coefficient [17:0], unsigned, 1.0 = 2\ :sup:`17`
   * - 0x8000 + 0x400 x b + 4 x k
     - Doppler window, k = 0 to 255
     - 4
     - coefficient [17:0], as above
   * - 0x9000 + 0x400 x b + 4 x v
     - channel calibration, v = 0 to 191
     - 4
     - real [15:0], imaginary [31:16], signed, 1.0 = 2\ :sup:`14`
   * - 0xA000 + 0x400 x b + 4 x v
     - virtual-array map, v = 0 to 191
     - 4
     - azimuth position [7:0], elevation row [12:8], ENABLE [31]

Addresses of channels 192 to 255 in the calibration and array-map banks are
unmapped. After reset every array-map entry reads 0 (disabled) until it is
written, so the populated rows of a bank are always defined. The windows are
symmetric and only their first half is stored: sample n of an N-point chirp
is multiplied by coefficient ``min(n, N - 1 - n)``. Table contents are not
reset.

A bank is busy while it is named by a live frame whose remaining phases still
use that table, by the profile that the next frame-start would keep, or by a
pending committed set. The calibration and array-map banks of a frame stay
busy until its angle pass has ended, even though the angle unit copies them
at the start of the pass. A frame that is aborted during its CFAR and peak pass
still runs its angle pass to drop its records, so its calibration and
array-map banks stay busy until that pass has drained. A write to a busy bank
returns ``apb_pslverr`` and is dropped. Reads are always allowed. The host
loads a free bank, names it in ``TABLE_SELECT`` and commits. ``BANK_BUSY``
shows the busy banks, and after reset it reads 0x1111 because the reset
profile names bank 0 of every table. The banks of a committed set are busy
from the cycle after the access cycle of the ``COMMIT`` write. A bank that
nothing else names reads free again as follows, with t, b and h the cycles
defined for the ``STATUS`` timing:

* the banks of the kept profile that a frame-start in cycle t replaces, from
  t + 5,
* the range window bank of a frame, from b + 6,
* the Doppler window bank of a frame, once its Doppler pass has ended, and
  the calibration and array-map banks of a frame with the angle pass, once
  that pass has ended, and at the latest from h + 6. A frame without the
  angle pass holds no calibration or array-map bank.

A table write is checked against the banks as ``BANK_BUSY`` shows them in its
access cycle, so a write whose access cycle comes when its bank reads free is
taken.

Memory formats
--------------

Every structure lives in system memory at a base that is aligned to 4 KiB. A
cube element is 32 bits with I in bits 15 to 0 and Q in bits 31 to 16, both
two's complement. The byte at address a of a beat is carried on bits
8 x (a mod 32) + 7 to 8 x (a mod 32) of the data bus, so the element at byte
offset 4 x j of a beat is in bits 32 x j + 31 to 32 x j, and a header or
record beat has its bit 0 at the lowest byte address. In the
formulas, k is the kept range bin (0 to K - 1, the bin BIN_START + k of the
transform), v the channel, l the loop, d the Doppler bin in natural order
(0 to L - 1), and V = T x R.

.. list-table::
   :header-rows: 1

   * - Structure
     - Byte address
     - Written as
   * - Range cube
     - base + (((k / 16) x V + v) x L + l) x 64 + (k mod 16) x 4
     - one 2-beat burst per tile of one chirp and channel (see Range tiles)
   * - Range-Doppler cube
     - base + (((k x L / 8 + d / 8) x V + v) x 8 + d mod 8) x 4
     - one single-beat burst per 8 Doppler bins of one range bin and channel
   * - Detection list
     - base + 32 x (1 + i) for record i, header at base
     - one beat per record, then the header

A range cube spans K\ :sub:`16` x V x L x 4 bytes from its base, with
K\ :sub:`16` = 16 x ceil(K / 16), the range-Doppler cube spans K x V x L x 4
bytes, and a list spans at most 32 x 4,097 bytes.

Range tiles
~~~~~~~~~~~

Tile t of a range transform holds the kept bins k = 16 t to 16 t + 15 of one
chirp and channel in the 64 bytes that start at the address of bin 16 t. It
is written as one 2-beat INCR burst with all 32 strobes set in both beats.
Beat 0 carries bins 16 t to 16 t + 7 and beat 1 bins 16 t + 8 to 16 t + 15,
bin 16 t + j in bits 32 x (j mod 8) + 31 to 32 x (j mod 8). The tiles of a
transform are written in order of t.

K is a multiple of 8. When K mod 16 is 8, the last tile of every transform,
t = (K - 8) / 16, is a partial tile that holds only the 8 bins 16 t to
16 t + 7. It is written exactly like a full tile, as one 2-beat burst at the
same address with all strobes set, and its beat 1 is all zero, so element
positions 8 to 15 of a partial tile read 0 in memory. At N = 8 the only kept
window is BIN_START = 0 and K = 8, and every range transform writes one
partial tile. A frame therefore writes every byte of the K\ :sub:`16` x V x L
x 4 bytes of its range cube, except the tiles of dropped and missing chirps,
which are not written.

The Doppler pass reads the range cube in address order from its base, as
K\ :sub:`16` x V x L / 128 read bursts of 16 beats, each at a 512-byte
boundary. The bins of block b and channel v are the L tiles from
(b x V + v) x L x 64, so every partial tile is read whole, beat 1 included.
The data of positions 8 to 15 of a partial tile is not used, and it makes no
Doppler transform (see the chapter on the Doppler pass and detection,
section Doppler pass). A read error on such a beat is still reported like an
error on any other beat of the pass (see Errors), so it counts in
``AXI_READ_ERRORS`` and sets bit 51 of the frame's list header. The angle
gathers read only the range-Doppler cube, whose format does not depend on
K mod 16.

Each of the three descriptor slots owns one range cube, so slot s writes at
``RANGE_CUBE_BASE_s``. A taken frame holds the lowest-numbered free slot, or
the slot of the waiting frame that it aborts (see Errors), from its
frame-start until it is done or aborted. Detection lists alternate between
``LIST_BASE_0`` and ``_1`` for each frame that starts its Doppler pass,
beginning with ``LIST_BASE_0`` after reset, so a frame aborted while waiting
never takes the base of the newest complete list. The range-Doppler cube has
one base. The frame number counts from 0 after reset every frame-start seen
while ``ENABLE`` is 1, taken or not, and is taken into the descriptor. The list
header gives the slot, so the host finds the range cube of every listed frame.

.. list-table:: List header (one 256-bit beat)
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - frame number
   * - 44:32
     - detection count (0 to 4,096)
   * - 47:45
     - 0
   * - 48
     - list overflow, more peaks than 4,096
   * - 49
     - frame aborted
   * - 50
     - write error in the frame
   * - 51
     - read error in the frame
   * - 52
     - double-bit ECC error in the frame
   * - 53
     - chirps dropped or missing in the frame
   * - 54
     - FFT overflow in the frame
   * - 55
     - interference blanking changed a sample of a stored chirp of the frame
   * - 57:56
     - descriptor slot of the frame (0 to 2), which names its range cube
   * - 63:58
     - 0
   * - 95:64
     - dropped and missing chirps in the frame
   * - 127:96
     - peaks beyond 4,096
   * - 159:128
     - lane samples of the frame's stored chirps changed by blanking,
       saturating at 2\ :sup:`32` - 1
   * - 255:160
     - 0

.. list-table:: Detection record (one 256-bit beat)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - range bin (BIN_START + k)
   * - 31:16
     - Doppler bin d (0 to L - 1), the resolved bin in a DDM frame
   * - 47:32
     - map value, unsigned Q8.8 log2 of the integrated power
   * - 63:48
     - range-direction CFAR statistic, unsigned Q8.8
   * - 79:64
     - first peak, azimuth bin (0 to A - 1, A the azimuth size)
   * - 95:80
     - first peak, elevation bin (0 to E - 1, E the elevation size)
   * - 127:96
     - first peak, power of its elevation bin (re\ :sup:`2` + im\ :sup:`2`,
       unsigned)
   * - 143:128
     - second peak, azimuth bin
   * - 159:144
     - second peak, elevation bin
   * - 191:160
     - second peak, power
   * - 192
     - ``READ_ERROR``, a gather beat of this record had a read error
   * - 193
     - ``FIRST_VALID``, the first peak is reported
   * - 194
     - ``SECOND_VALID``, the second peak is reported
   * - 198:195
     - ``ROTATION`` s\ :sup:`*` of a DDM frame's cell, 0 in a TDM frame
   * - 255:199
     - 0

Records are written in the order of the CFAR range pass, by Doppler bin and
then by range bin. The angle fields and bits 192 to 194 are defined in the
chapter on angle processing, and they are 0 in a frame without the angle
pass, and so are the fields of a peak that is not reported. The header is
written after every record of its list has its write response, and
``IRQ_STATUS.FRAME_DONE`` follows the header's own response. The same holds
for the frame's cubes, because the Doppler pass and the CFAR and peak pass
each end only when every write of the frame has its response. When
FRAME_DONE is raised, every range tile, range-Doppler and list write of the
frame therefore has its write response, and so has every range tile of a
range-only frame.

The header of a frame aborted by ``ABORT_POST`` has bit 49 set, a count of 0,
bit 48 clear and bits 127:96 at 0. Its frame number, slot, dropped chirps
(bit 53 and bits 95:64) and blanked samples (bit 55 and bits 159:128) are
those of a complete frame. Bits 50 to 52 and 54 record every event of the
frame up to its header, before and after the command. Bit 54 is therefore set
when any transform of the frame clamped (range, Doppler, azimuth or
elevation), including one that was already issued and drained after the
command, and bits 50 to 52 include the errors of the frame's post-processing
before the command. LIST_OVERFLOW is raised and ``LIST_OVERFLOWS`` counted
when the CFAR and peak pass of a frame ends with more than 4,096 peaks, unless
the frame was aborted before that. A frame aborted after that pass has ended,
while its angle pass still runs, has therefore counted its overflow, although
its header has bit 48 clear.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Chirp dropped or missing
     - counted once, every cause recorded, CHIRP_DROP raised, tiles
       unwritten, zero used by the Doppler pass, no blanked sample counted,
       header bit 53
   * - Write response SLVERR or DECERR
     - counted, first address captured in response order, AXI_WRITE_ERROR
       raised, header bit 50, processing continues, the write not retried
   * - Read response SLVERR or DECERR
     - counted per beat, first burst address captured, AXI_READ_ERROR raised,
       the beat used as zero, header bit 51, processing continues, and in an
       angle gather the record's ``READ_ERROR`` bit set
   * - SECDED single-bit error
     - corrected, counted, ECC_SINGLE raised
   * - SECDED double-bit error
     - counted, the sample's tag marked and its data undefined, ECC_DOUBLE
       raised, header bit 52
   * - FFT clamp
     - the transform's tag marked, counted per transform, FFT_OVERFLOW raised,
       header bit 54
   * - More than 4,096 peaks
     - list truncated, counted, LIST_OVERFLOW raised, header bit 48
   * - Frame-start with no free slot and a waiting frame
     - the waiting frame aborted, no header, counted, number held in
       ``ABORTED_FRAME``, FRAME_OVERRUN raised
   * - Frame-start with no free slot and no waiting frame
     - the new frame not taken, its chirps dropped with cause NO_BUFFER
   * - ``ABORT_POST`` during a frame's post-processing
     - frame aborted, header bit 49, counted, number held in
       ``ABORTED_FRAME``, FRAME_OVERRUN raised
   * - Committed set breaks a limit
     - refused, previous profile kept, counted, CONFIG_ERROR raised
   * - APB access to an unmapped address, a read-only register or a busy bank
     - PSLVERR, no effect

Range processing never loses a frame because post-processing is behind. A
frame holds its slot in three phases: range processing, from its frame-start
until every range transform of its chirps has left the pipelines and every
range write has its response; waiting, for a frame with ``POST_ENABLE`` set,
until its Doppler pass starts; and post-processing, from the start of its
Doppler pass until its list header has its write response. A range-only
frame is done at the end of its range processing and never waits. The
Doppler pass of the oldest waiting frame starts once the previous frame in
post-processing is done, 5 cycles after its list header has its write
response, so at most one frame is in post-processing at a time and every
AXI write belongs to the frame in whose phase it is issued.

Every frame-start is decided in one cycle. At the ports, a ``fe_frame_start``
in cycle t sees a frame as done, or as waiting, when the write response (B
handshake) that ends its range processing or its list header came in cycle
t - 1 or earlier. A response in cycle t itself is seen by the next
frame-start only. The decision is made in cycle t + 3. The Doppler pass of a
frame starts in cycle b + 5 when it starts at once, or in cycle h + 5 when it
waits behind the frame before it, with b and h the handshakes defined for the
``STATUS`` timing. The decision is:

* When a slot is free, the new frame takes the lowest-numbered free slot.
* When no slot is free and a frame is waiting, the waiting frame is aborted
  and the new frame takes its slot and range cube. If two frames are
  waiting, the older one is aborted. A frame whose Doppler pass starts in
  the cycle of the decision is not waiting. The aborted frame has no work
  queued or in flight, writes no list and no header, and releases its table
  banks at once. ``FRAMES_ABORTED`` counts it, ``ABORTED_FRAME`` takes its
  number and FRAME_OVERRUN is raised. It raises no FRAME_DONE.
* When no slot is free and no frame is waiting, which needs two frames in
  range processing at once (the third slot holds the frame in
  post-processing), the new frame is not taken and its chirps are dropped
  with cause NO_BUFFER.

The frame in post-processing is never aborted by a frame-start, so below the
shortest post-processing period the block completes one frame per
post-processing time, and it is always the newest frame that was waiting.
The design chapter, section Frame period, gives that period and the minimum
frame period below which a frame can be refused.

Writing 1 to ``CTRL.ABORT_POST`` aborts the frame in its Doppler, CFAR and
peak or angle pass, for example to give up a frame whose post-processing
falls behind because memory answers slowly. The
command acts in the cycle after the access cycle in which its write
completes, and the requests that meet it below are counted from that cycle.
No new transform of it is issued, transforms already issued drain normally,
and its list header is written with bit 49 set and a count of 0 once that
work has drained. A CFAR and peak pass that has no transforms runs to its
end, so records found before or after the command can still be written to
the list. The count of 0 tells the host to ignore them. ``FRAMES_ABORTED``
counts it, ``ABORTED_FRAME`` takes its number, FRAME_OVERRUN is raised at the
command, and FRAME_DONE follows the header's response as for any frame. The
command cannot cancel an AXI transaction, so the header waits until every
read and write that the frame has issued is answered, and only a reset
recovers from a memory that never answers. The command has no effect on a
frame in range processing or waiting, on a frame that has moved on to its
header, or when no frame is in post-processing, and nothing is counted then.

A frame without the angle pass moves on to its header in the fifth cycle after
the last write response of the frame, or later if its CFAR and peak pass has
not ended by then. A command that acts in the cycle of that response or in
the four cycles after it therefore still aborts the frame, and the header
carries bit 49 and a count of 0 although every record was written. A frame
with the angle pass moves on when that pass has ended, which can be before
its last records have their responses, and a command that acts while the
frame waits for them has no effect.

A frame that is not taken has no chirp positions. Every ``fe_chirp_start``
after its frame-start and before the next ``fe_frame_start`` or ``END_FRAME``
is one NO_BUFFER drop, whatever T x L is, and the frame counts no MISSING
chirps and no ``EXTRA_CHIRPS``. It keeps the profile of the last frame taken,
so its chirps still end at their Nth valid, record TX_SLOT against that
profile's T in loops of T chirp-starts from the frame-start, update the lane
means and count their extra valids as usual. A pending commit waits for the next frame-start
that is taken.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Frame-start and a profile write
     - the write completes in the first cycle after its first access cycle
       that has no ``fe_frame_start`` in the four cycles before it. A write
       whose first access cycle is the cycle of ``fe_frame_start`` or one of
       the four cycles after therefore waits with ``apb_pready`` low until the
       frame has taken its set, and the frame-start sees the registers as they
       were before the write. A write that completes in the cycle of
       ``fe_frame_start`` counts as written before that frame-start. Every
       ``fe_frame_start`` holds a profile write in this way, also one that is
       ignored because ``ENABLE`` is 0
   * - Frame-start in the cycle after the access cycle of ``END_FRAME``
     - the frame in range processing ends and the new frame starts
   * - ``END_FRAME`` and ``ABORT_POST`` in one ``CTRL`` write
     - each acts as it does alone, because the frame that takes input is never
       the frame in its Doppler, CFAR and peak or angle pass
   * - ``END_FRAME`` and other front-end inputs in the cycle after its
       access cycle
     - the command acts first. A valid that would be the Nth of a chirp cuts
       it short (cause SHORT) and counts in ``EXTRA_SAMPLES``, and a
       ``fe_chirp_start`` is ignored and counts in ``EXTRA_CHIRPS``
   * - Frame-start and a write to ``CTRL.ENABLE`` in its access cycle
     - the frame-start is taken when ``ENABLE`` was 1 before the write and
       ignored when it was 0
   * - W1C write or counter clear and a new event on the same bit
     - the event wins (the bit stays set, the counter reads the count of the
       event, 1 for a single event)
   * - APB read of a counter and an event
     - the read returns the value before the event
   * - Events of two sources, or two events of one counter
     - each event sets its own bit and is counted. A counter adds every
       event of the cycle, for example single-bit errors of the chirp buffer
       and of both reorder rings
   * - ``ERR_INJECT`` write and a buffer write
     - the error goes to the next buffer write after the register write
   * - Write to a table bank and a change of ``BANK_BUSY``
     - the write is refused exactly when a read of ``BANK_BUSY`` in its
       access cycle would show its bank busy. A frame-start never makes a free
       bank busy, because it takes either the pending set or the profile of
       the frame before, and the banks of both are busy already
   * - Ingest writes and the two range read ports on one chirp-buffer half
     - cannot meet, because a half is never written while it is being read
   * - Both range read ports on one chirp-buffer bank
     - one waits and no data is lost. The first read of a slot goes first,
       otherwise the port that waited last goes first
   * - Both pipelines writing the detection map
     - cannot meet, because the banks differ by range bin parity
   * - Write to a word of ``FIRST_WRITE_ERROR_ADDR`` or
       ``FIRST_READ_ERROR_ADDR`` and a failing response of its kind counted
       in the same cycle
     - the response is captured when the capture is armed, that is when no
       address is held since the count was last cleared. Otherwise both
       words read 0
   * - Write to a table bank and a unit read of the same bank
     - cannot meet, because a unit reads only banks that ``BANK_BUSY`` shows
       busy, and a write to a busy bank is refused
   * - Read of a table bank and a unit read of the same bank
     - the unit read goes first and the APB read takes one wait state
   * - Two AXI writes to one address
     - within a frame every address is written once. A later frame writes a
       range cube, the range-Doppler cube or a list again only after every
       write of the earlier frame to it has its response, so memory holds the
       later frame's data
   * - AXI read and write of one address
     - cannot meet. The Doppler pass reads a range cube, and the angle pass
       the range-Doppler cube, only after every write of that cube has its
       response
   * - Regions that overlap
     - the block does not check the bases. Writes of different structures or
       frames to one address can then reach memory in either order, and a
       read can return either value
   * - Frame-start and a pending commit, or a refused set
     - the decision uses the set as described under Registers. A frame that
       is not taken leaves the commit pending for the next frame-start that
       is taken
   * - Frame-start and a frame becoming done
     - the frame's slot counts as free when the B handshake that ends the
       frame came at least one cycle before ``fe_frame_start``, and its
       FRAME_DONE is raised as usual
   * - Frame-start in cycle t and the start of a Doppler pass in cycle t + 3
     - the frame whose pass starts is in post-processing and is not aborted.
       If no other frame is waiting and no slot is free, the new frame is not
       taken
   * - Frame-start and the last range write response of a frame
     - the frame is waiting (or done, if range-only) and can be aborted (or
       its slot taken) when that B handshake came at least one cycle before
       ``fe_frame_start``, and is still in range processing otherwise
   * - Frame-start in cycle t and ``ABORT_POST`` acting in cycle t + 3
     - both take effect. The frame-start never aborts the frame in
       post-processing, and the command never touches a waiting frame or the
       new one. When both abort a frame, ``ABORTED_FRAME`` shows the
       command's abort one cycle after the frame-start's (from t + 5, after
       the frame-start's from t + 4) and ends with the number of the frame
       aborted by the command, and ``FRAMES_ABORTED`` counts both from
       t + 6. At any other offset each abort is reported at the cycles
       given under Registers, and ``ABORTED_FRAME`` ends with the number of
       the abort reported last
   * - ``ABORT_POST`` and the start of a Doppler pass (the command acts in
       cycle b + 5 or h + 5)
     - the frame whose pass starts in that cycle is aborted. A command that
       acts one cycle earlier has no effect on that frame
   * - ``ABORT_POST`` on a frame already aborted
     - no effect, nothing counted
   * - ``ABORT_POST`` and the last write response of a frame without the
       angle pass
     - the frame is aborted, as it is when the command acts up to four cycles
       after that response
   * - FRAME_OVERRUN, header and FRAME_DONE of one frame
     - a frame aborted while waiting raises FRAME_OVERRUN after the
       frame-start that aborts it and has no header. A frame aborted by
       ``ABORT_POST`` raises FRAME_OVERRUN after the command, then writes its
       header, and raises FRAME_DONE after the header's response

Reset
-----

``rst_n`` resets the whole block. It is asserted asynchronously and released
through a two-flop synchronizer, so the internal reset ends two clock edges
after ``rst_n`` rises. While the internal reset is asserted, ``apb_pready``,
``apb_pslverr``, ``irq`` and every AXI output are 0, and the front-end inputs
are ignored. An APB access that starts in the first cycles after reset waits
with ``apb_pready`` low until the internal reset has ended, and then completes
as an access whose setup phase is the first cycle after it, and so does an
access that is in progress when ``rst_n`` is asserted and is held by the
requester through the reset. When ``rst_n`` rises in cycle R, the first cycle
out of reset is R + 2, and such a register access completes in cycle R + 3 and
such a profile write in cycle R + 4. Reset returns every
register to its reset value, drops every frame and transform in flight and
every outstanding AXI transaction, so the memory system must be reset with the
block. Table and buffer contents are not cleared, and nothing is read from them
before it is written again.
