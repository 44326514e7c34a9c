Architecture
============

Fumaria-TDEC runs on one clock (333 MHz on ASAP7, 3.0 ns) with one
active-low asynchronous reset, released through the reset synchronizer
wrapper. Soft symbols enter through ``ftd_in``, are framed by ``ftd_sync``,
staged as 6-bit LLRs in ``ftd_ring`` and copied whole into the private
memories of a free engine. Each engine decodes its frame iteratively, and
``ftd_out`` releases the frames in sequence order. ``ftd_csr`` holds the
registers and the active code profile.

The two builds are one RTL tree. The wrappers ``ftd_large`` and
``ftd_small`` set three parameters of ``ftd_top`` and leave its fourth,
``RADIX``, at 2 (see Radix-4 configurations).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Use
   * - ``ENGINES``
     - 4
     - 1
     - Engines instanced
   * - ``LANES``
     - 2
     - 1
     - Symbols per ingress beat
   * - ``LOGMAP``
     - 1
     - 0
     - Correction table in every max*

The small build also scales extrinsics by 3/4, as the arithmetic chapter
states. The arithmetic of every unit is given in the arithmetic chapter, and
the ports and registers in the interface chapter.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ftd_in
     - 1
     - Beat capture, symbol index, 192-symbol line shared as correlator taps and delay line, gain divider, quantizer, time per symbol, flush sequencer and idle count
   * - ftd_sync
     - 1
     - Two-offset correlator, acquisition with eight candidates, flywheel tracking, polarity, slip choice, descriptors
   * - ftd_ring
     - 1
     - LLR ring, descriptor queue, overwrite guard, copy-out with realignment and polarity
   * - ftd_ctl
     - 1 scheduler, 1 per engine
     - Scheduler (frame to engine, drops, bound, budget cap) and half-iteration sequencer
   * - ftd_bm
     - 1 per engine
     - Channel RAM write path (derandomizing, tail split), depunctured step stream
   * - ftd_siso
     - 1 per engine
     - Termination init, input buffer, forward, backward and two acquisition units, alpha buffer, seed store
   * - ftd_llr
     - 1 per engine
     - Lambda trees, extrinsic, S2 minimum, reorder, CRC, re-encoder, decision RAM
   * - ftd_pi
     - 1 shared, slice per engine
     - Permutation RAM with SECDED, load port, prefetch FIFOs, extrinsic RAMs
   * - ftd_out
     - 1
     - In-order release, header, egress, and the drop run queue with its record split (ftd_out_drops)
   * - ftd_csr
     - 1
     - AXI4-Lite write channel and control register (ftd_csr_write), read channel, shadow profile and apply, labels, quiesce, statistics, interrupt

``ftd_engine`` holds one engine's ``ftd_ctl`` sequencer, ``ftd_bm``,
``ftd_siso``, ``ftd_llr``, its channel RAM and its slice of ``ftd_pi``
(extrinsic RAM and prefetch FIFO).

Frame path
----------

``ftd_in`` keeps the last 192 raw symbols in one shift line that advances on
every beat. The correlator reads all of it, and the quantizer reads it at a
fixed depth of 112 symbols. A marker is located at worst 29 symbols after its
codeword has started, and the correlator pipeline, the marker averaging and
the two-quotient divider add their latency at two symbols per cycle, so a
depth of 89 would do. At 112,
at most two gain switches and one apply can be waiting at once, and a
three-entry switch queue holds them. The line is sized by the marker, not by
the delay, so it costs no extra bits.

``ftd_sync`` computes two correlations per cycle with the shared sub-sums of
a two-parallel filter and keeps a running sum of squares. It reports every
located marker to ``ftd_in`` (position, correlation magnitude and energy) and
issues a descriptor for every accepted frame. Every input that feeds its
logic is registered at its boundary (``ftd_sync_boundary``): the profile
values, the captured beat with its flags and time, and the whole line. The
line copy costs 1,536 flops, because no port of ``ftd_sync`` may drive the
correlator's first adder stage when the unit is laid out alone. The sub-units
hold the constants derived from the profile (the correlator taps, B - 1 and
the window steps) in registers of their own. A new profile is therefore in
force two cycles after the apply, and the first beat after the apply reaches
the correlator one cycle later.

In acquisition, ``ftd_sync_decide`` counts the position of each offset in
its search interval from 0. The interval ends at the first offset whose
position reaches or has passed ``B_max - 1``, where ``B_max`` is the longer
B of the valid slots in force. The compare is not an equality, because an
apply of one slot alone can lower ``B_max`` below a position already
counted, and the 16-bit position would then run on until it wrapped.

``ftd_ring`` packs the quantized LLRs eight to a word and writes a word every
four cycles at full rate in the large build. A descriptor waits in the
32-entry queue until its last codeword symbol has been written, so a slow or
paused input cannot lead the copy into unwritten words. The head of the queue
is dropped when the write position comes within the guard (512 symbols) of
its start and its copy has not begun, or when a new descriptor finds the queue
full. The copy reads one word per cycle and realigns it with the word read
before, so the engine receives codeword symbols 8j to 8j+7 in beat j. An
inverted frame is negated on the way.

The ring RAM registers its write port beside each macro row, so a word
reaches the array one cycle after the ring writes it. The readiness check is
registered and the copy starts in the cycle after the assignment, so the
copy reads a committed word three cycles after its write at the earliest,
one cycle later than the delayed write needs. The copy therefore has no
bypass. Lanes past the codeword can come from a word still being written,
and they are cleared.

End of stream
~~~~~~~~~~~~~

``ftd_in`` runs the flush from a cycle count, because every step of it has a
fixed latency. Cycle 0 is the first cycle with ``ftd_in_flushing`` high, and
D is 112 / ``LANES``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Beats are discarded from here on. The last beat taken may still be in the capture register.
   * - 2
     - ``ftd_in_cap_end`` enters the synchronizer's boundary register, and from cycle 3 it follows the correlator pipeline. The gap of a cycle behind the last captured beat lets the frame stage settle a decision made on that beat first.
   * - 8
     - ``ftd_sync_decide`` makes its last decision on the token.
   * - 9
     - ``ftd_sync_frame`` issues the descriptor and the marker report.
   * - 20 to 19 + D
     - The line shifts D more times with no beat. A shift quantizes its pair only when it holds received symbols.
   * - By 30
     - The divider returns the gain of the last report, and its switch enters the queue.
   * - 30 + D
     - ``ftd_in_flush_done``: the ring writes the part-filled word.
   * - 31 + D
     - ``ftd_in_flushing`` is low again.

The drain need not wait for the divider. A marker decided in the last
cycles of the stream switches the gain at a symbol at most 50 places behind
the last one received, and the drain reaches that symbol at least 30 cycles
after it starts, long after the gain has arrived. A checker asserts that
every gain arriving during a flush lies ahead of the drain. The flush ends
at a fixed step, after the drain and after the last gain and estimate are in
force. After the drain the line counts as empty, and the quantizer starts
again once 112 new symbols have entered it.

The synchronizer closes the pending frame on the token with the peak it has
collected so far, since the correlator only produced offsets whose whole
marker was received. ``ftd_sync_frame`` accepts a left-justified frame only
if the received count, taken from the correlator's symbol count, reaches the
leading marker plus B. A right-justified frame always has its codeword
received, because its trailing marker was located. The token then sends the
decision stage back to waiting for the first beat, which restarts
acquisition as an apply does.

The ring keeps its write position over a flush. The next symbol goes to the
next lane of the part-filled word, and the packing register still holds the
flushed symbols, so the word is written again whole once it fills and the
symbol-to-address mapping does not change. Until then the commit position
used for readiness is the last flushed symbol rather than the word boundary,
so the last frame becomes ready.

The scheduler gives the head of the queue to a free engine. An engine is free
when its previous frame has finished its last half and one of its two
decision banks is empty. At radix-4 it can also be free during a last half
that is known in advance (see Next frame during the last half). The bound is latched at assignment as the smaller of
the iteration maximum and the budget cap for the ring fill at that moment.

Engine
------

A frame occupies an engine for the copy-in (``ceil(C/8)`` cycles), the
termination init, and its halves. The sequencer starts a half only after the
previous half's last extrinsic write, and in CRC and combined modes after its
CRC result, so the extrinsic RAM needs no hazard logic.

``ftd_bm`` derandomizes eight symbols per cycle on the copy-in, writes the
regular part into the channel RAM (6,690 words of eight LLRs) and keeps the
tail symbols in registers. In a half it reads the RAM in ascending order and
produces one depunctured step per cycle.

