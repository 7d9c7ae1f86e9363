Unit interfaces
===============

The units of ``mrs_top`` talk through the port groups below. Types are those of
``mrs_pkg``. A stream is a valid/ready handshake: the payload is transferred in
a cycle where both are 1, and once valid is 1 it stays 1 with a stable payload
until the transfer. A pulse is 1 for one cycle per event. Port names follow
source_destination_meaning, with unit abbreviations ``fe`` (front end),
``ing`` (ingest), ``seq`` (sequencer), ``fft``, ``ro`` (reorder), ``cw`` (cube
writer), ``dr`` (Doppler reader), ``nci``, ``cfar``, ``pk`` (peak grouping),
``ang`` (angle) and ``host``. Ports of the two pipelines carry the pipeline
number after the unit (``seq_fft0_data``).

The FFT and reorder ports are given in the chapter on the FFT pipeline. The
units instantiated at the top are the ingest, the sequencer, two FFT and
reorder pairs, one sink router per pipeline, the cube writer, the Doppler
reader, the NCI, the CFAR, the peak grouping, the angle unit and the host port.

Frame descriptors
-----------------

The sequencer holds ``NumFrameSlots`` descriptor slots and exports them to
every unit as ``seq_frames`` (an array of ``frame_desc_t``) with
``seq_frame_numbers`` (32 bits each), ``seq_frame_cubes`` (the range cube
base of each slot, which is the slot number, because every slot owns one
range cube) and ``seq_frame_lists`` (the list base, set when the frame starts
its Doppler pass). A tag or job names its frame by slot.
A slot's contents do not change while any transform, tile or record of that
frame is in flight, so a unit may read the fields it needs whenever it sees
the slot number.

Ingest
------

.. list-table:: mrs_ingest
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``fe_*``
     - inputs
     - front-end ports of ``mrs_top``
   * - ``host_ing_enable``
     - level
     - ``CTRL.ENABLE``
   * - ``host_ing_end_frame``
     - pulse
     - ``CTRL.END_FRAME``
   * - ``ing_seq_frame_start``
     - pulse
     - an accepted frame-start
   * - ``seq_ing_frame_slot``, ``seq_ing_frame_valid``
     - level
     - slot of the frame in range processing, shown exactly two cycles
       after ``ing_seq_frame_start`` (Ingest, section Frame-start answer)
   * - ``ing_seq_frame_end``
     - pulse
     - the frame in range processing ended (positions done, frame-start or
       ``END_FRAME``), with ``ing_seq_missing`` chirp positions missing (0
       for a frame cut before the ingest reads the frame-start answer, and
       not read by the sequencer). Jobs of the frame's last half can follow
       this pulse, so the sequencer expects R range transforms for every
       stored chirp.
   * - ``ing_seq_chirp_map_*``
     - pulse with loop, TX slot
     - a chirp of the frame was stored
   * - ``ing_seq_blanked``, ``ing_seq_blanked_frame``
     - count [14:0] and slot
     - lane samples of one stored chirp changed by blanking (0 to 16,384),
       for the list header, in one cycle after the chirp's last sample is
       written. The count of a chirp comes before the range jobs of its half.
   * - ``ing_seq_job``
     - stream of ``range_job_t``
     - one range transform per stored chirp and lane of a closed half, in slot
       order, ``last_of_half`` on the last
   * - ``seq_ing_read0_*``, ``seq_ing_read1_*``
     - stream of half and slot
     - read request for one channel slot on read port 0 or 1
   * - ``ing_seq_read0_*``, ``ing_seq_read1_*``
     - stream of ``sample_t`` with last
     - the N samples of the requested slot, in order, one per cycle when ready
   * - ``ing_host_window_*``
     - read port
     - range window coefficient request (bank, index) and data two cycles
       later
   * - ``host_ing_inject``
     - pulse [1:0]
     - arm a chirp-buffer error
   * - ``ing_host_event``
     - pulses
     - chirp events of ``host_event_t``

A half is freed when both read ports have completed the slot marked
``last_of_half`` and every earlier slot of the half.

Sequencer
---------

