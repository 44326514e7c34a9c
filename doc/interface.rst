Interface
=========

This chapter specifies everything you can see at the ports of ``ftd_top``:
the signals, the registers, the records on the output stream, the ordering
rules and what reset does. The arithmetic behind every field is defined in
the arithmetic chapter.

Parameters
----------

=============  =====  =====  =============================================
Parameter      Large  Small  Meaning
=============  =====  =====  =============================================
``ENGINES``    4      1      Decoding engines
``LANES``      2      1      Symbols per ingress beat
``LOGMAP``     1      0      log-MAP with correction table, or max-log with extrinsics scaled by 3/4
=============  =====  =====  =============================================

The wrappers ``ftd_large`` and ``ftd_small`` set these values and have the
same ports as ``ftd_top``. A fourth parameter of ``ftd_top``, ``RADIX``, is 2
in both builds and 4 in the radix-4 test configurations, and ``BUILD``
reports it.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``.

======================  ====  ===========  ===============================================
Port                    Dir   Width        Description
======================  ====  ===========  ===============================================
clk                     in    1            Clock, 333 MHz
rst_n                   in    1            Asynchronous reset, active low
s_axis_tvalid           in    1            Ingress beat valid
s_axis_tdata            in    8 x LANES    Signed symbols, lower index in the low byte
s_axis_tuser            in    1            Code slot of the beat's symbols, used in stream mode
time_in                 in    64           Time, sampled with every ingress beat
m_axis_tvalid           out   1            Egress word valid
m_axis_tready           in    1            Egress word accepted
m_axis_tdata            out   32           Egress word
m_axis_tlast            out   1            Last word of a record
s_axil_awvalid          in    1            Write address valid
s_axil_awready          out   1            Write address ready
s_axil_awaddr           in    12           Write byte address
s_axil_awprot           in    3            Ignored
s_axil_wvalid           in    1            Write data valid
s_axil_wready           out   1            Write data ready
s_axil_wdata            in    32           Write data
s_axil_wstrb            in    4            Write strobes
s_axil_bvalid           out   1            Write response valid
s_axil_bready           in    1            Write response ready
s_axil_bresp            out   2            OKAY (0) or SLVERR (2)
s_axil_arvalid          in    1            Read address valid
s_axil_arready          out   1            Read address ready
s_axil_araddr           in    12           Read byte address
s_axil_arprot           in    3            Ignored
s_axil_rvalid           out   1            Read data valid
s_axil_rready           in    1            Read data ready
s_axil_rdata            out   32           Read data
s_axil_rresp            out   2            OKAY (0) or SLVERR (2)
irq                     out   1            Interrupt, active high, level
======================  ====  ===========  ===============================================

Ingress
~~~~~~~

The ingress stream has no TREADY. Every cycle with ``s_axis_tvalid`` high is
one beat, and every beat is taken. A beat carries ``LANES`` symbols, the lower
symbol index in ``s_axis_tdata[7:0]``. A symbol is a signed 8-bit value,
positive for bit 0. Symbols are numbered from 0 after reset, and
``time_in`` is sampled with the beat, so both symbols of a beat share its
time. Beats may come in every cycle or with any gaps.

Every beat also carries a slot bit, which selects the code slot of its
symbols. In stream mode (``SLOT_CTRL.SOURCE`` = 1) the bit is
``s_axis_tuser``. In register mode (``SOURCE`` = 0) it is
``SLOT_CTRL.SELECT``, taken with each beat. ``s_axis_tuser`` is ignored in
register mode.

Egress
~~~~~~

The egress stream follows AXI4-Stream. ``m_axis_tdata``,
``m_axis_tlast`` and ``m_axis_tvalid`` hold while ``m_axis_tvalid`` is high
and ``m_axis_tready`` is low. Backpressure may last any time. Ingress is never
stopped by it, and when it lasts long enough the ring fills and frames are
dropped.

A record leaves in one piece. Once its first word has been taken,
``m_axis_tvalid`` is high in every cycle in which ``m_axis_tready`` is high,
until its last word has been taken. With ``m_axis_tready`` held high, a record
of W words therefore takes W consecutive cycles. When a record starts depends
on the decoding of its frame and is not specified beyond the iteration bound.

Register access
~~~~~~~~~~~~~~~

The AXI4-Lite slave has one write and one read in progress at a time. The
write address and data may come in either order, and the write is taken in
the cycle in which both are present. A write whose ``s_axil_wstrb`` is not
``1111`` is ignored and answered with SLVERR. An access to an address not in
the map, or with address bits 1:0 not zero, is answered with SLVERR, and a
read of it returns 0. A read and a write
taken in the same cycle are ordered write first, so the read returns the new
value. A read returns the values of the cycle after its address is taken, or
of the first cycle after an apply it waits for. Register bits not listed read
as 0 and ignore writes.

Reset
-----

``rst_n`` resets the whole block. It is asserted asynchronously and released
through a two-stage synchronizer, so the block leaves reset on the second
rising edge of ``clk`` after ``rst_n`` rises. While the block is in reset:

* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
  ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axis_tvalid`` and ``irq`` are low;
* ingress beats are ignored and not counted.

A register access presented while the block is in reset is held by the master
as AXI requires and is taken in the first cycle after reset ends. A reset in
the middle of traffic discards every frame in flight, the record being sent
on the egress included, with no record of them. After reset every register
holds its reset value, the profile holds its defaults and is not valid, no
permutation table is loaded, ``CTRL.QUIESCE`` is 1, sequence numbers restart
at 0, and the symbol index restarts at 0. Both code slots are invalid and
not ready, with no table loaded, and no frame of either slot is counted in
flight. RAM contents are never relied upon
after reset.

Operation
---------

To start the block after reset:

1. Write the permutation table (``PI_ADDR``, then ``PI_DATA`` for each entry,
   then ``PI_COMMIT``).