``ftd_pi`` reads the permutation RAM for all engines through one port,
decodes SECDED and refills each engine's prefetch FIFO. Each engine's stream
restarts at the first word of its decode slot's region at the start of
every constituent-2 half, runs to that slot's N and is flushed at a frame's
end. Word stores and register reads share the port with the streams, as
given in Permutation port below. An entry from an uncorrectable word is
flagged and never used as an address. The flag goes only to the stream that
read the word, so a double error in one slot's region abandons only a frame
that reads it, and frames of the other slot run on.

Permutation port
~~~~~~~~~~~~~~~~

The port has one requester per engine and one for the register side, which
holds the single store or register read that ``ftd_csr`` has handed over. A
round robin grants the lowest requester above the last grant, or else the
lowest one, and the register side is the highest requester. Every requester
therefore waits for at most one grant of each other requester. With no
register access pending, the engines are granted exactly as they would be
alone, so the throughput figures do not depend on the register side.

.. list-table::
   :header-rows: 1

   * - Wait
     - Bound (cycles)
     - Large
     - Small
     - Checked by
   * - Engine fetch request to its grant
     - ``ENGINES``
     - 4
     - 1
     - ``a_fair``
   * - Register access to its grant
     - ``ENGINES``
     - 4
     - 1
     - ``a_register_fair``
   * - Entry staged without a store, request to ``ftd_pi_load_done``
     - 1
     - 1
     - 1
     - ``a_stage_done``
   * - Store (``ftd_csr_pi_load_valid`` at position 7 or ``ftd_csr_pi_commit``) to ``ftd_pi_load_done``
     - 2 to ``ENGINES`` + 2
     - 6
     - 3
     - ``a_store_done``
   * - Register read request to ``ftd_pi_rd_done``
     - 4 to ``ENGINES`` + 4
     - 8
     - 5
     - ``a_read_completes``

The checkers are in ``ftd_pi_port_sva``, and ``make test-pi`` and
``make test-pi-r4`` measure the same waits against these bounds while the
engines stream. The store's word is written in the cycle before
``ftd_pi_load_done``, so a read handed over after that pulse returns the new
word. Accesses are served in the order in which they are handed over,
because ``ftd_csr`` hands over the next one only after the done pulse of the
last.

A fetch waits at most ``ENGINES`` cycles and its word arrives two cycles
after the grant. At radix-2 an engine uses a word in eight cycles, so four
engines load the port to one half. The radix-4 budget is given with the
prefetch FIFO in Extrinsic access.

``ftd_siso`` stores each step in the input buffer (six banks of 64 entries,
each bank with its own write and read port). The forward unit runs a window
into the alpha buffer while an acquisition unit runs backward from
``min(b + V, N)`` to the window boundary b. The backward unit then runs the
window, reading the alpha buffer in the opposite direction, and hands alpha,
beta and the step inputs to ``ftd_llr`` one step per cycle. The two
acquisition units take alternate windows. For every V from 0 to 128 the four
readers of the input buffer use four different banks in every cycle.

The ACS loop closes in one cycle. The branch metric difference of the two
incoming branches is formed outside the loop. Inside it, the compare value is
the difference of the incoming state metrics plus that precomputed
difference, formed by a 3:2 compressor and one adder in parallel with the two
path sums, and the correction is looked up from the compare value and added
to the selected sum.

``ftd_llr`` forms the lambda trees on metrics taken relative to state 0,
writes the extrinsic back to the address carried with the step, tracks the
S2 minimum, and in constituent-1 halves puts the decisions back in order
through a two-window reorder buffer. That buffer also carries the received
hard values, because the input buffer entry of a step may be overwritten
before the step reaches the re-encoder. The ordered decisions feed the CRC,
the re-encoder and the decision bank.

Output
------

``ftd_out`` keeps, per decision bank, the frame's context from the scheduler
and its results from the engine. Release order is kept by a token queue
(``4 x ENGINES + 3`` entries): the scheduler's context pushes a frame token,
and the first drop after a frame pushes a run token. The head token is held
in a register, and a frame record starts once its bank holds the results. A
frame's bank is released after its last payload word is read.

Consecutive drops extend one open run, which holds the time of its first
frame and a 48-bit count (parameter ``RUN_W``). The open run is closed into
the run queue (``2 x ENGINES + 2`` entries) by the next frame, by a full
count, or when its own token reaches the head with the run queue empty. A
record starts only from the run queue, so a run never grows once its first
record has started. A run of more than 65,535 frames (parameter
``RECORD_MAX``) is sent as several records. The run stays at the head of the
queue and a second count holds the frames already sent, and the run is
popped with its last record.

The run queue never overflows. A drop that follows a drop extends the open
run, so two waiting runs are separated by at least one waiting frame. The
one exception is a run closed because its record is due, which is then at
the head of the queue. Every waiting frame holds one of the ``2 x ENGINES``
decision banks, so at most ``2 x ENGINES + 1`` closed runs wait, and the
spare entry takes the one extra run that a full count starts. The token
queue is bounded by the same argument. The formal proofs set ``RUN_W`` and ``RECORD_MAX`` smaller to
reach these cases, and the builds keep the defaults.

Unit interfaces
---------------

Signals are named by the unit that drives them. Widths come from
``rtl/include/ftd_defs.vh``. Every stream below moves one item per cycle while
valid (and ready, where a ready exists).

Profile bus (``ftd_csr`` to all units)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The active code of a slot changes only at an apply of that slot, which needs
the slot quiesced, and the shared values change only at an apply made under
``CTRL.QUIESCE``. A value marked per slot is a packed vector of both slots,
slot s in bits ``[s*W +: W]``, where W is the width in the table. A unit
picks the slice of the frame it is working on.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Per slot
     - Meaning
   * - ftd_csr_apply
     - 1
     - no
     - One-cycle pulse when a profile takes effect
   * - ftd_csr_n
     - 14
     - yes
     - N
   * - ftd_csr_labels_a, _b
     - 128
     - yes
     - Branch labels, branch (s, a) at ``[4*(2s+a) +: 4]`` as {u, p1, p2, p3}
   * - ftd_csr_punct_masks
     - 28
     - yes
     - Phase p mask at ``[7p +: 7]``
   * - ftd_csr_punct_period
     - 2
     - yes
     - P - 1
   * - ftd_csr_tail_mask
     - 8
     - yes
     - Tail mask
   * - ftd_csr_cw_len
     - 16
     - yes
     - C
   * - ftd_csr_reg_len
     - 16
     - yes
     - Length of the regular part
   * - ftd_csr_frame_len
     - 16
     - yes
     - B = F + C
   * - ftd_csr_marker
     - 192
     - no
     - Marker bit i at bit i
   * - ftd_csr_marker_len
     - 8
     - no
     - F
   * - ftd_csr_derand_en
     - 1
     - yes
     - Derandomizer enable
   * - ftd_csr_derand_taps, _seed
     - 24
     - yes
     - Taps T and seed S
   * - ftd_csr_derand_len
     - 5
     - yes
     - L
   * - ftd_csr_kappa
     - 6
     - yes
     - kappa
   * - ftd_csr_acq_len
     - 8
     - yes
     - V
   * - ftd_csr_stop_mode
     - 2
     - yes
     - Stopping mode
   * - ftd_csr_iter_max
     - 6
     - yes
     - Iteration maximum
   * - ftd_csr_theta
     - 12
     - yes
     - theta
   * - ftd_csr_crc_en, _wide
     - 1
     - yes
     - CRC enable, 32-bit width
   * - ftd_csr_crc_poly, _init
     - 32
     - yes
     - CRC polynomial and initial value
   * - ftd_csr_corr
     - 32
     - no
     - Correction entry i at ``[4i +: 4]``
   * - ftd_csr_conf_count
     - 3
     - no
     - Confirmation count
   * - ftd_csr_miss_limit
     - 4
     - no
     - Miss limit
   * - ftd_csr_acq_thresh
     - 18
     - no
     - Acquisition threshold
   * - ftd_csr_track_thresh
     - 15
     - no
     - Tracking threshold
   * - ftd_csr_gain_scale
     - 8
     - no
     - K
   * - ftd_csr_gain_fixed
     - 1
     - no
     - Fixed gain
   * - ftd_csr_gain_default
     - 16
     - no
     - Default gain
   * - ftd_csr_gain_avg
     - 3
     - no
     - Gain averaging exponent A
   * - ftd_csr_budget
     - 80
     - no
     - Entry i at ``[20i +: 20]`` as {cap[5:0], fill threshold[13:0]}