.. list-table:: mrs_sequencer
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``host_seq_profile``
     - level ``frame_desc_t``
     - the shadow set
   * - ``host_seq_commit_pending``, ``host_seq_profile_valid``
     - level
     - commit pending and the result of the limit check of the current set
   * - ``seq_host_commit_taken``, ``seq_host_commit_refused``
     - pulse
     - the frame-start took or refused the pending set
   * - ``host_seq_abort_post``
     - pulse
     - ``CTRL.ABORT_POST``, one cycle after the APB write completes
   * - ``seq_host_frame_number``, ``seq_host_aborted_frame``
     - level [31:0]
     - ``FRAME_NUMBER`` and ``ABORTED_FRAME``
   * - ``seq_host_bank_busy``
     - level [15:0]
     - banks named by live frames and by the kept profile, ``BANK_BUSY``
       layout
   * - ``seq_frames``, ``seq_frame_numbers``
     - level
     - descriptor slots
   * - ``seq_fft0_*``, ``seq_fft1_*``
     - FFT input
     - pipeline input mux, see the FFT ports. The tag schedule holds the
       stage shifts by position of the build (FFT chapter, section Chain)
   * - ``ro0_fft_advance``, ``ro1_fft_advance``
     - level
     - advance enables of the pipelines
   * - ``dr_seq0_*``, ``dr_seq1_*``, ``ang_seq0_*``, ``ang_seq1_*``
     - streams (valid, ready, ``sample_t`` data, first, last, ``xform_desc_t``
       desc)
     - Doppler and angle transform inputs of pipeline 0 and 1, offered only
       when the whole transform is on chip, then one sample per cycle while
       ready. The size and schedule follow from the descriptor's job and
       frame: L and the Doppler schedule, A and the azimuth schedule, or E and
       the elevation schedule
   * - ``cw_seq_pending``
     - level [2:0]
     - writes of a frame slot accepted by the cube writer and not yet
       answered
   * - ``seq_dr_*``, ``seq_cfar_*``, ``seq_ang_*``, ``seq_cw_header_*``
     - commands
     - phase starts of the frame in post-processing and the list header
   * - ``seq_ang_start``, ``seq_ang_frame``, ``seq_ang_abort``
     - pulse, slot and level
     - start of the angle pass, its frame, and that frame's abort
   * - ``ang_seq_done``
     - pulse
     - the angle pass has ended: its last record was taken by the cube
       writer, or after an abort everything in flight has drained
   * - ``seq_host_event``
     - pulses
     - frame events of ``host_event_t``

The post-processing source of a pipeline is its Doppler stream or its angle
stream. The two are never active at once, and if both offer a first sample in
one cycle the Doppler stream goes first. A Doppler transform of an aborted
frame is read at full rate and dropped. An angle transform always runs, also
after an abort, so every transform that the angle unit offers returns its
outputs and the unit can tell when its pass has drained.

A frame-start is decided in one cycle, the cycle after ``ing_seq_frame_start``.
The new frame takes the lowest-numbered free slot, and a slot whose frame is
done in that cycle counts as free. When no slot is free, it takes the slot of
the older waiting frame. A frame waits when it has ``POST_ENABLE`` set, its
range work has drained and its writes are answered, and its Doppler pass has
not started, so a frame whose Doppler pass starts in the decision cycle does
not wait. The waiting frame has nothing queued or in flight, so the slot is
reloaded at once, its banks are released, and the frame raises
``frame_aborted`` in the next cycle with its number in
``seq_host_aborted_frame``. It has no list header and raises no
``frame_done``. When no slot is free and no frame waits, the frame is not
taken and ``seq_ing_frame_valid`` stays low.

``host_seq_abort_post`` aborts the frame in its Doppler, CFAR and peak or angle
pass, or the frame whose Doppler pass starts in that cycle. The command has no
effect on a frame already aborted, on a waiting frame, or on a frame writing
its header. When it meets a frame-start abort, its ``frame_aborted`` pulse
follows one cycle later, so each abort is counted once.