2. Write the profile registers.
3. Write ``CTRL.APPLY``. The write response is OKAY when the profile was
   taken and SLVERR when it was refused, with the reason in
   ``STATUS.APPLY_ERR``.
4. Clear ``CTRL.QUIESCE``.

The synchronizer starts acquisition at the apply and runs whether or not the
block is quiescing. A frame is accepted (given a sequence number) only while
``CTRL.QUIESCE`` is 0 and the profile of its slot is applied and ready, as
the Code slots section states. Once accepted, a frame always
leaves the egress, as a frame record or inside a drop record.

To change the profile or the table, set ``CTRL.QUIESCE`` and wait for
``STATUS.QUIESCED``. From then on no frame is accepted and none is in the
block. Then load, apply, and clear ``CTRL.QUIESCE``.

Code slots
~~~~~~~~~~

The block holds two code slots, 0 and 1. Each slot is a complete code: its
own code registers (shadow and active) and its own region of the permutation
RAM. The link registers (marker, synchronizer settings, gain, correction
table, budget table and ``FLUSH_IDLE``) are shared by both slots and exist
once. Every accepted frame carries its slot through the block, is decoded,
checked and reported with that slot's active code, and leaves with its slot
in the record header. Frames of both slots can be in the block at once, in
any mix. Software that uses only slot 0 and the global ``CTRL.QUIESCE``
needs none of the slot registers.

The slot of a frame is the slot bit of symbol P + F + 16, where P is the
index of the first symbol of its leading marker (as located, or as
predicted when the marker was missed) and F is the marker length. The slot
bit must be steady over a whole frame. Only that one symbol's bit is used,
so a bit that changes elsewhere in the frame has no effect. The
synchronizer places the trailing marker one codeword of that slot after the
leading marker (B = F + the codeword length of the slot). In acquisition
each candidate takes the slot of the frame after every marker it confirms
and looks for its next marker one codeword of that slot further on. An
attempt searches in intervals of the longer B of the valid slots (arithmetic
chapter, section Acquisition).

Region and table
^^^^^^^^^^^^^^^^

``PROF_SLOT.BASE`` is the first RAM word of the slot's table. The region of a
slot is words BASE to BASE + ceil(N/8) - 1, so the region is empty while N is
0. Its shadow region is taken from the shadow ``BASE`` and ``N``, its active
region from the active ones. The RAM has words 0 to 1,114. Two slots can use
disjoint regions, which hold two tables at once, or exactly the same region
(same BASE and same N), which share one table.

``PI_ADDR`` holds an entry index and the slot it names (``PI_ADDR.SLOT``).
Entry i of slot s is RAM word BASE + floor(i/8) (shadow BASE of slot s) at
position i mod 8. A ``PI_DATA`` access uses the word of ``PI_ADDR``. A
``PI_COMMIT`` stores the staged word, which is the word of the last entry
taken by a ``PI_DATA`` write (word 0 if there was none since reset). A
region is live while its slot is valid and not quiesced. An access is
refused (SLVERR, no effect, ``PI_ADDR`` does not advance, a read returns 0)
when:

* a ``PI_DATA`` write or read has its word past 1,114 or in the active
  region of a live slot;
* a ``PI_COMMIT`` has its staged word in the active region of a live slot;
* a ``PI_ADDR`` write names a word (from its own index and slot) in the
  active region of a live slot. A ``PI_ADDR`` write past word 1,114 is taken.

Every other table access is taken, whatever the state of the slots.

Slot state
^^^^^^^^^^

Each slot has four state bits, shown in ``SLOT_STATUS``.

==============  ==================================================  =====================================================
Bit             Set by                                              Cleared by
==============  ==================================================  =====================================================
VALID s         A successful apply of slot s with ``ENABLE`` 1      A successful apply of slot s with ``ENABLE`` 0, reset
READY s         A successful apply of slot s with ``ENABLE`` 1      VALID s falling, a taken ``PI_DATA`` write or ``PI_COMMIT`` whose word lies in the active region of slot s, reset
TABLE_LOADED s  A taken ``PI_COMMIT`` that names slot s             A taken ``PI_ADDR`` or ``PI_DATA`` write that names slot s, a change of the shadow BASE or N of slot s (rule below), reset
QUIESCED s      See below                                           See below
==============  ==================================================  =====================================================

A ``PI_ADDR``, ``PI_DATA`` or ``PI_COMMIT`` write that sets or clears
TABLE_LOADED of the slot it names does the same to the other slot when the
other slot's shadow region is exactly the named slot's shadow region. A
write to ``PROF_N`` or ``PROF_SLOT`` of slot s that changes its shadow N or
BASE clears TABLE_LOADED s, and that of the other slot if the two shadow
regions were the same before the write. Each flag is kept, though, while a
``PI_COMMIT`` naming its own slot has been taken since the last successful
apply of that slot. The exception lets you load the table before writing
the profile, as the start procedure under Operation does.
A change made after the slot has been applied with its table therefore
needs a new load.

QUIESCED s is 1 when ``CTRL.QUIESCE`` or ``SLOT_CTRL.QUIESCE`` s is 1,
``STATUS.FLUSHING`` is 0 and no accepted frame of slot s is in the block. A
frame of slot s counts from its acceptance until the last word of its frame
record is taken, or until the ring drops it. A dropped frame no longer
needs its slot's code, so QUIESCED s does not wait for its drop record.
``STATUS.QUIESCED`` keeps its global meaning and waits for every frame of
both slots, drop records included.

Slot s accepts frames while READY s is 1 and both ``CTRL.QUIESCE`` and
``SLOT_CTRL.QUIESCE`` s are 0. A frame that the synchronizer would accept
but whose slot is not accepting gets no sequence number and is counted in
``STAT_REFUSED``. If its slot is valid, tracking continues with that slot's
codeword length. If its slot is invalid, the synchronizer returns to
acquisition, because the codeword length is unknown.

Apply of a slot
^^^^^^^^^^^^^^^