Ingress to synchronizer and ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units are built together, so their interface stays inside the pair
(the shift line ``ftd_in_line``, the captured beat ``ftd_in_cap_*`` with its
slot bit ``ftd_in_cap_slot``, the marker reports ``ftd_sync_report_*`` and
the estimate ``ftd_in_snr``). Both restart only on
``ftd_csr_apply_shared``, the apply that takes the shared registers.
``ftd_in`` also reads ``ftd_sync_polarity``, ``ftd_sync_lock`` and
``ftd_sync_loss`` to restart the marker averaging.
``ftd_in`` gives the ring ``ftd_in_llr_valid``, ``ftd_in_llr_data``
(``LANES`` x 6 bits, lowest index in the low bits) and
``ftd_in_llr_index`` (32-bit index of the lowest symbol).

For the register file, ``ftd_sync`` drives ``ftd_sync_next_seq``,
``ftd_sync_state``, ``ftd_sync_polarity`` and the one-cycle pulses
``ftd_sync_lock``, ``ftd_sync_loss``, ``ftd_sync_miss`` and
``ftd_sync_slip`` (accepted frames only), and ``ftd_in`` drives
``ftd_in_symbols``. ``ftd_sync_idle`` is low from a frame decision until the
cycle after its descriptor. ``ftd_sync_refused`` pulses once for every frame
that ``STAT_REFUSED`` counts. A descriptor with its ``ftd_sync_desc_slot``
is the accepted-frame event of that slot.

The slot bit of each beat is delayed by the correlator's three stages in
``ftd_sync_boundary``, so it reaches the lanes beside the offsets whose
newest symbol is in that beat. The slot of the frame after a marker at P is
the bit of lane offset P + 17. A marker located early in its window is only
decided after the lanes have passed that offset, so ``ftd_sync_frame``
keeps the bits of the last 32 lane cycles and reads the sample back.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_csr_flush
     - 1
     - One-cycle pulse for a write of 1 to ``CTRL.FLUSH``
   * - ftd_csr_flush_idle
     - 24
     - ``FLUSH_IDLE``
   * - ftd_in_flushing
     - 1
     - A flush runs (``STATUS.FLUSHING``)
   * - ftd_in_cap_end
     - 1
     - One-cycle token to ``ftd_sync`` behind the last beat of a flushed stream
   * - ftd_in_flush_done
     - 1
     - One-cycle pulse in the last flushing cycle; the ring writes its part-filled word

Synchronizer to ring
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_sync_desc_valid
     - 1
     - One-cycle pulse per accepted frame
   * - ftd_sync_desc_start
     - 32
     - Symbol index of the first codeword symbol
   * - ftd_sync_desc_seq
     - 32
     - Sequence number
   * - ftd_sync_desc_time
     - 64
     - Frame time
   * - ftd_sync_desc_snr
     - 16
     - SNR estimate
   * - ftd_sync_desc_slip
     - 8
     - Slip, signed
   * - ftd_sync_desc_flags
     - 8
     - Header flags, polarity in bit 0
   * - ftd_sync_desc_slot
     - 1
     - Code slot of the frame
   * - ftd_sync_idle
     - 1
     - No descriptor is in flight

Copy bus (ring to engines) and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_ring_copy_valid
     - 1
     - Copy word valid
   * - ftd_ring_copy_data
     - 48
     - Codeword symbols 8j .. 8j+7, lane i at ``[6i +: 6]``, polarity applied
   * - ftd_ring_copy_first
     - 1
     - Word 0 of a frame
   * - ftd_ring_copy_last
     - 1
     - Last word of a frame
   * - ftd_ring_copy_engine
     - ENGINES
     - One-hot target engine
   * - ftd_ctl_bound
     - 6
     - Latched bound, valid with the first word
   * - ftd_ctl_cap
     - 6
     - Budget cap for the current ring fill (32 when no entry applies)
   * - ftd_eng_free
     - ENGINES
     - Engine e may take a frame
   * - ftd_eng_setup_busy
     - 2 x ENGINES
     - Engine e sets up the derandomizer of slot s, bit 2e + s
   * - ftd_eng_idle
     - ENGINES
     - Engine e holds no frame at all

The engine takes one word per cycle, with no backpressure. The ring also
drives ``ftd_ring_head_ready`` and the head's context (``ftd_ring_head_time``,
``_snr``, ``_slip``, ``_flags``), ``ftd_ring_drop_valid`` with
``ftd_ring_drop_time``, ``ftd_ring_fill`` and ``ftd_ring_idle``. The
scheduler drives ``ftd_ctl_assign`` and ``ftd_ctl_assign_engine``, and hands
the frame context to the output stage on ``ftd_ctl_ctx_valid`` with
``_engine``, ``_bank``, ``_time``, ``_snr``, ``_slip`` and ``_flags``. The
output stage counts sequence numbers itself, because frames reach it in
sequence order. An engine must lower ``ftd_eng_free`` after each assignment.
The engine-to-output signals below are vectors with one slice per engine.

Engine to output
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_eng_done
     - 1
     - One-cycle pulse when a frame finishes
   * - ftd_eng_done_bank
     - 1
     - Decision bank holding it
   * - ftd_eng_done_iter
     - 6
     - Iterations
   * - ftd_eng_done_bound
     - 6
     - Bound
   * - ftd_eng_done_reason
     - 4
     - Stop reason
   * - ftd_eng_done_crc
     - 2
     - CRC result
   * - ftd_eng_done_errors
     - 16
     - Channel-error count, saturating
   * - ftd_eng_next_bank
     - 1
     - Bank the next assigned frame will use
   * - ftd_out_release
     - 1
     - Pulse: the bank given by ftd_out_release_bank is empty again
   * - ftd_out_release_bank
     - 1
     - Bank released
   * - ftd_out_dec_addr
     - 10
     - Decision word address
   * - ftd_out_dec_bank
     - 1
     - Bank read
   * - ftd_eng_dec_data
     - 32
     - Decision word, one cycle after the address

Decision word j holds decisions 32j .. 32j+31, decision 32j + i at bit 31 - i.
For the register file, the output stage drives ``ftd_out_seq``,
``ftd_out_idle`` and the one-cycle pulses ``ftd_out_frame_left`` (with
``ftd_out_frame_iter``), ``ftd_out_crc_fail`` and ``ftd_out_drop_left``
(with ``ftd_out_drop_count``).

Inside the engine
~~~~~~~~~~~~~~~~~

Step stream into ``ftd_siso``, steps of a half in ascending order:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_siso_in_valid / _ready
     - 1
     - Handshake
   * - ftd_siso_in_apri
     - 7
     - a-priori x_k (zero in half 0)
   * - ftd_siso_in_rs
     - 6
     - Systematic LLR (zero for constituent 2)
   * - ftd_siso_in_r1, _r2, _r3
     - 6
     - Parity LLRs, zero when punctured
   * - ftd_siso_in_tx
     - 4
     - {sys, p1, p2, p3} transmitted (constituent 1), 0 in constituent 2
   * - ftd_siso_in_addr
     - 14
     - Extrinsic address, k or pi(k)

Half control, from the sequencer: ``ftd_seq_half_start`` (pulse),
``ftd_seq_half_c2``, ``ftd_seq_half_first`` (first half of this constituent in
this frame, so seeds are zero), ``ftd_seq_term_start`` (pulse), and from the
core ``ftd_siso_term_done`` and ``ftd_siso_half_done``. The tail symbols
come from ``ftd_bm_tail`` (192 bits): value v (0 = rs, 1 .. 3 = r1 .. r3) of
tail step t of constituent c (0 = constituent 1) at
``[6*((4c + t)*4 + v) +: 6]``.

The core takes ``ftd_seq_half_start`` and ``ftd_seq_term_start`` only while
it is idle, and ``ftd_bm_tail`` and the profile must stay stable from
``ftd_seq_term_start`` to ``ftd_siso_term_done``. Step k is held in input
buffer bank ``floor(k/64) mod 6``. In any cycle the backward, forward and the
two acquisition readers work in windows w, w + 1, w + 2 and w + 4, so they
always read four different banks. The first backward step waits 2V cycles (one
when V is 0), so no entry is read before it is written or after it is
overwritten. A half lasts exactly ``N + max(2V, 1) + 70`` cycles from
``ftd_seq_half_start`` to ``ftd_siso_half_done``, and the output stage adds
its own latency before ``ftd_llr_half_done``.

