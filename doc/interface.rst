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
same ports as ``ftd_top``.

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
at 0, and the symbol index restarts at 0. RAM contents are never relied upon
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
``CTRL.QUIESCE`` is 0 and the profile is valid. Once accepted, a frame always
leaves the egress, as a frame record or inside a drop record.

To change the profile or the table, set ``CTRL.QUIESCE`` and wait for
``STATUS.QUIESCED``. From then on no frame is accepted and none is in the
block. Then load, apply, and clear ``CTRL.QUIESCE``.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write of a profile register while not quiesced
     - Taken into the shadow register; no effect until the next apply
   * - ``CTRL.APPLY`` while ``STATUS.QUIESCED`` is 0
     - Refused, SLVERR, ``APPLY_ERR`` = 1; the active profile is unchanged
   * - ``CTRL.APPLY`` with an invalid profile
     - Refused, SLVERR, ``APPLY_ERR`` gives the first failed check
   * - ``CTRL.APPLY`` without a committed table
     - Refused, SLVERR, ``APPLY_ERR`` = 2
   * - Register write during an apply
     - Cannot happen: the apply completes before its write response
   * - ``PI_DATA``, ``PI_COMMIT`` or ``PI_ADDR`` write while not quiesced
     - Ignored, SLVERR
   * - ``PI_DATA`` read while not quiesced
     - Returns 0, SLVERR
   * - ``PI_DATA`` write or read with ``PI_ADDR`` at or past 8,920
     - Ignored (read returns 0), SLVERR, ``PI_ADDR`` does not advance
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
   * - A frame closes in the same cycle as ``QUIESCE`` is set
     - Order free: the frame is either accepted or not, and if accepted it is released before ``QUIESCED``
   * - Apply while a synchronizer decision is in flight
     - The decision is discarded (a lock, loss or miss about 20 cycles old may go uncounted); no frame from before the apply is accepted
   * - ``CTRL`` write with ``APPLY`` and ``STATS_CLEAR``, the apply refused
     - SLVERR with the ``APPLY_ERR`` of the refusal; the statistics are cleared all the same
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
     - One flush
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
5      7:2      0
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
record that has started to leave is never extended.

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

``FLUSHING`` stays 1 for exactly 87 cycles in the large build and 143 cycles
in the small build, whatever the state of the stream, so these are also the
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
0x008   CTRL            RW    0x00000001   [0] QUIESCE (RW), [1] APPLY (W1S), [2] STATS_CLEAR (W1S), [3] FLUSH (W1S)
0x00C   STATUS          RO    0x00000001   [0] QUIESCED, [1] PROFILE_VALID, [2] TABLE_LOADED, [7:4] APPLY_ERR, [9:8] SYNC_STATE (0 idle, 1 acquiring, 2 locked), [10] POLARITY, [11] FLUSHING, [19:16] ENGINE_BUSY
0x010   IRQ_STATUS      W1C   0            Event bits, table below
0x014   IRQ_ENABLE      RW    0            Same bits; ``irq`` is the OR of the enabled status bits
0x018   RING_FILL       RO    0            [13:0] fill in words
0x01C   NEXT_SEQ        RO    0            Sequence number the next accepted frame will get
0x020   OUT_SEQ         RO    0            Sequence number the egress waits for
0x024   SYMBOLS         RO    0            Symbols received, bits 31:0
0x028   FLUSH_IDLE      RW    0            [23:0] idle cycles before an automatic flush, 0 for none
======  ==============  ====  ===========  ============================================

``STATUS.QUIESCED`` is 1 when ``CTRL.QUIESCE`` is 1, ``STATUS.FLUSHING`` is
0 and no accepted frame is in the block (in the queue, in an engine or in the
egress). ``STATUS.FLUSHING`` is 1 while a flush runs.
``STATUS.PROFILE_VALID`` is 1 from a successful apply until reset.
``STATUS.TABLE_LOADED`` is set by ``PI_COMMIT`` and cleared by a ``PI_DATA``
or ``PI_ADDR`` write. A profile stays valid when the table is reloaded, but an
apply is needed before frames are accepted again.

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
2      No committed permutation table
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
=====  ==============================================================

Code profile
~~~~~~~~~~~~

These registers are shadows. They read back what was written and take effect
at the next successful apply.