A write of ``CTRL`` with ``APPLY`` applies slot ``CTRL.APPLY_SLOT`` of the
same write. The checks of the apply errors table run in order, and the
first that fails is reported:

1. Check 1 runs first. While ``CTRL.QUIESCE`` is 1 it requires
   ``STATUS.QUIESCED``. While
   ``CTRL.QUIESCE`` is 0 it requires ``SLOT_STATUS.QUIESCED`` s. If
   ``PROF_SLOT.ENABLE`` of slot s is 0 and check 1 passed, the apply
   succeeds at once. It makes slot s invalid
   and not ready, frees its region, takes no register and does not
   restart the synchronizer.
2. Otherwise checks 2 to 13 run, with TABLE_LOADED s for check 2 and the
   shadow code registers of slot s for the code checks. Check 2 also
   passes when the shadow region of slot s is exactly the active region of
   the other slot (same BASE and same N) and the other slot is READY,
   because that table is then already in the RAM. A slot can therefore
   join the table of a running slot, as in a rate switch at one N, although
   the running region cannot be loaded through the register port.
3. Checks 6, 8, 9 and 12, which judge shared registers, run only when the
   apply takes the shared registers.

An apply takes the shared registers only when it is made with
``CTRL.QUIESCE`` at 1, so that both slots and the whole block are quiesced.
It then also restarts the synchronizer. Otherwise it takes only the code
registers of slot s, and the frames of the other slot and the
synchronizer's lock are not disturbed. A successful enabling apply sets
VALID s and READY s, and the values derived from the profile of slot s are
formed there. Slot s accepts frames again once its quiesce requests are
cleared.

To change one slot while the other runs:

1. Set ``SLOT_CTRL.QUIESCE`` s and wait for ``SLOT_STATUS.QUIESCED`` s.
2. Write the table of slot s (``PI_ADDR`` with ``SLOT`` = s, then
   ``PI_DATA`` for each entry, then ``PI_COMMIT``) into a region that the
   running slot does not use, or leave the table as it is.
3. Write the code registers of slot s, including ``PROF_SLOT``.
4. Write ``CTRL`` with ``APPLY`` and ``APPLY_SLOT`` = s, keeping ``QUIESCE``
   at 0.
5. Clear ``SLOT_CTRL.QUIESCE`` s.