Core to ``ftd_llr``, one step per cycle with no backpressure, steps in
descending order within each window and windows in ascending order. In
constituent-2 halves the core returns ``rs`` and ``tx`` as 0, and in
constituent-1 halves it returns ``addr`` as k:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_siso_out_valid
     - 1
     - Step valid
   * - ftd_siso_out_k
     - 14
     - Step index
   * - ftd_siso_out_alpha
     - 192
     - alpha_k(s) at ``[12s +: 12]``, modulo
   * - ftd_siso_out_beta
     - 192
     - beta_{k+1}(s) at ``[12s +: 12]``, modulo
   * - ftd_siso_out_apri ... _addr
     - as in
     - The step's inputs as stored
   * - ftd_siso_out_last
     - 1
     - Last step of the half

``ftd_llr`` outputs the extrinsic write (``ftd_llr_xw_valid``,
``ftd_llr_xw_addr``, ``ftd_llr_xw_data``), ``ftd_llr_half_done`` after the
last extrinsic write and, in constituent-1 halves, after the CRC and the
channel-error count are final, ``ftd_llr_min_abs`` (14 bits),
``ftd_llr_crc_pass`` and ``ftd_llr_errors``, which are valid with
``ftd_llr_half_done`` only. ``ftd_llr_crc_pass`` is 0 when the CRC is off. The
constituent, its labels and the decision bank (``ftd_seq_dec_bank``) are
sampled at ``ftd_seq_half_start`` and held through the half. The transmitted
flags used by the re-encoder are rebuilt in natural order from the puncture
masks, which keeps the reorder buffer at five bits per step. The sequencer
drives ``ftd_eng_abandoned`` once a flagged permutation entry has been met,
and the output stage then drops its remaining extrinsic writes.

Code slots in the engine
~~~~~~~~~~~~~~~~~~~~~~~~

An engine takes the code slot of each frame on ``ftd_ctl_slot`` with the
first copy word, as it takes the bound. The sequencer keeps two slot
selections. The copy slot follows the copy path and
switches with the first copy word. The decode slot follows the recursion and
switches when the new frame becomes the sequencer's frame, which is at its
assignment when the engine is idle and, for a frame taken during a last half,
once the previous frame has been handed over. The termination init therefore
runs with the new frame's slot and keeps its place in the schedule. A frame
that ends reports its slot on ``ftd_eng_done_slot`` with ``ftd_eng_done``,
and ``ftd_eng_slot`` gives the decode slot to ``ftd_pi``, which samples it
at each restart of the permutation stream.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copy slot
     - Decode slot
   * - ``ftd_bm``
     - Derandomizer, copy length, tail split
     - Step or pair reader (N, puncturing, regular length)
   * - ``ftd_siso``
     - None
     - N, V, branch labels, termination init
   * - ``ftd_llr``
     - None
     - N, labels, kappa, puncturing, CRC, re-encoding
   * - ``ftd_pi_xbank`` (radix-4)
     - None
     - N
   * - ``ftd_ctl`` sequencer
     - None
     - Stop mode, theta, CRC enable

``ftd_engine`` selects the decode slot's values from the per-slot profile
bus for the recursion, the output stage and the sequencer, and ``ftd_bm``
receives both slots and both selections. The correction table is shared by
the slots and is not selected. The two selections differ from the copy-in of
a frame taken during a last half until the frame before it has been handed
over. At radix-2 they are always equal, because the sequencer takes no frame
before the previous one has been handed over.

Values that the units derive from the profile when a half starts (the last
step, the pair count, the window of step N - 1, the acquisition lag) are
formed from the decode slot's values in that cycle, so a change of slot
costs no cycles. ``ftd_bm`` keeps the values that need time or that the copy
slot must see in the cycle it switches, once per slot:

.. list-table::
   :header-rows: 1

   * - Value
     - Bits at radix-2
     - Bits at radix-4
     - Formed
   * - Derandomizer sequence for the first copy words
     - 32
     - 48
     - Set-up after the slot's apply
   * - Look-ahead recurrence taps
     - 24
     - 24
     - Last step of the set-up
   * - Regular part in copy words
     - 13
     - 12
     - One cycle after the slot's profile changes
   * - Regular part in channel words
     - none
     - 13
     - One cycle after the slot's profile changes

The derandomizer set-up of a slot starts with an apply of that slot
(``ftd_csr_apply`` with ``ftd_csr_apply_slot``) and lasts 32 cycles at
radix-2 and 48 at radix-4. Both slots share its sequence registers, so an
apply of one slot during the other slot's set-up is held as pending and
starts when that set-up ends. An apply of the slot whose set-up runs starts
it again. ``ftd_bm_setup_busy`` has one bit per slot, set from the apply
until the slot's set-up has ended, pending time included.

The engine passes these bits to the scheduler as ``ftd_eng_setup_busy``,
and the scheduler gives the head frame only to an engine whose bit for
the frame's slot is clear. The copy-in cannot be held once it has started,
so this is the interlock that keeps a copy-in or a decode of slot s from
starting before a set-up of slot s has ended. A set-up of the other slot
holds no frame, because a set-up writes only its own slot's sequence and
taps, while the copy-in reads those of its copy slot. A frame of slot s
waits at the head for at most the set-up time of the applies waiting at
that moment, and the frames behind it wait with it. No frame of slot s can
be in the block when its set-up starts, since the apply needs slot s
quiesced. The scheduler checker asserts that no frame is assigned to an
engine that sets up the frame's slot, and the engine checker that no copy
word and no termination init or half of a slot meets that slot's set-up.

Permutation table (``ftd_pi``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ftd_csr_n
     - 2 x 14
     - N of each slot, slot s in bits [14s + 13:14s]
   * - ftd_csr_pi_base
     - 2 x 11
     - First RAM word of each slot's region, slot s in bits [11s + 10:11s]
   * - ftd_eng_slot
     - 1/eng
     - Decode slot of the engine, sampled with ``ftd_seq_pi_restart`` and
       held while its stream runs
   * - ftd_csr_pi_load_valid
     - 1
     - Store entry
   * - ftd_csr_pi_load_index
     - 14
     - RAM entry index (8 x BASE + i)
   * - ftd_csr_pi_load_data
     - 14
     - Entry value
   * - ftd_csr_pi_commit
     - 1
     - Write the partly filled word
   * - ftd_pi_load_done
     - 1
     - The entry or commit handed over has been taken, and its word written
       if it completed one
   * - ftd_csr_pi_inject
     - 18
     - Error injection for the next word written
   * - ftd_csr_pi_rd_valid
     - 1
     - Read request
   * - ftd_csr_pi_rd_index
     - 14
     - RAM entry index to read
   * - ftd_pi_rd_done
     - 1
     - Read data valid
   * - ftd_pi_rd_data
     - 14
     - Entry, corrected
   * - ftd_pi_rd_flags
     - 2
     - {uncorrectable, corrected}
   * - ftd_seq_pi_restart
     - 1/eng
     - Restart the engine's stream at pi(0) of its decode slot
   * - ftd_seq_pi_flush
     - 1/eng
     - Discard the engine's stream
   * - ftd_pi_addr_valid / _ready
     - 1/eng
     - Engine's stream handshake
   * - ftd_pi_addr_data
     - 14/eng
     - pi(k)
   * - ftd_pi_addr_err
     - 1/eng
     - Entry came from an uncorrectable word
   * - ftd_pi_ecc_corr, _uncorr
     - 1
     - One-cycle event pulses

``ftd_csr`` hands over one table access at a time (an entry, a commit or a
read) and the next one only after the done pulse of the last. Region and
refusal checks are made in ``ftd_csr``, and ``ftd_pi`` takes every access it
is given.

Memory
------

Every storage array of 512 bits or more is counted, in flops or in a macro.
Mbit means 10^6 bits.

.. list-table::
   :header-rows: 1

   * - Store
     - Bits
     - Large
     - Small
   * - Ring, 13,690 x 48
     - 657,120
     - 1
     - 1
   * - Descriptor queue, 32 x 110
     - 3,520
     - 1
     - 1
   * - Permutation RAM, 1,115 x 120
     - 133,800
     - 1
     - 1
   * - Ingress line, 192 x 8
     - 1,536
     - 1
     - 1
   * - Channel RAM, 6,690 x 48
     - 321,120
     - 4
     - 1
   * - Extrinsic RAM, 8,920 x 7
     - 62,440
     - 4
     - 1
   * - Decision RAM, 2 x 279 x 32
     - 17,856
     - 4
     - 1
   * - Input buffer, 6 x 64 x 39
     - 14,976
     - 4
     - 1
   * - Alpha buffer, 64 x 192
     - 12,288
     - 4
     - 1
   * - Seed store, 2 x 139 x 64
     - 17,792
     - 4
     - 1
   * - Reorder buffer, 128 x 5
     - 640
     - 4
     - 1
   * - Drop-run queue, 10 x 112
     - 1,120
     - 1
     - 0

The small build's drop-run queue (4 x 112 bits) is below 512 bits.
The table gives logical bits. The netlist holds each array in fixed-shape
ASAP7 macros and a few flops (the RAM mapping of the sign-off chapter). The
words past the macro rows go to a smaller RAM wrapper, which is tiled the
same way. The bits of all those macros and flops, with the other arrays of
512 bits or more that stay in flops, are what the limits are checked
against. ``make synth`` and ``make memory-BUILD`` report every array
with its logical and its counted bits, per array and per unit, and fail when
a total is over its limit of 2.6 Mbit or 1.25 Mbit. The counted totals
are within both limits.

Radix-4 configurations
----------------------

The radix-4 configurations take two trellis steps per cycle in every
recursion unit, which halves the time an engine spends on a frame.
``RADIX`` (2 or 4) is the fourth parameter of ``ftd_top``. The shipped
builds stay radix-2. Two test configurations set it to 4 and are otherwise
the large and small builds. They are ``ftd_top`` with its parameters set on
the tool's command line (``PARAMS_large-r4`` and ``PARAMS_small-r4`` in the
Makefile), read from the file list of the matching build. Bit 9 of the
``BUILD`` register reads 1 in them.

