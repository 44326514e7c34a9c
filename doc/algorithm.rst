Arithmetic
==========

This chapter defines every computation whose result is visible in a released
frame, a drop record or a register. A fixed-point model written from it
matches the RTL bit for bit in hard decisions, iteration count and every
header field. Where a schedule detail does not change a result, it is left to
the architecture chapter.

Notation: ``>>`` on a signed value is an arithmetic shift (floor), ``sat(x,
m)`` is ``max(-m, min(m, x))``, ``parity(x)`` is the XOR of the bits of x, and
``mod`` gives a result in ``[0, modulus)``. Symbol indices count every received
symbol from the end of reset, starting at 0. In a beat of the large build,
``tdata[7:0]`` carries the lower symbol index and ``tdata[15:8]`` the next.

Code
----

Both constituents are 16-state recursive systematic codes. Each has a
feedback polynomial ``g0`` and three forward polynomials ``g1``, ``g2``,
``g3``, written as 5-bit values in which bit i is the coefficient of D^i.
Bit 0 of ``g0`` must be 1.

The encoder state is the register ``d1 d2 d3 d4`` (``d1`` most recent), and
the state number is ``s = d1 + 2*d2 + 4*d3 + 8*d4``. For input bit ``u`` in
state ``s``:

* register input ``a = u XOR parity(g0[4:1] & s)``, where bit i-1 of s is d_i;
* parity output ``p_k = (g_k[0] AND a) XOR parity(g_k[4:1] & s)`` for k = 1, 2, 3;
* next state ``s' = (2*s + a) mod 16``.

The trellis is therefore a fixed butterfly in ``a``: state ``s'`` has the
predecessors ``s' >> 1`` and ``(s' >> 1) + 8``, both with ``a = s' mod 2``.
The branch label of branch ``(s, a)`` is the 4-bit value ``(u, p1, p2, p3)``
that the polynomials give. Labels are derived when a profile is applied.

Both encoders start in state 0. Constituent 1 encodes the information bits
``u_0 .. u_{N-1}`` in natural order. Constituent 2 encodes ``u_{pi(0)} ..
u_{pi(N-1)}``, so its step k carries information bit ``pi(k)``. The
permutation table ``pi`` is loaded by software and must be a permutation of
``0 .. N-1``.

Termination follows the information bits. Each encoder runs four more steps
with ``a = 0``, that is ``u = parity(g0[4:1] & s)``, which returns it to state 0.
Both encoders terminate in the same four tail steps.

Codeword layout
~~~~~~~~~~~~~~~

The seven outputs of an information step are, in transmission order, ``sys``
(equal to u of constituent 1), ``p1a``, ``p2a``, ``p3a`` (constituent 1
parities), ``p1b``, ``p2b``, ``p3b`` (constituent 2 parities). The regular
puncture pattern has a period P of 1 to 4 steps and a 7-bit mask per phase.
Bit j of ``mask[k mod P]`` set means output j (in the order above) of step k
is transmitted.

The eight outputs of a tail step t (t = 0 .. 3) are, in transmission order,
``sys_a``, ``p1a``, ``p2a``, ``p3a``, ``sys_b``, ``p1b``, ``p2b``, ``p3b``,
where ``sys_a`` and ``sys_b`` are the tail inputs u of the two constituents.
The 8-bit tail mask selects them, identically for all four tail steps.

A codeword is the transmitted outputs of steps 0 .. N-1 followed by those of
the four tail steps. Its length is ``C = sum over k of popcount(mask[k mod P])
+ 4 * popcount(tail_mask)``. The regular part must hold at most 6N symbols.

A codeword bit is sent as the symbol +1 for 0 and -1 for 1. An attached
marker of F symbols precedes each codeword, so markers repeat every
``B = F + C`` symbols. Marker bit ``m_i`` (i = 0 .. F-1, ``m_0`` first) is
sent as ``a_i = +1`` for 0 and -1 for 1.

Randomization
~~~~~~~~~~~~~