To return a single slot to the full RAM (N = 8,920), quiesce the other slot
and apply it with ``ENABLE`` 0. Then change the first slot by the steps
above: quiesce it, load its table, apply it and clear its quiesce.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write of a profile register while not quiesced
     - Taken into the shadow register; no effect until the next apply
   * - ``CTRL.APPLY`` of slot s while ``STATUS.QUIESCED`` is 0 and ``CTRL.QUIESCE`` is 1, or while ``SLOT_STATUS.QUIESCED`` s is 0 and ``CTRL.QUIESCE`` is 0
     - Refused, SLVERR, ``APPLY_ERR`` = 1; the active profile is unchanged
   * - ``CTRL.APPLY`` with an invalid profile
     - Refused, SLVERR, ``APPLY_ERR`` gives the first failed check
   * - ``CTRL.APPLY`` of slot s with ``TABLE_LOADED`` s at 0
     - Refused, SLVERR, ``APPLY_ERR`` = 2, unless the shadow region of s is exactly the active region of the other slot while that slot is ``READY``. Check 2 then passes, the apply is taken if every other check passes, ``TABLE_LOADED`` s stays 0, and the two slots share the table
   * - Register write during an apply
     - Cannot happen: the apply completes before its write response
   * - ``PI_DATA``, ``PI_COMMIT`` or ``PI_ADDR`` write, or ``PI_DATA`` read, whose word lies in the active region of a live slot
     - Refused, SLVERR, read returns 0, ``PI_ADDR`` does not advance; no slot state bit changes
   * - ``PI_DATA`` write or read with its word past 1,114 (with ``BASE`` 0, ``PI_ADDR`` at or past 8,920)
     - Ignored (read returns 0), SLVERR, ``PI_ADDR`` does not advance
   * - Table access outside every live region while frames of both slots run
     - Taken; no running frame is affected. ``READY`` of a quiesced slot whose active region holds the word is cleared by a write or commit
   * - Table access while engines prefetch
     - Both are served, in an order that is free; the response of the access is delayed by the prefetches at most as long as the architecture chapter states for the permutation RAM port
   * - ``PI_DATA`` read taken in the same cycle as a ``PI_DATA`` write or ``PI_COMMIT``
     - Write first, so the read returns the new entry if the write stored its word
   * - ``PI_COMMIT`` naming slot s while the other slot has the same shadow region
     - Sets ``TABLE_LOADED`` of both slots
   * - ``PI_ADDR`` write naming slot s while slot s runs, with its word outside every live region
     - Taken. ``TABLE_LOADED`` s is cleared, acceptance of slot s continues (it follows ``READY`` s), and the next apply of s fails with ``APPLY_ERR`` = 2 unless a table is committed first
   * - Shadow ``BASE`` or ``N`` of slot s changed after its table was committed and applied
     - ``TABLE_LOADED`` s is cleared (and that of a slot sharing the shadow region); the active profile and running frames are unaffected
   * - Shadow ``BASE`` or ``N`` of slot s changed after a commit naming s and before the next apply of s
     - ``TABLE_LOADED`` s is kept, so that the table can be loaded before the profile is written
   * - ``CTRL`` write with ``APPLY`` and a new ``QUIESCE`` value
     - The apply is judged with the old ``QUIESCE`` value, and the new value takes effect one cycle after it
   * - Read taken during an apply
     - Answered after the apply, with its result
   * - Write to a read-only register
     - Ignored, OKAY
   * - Quiesce requested during a copy or a decode
     - The frame finishes and is released; ``QUIESCED`` follows
   * - Quiesce cleared before ``QUIESCED`` was reached
     - Acceptance resumes; nothing is lost
   * - ``SLOT_CTRL.QUIESCE`` s set while a frame of slot s is decoded
     - The frame finishes and is released; ``QUIESCED`` s follows. Frames of the other slot go on
   * - ``SLOT_CTRL.QUIESCE`` s set in the same cycle as a decision on a frame of slot s
     - Order free: the frame is either accepted or refused, and if accepted it is released before ``QUIESCED`` s
   * - Frame of a valid slot that is quiesced or not ready
     - Refused, counted in ``STAT_REFUSED``; tracking continues with that slot's codeword length
   * - Frame of an invalid slot (never applied, or disabled)
     - Refused, counted in ``STAT_REFUSED``; the synchronizer returns to acquisition
   * - ``SLOT_CTRL.SELECT`` or ``SOURCE`` written in the middle of a frame
     - Beats taken from the second cycle after the write carry the new slot bit, and a beat in the first cycle after it carries either (order free). The frame takes the bit of its symbol P + F + 16
   * - ``s_axis_tuser`` changing inside a frame
     - Outside the rules. The frame takes the bit of its symbol P + F + 16 and is decoded with that slot, and its trailing marker is placed with that slot's codeword length
   * - ``CTRL.APPLY`` taken with ``APPLY_SLOT`` and a ``SLOT_CTRL`` write pending on the other channel
     - Cannot happen: writes are taken one at a time, and the apply completes before its write response
   * - A frame closes in the same cycle as ``QUIESCE`` is set
     - Order free: the frame is either accepted or not, and if accepted it is released before ``QUIESCED``
   * - Apply of slot s with ``CTRL.QUIESCE`` at 0 while the other slot runs
     - Takes the code registers of slot s only. Checks 6, 8, 9 and 12 do not run, the shared registers are not taken, the synchronizer keeps its state and lock, and no frame of the other slot is lost, repeated or delayed. An acquisition attempt in progress goes on, and the end of its search interval in progress follows the longer B of the valid slots after the apply, with the order free near that end (arithmetic chapter, section Acquisition)
   * - Apply of slot s with ``CTRL.QUIESCE`` at 1 and ``STATUS.QUIESCED`` at 1
     - Takes the code registers of slot s and the shared registers and restarts the synchronizer. The active code registers of the other slot are kept, and its frame length follows a new marker length
   * - Apply of slot s with ``CTRL.QUIESCE`` at 0 and both slot quiesce requests set
     - Takes the code registers of slot s only. The shared registers need an apply made under ``CTRL.QUIESCE``
   * - Apply of slot s with ``PROF_SLOT.ENABLE`` 0 that passes check 1
     - OKAY, ``APPLY_ERR`` = 0. ``VALID`` s and ``READY`` s fall, ``TABLE_LOADED`` s is kept, no register is taken, the synchronizer is not restarted, and the region of s no longer counts in check 13
   * - Apply of slot s with ``PROF_SLOT.ENABLE`` 0 that fails check 1
     - Refused, SLVERR, ``APPLY_ERR`` = 1
   * - Apply of slot s whose shadow region runs past word 1,114, or overlaps the active region of the other slot while that slot is valid without being exactly that region
     - Refused, SLVERR, ``APPLY_ERR`` = 13
   * - Apply of slot s whose shadow region is exactly the active region of the valid other slot
     - Taken if every other check passes; the two slots share one table
   * - Apply of slot s while a frame of slot s is in flight (its leading marker received before the apply and its trailing marker not yet decided), in tracking or in the attempt that locks on it
     - The frame is refused, also when its slot sample or its lock comes after the apply, and even when ``QUIESCE`` s is cleared before its trailing marker is decided. A marker within 8 symbols of the apply's first symbol leads a frame that is refused or not (order free), as the arithmetic chapter states. Its trailing marker is looked for with the codeword length of either profile (order free), so lock can be lost if the stream still carries slot s in the old code
   * - Apply (with the shared registers) while a synchronizer decision is in flight
     - The decision is discarded (a lock, loss or miss about 20 cycles old may go uncounted); no frame from before the apply is accepted
   * - ``CTRL`` write with ``APPLY`` and ``STATS_CLEAR``, the apply refused
     - SLVERR with the ``APPLY_ERR`` of the refusal; the statistics are cleared all the same
   * - Reset with frames of both slots in the block
     - Every frame is discarded; both slots are invalid, not ready and without a table
   * - ``STATS_CLEAR`` in the same cycle as a counted event
     - The event is lost; the counter reads 0
   * - ``IRQ_STATUS`` write-1-to-clear with a new event
     - The new event wins; the bit stays set
   * - Beat while ``FLUSHING`` is 1
     - Discarded; not counted in ``SYMBOLS`` and given no symbol index
   * - Input resuming after a flush
     - The first beat starts a new acquisition at its first symbol, and its symbols follow the flushed ones in the ring with no gap
   * - ``CTRL.FLUSH`` while ``FLUSHING`` is 1
     - Ignored, OKAY; the running flush is not lengthened and sets ``FLUSHED`` once
   * - ``CTRL.FLUSH`` or ``FLUSH_IDLE`` expiry with no beat taken since the last flush, reset or apply
     - Ignored; ``FLUSHED`` is not set
   * - ``CTRL.FLUSH`` taken in the cycle in which ``FLUSH_IDLE`` expires
     - One flush, timed as the idle trigger (``FLUSHING`` from cycle b + ``FLUSH_IDLE`` + 1)
   * - ``FLUSH_IDLE`` written while the input is idle
     - The new value is compared with the idle cycles already counted; if they reach it, ``FLUSHING`` is 1 from the second cycle after the write is taken
   * - ``CTRL.APPLY`` while ``FLUSHING`` is 1
     - Refused, SLVERR, ``APPLY_ERR`` = 1, because ``QUIESCED`` is 0
   * - Flush started by the write of an apply (``CTRL`` with ``APPLY`` and ``FLUSH``) or by ``FLUSH_IDLE`` while an apply runs
     - The apply keeps the result it was judged on. The flush runs to its end and sets ``FLUSHED``; it accepts no frame, since ``QUIESCE`` is 1 throughout an apply
   * - ``CTRL.QUIESCE`` set during a flush
     - A frame the flush closes is accepted only if ``QUIESCE`` was 0 at its decision; ``QUIESCED`` waits for the end of the flush and for every accepted frame to leave
   * - Reset during a flush
     - The flush is abandoned. Symbols still in the delay line are lost, ``FLUSHING`` is 0 and ``FLUSHED`` is not set