.. list-table::
   :header-rows: 1

   * - Configuration
     - ``ENGINES``
     - ``LANES``
     - ``LOGMAP``
     - ``RADIX``
   * - large
     - 4
     - 2
     - 1
     - 2
   * - small
     - 1
     - 1
     - 0
     - 2
   * - large-r4
     - 4
     - 2
     - 1
     - 4
   * - small-r4
     - 1
     - 1
     - 0
     - 4

Every profile that a radix-2 build accepts is accepted unchanged. This
includes every N (odd N and N not a multiple of the window among them),
every V from 0 to 128 (odd V among them), every stopping mode and every
permutation table. A radix-4 step is exactly two radix-2 steps (see the
arithmetic chapter, section Radix-4 steps), so every frame matches the same
fixed-point model bit for bit.

Units at two steps per cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Radix-4 design
   * - ftd_siso
     - Forward, backward and two acquisition units of 16 ACS each, in the
       grouped two-level form. A run with an odd number of steps takes one
       radix-2 step from the first level. The window stays 64 steps (32
       cycles). The input buffer keeps six banks, each of 32 entries of two
       steps (78 bits), written a pair per cycle in step order, and step k
       stays in bank ``floor(k/64) mod 6``, so the four readers still use
       four different banks. The forward unit writes both steps' alpha
       into one alpha buffer entry (32 x 384 bits). Seeds are recorded at
       the same step positions as in radix-2. The backward unit hands two
       steps per cycle to ``ftd_llr`` with the alpha and beta of both. The
       termination init keeps its four steps per constituent.
   * - ftd_bm
     - The channel RAM is split into two 1R1W banks of 3,345 x 48 bits,
       holding the even and the odd words. The copy-in derandomizes 16
       symbols per cycle and writes one word into each bank. A half reads up
       to one word from each bank per cycle into a six-word buffer and
       produces two depunctured steps per cycle.
   * - ftd_llr
     - Two lambda trees, and the extrinsic, scaling, clipping, S2 minimum,
       hard decisions, CRC and re-encoder for two steps per cycle. The
       decision reorder buffer holds 64 entries of two decisions and
       releases two per cycle. A pair with one step missing (a single step)
       is accepted.
   * - ftd_pi
     - The extrinsic RAM of each engine is split into four 1R1W banks of
       2,230 x 7 bits by the two low address bits. Reads pass through
       per-bank queues and a reorder buffer, and writes through per-bank
       write queues, as given below. Each engine takes two permutation
       entries per cycle in constituent-2 halves through a prefetch FIFO of
       four words.
   * - ftd_ring
     - The ring word holds 16 symbols (6,845 x 96 bits). The copy reads one
       word per cycle and delivers 16 symbols per cycle, with the realigner
       and the polarity correction 16 lanes wide. The ring is written once
       every 8 cycles in large-r4 and every 16 in small-r4, and the copy
       bus carries 16 symbols (96 bits). The guard, the queue and the drop
       rules are unchanged in symbols.
   * - ftd_ctl
     - Half timing as budgeted below. The sequencer's rules and the stopping
       rules are unchanged, and the next frame's copy-in may overlap the
       end of a last half, as given below.

Engine signals at radix-4
~~~~~~~~~~~~~~~~~~~~~~~~~

At radix-4 the engine signals keep their radix-2 names. A signal that
carries one value per step carries two, the value of step 2j in the low
slice and that of step 2j + 1 in the high slice, so its width doubles. A
pair always starts at an even step. When N is odd the last pair of a half
holds step N - 1 alone, and its ``_single`` flag is set. Every unit takes
``RADIX`` as a parameter, and the radix-2 widths and behaviour do not
change. The constants are in ``rtl/include/ftd_radix4_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Signal
     - Width
     - Meaning at radix-4
   * - ftd_ring_copy_data
     - 96
     - Codeword symbols 16j .. 16j+15, lane i at ``[6i +: 6]``
   * - ftd_bm_pair_valid / _ready
     - 1
     - Pair stream out of ``ftd_bm``, pairs of a half in ascending order
   * - ftd_bm_pair_rs, _r1, _r2, _r3
     - 12
     - Systematic and parity LLRs of both steps, zero when punctured
   * - ftd_bm_pair_tx
     - 8
     - Transmitted flags of both steps
   * - ftd_bm_pair_k
     - 14
     - Index 2j of the low step
   * - ftd_bm_pair_single
     - 1
     - The pair holds step 2j only
   * - ftd_bm_pair_last
     - 1
     - Last pair of the half
   * - ftd_bm_read_done
     - 1
     - Pulse: the half has read its last channel word
   * - ftd_pi_addr_valid / _ready
     - 1/eng
     - Permutation stream, two entries per transfer
   * - ftd_pi_addr_data
     - 28/eng
     - pi(2j) low, pi(2j + 1) high
   * - ftd_pi_addr_err
     - 2/eng
     - Entry came from an uncorrectable word, one flag per entry
   * - ftd_siso_in_valid / _ready
     - 1
     - Pair stream into the core
   * - ftd_siso_in_apri
     - 14
     - a-priori of both steps
   * - ftd_siso_in_rs ... _tx
     - as bm
     - As on the pair stream of ``ftd_bm``
   * - ftd_siso_in_addr
     - 28
     - Extrinsic addresses of both steps
   * - ftd_siso_in_single
     - 1
     - The pair holds its low step only
   * - ftd_siso_out_valid
     - 1
     - Pair valid on the core output
   * - ftd_siso_out_k
     - 14
     - Index 2j of the low step
   * - ftd_siso_out_alpha
     - 384
     - alpha of steps 2j (low) and 2j + 1 (high)
   * - ftd_siso_out_beta
     - 384
     - beta_{2j+1} (low) and beta_{2j+2} (high)
   * - ftd_siso_out_apri ... _addr
     - doubled
     - The pair's inputs as stored
   * - ftd_siso_out_single
     - 1
     - Only the low step is valid
   * - ftd_siso_out_last
     - 1
     - Last pair of the half
   * - ftd_eng_hold
     - 1
     - Engine hold from the write queues, leaves a flop
   * - ftd_eng_starve
     - 1
     - From ``ftd_siso``: the input-buffer writer waits for a pair that has
       not arrived
   * - ftd_pi_starve
     - 1
     - From ``ftd_pi_xbank``, a cycle later from a flop: the core was ready
       for a pair that was not complete
   * - ftd_llr_xw_valid
     - 2
     - Extrinsic write of each step
   * - ftd_llr_xw_addr
     - 28
     - Addresses of both writes
   * - ftd_llr_xw_data
     - 14
     - Values of both writes
   * - ftd_pi_xw_done
     - 1
     - Pulse: ``ftd_llr_half_done`` has been seen and every write queue is
       empty