When the derandomizer is enabled, the transmitter has inverted every codeword
bit (never a marker bit) for which the sequence below gives 1. The register R
holds L bits (L from 1 to 24), taps T and seed S are 24-bit profile values,
and R is reset to ``S`` masked to L bits at the first symbol of every
codeword. For each codeword symbol, in order:

* ``out = R[0]``;
* ``fb = parity(R & T)``, where taps at or above bit L have no effect;
* ``R = (R >> 1) | (fb << (L - 1))``.

The receiver negates the LLR of every codeword symbol whose ``out`` is 1.

Ingress scaling
---------------

LLR format
~~~~~~~~~~

A channel LLR r is a signed 6-bit value in ``[-31, 31]`` in half-LLR units:
``r`` approximates ``Q * y / sigma^2`` for received amplitude-normalized
symbol y, with the quantization scale set by the gain. Positive r favours
bit 0.

Every received symbol ``y`` (signed 8 bits) with index i is quantized with the
16-bit unsigned gain ``G`` in force at index i:

* ``p = y * G`` (signed);
* ``q = (|p| + 2048) >> 12``;
* ``r = sign(y) * min(q, 31)``.

This is symmetric, so negating the symbol negates the LLR exactly.

Gain
~~~~

The gain is formed from the known marker symbols, averaged over the recent
markers. Each marker that the synchronizer locates in tracking (not a
predicted one) gives a correlation c and an energy e over its F symbols (see
below), and from them ``C = |c|`` and ``D = F * e - C * C``, which is never
negative. The estimator keeps three integer values:

=====  =====  ========================================================
Value  Width  Meaning
=====  =====  ========================================================
SC     22     Sum of C over the markers summed since the last restart
SD     37     Sum of D over the same markers
n      8      Markers summed since the last restart, 0 to L
=====  =====  ========================================================

The averaging length is ``L = 2^A``, where A (0 to 7) is the averaging
exponent of the profile. For every located marker, in stream order:

* while ``n < L``, ``SC = SC + C``, ``SD = SD + D`` and ``n = n + 1``;
* once ``n = L``, ``SC = SC - (SC >> A) + C`` and ``SD = SD - (SD >> A) + D``,
  and n stays at L.

The gain is then

* ``G = 65535`` if ``SD = 0``;
* otherwise ``G = min(65535, floor(K * SC * F * 256 / SD))``,

where K is the 8-bit gain scale of the profile. With the reset value K = 128
the LLR unit is 1/8 of a half-LLR. With A = 0 every located marker sets SC to
C and SD to D, so the gain is that of the marker alone. SC stays below
``L * (128F + 1)`` and SD below ``L * (16384F^2 + 1)``, so the widths above
hold for F up to 192.

A restart sets n, SC and SD to 0. It happens at reset, at every apply that
takes the shared registers, when lock is declared and when lock is lost. An
apply of one slot alone keeps the sums, the gain and the estimate in force. A located marker whose polarity
differs from the polarity in force before it also restarts the estimator,
and that marker is then the first one summed. Predicted markers and the
acquisition winner add nothing. A restart changes neither the gain nor the
estimate in force.

The gain of a marker located at offset M takes effect at symbol ``M + F`` (the
symbol after the marker) and stays in force until the next located marker's
gain takes effect. After reset and after every apply that takes the shared
registers, the programmed default gain is in force. Acquisition never changes the gain, so the first frame after
an acquisition is quantized with the gain in force before it, and its header
says so. When the profile selects fixed gain, G is always the programmed
default gain, and the sums are still kept for the SNR estimate.

SNR estimate
~~~~~~~~~~~~