Records
-------

Each accepted frame leaves as a frame record or is covered by a drop record.
Records leave in increasing sequence order, modulo 2^32, with no gap and no
repeat: the next record always starts at the sequence number after the last
one covered.

A frame record is six header words followed by ``ceil(N/32)`` payload words.
A frame abandoned for a table error is a frame record with no payload, the
iteration in which the error was found, CRC result "not checked" and a
channel-error count of 0. A
drop record is six header words covering one or more consecutive dropped
frames. ``m_axis_tlast`` is set on the last word of each record.

=====  =======  ===============================================================
Word   Bits     Field
=====  =======  ===============================================================
0      31:28    Record type: 1 frame, 2 drop
0      27:24    Stop reason (table below)
0      23:16    Flags (table below); 0 in a drop record
0      15:0     N for a frame record, number of frames covered for a drop record
1      31:0     Sequence number (of the first frame covered for a drop record)
2      31:0     Frame time, bits 31:0 (first frame of the run for a drop record)
3      31:0     Frame time, bits 63:32
4      31:24    Iterations; 0 in a drop record
4      23:16    Bound; 0 in a drop record
4      15:0     Channel-error count (at most 4N); 0 in a drop record
5      31:16    SNR estimate (8.8); 0 in a drop record
5      15:8     Slip, signed; 0 in a drop record
5      7:3      0
5      2        Code slot of the frame; 0 in a drop record
5      1:0      CRC result: 0 not checked, 1 pass, 2 fail
=====  =======  ===============================================================

Payload word j (header word 6 + j) holds decisions 32j to 32j + 31, with
decision 32j + i in bit 31 - i. Bits past N are 0.

============  =====  ============================================================
Stop reason   Code   Meaning
============  =====  ============================================================
limit         0      The bound was reached (every fixed-mode frame)
S2            1      S2 was met
CRC           2      The CRC passed
combined      3      The CRC passed after S2 was met
budget        4      The budget table lowered the cap below the iterations done
table         5      An uncorrectable permutation word; no payload
dropped       6      Drop record
============  =====  ============================================================

======  ====================================================================
Flag    Meaning
======  ====================================================================
0       Inverted polarity
1       Leading marker predicted, not located
2       Trailing marker predicted, not located
3       Right-justified codeword
4       First frame after acquisition, quantized with the gain in force before it
======  ====================================================================

Consecutive drops are counted as one run. A run is closed by the next frame
that is not dropped, or when its record is due to leave, so how drops are
grouped into runs depends on timing. A run of more than 65,535 frames leaves
as several consecutive drop records, each covering 65,535 frames except the
last, and every one of them carries the time of the run's first frame. A drop
record that has started to leave is never extended. A run can cover frames
of both slots.

Ring and drops
--------------

The ring holds 109,520 symbols. A frame is copied to an engine once its last
codeword symbol is in the ring, oldest first. The frame at the head of the
waiting queue is dropped when

* 109,008 or more symbols (the ring less a guard of 512) have been written to
  the ring since the frame's first codeword symbol, and its copy has not
  begun;
* or the queue holds 32 frames and another frame is accepted.

``RING_FILL`` reads the write word index minus the word index of the first
symbol of the oldest frame that is waiting or being copied, 0 when there is
none, saturating at 16,383. It lags the ingress by about three cycles. The
budget table compares the same number. While the oldest frame is being
copied, the fill can pass the ring's 13,690 words, because the writer may
then overwrite words that the copy has already read. In the radix-4
configurations the ring word holds 16 symbols, but ``RING_FILL`` and the
budget thresholds still count words of eight symbols, so they read the same
in every configuration.

The ring is written from the ingress delay line, which holds 112 symbols, and
a ring word is written once all its symbols (eight, or 16 at radix-4) have arrived. A frame
therefore becomes ready only after about 120 more symbols have arrived behind
its last codeword symbol, or after a flush when the input has stopped.

An egress stall of any length neither hangs the block nor loses a sequence
number. While the egress is held, every decision bank fills, the ring drops
each new frame and the open run grows. When the stall ends, the waiting
frames and runs leave in sequence order. A run is counted in 48 bits. At the
highest frame rate (two symbols per cycle at 333 MHz and frames of at least
512 symbols, about 1.3 million frames per second) that count lasts more than
six years, and a longer unbroken run of drops is outside what the block
supports.

End of stream
-------------

When the link ends, the last symbols of a pass are still in the delay line
and the synchronizer still waits for the trailing marker of the last frame.
A flush ends the stream after the last symbol received, so that the last
frames are decoded and ``STATUS.QUIESCED`` can be reached with the input
stopped.

A flush starts on either of two triggers, provided no flush is running and
at least one beat has been taken since the last flush ended, since reset or
since the last apply:

* a write of 1 to ``CTRL.FLUSH``. ``STATUS.FLUSHING`` is 1 from the second
  cycle after the write is taken, so a beat in the first cycle in which
  ``s_axil_bvalid`` is high for that write still belongs to the flushed stream;
* ``FLUSH_IDLE`` cycles in a row without a beat, when ``FLUSH_IDLE`` is not 0.
  With the last beat in cycle b, ``FLUSHING`` is 1 from cycle
  b + ``FLUSH_IDLE`` + 1. The count restarts at every beat, so this trigger
  fires once per idle period.