The core and ``ftd_llr`` treat ``ftd_eng_hold`` as a clock enable. While it
is high the core keeps every register, including its outputs to
``ftd_llr``, and ``ftd_llr`` keeps its pipeline and its extrinsic write
outputs. A pair on the core output, and a write on the ``ftd_llr`` outputs,
is taken in every cycle in which ``ftd_eng_hold`` is low. The core takes a
pair from its input only when its input-buffer writer needs one, and its
schedule waits while the pair is missing (``ftd_eng_starve``).
``ftd_pi_xbank`` offers a pair in the first cycle in which it is complete
and the core is ready, and it marks every cycle in which the core was ready
for an incomplete pair on ``ftd_pi_starve``.
A pair reaches the core output in step order within its window as in
radix-2, in descending pair order within a window and ascending window
order. A single pair is always the pair of step N - 1 with N odd.

The sequencer takes ``ftd_pi_xw_done`` as the end of the half in place of
``ftd_llr_half_done``. ``ftd_llr_min_abs``, ``ftd_llr_crc_pass`` and
``ftd_llr_errors`` therefore stay valid from ``ftd_llr_half_done`` until
the next ``ftd_seq_half_start``. An entry flag on a permutation entry that
the half does not need (the high entry of the last transfer when N is odd)
is ignored. The extrinsic access unit ``ftd_pi_xbank`` sets
``ftd_eng_abandoned`` when a flagged entry is met, and from then on a pair
carries its own step indices as addresses and a zero a-priori, and makes no
extrinsic access.

Extrinsic access
~~~~~~~~~~~~~~~~

In a constituent-1 half the two addresses of a pair are k and k + 1, which
always fall in different banks, so reads and writes never wait. In a
constituent-2 half ``pi(k)`` and ``pi(k + 1)`` can fall in one bank, and the
input buffer gives no slack, because an acquisition unit reads a pair one
cycle after it is written (the forward unit does at V = 0). The read path is
therefore split from the writer.

The issuer takes a pair of addresses from the permutation stream, gives it
two reorder slots and pushes one request into the queue of each bank. Each
bank serves one request per cycle and returns the a-priori to its slot. The
input-buffer writer starts eight cycles after the first request of the half
and takes pairs in step order, each with its two slots filled. A flagged
permutation entry is not issued, and its slot is marked. The issuer stops
while no slot is free or a queue is full. Constituent-1 halves use the same
path with the addresses k and k + 1 and without the lead, and the writer
takes each pair once it is complete.

The extrinsic writes of ``ftd_llr`` enter one write queue per bank, and each
bank writes one per cycle. A half ends only when every write queue is empty,
so the next half needs no hazard logic. Each address is still read once and
written once per half, and written after its read, because a step's write
needs its read data.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Figure
     - Value
     - Reason
   * - Banks
     - 4
     - A pair needs two reads and two writes per cycle, so each bank carries
       half a read and half a write per cycle on a random table. The
       harness's table puts the two steps of every pair in banks of
       different parity, so it never waits. Eight banks would double the
       queue bits for a gain on random tables only.
   * - Read lead
     - 8 cycles
     - A request that enters its queue behind three others is served within
       four cycles, and the bank read and the slot write take three more,
       so the writer does not wait for a request that found room.
   * - Read queue
     - 4 per bank
     - Holds a burst of four requests to one bank above its rate. A deeper
       queue would need a longer lead to help.
   * - Reorder slots
     - 16
     - Two requests per cycle over the eight-cycle lead.
   * - Write queue
     - 4 per bank
     - Four entries as for reads. The hold is decided from the level a
       queue will have in the next cycle, so the two writes of the cycle in
       which it is decided are already counted and a queue never holds more
       than four (proved by ``formal-ftd_pi_xbank``).
   * - Prefetch FIFO
     - 4 words
     - With four engines in constituent-2 halves, round robin gives each
       engine one word every four cycles, which it uses in exactly four.
       From a freed word to the next word's arrival takes at most seven
       cycles (request, three other engines and one register access, two
       for the read), and the three full words behind the one in use last
       twelve.

With four engines in constituent-2 halves at once, the permutation port is
busy in every cycle. A single register access is then hidden by the FIFOs,
but every access takes one port cycle that the engines needed, and the
engines together lose at most one word (four transfers) of stalls for it.
A table load stores one word per eight entries, so loading a region of
7,136 entries while the other slot runs costs the engines at most 3,568
stall cycles in all, spread over the load. SECDED and the abandon rule are
unchanged.

A table that puts long runs of pairs into one bank (for example
``pi(k) = 8(k mod 1,115) + floor(k / 1,115)`` at N = 8,920) stalls nearly
every cycle of a constituent-2 half, which gives about 12.5 cycles per bit
in small-r4. No queue depth gives full speed for every table, so the
targets are measured with the harness's table, and ``make perf`` reports
the stall counts for a random table and for this one.

Engine stall
~~~~~~~~~~~~

A full write queue stalls the engine as a whole. The recursion units, the
input buffer and its writer, the step stream to ``ftd_llr`` and the
pipeline of ``ftd_llr`` up to the write queues hold their state, so no
write is lost or reordered. The hold (``ftd_eng_hold``) is asserted when a
write queue will hold four entries in the next cycle. It is computed a
cycle ahead and leaves a flop, because it fans out to the whole core.
``ftd_bm`` holds its next pair, while the issuer, the bank queues, the
banks and the permutation stream run on.

A missing pair does not hold the engine. Only the input-buffer writer
waits for it, and no input-buffer entry is read before its pair is
written, which the input buffer's bound checker asserts.

Next frame during the last half
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At radix-4, when the decision after a constituent-2 half makes the next half
the last (limit, S2 or budget), the engine raises ``ftd_eng_free`` as soon as
``ftd_bm`` has read that half's last channel word, provided a decision bank
is empty. The next frame's copy-in then overlaps the rest of the half. Its
termination init starts once the copy-in and the tail split are done and the
last half has ended, because the last windows of that half still load their
start vectors from the termination metrics. Its permutation stream restarts
with the termination init, after the flush at the previous frame's end. The
new frame takes the other decision bank, so ``ftd_out`` still releases
frames in the order of their assignment. The new frame can be of the other
code slot, and its copy-in then runs with the copy slot while the last half
runs with the decode slot (see Code slots in the engine). A frame whose last
half is not known in advance (one that may end on its CRC in CRC and combined modes, or
is abandoned for a table error) is offered only when it ends, as in
radix-2. A frame offered early at its limit can still end with a CRC or
combined stop reason if its CRC passes in that last half.

Latency budget
~~~~~~~~~~~~~~

The budget is for N = 8,920, rate 1/3 (C = 26,772), 8 fixed iterations,
V = 80 and the harness's table, with the output never stalled. The radix-2
column is the small build. The 16.888 cycles per bit that ``make perf``
measures for it are 150,641 cycles per frame, of which 894 lie outside the
16 core halves (9,150 cycles each) and the copy-in (3,347). The core
figures below are those of the RTL, and the items marked "about" are
estimates from reading the RTL. With them the radix-2 column gives 16.889
cycles per bit in the small build and 4.221 in the large one, against
16.888 and 4.221 measured.

.. list-table:: Cycles per half
   :header-rows: 1
   :widths: 52 24 24

   * - Item
     - Radix-2
     - Radix-4
   * - Steps of the half (N, radix-4 ceil(N/2))
     - 8,920
     - 4,460
   * - Acquisition lag (max(2V, 1), radix-4 max(2 ceil(V/2), 1))
     - 160
     - 80
   * - Window
     - 64
     - 32
   * - Core pipeline
     - 6
     - 6
   * - Step stream start in ``ftd_bm`` and the join
     - about 4
     - about 4
   * - Read lead, constituent 2 only
     - 0
     - 8
   * - Write queue stage and drain
     - 0
     - 2
   * - Output stage and decision (14 with log-MAP)
     - about 17
     - about 17
   * - Decision reorder and CRC, constituent 1 only
     - about 64
     - about 32
   * - Constituent-2 half
     - 9,171
     - 4,609
   * - Constituent-1 half
     - 9,235
     - 4,633

The decision reorder and CRC item is the time from the last decision to the
CRC result. The last window's decisions are read after those of the window
before, which take one window time, so the item halves with two decisions
per cycle.

.. list-table:: Cycles per frame
   :header-rows: 1
   :widths: 52 24 24

   * - Item
     - Radix-2
     - Radix-4
   * - Eight constituent-2 halves
     - 73,368
     - 36,872
   * - Eight constituent-1 halves
     - 73,880
     - 37,064
   * - Copy-in (ceil(C/8), radix-4 ceil(C/16))
     - 3,347
     - 1,674
   * - Tail split
     - about 34
     - about 34
   * - Termination init
     - about 10
     - about 10
   * - Hand-off (frame done, assignment, first copy word)
     - about 9
     - about 9
   * - Overlap of the next copy-in with the last half (V + 89)
     - 0
     - -169
   * - Frame, small and small-r4
     - 150,648
     - 75,494
   * - Cycles per bit, small and small-r4 (target 8.5 for small-r4)
     - 16.889
     - 8.463
   * - Cycles per bit, large and large-r4, per engine frame over four
       engines (target 2.15 for large-r4)
     - 4.221
     - 2.115