The same update gives the SNR estimate ``E = 65535`` if ``SD = 0``, else
``E = min(65535, floor(256 * SC * SC / (n * SD)))``. This is the squared
amplitude ``SC / (n F)`` over the noise variance ``SD / (n F^2)``, in 8.8
fixed point. The header of a frame reports the estimate formed together with
the gain of its leading marker, when that marker was located in tracking.
Otherwise (the first frame after acquisition, or a predicted leading marker)
it reports the estimate in force before its trailing marker was found, which
is 0 after reset and after every apply that takes the shared registers. A
loss of lock keeps the gain and the estimate in force. Only reset and an apply
that takes the shared registers restore the default gain.

Synchronization
---------------

Correlation
~~~~~~~~~~~

For every offset j, ``c_j = sum_{i=0}^{F-1} a_i * y_{j+i}`` and ``e_j =
sum_{i=0}^{F-1} y_{j+i}^2``, on the raw 8-bit symbols. A correlation is
available once symbol ``j + F - 1`` has arrived.

Candidate order
~~~~~~~~~~~~~~~

Whenever the synchronizer compares two offsets it uses the total order:
larger magnitude first, and for equal magnitudes the smaller offset first.
"Strongest" and "the best eight" refer to this order.

Code slots
~~~~~~~~~~

Every symbol carries the slot bit of its beat, taken from ``s_axis_tuser``
or ``SLOT_CTRL.SELECT`` as the interface chapter states. The frame that
follows a marker at P (located, predicted or confirmed) belongs to the slot
given by the bit of symbol ``P + F + 16``. No other bit of the frame is used.
Slot s has the codeword length ``C_s`` of its active profile and the marker
period ``B_s = F + C_s``. Wherever the sections below use B or C after a
marker at P, they are those of the slot of the frame that follows P.
``B_max`` is the largest ``B_s`` of the valid slots, or ``B_0`` when no slot
is valid.

Only an apply that takes the shared registers restarts the synchronizer. An
apply of one slot alone leaves its state, its lock and its candidates as
they are.

Acquisition
~~~~~~~~~~~

Acquisition starts at offset ``j0``. After an apply that takes the shared
registers, ``j0`` is the index of the first symbol of the first beat
accepted after the first cycle in which ``s_axil_bvalid`` is high for the
apply's write. After a loss of lock, after a frame of an invalid slot and
after a flush it is given below, and after a failed acquisition it is the
offset after the last one correlated.

An attempt is n_conf search intervals, where n_conf is the confirmation
count (1 to 4). The first interval starts at ``j0``, and each later one
starts at the offset after the last one of the interval before it. An
interval ends at its own offset ``B_max - 1``, counting its first offset as
0, with the ``B_max`` in force. When an apply of one slot alone lowers
``B_max`` so far that the interval has already covered its new offset
``B_max - 1``, the interval ends at once, and the next offset correlated is
its last. E, the last offset of the last interval, is
``j0 + n_conf*B_max - 1`` while ``B_max`` does not change. When an apply
that changes ``B_max`` takes effect within 8 offsets of the old or the new
end of the interval in progress, that interval ends at either (order free),
and whether the first search interval takes the old or the new ``B_max`` is
order free too.

* In the first search interval, the eight strongest offsets by ``|c_j|``
  are kept as candidates, each with ``acc = c_j`` (signed), the time of its
  last symbol ``j + F - 1`` and its marker at ``m = j``. The eight are
  ranked by ``|c_j|`` of their own offset whatever their ``acc`` becomes,
  so a later offset can push out a candidate that has already been
  confirmed.
* Each candidate follows its own chain of markers. Its next marker is
  ``m + B``, with B of the slot of the frame after m. After an apply of
  that slot alone, a sample before ``j_a`` (section Refused frames) takes
  the slot's B and validity from before the apply, and a sample from
  ``j_a`` on takes those after it. For a sample within 12 symbols before
  ``j_a``, either holds (order free). If that slot is not valid, the
  candidate is dropped when offset ``m + 17`` (the sample) is correlated.
  While the candidate has made fewer than n_conf - 1 confirmations, its
  next marker is a confirmation: the candidate adds ``c``
  of that offset to its ``acc``, takes the time of that offset, and m moves
  there. After n_conf - 1 confirmations the candidate is complete, and m
  moves on to each next marker as soon as that offset is correlated,
  without adding to ``acc``. A candidate that is dropped or pushed out does
  not confirm or move again. At each offset the confirmations are made
  before the offset itself is ranked, so a candidate confirmed there is
  complete even when that offset pushes it out.