A trigger that finds no beat taken since then does nothing and sets no
interrupt.

While ``FLUSHING`` is 1:

* beats are discarded. They are not counted in ``SYMBOLS`` and get no symbol
  index;
* every symbol still in the delay line is quantized and written to the ring,
  and the part-filled ring word is written as it stands. Its positions past
  the last symbol are undefined;
* the synchronizer makes its last decision, as the arithmetic chapter states
  under "Stream end". A frame it closes is accepted only if its whole
  codeword was received.

``FLUSHING`` stays 1 for exactly 87 cycles with two symbols per beat
(``LANES`` 2) and 143 cycles with one, in either radix, whatever the state of
the stream, so these are also the
worst cases. In the cycle in which ``FLUSHING`` reads 0 again,
``IRQ_STATUS.FLUSHED`` reads 1. The synchronizer is then acquiring
(``SYNC_STATE`` 1), or idle if no profile has been applied since reset. The
end of lock is not a loss: no ``LOSS`` event is raised and ``STAT_LOSSES``
does not count it. The gain and SNR estimate in force are kept, and the
symbol index is not changed.

Frames accepted by the flush are decoded and leave as usual. To end a pass
before a profile change, let the input stop, write ``CTRL.FLUSH`` (or let
``FLUSH_IDLE`` expire), wait for ``IRQ_STATUS.FLUSHED``, then set
``CTRL.QUIESCE`` and wait for ``STATUS.QUIESCED``. Setting ``CTRL.QUIESCE``
before the flush ends would refuse the frames that the flush closes. When the input resumes after a flush, its first beat
starts a new acquisition at its first symbol, and the new stream's frames get
the next sequence numbers.

Iteration budget
----------------

Each of the four ``BUDGET`` entries has a fill threshold in ring words and a
cap. An entry with cap 0 is off. The cap for a given fill is the smallest cap
among the entries whose threshold is at or below the fill, and the iteration
maximum when there is none. A frame's bound is the cap at its assignment,
and a later lower cap stops it as the arithmetic chapter states.

Registers
---------

Addresses are byte offsets. Access types: RO read-only, RW read-write, W1S
write 1 to act (reads 0), W1C write 1 to clear, WO write-only (reads 0).

Control and status
~~~~~~~~~~~~~~~~~~

======  ==============  ====  ===========  ============================================
Offset  Register        Type  Reset        Fields
======  ==============  ====  ===========  ============================================
0x000   ID              RO    0x46544443   Block identifier
0x004   BUILD           RO    build        [3:0] ENGINES, [5:4] LANES, [8] LOGMAP, [9] RADIX is 4, [31:16] version 0x0001
0x008   CTRL            RW    0x00000001   [0] QUIESCE (RW), [1] APPLY (W1S), [2] STATS_CLEAR (W1S), [3] FLUSH (W1S), [4] APPLY_SLOT (WO), the slot an APPLY of the same write takes
0x00C   STATUS          RO    0x00000001   [0] QUIESCED, [1] PROFILE_VALID, [2] TABLE_LOADED, [7:4] APPLY_ERR, [9:8] SYNC_STATE (0 idle, 1 acquiring, 2 locked), [10] POLARITY, [11] FLUSHING, [19:16] ENGINE_BUSY
0x010   IRQ_STATUS      W1C   0            Event bits, table below
0x014   IRQ_ENABLE      RW    0            Same bits; ``irq`` is the OR of the enabled status bits
0x018   RING_FILL       RO    0            [13:0] fill in words
0x01C   NEXT_SEQ        RO    0            Sequence number the next accepted frame will get
0x020   OUT_SEQ         RO    0            Sequence number the egress waits for
0x024   SYMBOLS         RO    0            Symbols received, bits 31:0
0x028   FLUSH_IDLE      RW    0            [23:0] idle cycles before an automatic flush, 0 for none
0x02C   SLOT_CTRL       RW    0            [0] SOURCE (0 register mode, 1 stream mode), [1] SELECT (slot of the beats in register mode), [8] QUIESCE0, [9] QUIESCE1
0x030   SLOT_STATUS     RO    0x00000003   [0] QUIESCED0, [1] QUIESCED1, [4] VALID0, [5] VALID1, [8] TABLE_LOADED0, [9] TABLE_LOADED1, [12] READY0, [13] READY1
======  ==============  ====  ===========  ============================================

``STATUS.QUIESCED`` is 1 when ``CTRL.QUIESCE`` is 1, ``STATUS.FLUSHING`` is
0 and no accepted frame is in the block (in the queue, in an engine or in the
egress). ``STATUS.FLUSHING`` is 1 while a flush runs.
``STATUS.PROFILE_VALID`` reads ``SLOT_STATUS.VALID0`` and
``STATUS.TABLE_LOADED`` reads ``SLOT_STATUS.TABLE_LOADED0``. A slot stays
valid when its table is reloaded, but an apply is needed before its frames
are accepted again. ``SLOT_CTRL`` is live, not shadowed. The slot state
bits are defined under Code slots. ``SLOT_CTRL.QUIESCE`` s stops only the
frames of slot s, while ``CTRL.QUIESCE`` stops both slots.

========  ============  ==================================================
IRQ bit   Event         Set when
========  ============  ==================================================
0         FRAME         A frame record has left
1         DROP          A drop record has left
2         ECC_CORR      A permutation word was corrected
3         ECC_UNCORR    A permutation word was uncorrectable
4         LOCK          The synchronizer declared lock
5         LOSS          The synchronizer lost lock
6         QUIESCED      ``STATUS.QUIESCED`` rose (reset does not set it)
7         CRC_FAIL      A frame record with CRC result fail has left
8         FLUSHED       A flush has ended
========  ============  ==================================================

Apply errors
~~~~~~~~~~~~

``APPLY_ERR`` holds the result of the last apply (0 when it succeeded). The
checks run in this order and the first that fails is reported.