A frame with ``POST_ENABLE`` and ``ANGLE_CTRL.ENABLE`` gets ``seq_ang_start``
in the cycle of its ``seq_cfar_start``, so the angle unit builds its tables
during the CFAR pass and sees ``pk_seq_done`` even for an empty list. The
frame moves from its CFAR and peak pass to its angle pass when the CFAR has
ended (``cfar_seq_done``) and every range-Doppler write of the frame has its
response. The sequencer does not wait for ``pk_seq_done`` there, because the
peak grouping holds its records until the angle unit takes them. The angle
pass ends at ``ang_seq_done`` once ``pk_seq_done`` has also been seen and
every angle transform has left its router, and the list header follows. A
frame without the angle pass leaves its CFAR and peak pass when both units
have ended and every write of the frame has its response. A frame aborted
during its CFAR and peak pass still enters the angle pass, with
``seq_ang_abort`` high from then on, so that the angle unit takes its records
and drops them. A frame aborted in its Doppler pass skips the CFAR and angle
passes and goes to its header.

The list header carries the frame's slot in bits 57:56. The list base
alternates at each Doppler start, beginning with ``LIST_BASE_0`` after reset.

The sequencer counts the blanked lane samples of each frame slot in 32 bits,
saturating at 2\ :sup:`32` - 1, and clears the count when a new frame takes
the slot.

Sink router
-----------

``mrs_sink_route`` sits behind each reorder. It sends range outputs to the
cube writer, Doppler outputs to both the cube writer and the NCI (ready is the
AND of theirs), and azimuth and elevation outputs to the angle unit. It holds
no state.

Cube writer
-----------

.. list-table:: mrs_cube_writer
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``route0_cw_*``, ``route1_cw_*``
     - streams of ``sample_t`` and ``xform_tag_t``
     - range and Doppler outputs of each pipeline
   * - ``ang_cw_valid``, ``ang_cw_ready``, ``ang_cw_record``,
       ``ang_cw_frame``
     - stream of 256-bit records with frame slot
     - detection records from the angle unit, in list order
   * - ``seq_cw_header``
     - stream of 256-bit header with frame slot
     - list header, written after every record of the list has its response
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``
     - AXI
     - write channels of ``mrs_top``
   * - ``cw_seq_pending``
     - level [2:0]
     - see the sequencer
   * - ``cw_seq_header_done``
     - pulse with slot
     - the header's write response arrived
   * - ``cw_host_event``
     - pulses
     - write errors of ``host_event_t``

Each pipeline has its own tile packer, which counts the kept bins of a range
transform into a tile and closes the tile after 16 bins or at the sample
that carries the transform's ``last`` tag, whichever comes first. A
transform ends inside a tile only when K mod 16 is 8, after the eighth bin
of its last tile. The packer keeps the elements of each beat in a register
of its own, so the eight bins of such a partial tile already fill the first
beat, and it queues the tile marked as partial. The burst issue loads zeros
in place of the second beat of a partial tile and writes it as a whole
2-beat burst at the tile's address. The packer holds the closing sample only
while its tile queue is full. A partial tile takes the same queue, arbiter
and response path as a full one, and its slot stays pending in
``cw_seq_pending`` until its write response.

Doppler reader
--------------

The Doppler reader owns the read channels. It reads the range cube for the
Doppler pass and the gathers of the angle unit, and both kinds of burst share
the 32 outstanding read bursts. Every burst has ID 0, so the beats come back
in issue order and the reader keeps one record per burst in flight to send
each beat to the Doppler buffer or to the gather output.