* The winner is the strongest complete candidate of the attempt (largest
  ``|acc|``, ties to the smaller original offset), whether or not it is
  still kept. Once offset E has been correlated, acquisition starts again at
  ``E + 1`` if no candidate is complete, if the winner has been dropped or
  pushed out by then, or if its ``|acc|`` is below the acquisition
  threshold. The next strongest candidate does not take the place of a
  winner that was dropped or pushed out, since the synchronizer keeps the
  marker and time of the winner only. Otherwise lock is declared with the
  marker at the winner's m and polarity inverted when ``acc < 0``. The
  strength of that marker is ``|acc|`` when m is the winner's last
  confirmation. When m has moved on, its strength is 0 and the marker
  counts as predicted (flag 1 of the frame it leads).

When every valid slot has the same B, the chains move in steps of B. The
candidate at offset l then confirms at ``l + n*B`` (n = 1 .. n_conf - 1),
lock is declared at ``M = l + (n_conf - 1)*B``, no marker moves on before E,
and no candidate is pushed out after it was confirmed.

With two lengths, a chain whose next marker X lies at E or before has moved
on to X at the lock, even when X is among the last 17 offsets of the
attempt and its slot sample comes after E. The lock is then declared at X
as predicted, and the slot of the frame after X is taken from symbol
``X + F + 16`` after the lock.

The tracking window of a complete candidate's next marker X (see Tracking)
can open before E. At most one such window is followed during the attempt.
When the window of a complete candidate opens (offset ``X - 16`` is
correlated), it is followed if no window is followed, or if the candidate is
stronger than the one whose window is followed (larger ``|acc|``, ties to the
smaller original offset). A followed window is dropped when another takes
its place, when its candidate's marker moves on, or when its candidate is
dropped. At lock, the winner's next marker X is searched as in tracking if
``X - 16 > E`` or if its window is followed. Otherwise X is taken as a
predicted marker. Since a marker moves on at X itself, a followed window
is dropped before it ends.

Nothing else is stored, so a slip during acquisition only costs a retry.

Tracking
~~~~~~~~

In lock the next marker is predicted at ``P = M + B`` for the last marker M
(located or predicted). The search window is the 33 offsets ``P - 16 .. P +
16``. The window is always the full 33 offsets, even when some of them were
correlated before lock was declared. Its peak is the strongest offset in the
window. If ``|c_peak|`` is at
least the tracking threshold, the marker is located at the peak with polarity
inverted when ``c_peak < 0``, and the miss count is cleared. Otherwise it is a
miss: the marker is taken at P with the previous polarity, strength 0 and
the time of symbol ``P + F - 1``, and the miss count is incremented. When the
miss count reaches the miss limit (1 to 15), lock is lost, no frame is issued
for that marker, and acquisition restarts with ``j0 = P + 17``.

Refused frames
~~~~~~~~~~~~~~

A frame is closed by the rules of the Frames section with B and C of its own
slot. If that slot does not accept frames (see the slot state in the
interface chapter), the frame is refused: it gets no sequence number and no
descriptor, it counts once in ``STAT_REFUSED``, and tracking goes on with B
of that slot. A frame that a flush discards because its codeword was not
received whole is not counted.

An apply of slot s alone refuses the frame of slot s that is in flight. Let
``j_a`` be the index of the first symbol of the first beat accepted after the
first cycle in which ``s_axil_bvalid`` is high for the apply's write. A frame
of slot s whose leading marker M lies before ``j_a`` and whose trailing marker
is decided after the apply is refused and counted in the same way. This holds
for a frame led by a tracked marker and for the frame of a lock, and whether
the frame's slot sample comes before or after the apply. When M lies within
8 symbols of ``j_a``, the frame is refused or not (order free). Its trailing
marker is placed with the codeword length of slot s before or after the apply
(order free).