=====  ==============================================================
Code   Check that failed
=====  ==============================================================
1      Block not quiesced
2      No committed permutation table for the slot, and its region is not exactly the active region of the other slot while that slot is ready
3      N outside 256 to 8,920
4      Bit 0 of a feedback polynomial is 0
5      Puncture period or masks: more than 6P symbols in a period, or the P masks in use all empty (masks of phases at or past P are ignored)
6      Marker length outside 16 to 192
7      kappa of 0, V over 128, iteration maximum outside 1 to 32
8      Correction table entry over 15
9      Confirmation count outside 1 to 4, or miss limit of 0
10     Derandomizer length outside 1 to 24 while enabled
11     CRC width 16 with a polynomial or initial value over 16 bits, whether or not the CRC is enabled
12     Gain averaging exponent A over 7
13     Region of the slot past word 1,114, or overlapping the active region of the other slot while that slot is valid without being exactly that region (same BASE and same N)
=====  ==============================================================

Code 1 means that the block (under ``CTRL.QUIESCE``) or the slot named by
``APPLY_SLOT`` (under its own request) is not quiesced. Code 2
judges the table flag of that slot, and passes without it for a region
shared with a ready slot, as the Code slots section states. The code checks (3 to 5, 7, 10, 11 and
13) judge the shadow registers of that slot. The checks of shared registers
(6, 8, 9 and 12) run only for an apply that takes the shared registers, and
an apply with ``ENABLE`` 0 runs check 1 alone, as the Code slots section
states.

Code profile
~~~~~~~~~~~~

These registers are shadows. They read back what was written and take effect
at the next successful apply. The code registers exist once per slot, slot 1
at the offset of slot 0 plus 0x200, with the same fields and reset values
except ``PROF_SLOT``. The shared registers exist once. Their offsets plus
0x200 are not in the map.

======  ======  ==================  ======  ==========  =====================================================
Slot 0  Slot 1  Register            Kind    Reset       Fields
======  ======  ==================  ======  ==========  =====================================================
0x040   0x240   PROF_N              code    0           [13:0] N
0x044   0x244   PROF_POLY_A         code    0           [4:0] g0, [12:8] g1, [20:16] g2, [28:24] g3 of constituent 1
0x048   0x248   PROF_POLY_B         code    0           Same for constituent 2
0x04C   0x24C   PROF_PUNCT          code    0           [6:0] mask 0, [14:8] mask 1, [22:16] mask 2, [30:24] mask 3
0x050   0x250   PROF_PUNCT_CFG      code    0           [1:0] P - 1, [15:8] tail mask
0x054   --      PROF_MARKER_LEN     shared  0           [7:0] F
0x058   --      PROF_MARKER0 .. 5   shared  0           Marker bits, bit i of the marker in register i / 32, bit i mod 32 (0x058 to 0x06C)
0x070   0x270   PROF_DERAND_TAPS    code    0           [23:0] T
0x074   0x274   PROF_DERAND_SEED    code    0           [23:0] S
0x078   0x278   PROF_DERAND_CFG     code    0           [0] enable, [12:8] L
0x07C   0x27C   PROF_DEC            code    0x08005020  [5:0] kappa, [15:8] V, [17:16] stop mode (0 fixed, 1 S2, 2 CRC, 3 combined), [29:24] iteration maximum
0x080   0x280   PROF_THETA          code    0           [11:0] theta
0x084   0x284   PROF_CRC_CFG        code    0           [0] enable, [1] 32-bit width
0x088   0x288   PROF_CRC_POLY       code    0           Polynomial without its top term
0x08C   0x28C   PROF_CRC_INIT       code    0           Initial value
0x090   --      PROF_CORR0          shared  0x01020305  Correction entries 0 to 3, entry i in bits [8i+7:8i]
0x094   --      PROF_CORR1          shared  0x00000101  Correction entries 4 to 7
0x098   --      PROF_SYNC           shared  0x00000301  [2:0] confirmation count, [11:8] miss limit
0x09C   --      PROF_ACQ_THRESH     shared  0           [17:0] acquisition threshold on ``|acc|``
0x0A0   --      PROF_TRACK_THRESH   shared  0           [14:0] tracking threshold on ``|c|``
0x0A4   --      PROF_GAIN           shared  0x00040080  [7:0] K, [8] fixed gain, [19:16] gain averaging exponent A
0x0A8   --      PROF_GAIN_DEFAULT   shared  0x00001000  [15:0] default gain
0x0AC   --      PROF_BUDGET0 .. 3   shared  0           [13:0] fill threshold in words, [21:16] cap (0x0AC to 0x0B8)
0x0BC   0x2BC   PROF_SLOT           code    see below   [10:0] BASE, first RAM word of the slot's table region, [16] ENABLE
======  ======  ==================  ======  ==========  =====================================================

``PROF_SLOT`` resets to 0x00010000 in slot 0 (enabled, BASE 0) and to 0 in
slot 1, so the start procedure under Operation enables slot 0 over the
whole RAM.
``FLUSH_IDLE`` is also shared.

The reset value of ``PROF_DEC`` is kappa 32, V 80, fixed mode and 8
iterations. The reset correction table is 5, 3, 2, 1, 1, 1, 0, 0. The reset
value of ``PROF_GAIN`` averages the gain over ``2^4 = 16`` markers. Set A to 0
to take the gain from each marker alone.

Permutation table
~~~~~~~~~~~~~~~~~