.. list-table:: Cycles per bit at V = 128 by the same budget (reported, not claimed)
   :header-rows: 1

   * - Configuration
     - Radix-2
     - Radix-4
   * - small, small-r4
     - 17.061
     - 8.544
   * - large, large-r4
     - 4.264
     - 2.135

At V = 80 small-r4 has 326 cycles per frame in hand, about 20 per half,
and any stage added to every half costs 16 cycles per frame. If the
estimated items were not reduced at all, so that the radix-2 remainder of
894 cycles stayed as it is and the overlap saved only the core's V + 38
cycles, small-r4 would come to 75,794 cycles, or 8.497 cycles per bit, and
keep 26 cycles. Large-r4 keeps about 1,250 cycles per engine frame. At
V = 128 small-r4 does not reach 8.5, as the radix-2 small build does not
reach 17.0 there. A random table adds up to six cycles of write drain per
constituent-2 half and a few stall cycles. For the radix-4 configurations
``make perf`` must print the cycles of every half and frame and the stall
counts beside this budget.

Radix-4 memory
~~~~~~~~~~~~~~

The radix-2 totals are those of the table in the Memory section, 2,585,544
bits in the large build and 1,243,088 in the small build. The radix-4
arrays keep their bits, and every queue that radix-4 adds or deepens is
counted, including those below 512 bits.

.. list-table::
   :header-rows: 1

   * - Store
     - Radix-2
     - Radix-4
     - Bits added per engine
   * - Ring
     - 13,690 x 48
     - 6,845 x 96
     - 0 (shared)
   * - Channel RAM
     - 6,690 x 48
     - 2 x 3,345 x 48
     - 0
   * - Extrinsic RAM
     - 8,920 x 7
     - 4 x 2,230 x 7
     - 0
   * - Input buffer
     - 6 x 64 x 39
     - 6 x 32 x 78
     - 0
   * - Alpha buffer
     - 64 x 192
     - 32 x 384
     - 0
   * - Decision reorder buffer
     - 128 x 5
     - 64 x 10
     - 0
   * - Extrinsic read queues (row, slot)
     - none
     - 4 x 4 x 16
     - 256
   * - Extrinsic reorder slots (a-priori, address, filled, flagged)
     - none
     - 16 x 23
     - 368
   * - Extrinsic write queues (row, value)
     - none
     - 4 x 4 x 19
     - 304
   * - Permutation prefetch FIFO
     - 2 x 114
     - 4 x 114
     - 228
   * - Channel word buffer
     - 4 x 48
     - 6 x 48
     - 96
   * - Tail capture of ``ftd_bm``
     - 5 x 48
     - 3 x 96
     - 48
   * - Input stage of the core
     - 2 x 39
     - 2 x 78
     - 78
   * - Total per engine
     -
     -
     - 1,378

.. list-table::
   :header-rows: 1

   * - Configuration
     - Bits
     - Limit
     - Margin
   * - large-r4
     - 2,591,056
     - 2,600,000
     - 8,944
   * - small-r4
     - 1,244,466
     - 1,250,000
     - 5,534

The reorder slots hold one flagged bit per pair rather than per slot, so
they take 360 bits rather than the 368 of the table. ``make synth`` lists
every array that Yosys infers. In both radix-4 configurations the arrays of
512 bits or more are exactly those of the matching radix-2 build (2,584,008
and 1,241,552 bits, with the 1,536-bit ingress line beside them). Registers that Yosys does not infer
as arrays, such as the alpha bypass of the core (192 bits), are in neither
figure.

Two code slots
--------------

The block holds two code slots, 0 and 1, and every accepted frame carries a
one-bit slot from the synchronizer to the egress. The register file keeps
both slots' active code registers and the values derived from them, and
drives them on the profile bus, so a change of slot between frames costs no
cycle and no set-up. The active code of slot s cannot change while
a frame of slot s is in the block, because an apply of slot s needs slot s
quiesced, so any unit may read the values of a slot at any point in the
life of a frame of that slot.

A frame that the synchronizer tracks is not yet in the block, so its slot
can be applied before its trailing marker is decided. ``ftd_sync_frame``
therefore latches the codeword and frame lengths of the slot when it places
the frame's trailing window, and closes the frame with those. It also keeps,
per slot, the symbol index ``j_a`` of the last apply of that slot alone, and
refuses a frame of the slot whose leading marker lies before it, whatever
``ftd_csr_accept`` shows at the decision. The first beat taken after the
apply reaches ``ftd_sync_received`` six cycles after ``ftd_csr_apply``
(ingress, boundary and three correlator stages), so the index is read then,
and the compare with the lead's offset is a registered 32-bit subtract.
Until that compare is registered, every frame of the slot is refused,
because a marker decided by then was received before the apply. A stored
index is dropped after two steps of bit 29 of the received count, so the
compare never wraps.

How a slot travels with a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. ``ftd_in`` gives every beat a slot bit, from ``s_axis_tuser`` in stream
   mode or from ``SLOT_CTRL.SELECT`` in register mode, and passes it to
   ``ftd_sync`` beside the symbols.
2. ``ftd_sync`` takes the bit of symbol P + F + 16 as the frame's slot, places
   the next marker with that slot's codeword length and puts the slot in the
   descriptor (``ftd_sync_desc_slot``). In acquisition each of the eight
   candidates keeps its own next offset, the slot it sampled and its
   confirmation count. Until its slot is sampled, the next offset holds the
   sampling point (the marker plus 17), so one compare serves both, and no
   marker offset or correlation history is stored.
3. ``ftd_ring`` stores the slot in the descriptor queue entry beside the start
   and the context, which makes the entry 110 bits wide. The slot of the head
   selects the codeword length that the readiness check compares and the
   length the copy latches. A drop reports the slot of the dropped head on
   ``ftd_ring_drop_slot``.
4. ``ftd_ctl_sched`` latches the slot of the head with the bound at the
   assignment (``ftd_ctl_slot``). The bound is the smaller of the iteration
   maximum of that slot and the budget cap. With no budget entry in force the cap is 32,
   so ``ftd_ctl_cap`` never lies below the bound of a frame of either slot.
5. The engine takes ``ftd_ctl_slot`` with the first copy word and keeps it for
   the job. When the job ends, it reports the slot with its result on
   ``ftd_eng_done_slot``.
6. ``ftd_out`` keeps the slot of each decision bank from the result. The
   record takes N and its payload length from that slot and gives the slot in
   header word 5 bit 2. When the last word of a frame record has been taken,
   ``ftd_out_frame_left`` is raised with ``ftd_out_frame_slot``. A drop record
   carries no slot, and a drop run may cover frames of both slots.

The register file counts each slot's frames in flight from the accepted
descriptor (``ftd_sync_desc_valid`` with ``ftd_sync_desc_slot``) to the frame
record event or the ring's drop, which is what ``QUIESCED`` of a slot waits
for.

Per-slot values
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Kept in
     - Selected by
   * - Active code registers of both slots
     - ``ftd_csr``
     - The unit that reads them
   * - Codeword, register and frame lengths
     - ``ftd_csr``
     - ``ftd_sync`` (slot of the frame), ``ftd_ring`` (slot of the head),
       the engine (copy slot)
   * - Iteration maximum
     - ``ftd_csr``
     - ``ftd_ctl_sched`` (slot of the head at the assignment)
   * - N
     - ``ftd_csr``
     - The engine (decode slot), ``ftd_pi`` (decode slot of each engine),
       ``ftd_out`` (slot of the record)
   * - Branch labels, puncture masks and period, tail mask
     - ``ftd_csr``
     - The engine (decode slot)
   * - Derandomizer settings
     - ``ftd_csr``
     - The engine (copy slot)
   * - kappa, V, stop mode, theta, CRC settings
     - ``ftd_csr``
     - The engine (decode slot)
   * - Table base (``PROF_SLOT.BASE``)
     - ``ftd_csr``
     - ``ftd_pi`` (decode slot of each engine)
   * - Constants a unit derives at an apply
     - That unit, one copy per slot
     - The unit, with the slot of its own path

The marker, the synchronizer settings, the gain, the correction table, the
budget table and ``FLUSH_IDLE`` are shared and exist once.