When the slot of the frame after a tracked marker P, or after the marker of
a lock, is not valid, that frame is refused at once and counted in the same
way, from the beat that carries symbol ``P + F + 16``. Lock then ends with no
``LOSS`` event and no count in ``STAT_LOSSES``, and acquisition restarts with
``j0 = P + 64``, since the next marker cannot be placed.

Stream end
~~~~~~~~~~

A flush (see the interface chapter) ends the stream after its last symbol.
Let L be the number of symbols received, so that L - 1 is the index of the
last one. The synchronizer then makes one last decision.

In tracking, the pending marker is decided at once on its window cut short.
Only the offsets j of the window with ``j + F <= L``, whose whole marker was
received, are candidates, and the rules above apply to them: the peak, the
tracking threshold, the polarity, and a miss taken at P with the previous
polarity and strength 0. If no offset of the window qualifies, the marker is
taken at P in the same way. When the slot sample of the pending frame (symbol
``M0 + F + 16``) was not received, P is unknown, so the pending marker counts
as a miss and no frame is closed. A marker taken at P counts as a miss in
``STAT_MISSES``, but the miss limit does not apply, so this decision never
loses lock on its own. A located marker gives its gain and SNR estimate as
any located marker does, from ``M + F`` on, even when that symbol is among
the last ones received.

The marker closes the pending frame by the rules of the next section (slip,
left- or right-justified choice, polarity, time and flags). The frame is
accepted, when its slot accepts frames, only if its whole codeword was received,
that is, its start plus C is at most L. Otherwise it is discarded with no
sequence number and no record.

An acquisition in progress ends with no lock, and its candidates are
discarded. In either case lock ends without a loss (no ``LOSS`` event, not
counted in ``STAT_LOSSES``), and the gain and estimate in force are kept.
Acquisition starts again with ``j0 = L``, the index of the first symbol of
the first beat taken after the flush, since beats discarded during the flush
get no index.

Frames
~~~~~~

Each marker found in tracking closes the frame between the previous marker
M0 and this marker M1, and issues its descriptor with the frame's slot
(unless the marker caused a loss of lock, or the frame's slot is not
accepting, in which case the frame is not accepted and gets no sequence
number). The first frame after acquisition is
the one after the winning marker. Let ``s0``, ``s1`` be the strengths of the
two markers: ``|c|`` when located in tracking, ``|acc|`` for the winner of an
acquisition, and 0 when predicted.

* B and C are those of the frame's slot, the slot of the frame after M0.
* ``slip = M1 - M0 - B`` (from -16 to 16).
* If ``s0 >= s1`` the codeword is taken left-justified, starting at ``M0 + F``.
  Otherwise it is right-justified and starts at ``M1 - C``. In both cases it
  is C symbols long.
* The frame polarity is that of the stronger marker (the leading one on a tie).
* The frame time is the time of the leading marker's last symbol, ``M0 + F - 1``:
  the value on the time input in the beat that carried that symbol.
* The sequence number counts accepted frames from 0 after reset, wrapping at
  2^32. An apply does not restart it.
* Flag 4 (first frame after acquisition) belongs to the frame closed by the
  first tracked marker only. When that frame is not accepted, no later frame
  carries it.

A frame is accepted when its descriptor is issued, and only then. It is
copied to an engine only after its last codeword symbol is in the ring.

Engine input
------------

The ring holds r as quantized. The copy-out negates every LLR of an inverted
frame, then the derandomizer (when enabled) negates the LLRs its sequence
selects, then the symbols are split into regular and tail parts. Each step's
values are taken by depuncturing: a punctured output gets r = 0.

Per information step k, constituent 1 sees ``rs = r(sys)`` and ``r1, r2, r3
= r(p1a), r(p2a), r(p3a)``. Constituent 2 sees ``rs = 0`` and ``r1, r2, r3 =
r(p1b), r(p2b), r(p3b)``.