.. list-table:: mrs_doppler_reader
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``seq_dr_start``, ``seq_dr_frame``
     - pulse and slot
     - start the Doppler pass of a frame
   * - ``seq_dr_abort``
     - level
     - the frame of the Doppler pass is aborted, so no further burst of the
       pass is issued and only the bursts in flight are drained
   * - ``seq_dr_open``, ``seq_dr_open_frame``
     - pulse and slot
     - a new frame took this slot, so its chirp map is cleared
   * - ``ing_dr_chirp_stored``, ``ing_dr_chirp_frame``, ``ing_dr_chirp_loop``,
       ``ing_dr_chirp_tx``
     - pulse with fields
     - the ingest's chirp-stored event, kept in the chirp map
   * - ``seq_frames``, ``seq_frame_cubes``
     - level
     - descriptor slots and range cube selects
   * - ``dr_seq0_*``, ``dr_seq1_*``
     - streams (valid, ready, ``sample_t`` data, first, last, ``xform_desc_t``
       desc)
     - Doppler transform inputs, range bin k on pipeline k mod 2, offered only
       when the whole transform is in the Doppler buffer, then one sample per
       cycle while ready
   * - ``dr_seq_done``
     - pulse
     - the last transform of the pass has been taken, or an aborted pass has
       drained
   * - ``ang_dr_gather_valid``, ``ang_dr_gather_ready``,
       ``ang_dr_gather``
     - stream of ``gather_req_t``
     - angle gather of ``beats`` consecutive beats from ``addr``, element
       ``lane`` of each
   * - ``dr_ang_gather_valid``, ``dr_ang_gather``
     - ``gather_beat_t``, no ready
     - the gathered elements in request order, at most one per cycle, with
       the request's tag, ``last`` on the final element and ``error`` for a
       beat whose response was not OKAY
   * - ``dr_host_window_*``, ``host_dr_window_coef``
     - read port
     - Doppler window coefficient, two cycles after the request
   * - ``axi_ar*``, ``axi_r*``
     - AXI
     - read channels of ``mrs_top``
   * - ``dr_seq_error_valid``, ``dr_seq_error_frame``
     - pulse and slot
     - a read of that frame, Doppler or gather, had a response other than
       OKAY
   * - ``dr_host_event``
     - pulses
     - read errors of ``host_event_t``, with the burst address

Each lane offers the transforms of its pipeline in the order bin, channel,
block of 16 bins. When K mod 16 is 8, the blocks of the last row hold 8 bins,
and each lane offers only its 4 bins of them. The burst issue and the buffer
fill do not change, because every tile of such a block is read whole, and the
unused elements of the second beat are written to the buffer and never read.
A lane tells a half block from the row of the transforms it is offering,
because the output queue keeps its buffer reads less than one transform
ahead of them, so the reads are in that block or in the next one.
When the last sample of a transform is taken, the next
transform's first sample is offered with its ``first`` and ``desc`` in the
following cycle, provided its block has been complete in the buffer for at
least 8 cycles. The sequencer can therefore take Doppler transforms back to
back. A lane never pauses inside a transform.

A gather request waits in a queue of two and is split into bursts as the
angle chapter describes. Requests are accepted while earlier gathers are in
flight, so the bursts of several gathers fill the 32 outstanding reads and
hide the read latency. When both a Doppler burst and a gather burst are
waiting, the two kinds take turns. Each gathered element leaves one cycle
after its beat. An element whose beat failed has ``error`` set and data 0, and
the failure is reported on ``dr_seq_error_*`` with the gather's frame and on
``dr_host_event`` with the burst address, as for a Doppler read.

``seq_dr_abort`` takes effect in the cycle it is seen. From then on no burst
of the pass is issued, except that a burst already offered on AR stays there
until it is taken, as AXI requires. The bursts in flight complete and their
data is dropped. No further transform is started, but a
transform whose samples are already being read from the buffer (at most one
per pipeline) is offered to the end, because its first sample may already be
offered. ``dr_seq_done`` follows once every burst of the pass has its last
beat and the buffer writes, the window load and the started transforms have
drained. Gathers are not affected by the abort.

Post-processing units
---------------------

The detection map lives in ``mrs_nci`` as 8 banks by (k mod 2, d mod 4). In
a DDM frame d is the folded bin j. The
NCI writes it during the Doppler pass, and the CFAR reads it afterwards, so
writes and reads never meet. The map read port answers exactly two cycles
after its request and is never stalled. The peak grouping takes every cell
from the CFAR's stream and keeps the previous column in its own ring, so only
the CFAR reads the map. The peak grouping does not read the neighbour
columns from the map, because the CFAR reads ahead into the next column while
the peak grouping still needs the previous one, and at small K the two reads
would fall into one bank.