Slot selections in the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An engine can hold two frames of different slots at once, because the copy-in
of its next frame runs during the last half of the current one. The engine
therefore keeps two slot selections, both held by ``ftd_ctl_seq``:

* The copy slot switches when a copy-in begins. It selects the copy length,
  the register length and the derandomizer of the copy path in ``ftd_bm``.
* The decode slot switches when the decoding of the new job begins, with the
  termination init. It selects every value of the recursion, ``ftd_llr``, the
  stopping rule, the CRC, the re-encoding and the permutation stream, and it
  is the slot reported with the result.

The termination init keeps its place in the schedule and uses the decode slot
of the new job.

Slot signals between units
~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot-valued signals are 1 bit wide. The per-slot values of the profile bus
are listed with it.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Width
     - Meaning
   * - s_axis_tuser
     - port
     - ``ftd_in``
     - 1
     - Slot of the symbols of the beat in stream mode, steady over a frame
   * - ftd_csr_slot_source
     - ``ftd_csr``
     - ``ftd_in``
     - 1
     - ``SLOT_CTRL.SOURCE``, 1 for stream mode
   * - ftd_csr_slot_select
     - ``ftd_csr``
     - ``ftd_in``
     - 1
     - ``SLOT_CTRL.SELECT``, the slot of every beat in register mode
   * - ftd_in_cap_slot
     - ``ftd_in``
     - ``ftd_sync``
     - 1
     - Slot bit of the captured beat
   * - ftd_sync_desc_slot
     - ``ftd_sync``
     - ``ftd_ring``, ``ftd_csr``
     - 1
     - Slot of the accepted frame, with ``ftd_sync_desc_valid``
   * - ftd_sync_refused
     - ``ftd_sync``
     - ``ftd_csr``
     - 1
     - Pulse per frame refused because its slot was not accepting or was applied after the frame's leading marker
   * - ftd_csr_accept
     - ``ftd_csr``
     - ``ftd_sync``
     - 2
     - Slot s may have frames accepted
   * - ftd_csr_slot_valid
     - ``ftd_csr``
     - ``ftd_sync``
     - 2
     - Slot s has been applied with its enable set
   * - ftd_csr_apply_slot
     - ``ftd_csr``
     - all
     - 1
     - Slot taken by the apply pulse ``ftd_csr_apply``
   * - ftd_csr_apply_shared
     - ``ftd_csr``
     - all
     - 1
     - The apply also took the shared registers; only this restarts the
       synchronizer
   * - ftd_csr_pi_base
     - ``ftd_csr``
     - ``ftd_pi``
     - 2 x 11
     - First RAM word of the table region of slot s
   * - ftd_ring_head_slot
     - ``ftd_ring``
     - ``ftd_ctl_sched``
     - 1
     - Slot of the frame at the queue head
   * - ftd_ring_drop_slot
     - ``ftd_ring``
     - ``ftd_csr``
     - 1
     - Slot of the dropped frame, with ``ftd_ring_drop_valid``
   * - ftd_ctl_slot
     - ``ftd_ctl_sched``
     - engines
     - 1
     - Slot of the job, latched with ``ftd_ctl_bound``
   * - ftd_ctl_ctx_slot
     - ``ftd_ctl_sched``
     - checkers
     - 1
     - Slot of the job, with ``ftd_ctl_ctx_valid``
   * - ftd_eng_slot
     - engines
     - ``ftd_pi``
     - ENGINES
     - Decode slot of engine e
   * - ftd_eng_done_slot
     - engines
     - ``ftd_out``
     - ENGINES
     - Slot of the result, with ``ftd_eng_done``
   * - ftd_out_frame_slot
     - ``ftd_out``
     - ``ftd_csr``
     - 1
     - Slot of the frame record, with ``ftd_out_frame_left``
   * - ftd_pi_load_done
     - ``ftd_pi``
     - ``ftd_csr``
     - 1
     - Pulse when a table load or commit has been taken

The plumbing checker follows every frame's slot from the descriptor to its
job or drop and from the result to its record header, and it checks the
record's N and payload length against that slot.

Register file
~~~~~~~~~~~~~

``ftd_csr`` keeps one ``ftd_csr_code`` instance per slot, which holds the
shadow and active code registers of that slot and the values derived from
them. The link registers exist once, in ``ftd_csr_profile``. A single
``ftd_csr_apply`` serves both slots. It checks the shadows of the slot named
by ``CTRL.APPLY_SLOT``, derives the branch labels and lengths once, and the
commit writes them into that slot's instance only.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Value
     - Kept in
     - Written at
   * - Shadow code registers, including ``PROF_SLOT``
     - ``ftd_csr_code``, per slot
     - A register write
   * - Active code registers, branch labels, regular and codeword lengths,
       active BASE and the first word past the region
     - ``ftd_csr_code``, per slot
     - A successful enabling apply of the slot
   * - Frame length (codeword plus marker)
     - ``ftd_csr_code``, per slot
     - An enabling apply of the slot, and a shared apply of the other slot,
       which may change the marker length
   * - Shadow and active link registers
     - ``ftd_csr_profile``
     - A register write, and an apply made under ``CTRL.QUIESCE``
   * - VALID, READY, TABLE_LOADED, the commit-since-apply flag and the
       in-flight count
     - ``ftd_csr_slots``, per slot
     - Applies, table accesses and frame events
   * - ``PI_ADDR`` index and slot, staged word, injection
     - ``ftd_csr_table``
     - Table writes

The permutation RAM base given to ``ftd_pi`` (``ftd_csr_pi_base``) is the
active BASE of each slot, so a shadow write never moves the table that
running frames read.

In-flight accounting
^^^^^^^^^^^^^^^^^^^^

Each slot has a 7-bit count of its frames in the block. It rises with
``ftd_sync_desc_valid`` and falls with ``ftd_out_frame_left`` or
``ftd_ring_drop_valid``, each qualified by the slot that comes with the
event. The three events can meet in one cycle, and the count takes their
sum. A descriptor follows the accept it was judged with by one cycle, so a
slot is also counted busy while it accepts, or accepted in the previous
cycle, and the synchronizer is not idle. ``SLOT_STATUS.QUIESCED`` s is set
when a quiesce request is in force, no flush runs and the slot has been
empty for two cycles. A quiesced slot accepts no frame, so its count cannot
rise until the request is cleared. The global ``STATUS.QUIESCED`` keeps its
own idle inputs from the units and also waits for drop records.

Table access path
^^^^^^^^^^^^^^^^^

``PI_ADDR`` holds a slot-relative index and its slot. ``ftd_csr_table``
adds the shadow BASE of that slot to form the RAM word and sends
``ftd_pi`` the absolute entry index (8 x word + position), so ``ftd_pi``
never sees a slot. Every refusal is decided in the cycle the access is
taken, by comparing the word with the active region of each live slot and
with the last RAM word. A ``PI_COMMIT`` is judged on the staged word.

The register port gives ``ftd_pi`` one table access at a time:

1. A taken ``PI_DATA`` write or ``PI_COMMIT`` is handed to ``ftd_pi`` in
   the next cycle, unless a table read is outstanding or starts in that
   cycle. It then waits for the read, because the read was taken first.
2. The write response is held until ``ftd_pi_load_done``. The write channel
   takes no other write meanwhile, so no region or slot state can change
   between the check and the store.
3. A ``PI_DATA`` read waits while a store is pending and otherwise starts
   in the cycle after its address is taken. It is answered at
   ``ftd_pi_rd_done``.

``ftd_pi`` arbitrates these accesses against the engines' prefetches on its
single port, as its own section states.

Slot state per unit
~~~~~~~~~~~~~~~~~~~

The table lists the state that each unit keeps for the second slot. The
slot bit of the descriptor queue is counted in the Memory section, and
``make synth`` reports the cells and flops of every unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Added state
   * - ``ftd_csr``
     - Second code profile, shadow and active, its derived values, slot state
       and per-slot frame counts
   * - ``ftd_in``, ``ftd_sync``
     - Slot bit along the capture path, slot of each candidate and of the
       frame in tracking, constants derived from the second codeword length
   * - ``ftd_ring``
     - Slot bit in each of the 32 queue entries (32 bits), the slot in the
       descriptor stage, the sampled head and the drop report
   * - ``ftd_ctl_sched``
     - Slot of the job and of the output context
   * - Engine (each)
     - Copy and decode slots, per-slot constants derived at an apply
   * - ``ftd_pi``
     - Table base of each slot and decode slot of each engine
   * - ``ftd_out``
     - Slot of each decision bank, low bits of the record's N, slot in the
       record summary queue, frame record event slot