Decoding
--------

Extrinsic values are signed 7-bit, clipped to ``[-kappa, kappa]`` with kappa
from 1 to 63. The extrinsic RAM ``X`` has N entries and is indexed by the
natural bit index.

Schedule
~~~~~~~~

A frame is decoded in half-iterations. Half h = 0, 2, 4, ... decodes
constituent 2 and half h = 1, 3, 5, ... decodes constituent 1. Iteration i
(counting from 1) is halves ``2i - 2`` and ``2i - 1``. Every frame ends after
a constituent-1 half.

* In a constituent-2 half, step k uses the a-priori ``x_k = X[pi(k)]`` (zero
  in half 0, whatever the RAM holds) and writes its output to ``X[pi(k)]``.
* In a constituent-1 half, step k uses ``x_k = X[k]`` and writes to ``X[k]``.

Every read of a half sees the values written by the previous half only.

Branch metrics
~~~~~~~~~~~~~~

Per step, ``A = x_k + rs`` (constituent 1) or ``A = x_k`` (constituent 2).
For a branch with label ``(u, p1, p2, p3)``, with ``l(b) = +1`` for bit 0 and
-1 for bit 1,

``gamma = l(u)*A + l(p1)*r1 + l(p2)*r2 + l(p3)*r3``.

Its range is -187 .. 187.

State metrics
~~~~~~~~~~~~~

State metrics are 12-bit values taken modulo 4096. The difference of two
metrics, reduced to a signed 12-bit value, is exact while their spread is
under 2048. The profile checks keep the difference of any two max*
candidates (metric plus branch metric) under 2048, which covers the spread.

The max* operation of two candidates ``x0`` and ``x1`` (both 12-bit modulo):

* ``d = (x0 - x1)`` as signed 12-bit;
* ``sel = x0`` if ``d >= 0``, else ``x1``;
* the correction index uses the one's complement magnitude ``m = d`` if
  ``d >= 0``, else ``-d - 1``; if ``m < 32`` the correction is
  ``corr[m >> 2]``, otherwise 0;
* the result is ``(sel + correction) mod 4096``.

