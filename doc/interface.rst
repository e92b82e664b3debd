Corundumite-CT interface specification
======================================

Corundumite-CT receives one 72 (phi) by 40 (eta) tower image every 90 cycles of a single
400 MHz clock and sends up to 64 clusters, 12 jets and the energy sums to the global trigger L
cycles after the event's first input row. The block is specified as it is seen at the ports and
registers, in enough detail to build a reference model and the tests without the RTL, and each
number that verification needs is given once.

Two builds share the RTL. Sizes come from one configuration struct (``cct_pkg::cct_cfg_t``).

.. list-table:: Builds
   :header-rows: 1

   * - build
     - towers (phi x eta)
     - lanes
     - L (cycles)
     - file list
   * - large
     - 72 x 40
     - 10
     - 630
     - ``rtl/large.f`` (top ``cct_top_large``)
   * - small
     - 72 x 16
     - 4
     - 630
     - ``rtl/small.f`` (top ``cct_top_small``)

Below, ``NE`` is the number of eta rings (40 or 16) and ``NL`` the number of lanes (10 or 4).
Rows are phi indices 0 to 71 and phi wraps, so row 71 borders row 0. Eta does not wrap.

Ports
-----

There is one clock and one reset. All ports are synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 400 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop synchronizer
   * - ``lane_data_i``
     - in
     - NL x 64
     - lane words, lane k at bits ``[64k+63:64k]``
   * - ``lane_valid_i``
     - in
     - NL
     - word valid per lane
   * - ``lane_start_i``
     - in
     - NL
     - start strobe per lane, marks the header word
   * - ``out_tdata_o``
     - out
     - 128
     - AXI4-Stream master to the global trigger
   * - ``out_tvalid_o``, ``out_tready_i``, ``out_tlast_o``
     - out, in, out
     - 1 each
     - stream handshake, ``TLAST`` on the last beat of a frame
   * - ``spy_tdata_o``
     - out
     - 64
     - AXI4-Stream spy readout master
   * - ``spy_tvalid_o``, ``spy_tready_i``, ``spy_tlast_o``
     - out, in, out
     - 1 each
     - spy handshake
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in, in
     - 16 each
     - AXI4-Lite slave, write and read byte address
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1 each
     - write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1 each
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - write response (``OKAY`` or ``SLVERR``)
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1 each
     - write response handshake
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1 each
     - read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - read response (``OKAY`` or ``SLVERR``)
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1 each
     - read data handshake

Wherever this specification places a register access against an internal event, it places the
access's act cycle, the cycle after the one in which the access is accepted on the AXI4-Lite port
(AXI4-Lite rules, under Registers). A register reads a value in a cycle when a read that acts in
that cycle returns it.

Lane frames
-----------

Each lane carries four eta rings: lane k holds rings ``4k`` to ``4k+3``. A frame is 74 words in
consecutive cycles, each with ``lane_valid_i`` high.

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0, header
     - ``lane_start_i`` high. Bits ``[11:0]`` crossing ID, ``[15:12]`` lane number, ``[63:16]``
       ignored
   * - 1 to 72, rows
     - row ``phi = word - 1``. Tower j of the lane (ring ``4k+j``) at bits ``[16j+15:16j]``
   * - 73, trailer
     - bits ``[31:0]`` CRC-32, ``[63:32]`` ignored

A tower word holds ET in bits ``[12:0]`` (1 LSB is one count), the saturation bit in bit 13 and
two quality bits in ``[15:14]``. The quality bits are carried to the spy input capture only and
do not affect results.

The CRC is the IEEE 802.3 CRC-32 (reflected polynomial ``0xEDB88320``, initial value
``0xFFFFFFFF``, final inversion) over the 584 bytes of the header and the 72 rows, each word taken
least significant byte first. This is the value ``zlib.crc32`` returns for those bytes.

A header is a cycle with both ``lane_valid_i`` and ``lane_start_i`` high. ``lane_start_i``
without ``lane_valid_i`` is ignored, and so are valid words outside a frame.

Event timing and lock
---------------------

The ingest keeps one event timer with a period of 90 cycles. Its cycles are slots, and each slot
starts at the slot's T0, the nominal cycle of the first row of the earliest lane. The header window
of a slot is the 17 cycles ``T0-1`` to ``T0+15``. The period of a slot for header checking is the
90 cycles from ``T0-1`` to ``T0+88``, so every cycle belongs to exactly one slot.

Lock
  After reset, and after a resync command, the ingest searches for lock. It waits until no enabled
  lane has shown a header for at least 32 consecutive cycles. The next header on any enabled lane
  opens a 17-cycle window (the header cycle ``h0`` to ``h0+16``). The attempt succeeds if every
  enabled lane shows exactly one header in that window, all headers carry the same crossing ID,
  each carries its own lane number, and each lane then delivers a complete frame with a good CRC.
  Otherwise the attempt is discarded in the cycle in which its first failure shows, and the
  search goes on. A failure shows in the cycle of the word that breaks a rule. This is the header
  for a wrong or further header, the first cycle with ``lane_valid_i`` low for a gap, the trailer
  for a bad CRC, and ``h0+16`` for a missing header. The headers in ``h0`` set the crossing ID
  of the attempt, and a later header that carries another one is a wrong header. When the headers
  in ``h0`` already differ, the attempt fails in ``h0``. A header in the next cycle can already
  open the next window, and one in the failing cycle cannot. A failed attempt increments no counter
  and sets no status bit. The quiet count runs over all headers on enabled lanes since reset and
  is not restarted by a discarded attempt or a resync, so a header right after a discard may open
  the next window if the 32 quiet cycles have already passed. After reset the quiet cycles count
  from the first cycle after the internal reset ends. The lane-enable register is read when the
  window opens. Headers of disabled lanes take no part in the attempt. Headers of a lane after its
  frame and outside the window do not affect the attempt. At least one lane must be enabled, or no
  lock is ever made.

Phase
  On success ``T0 = h0 + 1`` for the lock event and every later slot starts 90 cycles after the
  previous one. The lock event itself produces no frame. The verdict is made in the cycle after
  the last trailer of the lock event (at the latest ``T0+89``). The first slot of the new timer
  is the first ``T0 + 90n`` (n at least 1) after the verdict that is also at least 90 cycles after
  the last slot of the old timer, if one is running. An old slot whose T0 falls in the verdict
  cycle is still produced and counts as the last old slot. Frames that arrive between the stop of
  the old timer and the first slot of the new one belong to no slot and are ignored.

Crossing ID
  The crossing ID of the lock event is captured. Each later slot predicts
  ``next = prev + step``, minus ``orbit`` if that sum is at least ``orbit``, with ``step`` and
  ``orbit`` from the settings in force at the slot's T0 (``BCID_STEP``, ``ORBIT_LEN``). The first
  slot of a new timer that starts n periods after the lock event applies the step n times. Each
  prediction keeps the low 12 bits of its result. This matters only when ``ORBIT_LEN`` is set
  below the crossing IDs in use, so that ``prev + step - orbit`` is 4096 or more (with
  ``ORBIT_LEN`` 0 the ID counts modulo 4096).