.. list-table:: mrs_nci
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``route0_nci_*``, ``route1_nci_*``
     - streams of ``sample_t`` and ``xform_tag_t`` (valid, ready, sample, tag)
     - Doppler outputs of each pipeline
   * - ``seq_frames``, ``seq_nci_frame``
     - level
     - descriptor slots (V, L, K) and the slot of the frame in post-processing,
       whose K and L the read port uses
   * - ``cfar_nci_read_valid``, ``cfar_nci_read_k``, ``cfar_nci_read_d``
     - request
     - one map cell
   * - ``nci_cfar_read_value``
     - 16 bits
     - the cell, two cycles after the request
   * - ``nci_cfar_read_rotation``
     - 4 bits
     - the rotation s* of the cell, with the value (0 in a TDM frame)
   * - ``nci_seq_map_writes``
     - 2 bits
     - one bit per pipeline for each map cell written, so the sequencer can
       count K x L per pass, or K x L / M folded cells in a DDM frame

.. list-table:: mrs_cfar
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``seq_cfar_start``, ``seq_cfar_frame``
     - pulse and slot
     - start the CFAR and peak pass of a frame
   * - ``seq_frames``
     - level
     - K, L and the CFAR settings
   * - ``cfar_nci_read_*``, ``nci_cfar_read_value``
     - map read port
     - see ``mrs_nci``
   * - ``cfar_pk_valid``, ``cfar_pk_ready``, ``cfar_pk_cell``
     - stream of ``cfar_cell_t``
     - every cell of the range pass in its order (d, then k), with its map
       value, range statistic, detected bit and last flag
   * - ``cfar_seq_done``
     - pulse
     - the last cell has been sent. The engine takes a new start in any
       later cycle

The engine reads one map cell per cycle into a delay line, and the cell under
test and its training cells move one position on every read. In
ordered-statistic mode it keeps a rank-insertion window of up to 2 x 32
training cells. Every training cell carries its rank among the cells of the
window. On each shift one cell enters and one leaves on each side. Each
staying cell adds 1 for every entering cell that orders below it and
subtracts 1 for every leaving cell below it, and an entering cell takes as its
rank one more than the number of staying cells below it. The comparisons with
the entering cells are made and registered one shift ahead, and a leaving
cell is compared by its rank, so a shift costs one 7-bit update per cell and
a 64-input count. The statistic is then the value of the one cell whose rank
matches the wanted rank. It leaves the engine 16 shifts after its cell under
test, as the cell-averaging sum does.

Cells order by value, and equal values by their position in the stream, so
the ranks are always a permutation of 1 to 2 x TRAIN. For the truncated range
window every cell also carries a small tag of its Doppler column, which
orders before the value. Training cells of earlier columns then rank below
the column of the cell under test and those of later columns above it, so
the wanted rank is TRAIN - n\ :sub:`left` + min(RANK, n), with
n\ :sub:`left` the cells used on the left side, and no rank is recomputed
when a column ends. Cells already in the delay line at the start of a pass
count as older than every new cell and are ordered by position only. The
cyclic Doppler window is read with its wrap-around cells, so all its
training cells share one tag.

.. list-table:: mrs_peak
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``cfar_pk_*``
     - stream
     - cells from the CFAR
   * - ``seq_frames``, ``seq_pk_frame``
     - level
     - descriptor slots and the slot of the frame in post-processing (K, L and
       BIN_START)
   * - ``pk_ang_valid``, ``pk_ang_ready``, ``pk_ang_record``,
       ``pk_ang_frame``
     - stream of 256-bit records with frame slot
     - detection records in table order, sent after the pass
   * - ``pk_seq_done``, ``pk_seq_count``, ``pk_seq_overflow``
     - pulse with counts (13 and 32 bits)
     - every record has been sent, number of records, peaks beyond 4,096

Angle unit
----------

``mrs_angle`` takes the detection records from the peak grouping and hands
them to the cube writer. A frame without the angle pass has its records
passed through unchanged. A frame with the angle pass has its records held
until ``seq_ang_start``, and then each leaves with its angle fields once its
transforms are done.