In the small build (max-log) the correction is always 0, in the recursions
and in the lambda trees alike. In the large build
``corr[0..7]`` is the profile's correction table, each entry from 0 to 15; the
reset default is 5, 3, 2, 1, 1, 1, 0, 0 (the rounded value of ``8*ln(1 +
exp(-m/8))`` at the middle of each index's range), matching the reset gain
scale. Apply refuses an entry above 15, which keeps the spread of the state
metrics under 2048 for every input the formats allow.

Forward recursion: ``alpha_0(0) = 0`` and ``alpha_0(s) = -384 mod 4096`` for
s not 0. For k = 0 .. N-1 and each ``s' = 2j + a``,

``alpha_{k+1}(s') = maxstar(alpha_k(j) + gamma_k(j, a), alpha_k(j + 8) + gamma_k(j + 8, a))``

with the candidate from j as x0.

Backward recursion, for each state s with ``j = s mod 8``:

``beta_k(s) = maxstar(beta_{k+1}(2j) + gamma_k(s, 0), beta_{k+1}(2j + 1) + gamma_k(s, 1))``

with the ``a = 0`` candidate as x0.

Termination
~~~~~~~~~~~

Before half 0, each constituent's metrics at N are computed from its tail
symbols. For tail step t of a constituent, ``rs`` is the received ``sys_a``
(constituent 1) or ``sys_b`` (constituent 2), and ``r1, r2, r3`` are its
parities, all 0 where the tail mask omits them. Only the branch ``a = 0`` is
valid in a tail step:

``T_4(s) = 0`` for all s, and ``T_t(s) = T_{t+1}(2s mod 16) + gamma_t(s, 0)`` for t = 3, 2, 1, 0,

where the tail branch metric uses ``A = rs`` and the label of branch (s, 0).
The metrics at N are ``beta_N(s) = T_0(s) mod 4096``. The tail symbols are not
used again.

Windows
~~~~~~~

Steps are grouped in windows of W = 64: window w holds steps ``64w ..
min(64w + 63, N - 1)``, and ``nw = ceil(N / 64)``. Alpha runs continuously
through all windows. Beta of window w is computed from a start vector at
position ``e = min(64(w + 1) + V, N)``:

* if ``e = N``, the start vector is ``beta_N``;
* otherwise it is the seed stored for position e by the previous half of the
  same constituent in this frame, or all zero in the first half of that
  constituent in the frame.

From the start vector the backward recursion runs down to position 64w,
through the acquisition steps ``e - 1 .. 64(w + 1)`` and then the window's
own steps. Only the window's own betas are used for the output. The output
of step ``64w + 63`` uses the vector that this backward run reaches at
``64(w + 1)``, which is the vector after its acquisition steps, or the start
vector when ``e = 64(w + 1)``. V is the acquisition length, 0 to 128.

Seeds
~~~~~

While computing window w's own betas, the backward recursion records the
seed at position ``p = 64w + (V mod 64)`` if ``p > 64w`` is inside the window
range and ``p < N``, or ``p = 64w`` when ``V mod 64 = 0`` (recorded after the
window's last step). This position is ``64(w' + 1) + V`` for the window
``w' = w - 1 - floor(V / 64)``, whose next half will start there. A seed is
stored only when ``w' >= 0``.

The seed of vector ``beta_p`` is:

* ``b(s) = beta_p(s) - beta_p(0)`` as signed 12-bit;
* ``best = max over s of b(s)``;
* ``seed(s) = min(15, (best - b(s)) >> 4)``.

A seed is restored as ``beta(s) = (-16 * seed(s)) mod 4096``.

Radix-4 steps
~~~~~~~~~~~~~

A radix-4 recursion unit takes two steps per cycle, and a radix-4 step is
exactly two radix-2 steps of the rules above. Every result of this chapter
is therefore the same in the radix-4 configurations, and they are checked
against the same fixed-point model.

State ``s''`` at ``k + 2`` has four paths from ``k``, through its two
predecessors ``s'`` at ``k + 1``. The unit groups the four candidates by
``s'``. The first level is the radix-2 step into ``k + 1`` with the branch
metrics of step k (add, compare, select and correct), and the second level
is the radix-2 step from ``k + 1`` into ``k + 2`` with those of step
``k + 1``. The backward recursion is grouped in the same way, from
``k + 2`` down through ``k + 1`` to k.

The second level may add its branch metric c to both candidates of a group
before the first-level select. This changes nothing, because
``maxstar(x, y) + c`` equals ``maxstar(x + c, y + c)`` exactly in modulo
4096 arithmetic. The difference d, the selection and the correction are
the same, and only the order of two modulo additions changes. Each modulo
compare that decides the result also sees the same two quantities as in the
radix-2 recursion, so the spread bound of the state metrics covers it.

A flat four-way compare (six pairwise compares of the four candidates) is
wrong, in max-log as well as log-MAP. Two candidates from different groups
can differ by up to about 2,244, more than a 12-bit modulo compare can order, so
it picks wrong maxima for saturated inputs. Cross-group compares may be
formed in parallel, but a result is used only through the first-level
decisions, which select the one compare whose operands are the two group
winners.

Where a run has an odd number of steps (odd N, odd V, a short last window
of odd length, an acquisition cut short at N) the unit takes one radix-2
step, from its first level. Where in the run the single step falls does
not change any result. Seeds are recorded at the positions given above,
from whichever level gives the metrics at that position. The termination
keeps its four radix-2 steps.

A test of a radix-4 unit must find, for every input, the metrics of two
radix-2 steps of this chapter: the first level's at ``k + 1`` and the
second level's at ``k + 2``, with the max* of the configuration.

Output
~~~~~~

For step k, with ``a~_k(s) = alpha_k(s) - alpha_k(0)`` and ``b~_{k+1}(s) =
beta_{k+1}(s) - beta_{k+1}(0)`` as signed 12-bit values, every branch
``(s, a)`` forms the 14-bit sum

``z(s, a) = a~_k(s) + gamma_k(s, a) + b~_{k+1}(2s mod 16 + a)``.

For each u, the 16 branches with input u, one per source state s, are
combined by max* on 14-bit values (the same selection and correction rule,
with the difference taken exactly, which the spread bound keeps within 14
bits) in a fixed tree: level 1 pairs (s = 0, 1), (2, 3), ..., level 2 pairs
of level-1 results in the same order, and so on, the lower-numbered operand
always x0. This gives ``lambda(u)``.

* ``delta = lambda(0) - lambda(1)`` (15-bit signed).
* ``L = delta / 2`` truncated toward zero.
* The hard decision is 0 when ``delta > 0`` and 1 otherwise.

Extrinsic
~~~~~~~~~

The value written back for step k, with ``x = x_k``:

* Large build, both constituents: ``w = sat(L - x, kappa)``.
* Small build, constituent 1: ``e = L - x - rs`` and ``w = sat(rs +
  t(e), kappa)``.
* Small build, constituent 2: ``w = sat(t(L - x), kappa)``.

Here ``t(v) = sign(v) * ((3*|v| + 2) >> 2)``, three quarters rounded half
away from zero. Only the extrinsic is scaled, never the systematic LLR.

Stopping
--------

S2: in a constituent-2 half, ``minL`` is the minimum of ``|L|`` over all N
steps. S2 is met when ``minL >= theta``.

CRC: in a constituent-1 half, the N hard decisions in natural order run
through a CRC register of width w (16 or 32), most significant bit first:
``f = R[w-1] XOR b``, ``R = (R << 1) mod 2^w``, and ``R = R XOR poly`` when
``f = 1``. R starts at the profile's initial value. The CRC passes when R is
0 after all N bits, that is when the last w information bits hold the CRC of
the others. With the CRC disabled it never passes, so the CRC and combined
modes then run to the bound.

The stopping decision is taken at two points. At the end of a
constituent-2 half in iteration i, the following constituent-1 half is made
the last when:

* the mode is S2 and S2 is met (reason S2);
* or i equals the frame's bound (reason limit);
* or a budget stop is pending (reason budget).

At the end of a constituent-1 half of iteration i, decoding stops when:

* that half was made the last;
* or the mode is CRC and the CRC passes (reason CRC);
* or the mode is combined, the CRC passes and S2 was met in the
  constituent-2 half of iteration i (reason combined).

Where two reasons apply at once, the order of precedence is CRC, combined, S2,
budget, limit. In fixed mode only the limit and the budget apply, so with the
budget table off a fixed-mode frame runs exactly its bound. The reported
iteration count is i.

The bound is ``min(iteration maximum, cap)``, latched when the frame is
assigned to an engine, where cap is the budget table's cap for the ring fill
at that moment (the maximum when the table is disabled or no entry applies).
A budget stop is pending when, at the decision point, the budget table's cap
for the current ring fill is below the frame's bound and at or below i. A cap
equal to the bound is the limit, not a budget stop.

Frame results
-------------

The hard decisions, CRC result and channel-error count of a frame are those
of its last constituent-1 half. The CRC result is "not checked" when the CRC
is disabled.

The channel-error count re-encodes the decisions through constituent 1 from
state 0 over steps 0 .. N-1 and counts, over the transmitted constituent-1
outputs of those steps (``sys``, ``p1a``, ``p2a``, ``p3a`` as the puncture
mask gives), the symbols whose received hard value differs from the
re-encoded bit. The received hard value of an LLR r is 1 when ``r < 0`` and 0
otherwise, after polarity correction and derandomizing. Tail symbols are not
counted.