Resync
  Writing ``CTRL.RESYNC`` while locked starts a new search and keeps the old timer running. Every
  old slot whose T0 comes after the command, up to the takeover by the new timer, produces an empty
  frame with the predicted crossing ID and the resync flag. The old timer stops at the verdict of
  the new lock, and the new timer takes over as given under Phase, so two slots are never closer
  than 90 cycles. ``CTRL.RESYNC`` during a search has no further effect, and one written between
  a verdict and the takeover acts at the takeover, so that slot is already a resync frame. A
  write that acts in the verdict cycle itself counts as written after the verdict. A command that
  acts at once starts the new search in the write's act cycle, and one that
  acts at a takeover starts it in the cycle before the takeover slot's T0. In either case a header
  in that cycle can already open the new window.
  Resync slots make no lane checks, count no lane errors and leave ``LANE_SKEW`` unchanged. No
  frame is produced before the first lock after reset. A resync frame carries zero towers, a zero
  lane-failure mask and the resync flag.

Lane checks
  In every slot each enabled lane must show one header in the slot's window, with the predicted
  crossing ID and its own lane number, followed by 73 valid words without a header among them and
  with a matching CRC. A lane fails the slot's event if the header is missing, a further header
  falls in the slot's period (duplicate, late or early, including a header inside the frame), the
  crossing ID or lane number is wrong, ``lane_valid_i`` drops inside the frame (gap or short
  frame), or the CRC does not match. A disabled lane also fails every event. A failed lane's
  towers read as zero for that event only, its rings are excluded from the pile-up density, its
  bit is set in the frame's lane-failure mask, and (unless disabled) its error counter increments
  once for the event. The timing does not move.

Skew
  Skew is measured from T0. A lane whose header arrives 0 to 16 cycles after ``T0-1`` is accepted.
  A lane 17 or more cycles late fails every event. A header is accepted when it is the first
  header of the slot's period and lies in the window, whatever its contents. The offset of each
  lane's last accepted header, disabled lanes included, is readable in ``LANE_SKEW``, updated at
  T0+90 of each normal slot, so a read that acts at T0+90 already returns the new offset
  (``small_lane_skew``). The lane error counters take the slot's increments in cycle T0+90, so
  under the snapshot rule below a ``CTRL.SNAPSHOT`` that acts up to T0+90 leaves them out and one
  that acts from T0+91 on includes them.

Reset
  Reset returns the ingest to the search with no timer running.

Settings snapshot and commit
----------------------------

Thresholds, cuts and crossing-ID settings are written into shadow registers, and the calibration
tables and tower mask into shadow tables. Together these are the shadow set. ``CTRL.COMMIT``
requests that the shadow set becomes active.

* While the ingest has never locked since reset, a commit takes effect at once. The pending bit
  clears within four cycles of its act cycle. A commit that acts in the verdict cycle of the first
  lock still takes effect at once, so the first slot after the lock already uses the new set. A
  shadow write in that cycle is an ordinary shadow write.
* Otherwise a commit applies to the first slot whose T0 is later than its act cycle, and to every
  slot after it. That slot's event, and all later ones, use the new
  settings and tables throughout the pipeline. Earlier events still in flight keep their own.
* The calibration tables are copied from shadow to active when that event reaches calibration.
  The shadow tables keep their contents, so after every commit the shadow set equals the active
  set and a later partial update changes only what was written.
* ``STATUS.COMMIT_PENDING`` is set from the cycle after the commit's act cycle until the copy is
  done, at the latest 30 cycles after the applying T0. During that time every write to the shadow
  set and every further ``CTRL.COMMIT`` answers ``SLVERR`` and changes nothing. The refusal follows
  the bit cycle by cycle. A shadow write or a commit is refused exactly when a ``STATUS`` read
  accepted in the same cycle returns COMMIT_PENDING set, so both succeed from the first act cycle in
  which the bit reads clear. The copy is complete by then, and such a write changes the shadow set
  only. Reads of the shadow set are always allowed.

``LANE_ENABLE`` is not shadowed. It is sampled at every slot's T0 (and when a lock window opens).
A write that acts in a sampling cycle is seen from the next one. A commit also applies at the T0
of a resync slot.

Registers
---------