======  ==================  ==========  =====================================================
Offset  Register            Reset       Fields
======  ==================  ==========  =====================================================
0x040   PROF_N              0           [13:0] N
0x044   PROF_POLY_A         0           [4:0] g0, [12:8] g1, [20:16] g2, [28:24] g3 of constituent 1
0x048   PROF_POLY_B         0           Same for constituent 2
0x04C   PROF_PUNCT          0           [6:0] mask 0, [14:8] mask 1, [22:16] mask 2, [30:24] mask 3
0x050   PROF_PUNCT_CFG      0           [1:0] P - 1, [15:8] tail mask
0x054   PROF_MARKER_LEN     0           [7:0] F
0x058   PROF_MARKER0 .. 5   0           Marker bits, bit i of the marker in register i / 32, bit i mod 32 (0x058 to 0x06C)
0x070   PROF_DERAND_TAPS    0           [23:0] T
0x074   PROF_DERAND_SEED    0           [23:0] S
0x078   PROF_DERAND_CFG     0           [0] enable, [12:8] L
0x07C   PROF_DEC            0x08005020  [5:0] kappa, [15:8] V, [17:16] stop mode (0 fixed, 1 S2, 2 CRC, 3 combined), [29:24] iteration maximum
0x080   PROF_THETA          0           [11:0] theta
0x084   PROF_CRC_CFG        0           [0] enable, [1] 32-bit width
0x088   PROF_CRC_POLY       0           Polynomial without its top term
0x08C   PROF_CRC_INIT       0           Initial value
0x090   PROF_CORR0          0x01020305  Correction entries 0 to 3, entry i in bits [8i+7:8i]
0x094   PROF_CORR1          0x00000101  Correction entries 4 to 7
0x098   PROF_SYNC           0x00000301  [2:0] confirmation count, [11:8] miss limit
0x09C   PROF_ACQ_THRESH     0           [17:0] acquisition threshold on ``|acc|``
0x0A0   PROF_TRACK_THRESH   0           [14:0] tracking threshold on ``|c|``
0x0A4   PROF_GAIN           0x00040080  [7:0] K, [8] fixed gain, [19:16] gain averaging exponent A
0x0A8   PROF_GAIN_DEFAULT   0x00001000  [15:0] default gain
0x0AC   PROF_BUDGET0 .. 3   0           [13:0] fill threshold in words, [21:16] cap (0x0AC to 0x0B8)
======  ==================  ==========  =====================================================

The reset value of ``PROF_DEC`` is kappa 32, V 80, fixed mode and 8
iterations. The reset correction table is 5, 3, 2, 1, 1, 1, 0, 0. The reset
value of ``PROF_GAIN`` averages the gain over ``2^4 = 16`` markers. Set A to 0
to take the gain from each marker alone.

Permutation table
~~~~~~~~~~~~~~~~~

======  ==========  ====  ======  ==========================================================
Offset  Register    Type  Reset   Fields
======  ==========  ====  ======  ==========================================================
0x100   PI_ADDR     RW    0       [13:0] entry index
0x104   PI_DATA     RW    --      Write: [13:0] pi(PI_ADDR), then PI_ADDR increments. Read: [13:0] pi(PI_ADDR) corrected, [30] corrected, [31] uncorrectable; a read does not advance PI_ADDR
0x108   PI_COMMIT   WO    --      Any write stores the partly filled word and sets TABLE_LOADED
0x10C   PI_INJECT   RW    0       [6:0] bit a, [14:8] bit b, [16] enable a, [17] enable b; inverts those bits of the next 120-bit word written; cleared by that write and by every ``PI_COMMIT``
======  ==========  ====  ======  ==========================================================

Entries are stored eight to a word with SECDED. A word is written when its
entry with index 7 mod 8 is written, or by ``PI_COMMIT``. Word bits 111:0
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
``CTRL.STATS_CLEAR``.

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
0x15C   STAT_MISSES       Predicted markers (misses in tracking)
0x160   STAT_SLIPS        Accepted frames with a nonzero slip
0x164   STAT_ITERATIONS   Sum of the iterations of released frame records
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
   * - ``STATUS.SYNC_STATE``, ``STATUS.POLARITY``, ``NEXT_SEQ``,
       ``STAT_LOCKS``, ``STAT_LOSSES``, ``STAT_MISSES``, ``STAT_SLIPS``, and
       the ``LOCK`` and ``LOSS`` bits of ``IRQ_STATUS``
     - A synchronizer decision, from the cycle of the beat that carries the
       last symbol it needs (symbol ``P + 16 + F - 1`` in tracking, symbol
       ``j0 + n_conf*B + F - 2`` in acquisition)
     - 64

The block runs on one clock, so an event at the ports reaches its register
through a few pipeline stages, and 8 cycles leaves room for them. A decision
first passes the correlator and window search, and 64 cycles is well under
the shortest frame period, so every decision shows before the next one is
made. A decision made by a flush shows from the cycle in which
``STATUS.FLUSHING`` reads 0 again. An apply may discard a decision that is
still within its lag, as the table of requests that meet states.

Software header
---------------

``sw/ftd_regs.h`` gives every offset, field position and code above as C
macros.