.. list-table:: mrs_angle
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``seq_frames``
     - level
     - descriptor slots
   * - ``seq_ang_start``, ``seq_ang_frame``, ``seq_ang_abort``,
       ``ang_seq_done``
     - see the sequencer
     - the angle pass
   * - ``pk_ang_*``, ``pk_seq_done``
     - stream and pulse
     - records from the peak grouping, and the end of its list
   * - ``ang_cw_*``
     - stream
     - records to the cube writer
   * - ``ang_dr_gather_*``, ``dr_ang_gather_*``
     - see the Doppler reader
     - gathers
   * - ``ang_seq0_*``, ``ang_seq1_*``
     - see the sequencer
     - azimuth and elevation transform inputs
   * - ``route0_ang_*``, ``route1_ang_*``
     - streams of ``sample_t`` and ``xform_tag_t``
     - azimuth and elevation outputs of each pipeline, ready always 1
   * - ``ang_host_table_valid``, ``ang_host_table_map``,
       ``ang_host_table_bank``, ``ang_host_table_channel``,
       ``host_ang_calibration``, ``host_ang_array_map``
     - read port
     - entry of one bank and channel of the calibration (map 0) or the array
       map (map 1), on the output of that table two cycles after the request.
       The other output keeps its value

Host port
---------

.. list-table:: mrs_host
   :header-rows: 1

   * - Ports
     - Kind
     - Meaning
   * - ``apb_*``, ``irq``
     - APB4 and interrupt
     - host ports of ``mrs_top``
   * - ``host_seq_*``, ``seq_host_*``
     - see the sequencer
     - shadow set, commit, banks, ``ABORT_POST`` and ``ABORTED_FRAME``
   * - ``*_host_window_*``, ``ang_host_table_*``
     - read ports
     - table reads by the ingest, the Doppler reader and the angle unit, data
       two cycles after the request
   * - ``host_ing_inject``, ``host_ro0_inject``, ``host_ro1_inject``
     - pulses
     - error injection
   * - ``*_host_event``
     - pulses
     - counter and interrupt events

Every table bank is a memory of its own, so calibration bank b and
array-map bank b are two memories. The angle unit names the table of each
read on ``ang_host_table_map``, and only that table's bank memory is read.
A word of a Doppler window, calibration or array-map bank holds two entries,
k or v = 2p in its low half and 2p + 1 in its high half, so these banks keep
their memory size. A unit read of 2p + 1 in the cycle after its read of 2p,
from the same bank of the same table, is served from the word read for 2p,
and every other unit read reads the bank memory. A unit's read of a bank
memory has priority over an APB read of that memory, which then waits with
``apb_pready`` low. No APB access waits for a unit read of another memory,
the other table's bank of the same number included. The unit read ports
follow these rules, which their checkers assert:

* the ingest never reads the range window in two cycles running, because two
  valids it keeps are at least 8 cycles apart,
* the Doppler reader and the angle unit never read one bank memory in two
  cycles running, so two reads of one bank in consecutive cycles are of 2p and
  then 2p + 1. The Doppler reader reads k = 0 to L / 2 - 1 in consecutive
  cycles, and the angle unit reads v = 0 to 191 of its calibration bank and
  then of its array-map bank in consecutive cycles at the start of its pass,
  and both patterns follow the rule,
* a unit reads only busy banks.

An APB table read is issued in its setup cycle unless a unit reads the same
bank memory in that cycle, and then in its first access cycle, which the rules
leave free. Its data is out one cycle after the read, so a table read
completes in its first or second access cycle. The bound holds for any access
pattern that the rules allow, and every unit read keeps its latency of two
cycles and is never stalled. An APB write to a Doppler window, calibration or
array-map bank reads its word in the setup cycle and writes it back with the
other entry unchanged when it completes. An APB write never meets a unit's
read of its bank memory, because units read only busy banks, so the
setup-cycle read of a write that is not refused always finds the memory
free.

The host keeps, for every array-map bank, the number of enabled entries in
each of the 32 elevation rows. An array-map write takes the old entry from
its setup-cycle read and moves the entry from the count of its old row to
that of its new row when it completes. The
commit check counts the rows whose count is not 0. Entries that have not
been written since reset read 0 on APB and on ``host_ang_array_map``, from a
written flag per entry, so the counts start at 0 with the tables.

A write to a shadow register or ``COMMIT`` takes one fixed wait state. Its
hold after a frame-start comes from a flop that records ``fe_frame_start`` in
the four cycles before, so no path runs from ``fe_frame_start`` to
``apb_pready``.