Byte addresses. Reserved bits read as zero and ignore writes. Byte strobes are honoured. Any
address not listed answers ``SLVERR`` (reads return zero). A write to a read-only register (RO
or RO snapshot) answers ``OKAY`` and changes nothing, and a read of the write-only ``CTRL``
answers ``OKAY`` with zero. The software view is in
``sw/include/cct_regs.h``.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x43435401``
     - block identifier and version
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - ``[7:0]`` NE, ``[11:8]`` NL, ``[31:16]`` L
   * - ``0x0008``
     - ``CTRL``
     - WO
     - 0
     - ``[0]`` COMMIT, ``[1]`` RESYNC, ``[2]`` SNAPSHOT. Write one to act. Reads return zero
   * - ``0x000C``
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` LOCKED, ``[1]`` COMMIT_PENDING, ``[2]`` RESYNC_ACTIVE, ``[3]`` EVER_LOCKED,
       ``[14:8]`` PHASE (cycle of the slot at the read, 0 at T0, valid when locked)
   * - ``0x0010``
     - ``LANE_ENABLE``
     - RW
     - all lanes
     - ``[NL-1:0]`` one bit per lane
   * - ``0x0020``
     - ``SEED_THR``
     - RW shadow
     - 40
     - ``[12:0]``
   * - ``0x0024``
     - ``NBR_THR``
     - RW shadow
     - 8
     - ``[12:0]``
   * - ``0x0028``
     - ``PU_CUT``
     - RW shadow
     - 16
     - ``[12:0]``
   * - ``0x002C``
     - ``JET_THR``
     - RW shadow
     - 200
     - ``[15:0]``, jet threshold
   * - ``0x0030``
     - ``HT_THR``
     - RW shadow
     - 120
     - ``[15:0]``, HT threshold
   * - ``0x0034``
     - ``BCID_STEP``
     - RW shadow
     - 9
     - ``[11:0]``
   * - ``0x0038``
     - ``ORBIT_LEN``
     - RW shadow
     - 3564
     - ``[11:0]``
   * - ``0x0080 + 4k``
     - ``LANE_SKEW[k]``
     - RO
     - 0
     - ``[4:0]`` offset of lane k's last accepted header from ``T0-1``
   * - ``0x0100``
     - ``CNT_EVENTS``
     - RO snapshot
     - 0
     - frames released at T0+L, dropped ones included (64 bits, low word first)
   * - ``0x0108``
     - ``CNT_DROPPED``
     - RO snapshot
     - 0
     - frames dropped at the output FIFO
   * - ``0x0110``
     - ``CNT_UNCONVERGED``
     - RO snapshot
     - 0
     - released frames with the unconverged flag
   * - ``0x0118``
     - ``CNT_SEED_OVERFLOW``
     - RO snapshot
     - 0
     - released frames with the seed-overflow flag
   * - ``0x0120``
     - ``CNT_FAR_DROP``
     - RO snapshot
     - 0
     - released frames with the far-drop flag
   * - ``0x0128``
     - ``CNT_RESYNC``
     - RO snapshot
     - 0
     - released frames with the resync flag
   * - ``0x0130``
     - ``CNT_CLUSTERS``
     - RO snapshot
     - 0
     - clusters in released frames
   * - ``0x0138``
     - ``CNT_JETS``
     - RO snapshot
     - 0
     - jets in released frames
   * - ``0x0300``
     - ``SPY_CTRL``
     - WO
     - 0
     - ``[0]`` ARM, ``[1]`` DISARM, ``[2]`` READ_IN, ``[3]`` READ_OUT. Write one to act. Reads
       return zero
   * - ``0x0304``
     - ``SPY_STATUS``
     - RO
     - 0
     - ``[0]`` ARMED, ``[1]`` TRIGGERED, ``[2]`` IN_CAPTURED, ``[3]`` OUT_CAPTURED, ``[4]``
       OUT_DROPPED, ``[5]`` READING, ``[6]`` READ_SEL (1 while the output buffer is read)
   * - ``0x0308``
     - ``SPY_MATCH``
     - RW
     - 0
     - ``[11:0]`` BCID, ``[16]`` ENABLE (capture only the event with this crossing ID)
   * - ``0x030C``
     - ``SPY_EVENT``
     - RO
     - 0
     - ``[15:0]`` event number and ``[27:16]`` crossing ID of the spy event
   * - ``0x0200 + 8k``
     - ``CNT_LANE_ERR[k]``
     - RO snapshot
     - 0
     - failed events of lane k, disabled lanes not counted
   * - ``0x1000 + 4(16r + s)``
     - ``CAL[r][s]``
     - RW shadow
     - ``0x00000100``
     - ring r (0 to NE-1), segment s (0 to 15). ``[15:0]`` gain, unsigned with 8 fraction bits,
       ``[31:16]`` offset, signed
   * - ``0x2000 + 8p``
     - ``MASK_LO[p]``
     - RW shadow
     - 0
     - phi row p, bit e masks tower (p, e) for e 0 to 31 (bits from NE up are reserved)
   * - ``0x2004 + 8p``
     - ``MASK_HI[p]``
     - RW shadow
     - 0
     - phi row p, bit ``e-32`` masks tower (p, e) for e 32 to NE-1. Every bit is reserved in the
       small build, where NE is 16

The frame counters (``CNT_EVENTS`` to ``CNT_JETS``) count each frame at its release at T0+L, frames
dropped at the output FIFO included. ``CTRL.SNAPSHOT`` copies all live counters into their snapshots
in its act cycle, and counter reads return the snapshot. An increment in the cycle in which the
snapshot is taken is not included in it and appears in the next one. Counters wrap at 2\ :sup:`64`.

Commands
  Several ``CTRL`` bits may be set in one write, and each acts as if written alone. A write that
  carries COMMIT while a commit is pending answers ``SLVERR`` and none of its bits acts, so a
  SNAPSHOT in the same write is not taken (``small_counter_edges``). A ``CTRL`` write without byte 0
  strobed carries no command and answers ``OKAY``, also while a commit is pending.

Status
  Up to the verdict of the first lock after reset, verdict cycle included, LOCKED, RESYNC_ACTIVE and
  EVER_LOCKED read zero and PHASE is undefined. From the third cycle after that verdict LOCKED and
  EVER_LOCKED read one, and EVER_LOCKED stays set until reset. The two cycles between are not
  specified. While the block is locked, RESYNC_ACTIVE reads zero. A resync search reads
  RESYNC_ACTIVE as one from the third cycle after the search starts up to the cycle before the
  verdict of the new lock, and from the third cycle after the takeover the block reads as locked
  again. From the cycle after the act cycle of the resync command to two cycles after the takeover,
  LOCKED, PHASE and RESYNC_ACTIVE are not specified beyond this. COMMIT_PENDING reads one from the
  cycle after the act cycle of the commit. The ``small_status`` case reads ``STATUS`` in each of
  these phases.

AXI4-Lite rules
  A read is accepted with its address. ``AWVALID`` and ``WVALID`` may come in either order or
  together, and a write is accepted in the cycle in which the later of its two channels is
  accepted (both may be accepted in one cycle). An access acts in the next cycle, its act cycle.
  A write changes registers, shadow tables and settings, takes the snapshot and issues its commands
  in its act cycle. A read returns the state of its act cycle, before any write that acts in the
  same cycle. The answer (``OKAY`` or ``SLVERR``) is decided in the act cycle from the state in
  that cycle. The response (``bvalid`` with ``bresp``, or ``rvalid`` with ``rdata`` and ``rresp``)
  is valid from the cycle after the act cycle, two cycles after acceptance, and is held stable
  until ``bready`` (``rready``) takes it.

  Outside reset, ``awready``, ``wready`` and ``arready`` depend on no input in the same cycle. From
  the second cycle after the internal reset ends, an idle slave holds all three high, so an access
  presented to it is accepted in its first cycle. A channel's ready is low from the cycle after the
  channel is accepted up to and including the cycle in which the response of its access is taken,
  and high again in the next cycle. Once ``AWVALID`` or ``WVALID`` has been accepted alone, that
  channel's ready stays low and the other channel's ready stays high until the other is accepted,
  however many cycles apart the two come. One write and one read may be outstanding at a time. The
  next write is accepted at the earliest in the cycle after the previous write response is taken,
  and the next read likewise. The write and read sides do not wait for each other.

  When a write and a read are accepted in the same cycle, they act in the same cycle, so the read
  returns the value before the write, at the write's address or at any other address whose value
  the write changes. So a counter read does not see a ``CTRL.SNAPSHOT`` accepted in its own
  cycle, a ``STATUS`` read does not see ``CTRL.COMMIT`` or ``CTRL.RESYNC``, and a ``SPY_STATUS``
  or ``SPY_EVENT`` read does not see a ``SPY_CTRL`` command. ``WSTRB`` bytes that are low leave
  their bytes unchanged. A command bit of ``CTRL`` acts only if its byte is strobed. A write to an
  address with an ``SLVERR`` answer has no effect.

Reset
  ``rst_n`` low clears all control state, counters and settings to their reset values, returns the
  shadow and active calibration tables to identity (gain ``0x100``, offset 0) and unmasks every
  tower. While the internal reset is asserted (``rst_n`` low and two cycles after it rises) no port
  accepts a transfer. ``awready``, ``wready``, ``arready``, ``out_tvalid_o`` and ``spy_tvalid_o``
  are low, and lane words are ignored. ``awready``, ``wready`` and ``arready`` are also low in the
  first cycle after the internal reset ends, so an access presented in that cycle is accepted in the
  next cycle and completes normally. After reset the ingest must lock again before any frame is
  produced. The spy comes out of reset disarmed, with no buffer captured and no readout running (Spy
  section).

  Reset does not wait for a transfer to finish. The output FIFO is emptied, so a frame that is
  being sent ends without ``TLAST`` after the last beat transferred before ``rst_n`` fell, and the
  frames behind it are lost. The receiver must discard a frame cut in this way. The first frame
  after reset starts with its header beat. A write or read response that has not been taken is
  withdrawn (``bvalid`` and ``rvalid`` low from the cycle in which ``rst_n`` is low), and the
  access gets no response. Its effect, if it had one, is undone by the reset. An access that was
  accepted but has not acted when ``rst_n`` falls is dropped with no effect and no response, and
  a write channel accepted alone before the reset is forgotten.

Calibration
-----------

Calibration is applied to every tower of the row stream with the active tables of the event.

* Raw ET ``x`` (13 bits), raw saturation ``s``. Segment ``seg = x >> 9`` (0 to 15).
* ``v = ((x * gain[ring][seg]) >> 8) + offset[ring][seg]`` in signed arithmetic wide enough not
  to overflow.
* If ``s`` is set the tower becomes ET 8191 with saturation. Otherwise ET is ``v`` clamped to 0 to
  8191, and saturation is set when ``v > 8191``.
* A tower set in the mask table becomes ET 0 without saturation, whatever the above gave.

The result is the calibrated tower (13-bit ET and saturation bit).

Pile-up density and subtraction
-------------------------------

Towers of a failed lane are zero, without saturation, from here on, in both streams below. For
each ring e that does not belong to a failed lane:

* ``S_e`` is the sum of calibrated ET over the 72 towers of the ring with ET strictly below
  ``PU_CUT`` and no saturation, and ``n_e`` is the number of those towers.
* ``rho_e = (S_e * R[n_e]) >> 16`` with ``R[n] = floor(65536 / n)`` for n from 1 to 72.
  ``rho_e = 0`` when ``n_e = 0`` and for the rings of failed lanes.
* The subtracted tower is ET 8191 with saturation when the calibrated tower is saturated, and
  otherwise ``max(0, ET - rho_e)`` without saturation.

The unsubtracted stream (calibrated towers with failed lanes zeroed) and the density vector feed
the jet finder. Everything else below uses subtracted towers, and "ET" means subtracted ET.

Seeds and the mask
------------------

With ``SEED_THR`` and ``NBR_THR`` from the event's settings:

* A tower is in the mask if its ET is strictly above ``NBR_THR``.
* A tower is a seed if it is in the mask, its ET is strictly above ``SEED_THR``, and it beats its
  eight neighbours in raster order. A neighbour earlier in raster order (row 0 first, eta
  ascending within a row) must have strictly lower ET, and a later neighbour lower or equal ET.
  Neighbours beyond the eta edges read as zero.
* Away from the seam this means that the three neighbours at ``phi-1`` and the neighbour at
  ``eta-1`` must be strictly lower, and the neighbour at ``eta+1`` and the three at ``phi+1`` lower
  or equal. At the seam, a centre in row 0 reads its neighbours at ``phi-1`` from row 71, which is
  later, so they must be lower or equal. A centre in row 71 reads its neighbours at ``phi+1`` from
  row 0, which is earlier, so they must be strictly lower.
* As examples, an image with every tower saturated gives one seed, at row 0 and eta 0, and a ring
  of equal towers at one eta gives one seed at row 0. A plateau one tower wide over rows 70, 71, 0
  and 1 gives two seeds, at rows 70 and 0, where the same plateau over rows 10 to 13 gives one.
  Seeds are therefore not invariant under a rotation in phi wherever equal ET meets across the
  seam.
* Seeds are numbered in raster order, row 0 first and eta ascending within a row. The first 64
  get labels 0 to 63, their own labels. A 65th or later seed is a plain mask tower and sets the
  seed-overflow flag of the event.

Sweeps
------

Labels are ordered by their 6-bit number, and a tower without a label is below every label. The
initial labelling ``in_1`` gives each labelled seed its own label and every other tower none.
Four passes follow. Passes 1 and 3 run forward and passes 2 and 4 in reverse. Pass p starts at
its break row ``b_p`` and goes once round the ring in its own direction, so a forward pass visits
``b_p, b_p+1, ... 71, 0, ... b_p-1`` and a reverse pass ``b_p, b_p-1, ... 0, 71, ... b_p+1``.
The last row of a pass is the break row's other neighbour, and the two rows meet at the pass's
seam. Pass p reads ``in_p`` (for p above 1, the output of pass p-1) and produces ``out_p`` row by
row in its own order.

.. list-table:: Break rows
   :header-rows: 1

   * - pass
     - direction
     - ``b_p``
   * - 1
     - forward
     - 0
   * - 2
     - reverse
     - 30
   * - 3
     - forward
     - 66
   * - 4
     - reverse
     - 30

* ``dil(x)`` of a row is, at every eta, the maximum of ``x`` at ``eta-1``, ``eta`` and
  ``eta+1`` (nothing beyond the edges).
* For the first row of a pass ``D`` is ``dil`` of the input's row across the seam, that is
  ``in_p`` of the pass's last row, except in pass 1, where ``D`` is empty.
* For every other row ``D`` is ``dil`` of the output of the previous row of the same pass. For the
  last row of the pass ``D`` also includes ``dil`` of the output of the pass's first row.
* At a mask tower ``v = max(in_p, D)``. ``out_p`` at a mask tower is the maximum of ``v`` over
  the tower's mask run, the largest set of consecutive mask towers of the row that contains it.
  Towers outside the mask carry no label.

Queue
-----

Pass 4 is followed by the queue, a bounded breadth-first propagation with a deadline of
``D = 180`` cycles from pass 4's first row. Its behaviour is fixed cycle by cycle, because the
labels of an event that does not converge depend on it. Every event is processed on its own, and
nothing of one event's queue work reaches another event.

Window cycles are numbered c = 0 to ``D-1``. Pass 4 presents its rows in its own order, one per
cycle in cycles 0 to 71, so row ``(b_4 - c) mod 72`` in cycle c, and a row presented in cycle c
is written from cycle ``c + 1`` on. The first row presented is ``b_4`` and the last is
``b_4 + 1``. The queue holds a frame of labels, a FIFO of tower addresses (256 entries), a side
buffer (16 entries) and a candidate staging buffer (8 rows).

Candidates
  When row r is presented in a cycle c of 1 or more, it is compared with the pass-4 output of the
  already presented rows: the row presented in cycle ``c - 1`` (row ``r + 1``), and for the last
  row also the first row ``b_4``. The first row has no candidates.
  A tower of row r with a label is a candidate if at least one of its mask neighbours in the
  compared rows (eta within one) has no label or a lower one. The comparison uses pass-4 outputs,
  never labels raised by the queue. A row's candidates enter the staging buffer as one entry at
  the end of cycle ``c + 1``, after the pushes of that cycle, so a row that leaves the staging
  buffer in that cycle makes room for it. Rows without candidates are not entered. A row that
  finds the staging buffer full is dropped.

Issue, in every cycle c from 0 to ``D-6`` while fewer than 80 pops have issued
  If c is at least 72 and the side buffer is not empty, its head issues. Otherwise, if the FIFO
  is not empty and its head's three rows (``r-1``, r, ``r+1``, modulo 72) are written, the FIFO
  head issues. Otherwise nothing issues. A pop that issues leaves its buffer before the pushes
  at the end of the same cycle, so a push can take its place.

Pop
  Pops act one after another in issue order, each seeing the results of all earlier pops. The pop
  of tower p reads p's label P. Each of p's eight neighbours that is in the mask and has no label
  or a label below P is raised to P and pushed, in the neighbour order ``(phi-1, eta-1)``,
  ``(phi-1, eta)``, ``(phi-1, eta+1)``, ``(phi, eta-1)``, ``(phi, eta+1)``, ``(phi+1, eta-1)``,
  ``(phi+1, eta)``, ``(phi+1, eta+1)``, with phi modulo 72 and eta neighbours beyond the edges
  absent.

Pushes, at the end of every cycle c from 0 to ``D-1``
  First the pushes of the pop issued in cycle ``c - 3``, in neighbour order. Then candidates from
  the staging buffer, oldest row first and eta ascending within a row, until eight pushes have
  been made in the cycle or the staging buffer is empty. A row whose candidates have all been
  pushed leaves the staging buffer, and the next row continues in the same cycle. A row that
  enters the staging buffer at the end of a cycle is drained from the next cycle on. A push of a
  tower in row ``b_4`` made in a cycle c of 71 or less goes to the side buffer, because its
  neighbourhood includes row ``b_4 + 1``, which is written last. Every other push goes to the
  FIFO. A push that finds its buffer full is dropped. Pushes of the pop count towards the eight of
  the cycle, and so does a push that is dropped.

Outcome
  After cycle ``D-1`` the frame holds the event's final labels. The FIFO, the side buffer and
  the staging buffer start empty for every event, and whatever they still hold after cycle
  ``D-1`` is discarded.

An event is converged when its final labels are a fixed point, that is, when no mask tower has a
mask neighbour (8-neighbourhood, phi wrapping) with a higher label, or with a label where it has
none.
Otherwise it is unconverged, and the header flag and ``CNT_UNCONVERGED`` report it. Queue entries
left at the deadline do not make an event unconverged by themselves.

Split
-----

Each tower t with a final label F_t is split among the seeds of its component near it. A seed s
has position (phi_s, eta_s), ET ``E_s`` and final label ``F_s``. Distance is Chebyshev with
phi differences taken modulo 72 into -36 to 35.

* The candidates of t are the labelled seeds s with ``F_s = F_t`` within distance 2 of t. They are
  ranked by ``E_s`` descending, then by own label ascending.
* With one candidate a, a gets the whole ET of t.
* With two or more, the first two a and b share it. b gets
  ``floor(ET_t * E_b / (E_a + E_b))`` and a gets the rest, so the parts sum exactly.
* A tower without candidates is a far tower of label ``F_t``.

Far towers go into per-label pools, row by row. In each row, the far towers are grouped by final
label, and the labels are ordered by the first far tower of each from eta 0 upwards. The far
towers of the first eight labels of the row (in both builds) give one record per label, which is
accumulated into the pool of that label. The far towers of any further label of the row are
dropped. Their ET goes to unclustered ET and they set the event's far-drop flag. A record carries
the ET of its towers, their sum of ``ET * eta``, their sum of ``ET * dphi`` with ``dphi`` the phi
difference from the seed whose own label is the pool's label to the row (modulo 72 into -36 to
35), and whether any of its towers is saturated.

This is the only limit on far towers, and it depends on nothing but the row's final labels and
shares. The number of records of an event, the number of runs in a row and the event's timing do
not drop anything. Towers of one label in a row are one record however many runs they form, so
the accumulated pool sums equal the sums over all of the label's far towers in that row.

A pool of label F is received by the component's leading seed, which is the labelled seed with
``F_s = F`` and the highest ``E_s``, ties to the lower own label. Seeds beyond the 64th
have no own label and never receive a pool. If no labelled seed has final label F (only in
unconverged events), the pool goes to the seed whose own label is F.

Cluster properties
------------------

Every labelled seed s gives one cluster. With sums over the shares that s receives and the pools
that it receives:

* ``E`` is the sum of its shares and received pool ETs, at full width.
* The centroid weights carry 15 fraction bits. A tower that s receives whole, as sole candidate,
  weighs ``w = 32768 ET_t``. Of a shared tower, the lower-ranked seed b weighs
  ``w_b = floor(32768 ET_t * E_b / (E_a + E_b))`` and the higher-ranked seed a weighs
  ``w_a = 32768 ET_t - w_b``. The integer shares of the Split section are ``floor(w_b / 32768)``
  and the rest, so they are unchanged. A received pool weighs 32768 times its ET.
* ``W`` is the sum of the weights of s. ``M_eta`` is the sum of ``w * eta_t`` plus 32768 times the
  pools' eta sums. ``M_phi`` is the sum of ``w * dphi(t, s)`` plus, for each pool of label F,
  32768 times its phi sum plus ``32768 E_pool * dphi(F, s)``, where ``dphi(F, s)`` is the phi
  difference from seed s to the seed whose own label is F, modulo 72 into -36 to 35.
* ``eta16 = floor((32 M_eta + W) / (2W))`` and
  ``phi16 = (16 phi_s + floor((32 M_phi + W) / (2W))) mod 1152``, with floor towards minus
  infinity, so each is ``16 M / W`` rounded to the nearest integer, halves upwards. With
  ``W = 0`` both are the seed's own position times 16. A cluster that spans more than half the
  phi ring has its differences wrapped all the same, so its centroid can lie away from the centre
  of its energy. The weights change only the centroids, and ET, shape, sat and the ET balance use
  the integer shares.
* ``E3``, ``B5`` and ``B9`` are the sums of ET over the 3x3, 5x5 and 9x9 boxes centred on the
  seed (phi wrapping, towers beyond the eta edges zero).
* ``shape = min(255, floor(128 E3 / E))``, 0 when ``E = 0``.
* ``iso = min(16383, B9 - B5)``.
* ``sat`` is set if any saturated tower gives s a share (as sole candidate or as one of the two
  sharers, even a share that rounds to zero) or lies in an accumulated record of a pool that s
  receives, or if E is above 65535.
* The reported ``et`` is ``min(65535, E)``.

A cluster with ``W`` of at least 1600 has its centroid within 1/16 tower of the centroid with
exact shares. Rounding to sixteenths costs at most 1/32 tower, and each weight is off by less
than one unit. From ``W = 32768`` (one count) on, a seed has at most 25 shared towers, each within
39 towers of the centroid in eta and phi, so the weights move the centroid by less than
``25 * 39 / W`` tower. The phi distance can reach 74 rows for a seed that receives the pool of a
label whose own seed is another seed, but such a seed ranks first on all its shared towers and
weighs at least half a count on each one whose weight is off, which bounds the move by 0.005
tower. Below one count a cluster holds no whole tower and no pool, because either weighs at least
32768, so its weights and centroid lie in the 5x5 window of its seed. The distances of the
window's towers to the centroid then sum to at most 50 in each axis, and the move is less than
``50 / W`` tower, under 1/32 from ``W = 1600`` on. Clusters with ``W`` below 1600 have no such
bound.

Total ET is the sum of ET over all towers of the event. Unclustered ET is the ET of towers
without a final label plus the ET of dropped far towers. Total ET equals the sum of the clusters'
full-width E plus unclustered ET exactly.

Jets
----

The jet finder works on the unsubtracted stream, the calibrated towers with failed lanes zeroed.
Write ``u(p, e)`` for its ET at phi p and eta e (a saturated tower counts 8191), with phi taken
modulo 72 and ``u = 0`` beyond the eta edges. Every tower position ``(p, e)`` of the detector is a
window centre.

* The window sum ``W(p, e)`` is the sum of ``u`` over the 9x9 box ``p-4`` to ``p+4``,
  ``e-4`` to ``e+4``, kept at full width (20 bits).
* The cross sum ``X(p, e)`` is the sum of ``u`` over the 17 towers of the centre's row and
  column inside the window, with the centre tower counted once: ``u(p, k)`` for k from ``e-4``
  to ``e+4``, plus ``u(q, e)`` for q from ``p-4`` to ``p+4``, minus ``u(p, e)``. It is kept at
  full width (18 bits, at most 17 x 8191 = 139,247).
* The centre ET ``C(p, e)`` is ``u(p, e)`` (13 bits).
* The row bit ``B(p)`` is 1 for centres in rows 0 to 3 and 0 in every other row.
* The key of a centre is ``K(p, e) = (W, C, X, B)``, compared in that order. ``C`` decides only
  between equal ``W``, ``X`` only between equal ``W`` and ``C``, and ``B`` only between equal
  ``W``, ``C`` and ``X``. This is the same as comparing the 52-bit number
  ``W * 2^32 + C * 2^19 + X * 2 + B``. No part saturates, and a saturated tower counts 8191 in
  every part.
* A centre is a local maximum when its key beats the keys of every other centre in the 9x9 box
  around it with the tie rule by relative position. Centres in rows ``p-4`` to ``p-1``, and
  centres of row p at ``e-4`` to ``e-1``, must have a strictly lower key. Centres in rows
  ``p+1`` to ``p+4``, and centres of row p at ``e+1`` to ``e+4``, must have a lower or equal
  key. The tie rule therefore decides only between centres whose four parts are all equal.
* Near the eta edges all parts use ``u = 0`` beyond the edge, so the window, the row part of the
  cross sum and the comparison box are cut at the edge. Positions beyond the eta edges are not
  centres and take no part in the test.
* As an example, a lone tower of ET v away from the eta edges gives ``W = v`` at the 81 centres
  around it, ``X = v`` at the 17 of them in its row or column, and ``C = v`` only at itself, so
  its jet is centred on the tower. At the edges the counts are smaller (45 and 13 at eta 0), and
  the jet is still centred on the tower. A pattern that repeats around phi, such as a ring lit
  evenly, has its jet in rows 0 to 3 because of ``B``.
* The area term is ``A(e) = 9 * sum(rho_k)`` over the rings ``k`` from ``e-4`` to ``e+4`` inside
  the detector, with ``rho`` the event's pile-up density of the Pile-up section.
* The jet energy is ``J = max(0, W - A)`` at full width.
* A local maximum with ``J`` strictly above ``JET_THR`` is a jet candidate.

The candidates are ranked by ``J`` descending, ties by position (lower phi first, then lower
eta), and the first 12 are the event's jets. A jet reports ``et = min(65535, J)``, its centre's
phi and eta, and ``sat``, set if any tower of its window is saturated or ``J`` is above 65535.
Saturation enters only the reported ``et`` and ``sat``. The key stays at full width, so a
saturated tower can neither move its jet nor remove a neighbouring one.

.. list-table:: Jet object (64 bits)
   :header-rows: 1

   * - bits
     - field
   * - ``[15:0]``
     - ``et``
   * - ``[21:16]``
     - ``eta``, the centre's eta
   * - ``[28:22]``
     - ``phi``, the centre's phi
   * - ``[61:29]``
     - zero
   * - ``[62]``
     - ``sat``
   * - ``[63]``
     - valid

Energy sums
-----------

HT is ``min(65535, sum(J))`` over the event's jets (the first 12 candidates of the Jets section)
whose full-width ``J`` is strictly above ``HT_THR``. The clamp of the jet's reported ``et`` does not
enter the sum. ``HT_THR`` is taken from the event's settings.

Missing ET is computed from the subtracted towers of the event (a saturated tower counts 8191,
towers of failed lanes are zero).

* The row sum ``R_p`` is the sum of subtracted ET over the towers of row p.
* The tables are ``C_p = round(2^22 cos(2 pi p / 72))`` and ``S_p = round(2^22 sin(2 pi p /
  72))``, rounded half away from zero, signed 24-bit values. No entry lies near a tie.
* ``X = -sum(R_p * C_p)`` and ``Y = -sum(R_p * S_p)`` over p from 0 to 71, exact integers in
  units of 2\ :sup:`-22` count. Their magnitudes stay below 2\ :sup:`45`.
* The magnitude and angle of ``(X, Y)`` are taken by the CORDIC below. The reported magnitude is
  ``met`` in counts, and the angle ``met_angle`` is in units of 1/1024 turn (0 towards phi 0,
  rising with phi, 0 to 1023).

CORDIC
~~~~~~

Every value below is an integer, kept wide enough never to overflow (42 bits signed are enough
after the first step), and ``>>`` is an arithmetic shift right, which rounds towards minus
infinity. The CORDIC works in units of 1/65536 count on

* ``U = X >> 6`` and ``V = Y >> 6``.

If ``U = V = 0``, then ``met = 0`` and ``met_angle = 0``, and the rest of this section does not
apply. Otherwise the vector is first folded into the octant from 0 to 45 degrees:

* ``a = |U|`` and ``b = |V|``. The swap flag is set when ``b > a``.
* Without swap ``x_0 = a`` and ``y_0 = b``. With swap ``x_0 = b`` and ``y_0 = a``. ``z_0 = 0``.

Twelve iterations follow, for i from 0 to 11:

* If ``y_i >= 0``: ``x_{i+1} = x_i + (y_i >> i)``, ``y_{i+1} = y_i - (x_i >> i)`` and
  ``z_{i+1} = z_i + A_i``.
* If ``y_i < 0``: ``x_{i+1} = x_i - (y_i >> i)``, ``y_{i+1} = y_i + (x_i >> i)`` and
  ``z_{i+1} = z_i - A_i``.

Both new values are computed from the old ``x_i`` and ``y_i``. The arctangent table is in units of
1/65536 turn, ``A_i = round(65536 atan(2^-i) / (2 pi))`` rounded to nearest (no entry is near a
tie):

.. list-table:: Arctangent table
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - ``A_i``
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

The angle is unfolded from ``z_12`` in units of 1/65536 turn, in this order:

* ``t = z_12``. With swap, ``t = 16384 - t``.
* If ``U < 0``, ``t = 32768 - t``.
* If ``V < 0``, ``t = -t``.
* ``met_angle = ((t mod 65536) + 32) >> 6``, and a result of 1024 becomes 0.

The magnitude removes the CORDIC gain ``K = 1.64676...``, the product of ``sqrt(1 + 2^(-2i))`` for
i from 0 to 11, with the constant ``G = round(2^20 / K) = 636751``:

* ``M = ((x_12 >> 8) * G + 2^27) >> 28``, in counts and rounded half up. The first shift keeps
  the magnitude to 1/256 count.
* ``met = min(65535, M)``.

The accuracy target is stated against a float computation with exact cosines and sines, with
``Xf`` and ``Yf`` in counts: ``met`` within 2 counts of ``min(65535, hypot(Xf, Yf))`` and
``met_angle`` within one table step (1024/72 units, taken around the circle) of
``atan2(Yf, Xf)``. The angle is compared only where ``hypot(Xf, Yf)`` is at least one count. A
smaller float vector is left by cancelling rows, and its direction is set by rounding in the float
sum rather than by the towers.

Output frame
------------

Each slot produces one frame of 40 beats of 128 bits. Its first beat is valid L cycles
after the slot's T0 when ``out_tready_i`` has been high, and the beats follow in consecutive
cycles while ``out_tready_i`` stays high. ``out_tlast_o`` marks beat 39. ``out_tvalid_o`` is high
in every cycle in which the output FIFO (Backpressure) holds a beat, so a frame held behind
another offers its first beat in the cycle after the last beat of the other is transferred.

.. list-table::
   :header-rows: 1

   * - beat
     - content
   * - 0, header
     - ``[11:0]`` crossing ID, ``[27:12]`` event number, ``[37:28]`` lane-failure mask (lane k at
       bit ``28+k``), ``[38]`` seed overflow, ``[39]`` unconverged, ``[40]`` far drop, ``[41]``
       saturation (any subtracted tower of the event saturated), ``[42]`` resync frame, ``[43]``
       a frame was dropped since the previous frame sent, ``[50:44]`` number of clusters,
       ``[54:51]`` number of jets, ``[127:120]`` marker ``0xC7``, other bits zero
   * - 1, sums
     - ``[24:0]`` total ET, ``[49:25]`` unclustered ET, ``[65:50]`` HT, ``[81:66]`` missing ET
       magnitude ``met``, ``[91:82]`` missing ET angle ``met_angle``, other bits zero
   * - 2 to 33, clusters
     - cluster 2i in ``[63:0]`` and 2i+1 in ``[127:64]`` of beat ``2+i``
   * - 34 to 39, jets
     - jet 2i in ``[63:0]`` and 2i+1 in ``[127:64]`` of beat ``34+i``. Slots after the last jet
       are zero

The event number counts frames from zero after reset, one per slot, modulo 2\ :sup:`16`.

.. list-table:: Cluster object (64 bits)
   :header-rows: 1

   * - bits
     - field
   * - ``[15:0]``
     - ``et``
   * - ``[25:16]``
     - ``eta16``
   * - ``[36:26]``
     - ``phi16``
   * - ``[44:37]``
     - ``shape``
   * - ``[58:45]``
     - ``iso``
   * - ``[61:59]``
     - zero
   * - ``[62]``
     - ``sat``
   * - ``[63]``
     - valid

Clusters are sorted by full-width E descending, ties by own label ascending, which is raster
position. Slots after the last cluster are zero.

Backpressure
  A two-frame (80-beat) FIFO sits in front of the stream. A frame is released into it at T0+L. If
  fewer than 40 beats are free at that cycle, the frame is dropped whole, ``CNT_DROPPED``
  increments, and the next frame that is released gets header bit 43. The beats held are those
  of earlier frames not transferred before cycle T0+L. A beat transferred in cycle T0+L still
  counts as held, so a release that finds 39 beats free drops the frame even when a beat leaves
  in the same cycle. A frame is never cut, except by a reset (Registers section).

Spy
---

The spy keeps one event as it entered the block and as it left it, and software reads both on the
spy stream. It only listens to the lane ports and the output stream, so a capture or a readout
never changes the event path, its timing or its results. The spy has two buffers. The input
buffer holds the lane words of one slot and the output buffer holds the frame of the same event.

Arming
  Writing ``SPY_CTRL.ARM`` arms the spy. ARMED is set, and TRIGGERED, IN_CAPTURED, OUT_CAPTURED
  and OUT_DROPPED are cleared. The spy event is then the event of the first normal slot (not a
  resync slot) whose T0 is later than the write's act cycle. When
  ``SPY_MATCH.ENABLE`` is set, it is the first such slot whose predicted crossing ID (the one its
  frame header carries) equals ``SPY_MATCH.BCID``. ``SPY_MATCH`` is sampled in the act cycle of ARM,
  and a later write to it acts only at the next ARM. At the spy event's T0, TRIGGERED is set and
  ``SPY_EVENT`` takes the event number and crossing ID. Both read so from ``T0+2``, and
  ``SPY_EVENT`` keeps its value until the next spy event or reset. ARMED clears when IN_CAPTURED
  is set and OUT_CAPTURED or OUT_DROPPED is set, and TRIGGERED clears with it. An ARM while the
  spy is armed starts over, and any capture under way is abandoned.

Input capture
  For every lane k from 0 to NL-1 the input buffer records 74 words, starting in the cycle of the
  lane's accepted header of the spy slot (Skew, under Event timing and lock). Word i is what the
  lane carried i cycles after its header: ``lane_data_i`` when ``lane_valid_i`` was high, zero
  when it was low. ``lane_start_i`` is not recorded. This gives the following for each lane.

  * A lane in time or up to 16 cycles late: header, 72 rows and trailer as they arrived.
  * A gap or a short frame: a zero word for every cycle with ``lane_valid_i`` low, and the words
    after it as they came, up to 74 words from the header.
  * A duplicated header: the accepted header is the first one in the window. A further header
    inside the 74 words is recorded as an ordinary word, and one after them is not recorded.
  * No accepted header (missing, or 17 or more cycles late): 74 zero words, and the lane's bit
    of the header mask is clear.
  * A disabled lane: recorded like an enabled one, although its towers read as zero in the event.

  The spy also keeps the slot's event number, its crossing ID, its lane-failure mask (the one of
  the frame header, known at ``T0+90``) and the header mask (lanes with an accepted header).
  IN_CAPTURED reads as set from ``T0+91``.

Output capture
  The output buffer records the 40 beats of the spy event's frame as they are transferred on the
  output stream (``out_tvalid_o`` and ``out_tready_i`` high). The frame is recognised by its
  header event number. OUT_CAPTURED reads as set from the cycle after the transfer of beat 39.
  If the output FIFO drops the frame, nothing is recorded, OUT_CAPTURED stays clear and
  OUT_DROPPED reads as set from ``T0+L+4`` at the latest. A frame held back by ``out_tready_i``
  is captured whenever it leaves. Only the drop of the spy event's frame sets OUT_DROPPED. A
  later frame dropped while that frame still waits in the FIFO does not end the capture.

Readout
  Writing ``SPY_CTRL.READ_IN`` or ``SPY_CTRL.READ_OUT`` sends the input or the output buffer as
  one packet on the spy stream. READING is set from the cycle after the command's act cycle up to
  and including the cycle in which the last word is transferred. READ_SEL tells which buffer is
  being read. A captured buffer can be read any number of times until the next ARM.

  .. list-table:: Spy packets (64-bit words, word 0 first)
     :header-rows: 1

     * - packet
       - words
       - content
     * - input buffer
       - ``1 + 74 NL`` (741 or 297)
       - descriptor, then lane 0 words 0 to 73, lane 1 words 0 to 73 and so on
     * - output buffer
       - 81
       - descriptor, then for each beat b from 0 to 39 its bits ``[63:0]`` followed by its bits
         ``[127:64]``

  The descriptor holds the event number in ``[15:0]``, the crossing ID in ``[27:16]`` and a
  marker in ``[63:56]`` (``0x5A`` for the input buffer, ``0x5B`` for the output buffer). In the
  input descriptor ``[37:28]`` is the lane-failure mask and ``[47:38]`` the header mask, lane k at
  bits ``28+k`` and ``38+k``. All other bits are zero. ``spy_tlast_o`` is high on the last word of
  the packet only.

  The first word is valid at most four cycles after the command's act cycle. Once it is valid,
  a word is offered in every cycle until the packet ends, and the words follow one per cycle while
  ``spy_tready_i`` is high. ``spy_tready_i`` may be low for any number of cycles. While
  ``spy_tvalid_o`` is high and ``spy_tready_i`` low, ``spy_tvalid_o``, ``spy_tdata_o`` and
  ``spy_tlast_o`` hold.

Refused commands
  A ``SPY_CTRL`` write answers ``SLVERR`` and has no effect in these cases.

  * More than one of its command bits is set.
  * ARM, READ_IN or READ_OUT while READING is set. A readout in progress is never cut, so software
    must drain it before it arms again.
  * READ_IN while IN_CAPTURED is clear, or READ_OUT while OUT_CAPTURED is clear. This refuses a
    readout of a buffer that is being captured.

  Command bits act only if byte 0 is strobed, and a write without byte 0 counts no command bit, so
  it answers ``OKAY`` and has no effect. A write with no command bit set answers ``OKAY``.
  ``SPY_CTRL.DISARM`` alone answers ``OKAY`` in every state, and with another command bit it is
  refused as above. It clears ARMED and TRIGGERED and stops any capture under way, and a buffer
  whose capture had already ended keeps its captured bit. OUT_DROPPED is kept in the same way and is
  cleared only by ARM and reset, while a drop of the spy event's frame after the DISARM leaves it
  clear. A readout in progress is not affected by DISARM.

Meeting requests
  A command acts on the spy state as it stands before the events of its act cycle. A capture that
  would end in the act cycle of an ARM or DISARM is dropped. A READ command that acts in the cycle
  in which the capture of its buffer ends is refused, because the captured bit is not yet set. An
  ARM that acts in the cycle of a slot's T0 does not take that slot. For the same reason a DISARM
  or ARM that acts in the cycle of the spy event's T0 does not cancel that event. ``SPY_EVENT``
  still takes it, while the capture stops or starts over.

Reset
  Reset disarms the spy, clears every ``SPY_STATUS`` bit and ``SPY_EVENT``, and ends a readout. A
  packet under way is cut like an output frame, with no further word and no ``spy_tlast_o``.
  ``SPY_MATCH`` returns to zero. The buffers keep no readable contents, so a READ command presented
  in the first cycle after the internal reset ends answers ``SLVERR``. ``spy_tvalid_o`` is low while
  the internal reset is asserted and in the first cycle after it.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - condition
     - effect
   * - lane failure of any kind
     - lane zeroed for the event, mask bit, lane counter (not for a disabled lane)
   * - every lane failed
     - frame with no clusters and every lane bit set
   * - more than 64 seeds
     - first 64 in raster order kept, seed-overflow flag, counter
   * - final labels not a fixed point (queue deadline or budget reached, push dropped)
     - labels as they stand, unconverged flag, counter
   * - far towers of a row's labels beyond the eighth (Split section)
     - their ET dropped into unclustered ET, far-drop flag, counter
   * - saturated tower
     - ET 8191 from calibration on, object sat bits, header saturation flag
   * - output FIFO without room
     - frame dropped, counter, header bit 43 of the next frame
   * - resync
     - empty frames with the resync flag for the slots of the old timer until the takeover
   * - unmapped address, shadow write or commit while a commit is pending
     - ``SLVERR``, no effect
   * - spy command refused (Spy section)
     - ``SLVERR``, no effect

Unit interfaces
---------------

The units are connected by the streams and signals below. They are not part of the block's
behaviour, which is given in full above, and no test depends on them.

Rows move between units as a stream of one row per cycle. A stream has a valid bit, a row struct
and the event tag. The row struct is a type parameter of both units and has at least the fields
``first``, ``last`` and ``phi``. The tag (``cct_pkg::cct_tag_t``) is valid in the cycle of the
row with ``first`` set, and a unit keeps it for the rest of the event. Row structs are declared in
``cct_top`` from the build's NE, with the tower vector in field ``tower`` (index is eta).

.. list-table::
   :header-rows: 1

   * - stream
     - from, to
     - row fields besides first, last, phi
     - timing from T0
   * - aligned rows
     - ingest, calib
     - ``tower``: ``cct_raw_tower_t [NE]``
     - rows 0 to 71 at ``T0+17`` to ``T0+88``
   * - calibrated rows
     - calib, pile-up
     - ``tower``: ``cct_tower_t [NE]``
     - three cycles later
   * - replay
     - pile-up, seed, jet and sums
     - ``index`` (0 to 87), ``tower`` subtracted and ``raw`` unsubtracted, ``cct_tower_t [NE]``
     - rows 64 to 71, 0 to 71, 0 to 7 in 88 consecutive cycles
   * - seed labels
     - seed, sweep 1
     - ``tower``: ``cct_label_t [NE]`` (mask, seed label)
     - rows 0 to 71 in consecutive cycles
   * - delay-line rows
     - seed, split
     - ``tower``: ``cct_tower_t [NE]`` subtracted ET, ``own``: ``cct_own_label_t [NE]``
     - beside the seed labels
   * - pass rows
     - sweep k, sweep k+1 or queue
     - ``tower``: ``cct_label_t [NE]``, and a separate seam row valid with ``first``
     - 72 consecutive cycles in the pass's order
   * - final labels
     - queue, split
     - ``index`` (0 to 79), ``tower``: ``cct_label_t [NE]``
     - rows 68 to 71, 0 to 71, 0 to 3 in 80 consecutive cycles
   * - clusters
     - props, sort and output
     - one event's 64 clusters in parallel with full-width E and own label, cluster count, total
       and unclustered ET, valid for one cycle
     - before ``T0+L-24``
   * - density
     - pile-up, jet
     - the event's density vector, ``rho`` of every ring (13 bits each), valid for one cycle
     - two cycles before the first replay row
   * - jets
     - jet, sums and sort and output
     - one event's 12 jets in parallel (``cct_jet_entry_t``, zero past the jet count) with
       full-width J, jet count and the tag, valid for one cycle, in event order
     - before ``T0+L-24`` (15 cycles after the last replay row)
   * - sums
     - sums, sort and output
     - ``cct_sums_t`` and the tag, valid for one cycle
     - before ``T0+L-24``

Besides the streams:

* The ingest sends a ``t0`` pulse with the tag in the cycle of every slot's T0 that produces a
  frame. The sort and output unit releases that frame L cycles later.
* The properties write a row's far records into the pools at the rate of the rows, so an event's
  pools are complete 96 cycles after its first final-label row whatever its far towers. The
  finalize starts once they and the seed records are in, and an elaboration check holds the far
  stage's end and the seed records' latest end plus the finalize against the cluster deadline of
  ``T0+L-24`` and against the reuse of the event's banks.
* The cluster unit keeps the pools, seed phi, leading seeds, sums and tag of two events in banks
  by event parity. A bank is cleared or loaded by the event pulse of the next event of its parity,
  the cycle after that event's first final-label row at the cluster unit.
* Flags that arise after the tag has passed a unit travel as ``cct_flag_report_t`` pulses to the
  sort and output unit, which keeps them per event number modulo 8 until the frame is released.
  The ingest reports the lane-failure mask, pile-up the saturation flag, seed the overflow, the
  queue the unconverged flag and the properties the far-drop flag.
* The sort and output unit keeps the jets, the jet count and the sums of each event by event
  number modulo 8, like the flags, until the frame is released. Jets or sums that arrive later
  than ``T0+L-24`` stop the simulation with an assertion.
* The register unit gives the ingest the shadow and active settings, the commit-pending bit and
  the active calibration bank bit. The ingest puts ``bank`` into the tag (toggled when a commit
  applies at that T0) and pulses ``commit_apply``. Calibration copies the shadow tables to the
  active ones when a first row arrives whose tag bank differs from its own, and then pulses
  ``copy_done``. Before the first lock the register unit pulses ``copy_now`` instead.
* The spy in the register unit takes the lane ports and the output stream from the top level. The
  ingest gives it one ``lane_accept`` pulse per lane in the port cycle of the header accepted for
  a slot, and the T0 pulses, the lane-failure report and the frame reports go to it as well.