======  ==========  ====  ======  ==========================================================
Offset  Register    Type  Reset   Fields
======  ==========  ====  ======  ==========================================================
0x100   PI_ADDR     RW    0       [13:0] entry index within the slot's table, [16] SLOT, the slot whose BASE places the entry
0x104   PI_DATA     RW    --      Write: [13:0] pi(PI_ADDR), then PI_ADDR increments. Read: [13:0] pi(PI_ADDR) corrected, [30] corrected, [31] uncorrectable; a read does not advance PI_ADDR
0x108   PI_COMMIT   WO    --      Any write stores the partly filled word and sets TABLE_LOADED
0x10C   PI_INJECT   RW    0       [6:0] bit a, [14:8] bit b, [16] enable a, [17] enable b; inverts those bits of the next 120-bit word written, a ``PI_COMMIT``'s word included; cleared by that write and by every ``PI_COMMIT``
======  ==========  ====  ======  ==========================================================

Entries are stored eight to a word with SECDED. A word is written when its
entry with index 7 mod 8 is written, or by ``PI_COMMIT``. The write response
of ``PI_DATA`` and ``PI_COMMIT`` is given once the entry or word has been
handed to the RAM port. Which accesses are refused, and what they do to the
slot state, is stated under Code slots. Word bits 111:0
hold the entries (entry i of the word in bits 14i + 13 to 14i) and bits
119:112 the check bits, so ``PI_INJECT`` can reach data and check bits
alike. Entries at or past N are never read by the engines.

Software commits a partly filled word before it moves ``PI_ADDR``, or the
entries of that word are undefined. A corrected word is used and counted.
Every word read through the port is counted, register reads and engine
prefetches included, even a prefetch later flushed, so the counts depend on
timing. An entry of an uncorrectable word is
never used as an address: the engine abandons the frame, which leaves as a
frame record with stop reason table and no payload.

A ``PI_DATA`` write that completes a word, a ``PI_COMMIT`` and every
``PI_DATA`` read use the permutation RAM's single port, which the engines'
prefetches share. Such an access waits for the port at most one cycle per
engine (4 cycles in the large build, 1 in the small build), and its
response comes later by that wait at most. The table accesses are served in
the order in which they arrive, so a read issued after the write response of
a word returns the new word.

Statistics
~~~~~~~~~~

All are 32-bit read-only counters that wrap, cleared by reset and by
``CTRL.STATS_CLEAR``. ``STATS_CLEAR`` clears these counters and no other
register (not ``SYMBOLS``, ``NEXT_SEQ`` or ``OUT_SEQ``).

======  ================  ==========================================
Offset  Register          Counts
======  ================  ==========================================
0x140   STAT_FRAMES       Frame records released
0x144   STAT_DROPPED      Frames covered by drop records
0x148   STAT_CRC_FAIL     Frame records with CRC result fail
0x14C   STAT_ECC_CORR     Corrected permutation words
0x150   STAT_ECC_UNCORR   Uncorrectable permutation words
0x154   STAT_LOCKS        Lock declarations
0x158   STAT_LOSSES       Losses of lock
0x15C   STAT_MISSES       Predicted markers (misses in tracking, the one that loses lock included)
0x160   STAT_SLIPS        Accepted frames with a nonzero slip
0x164   STAT_ITERATIONS   Sum of the iterations of released frame records
0x168   STAT_REFUSED      Frames that the synchronizer would have accepted but whose slot was not accepting
======  ================  ==========================================

Update lag
~~~~~~~~~~

The registers below follow events that you can time at the ports. An event
counted from cycle t shows in its registers from cycle t + L on, where L is
the lag in the table, and never before cycle t + 1. A read returns the values
of the cycle after its address is taken, so a read taken in cycle t + L - 1 or
later includes the event.

.. list-table::
   :header-rows: 1
   :widths: 42 46 12

   * - Registers and fields
     - Event, counted from
     - Lag
   * - ``SYMBOLS``
     - A beat, from the cycle in which it is taken
     - 8
   * - ``STAT_FRAMES``, ``STAT_DROPPED``, ``STAT_CRC_FAIL``,
       ``STAT_ITERATIONS``, ``OUT_SEQ``, and the ``FRAME``, ``DROP`` and
       ``CRC_FAIL`` bits of ``IRQ_STATUS``
     - A record, from the cycle in which its last word is taken
     - 8
   * - ``STATUS.QUIESCED`` rising
     - The last word taken of the last record in the block (drop records included), or the write of ``CTRL.QUIESCE``, whichever is later, with ``FLUSHING`` at 0
     - 8
   * - ``SLOT_STATUS.QUIESCED`` s rising
     - The last word taken of the last frame record of slot s in the block, or the write of a quiesce request, whichever is later, with ``FLUSHING`` at 0
     - 8
   * - ``STATUS.SYNC_STATE``, ``STATUS.POLARITY``, ``NEXT_SEQ``,
       ``STAT_LOCKS``, ``STAT_LOSSES``, ``STAT_MISSES``, ``STAT_SLIPS``,
       ``STAT_REFUSED``, and the ``LOCK`` and ``LOSS`` bits of
       ``IRQ_STATUS``
     - A synchronizer decision, from the cycle of the beat that carries the
       last symbol it needs (symbol ``P + 16 + F - 1`` in tracking, symbol
       ``E + F - 1`` in acquisition, with E the last offset of the attempt
       as the arithmetic chapter's Acquisition section gives it)
     - 64

The block runs on one clock, so an event at the ports reaches its register
through a few pipeline stages, and 8 cycles leaves room for them. A decision
first passes the correlator and window search, and 64 cycles is well under
the shortest frame period, so every decision shows before the next one is
made. A decision made by a flush shows from the cycle in which
``STATUS.FLUSHING`` reads 0 again. ``SLOT_STATUS.VALID``, ``READY`` and
``TABLE_LOADED`` follow register writes and have no lag: a read taken after
the write response includes the change. ``SLOT_STATUS.QUIESCED`` s falls in
the cycle after a quiesce request is cleared or a flush starts. When the
last frame of slot s in the block is dropped, ``QUIESCED`` s can rise before
its drop record leaves. An apply may discard a decision that is
still within its lag, as the table of requests that meet states.

Software header
---------------

``sw/ftd_regs.h`` gives every offset, field position and code above as C
macros.
