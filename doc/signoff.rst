Sign-off
========

Fumaria-TDEC is signed off on the ASAP7 PDK at 333 MHz (3,000 ps) in three
steps. The synthesized netlist of each build is timed at the slow corner
before placement, each unit is laid out alone with the stock OpenROAD flow
and timed at both corners, and the small-build netlist is simulated at gate
level. You need Yosys with slang, OpenROAD with its flow scripts
(``FLOW_HOME``), Verilator and Icarus Verilog.

Timing before placement
-----------------------

``make synth`` ends with ``make sta-large`` and ``make sta-small``, which you
can also run alone on an existing netlist. OpenSTA (through ``openroad``)
reads the keep-hierarchy netlist with the slow-corner RVT libraries and the
fake macro libraries, buffers the high-fanout nets and times every register
and macro pin. The
report gives the worst path into each unit, the worst path to an output
port and the worst slack of the build. It is written to
``$(BUILD)/synth/BUILD/timing.txt``, with the paths in ``paths.txt``. The
target fails on negative slack and on a unit without a constrained path.

Recovery and removal checks are switched off, because the asynchronous
reset is not buffered before placement, so only data pins are timed. The
ports carry the same external delays as the layouts. The netlist is linked
flat, and high-fanout nets are buffered by gain (``repair_design
-pre_placement -buffer_gain 4.0``), because plain ``repair_design`` inserts
no buffer without placement and leaves nets with a fanout near 2,000 on the
worst paths. There are no wires yet, so the figures are an estimate.

The table gives the worst slack into each unit at the slow corner, in ps,
from the netlists of ``make synth-large`` and ``make synth-small``, both on
the present RTL (a92daf1). The engine units are the worst of all engines,
and ``top`` holds the engine registers outside its units.

========  ======  ======
Unit      Large   Small
========  ======  ======
``in``    +521    +521
``sync``  +432    +728
``ring``  +1,753  +1,803
``ctl``   +1,719  +1,744
``bm``    +1,873  +1,841
``siso``  +956    +1,018
``llr``   +1,608  +1,636
``pi``    +1,812  +1,812
``out``   +40.7   +64.4
``csr``   +728    +675
``top``   +2,060  +2,064
outputs   +1,796  +1,796
worst     +40.7   +64.4
========  ======  ======

The worst path of both builds now ends in ``ftd_out`` (``u_out``), with
the gain divider of ``ftd_in`` next at +521 ps. On the RTL of 53d0529 the
worst path of both ended in that divider. On
the first code slot RTL (a48cde0) two units failed here: ``ftd_csr`` by
262 ps (small) and 274 ps (large), on a path from the write address through
the table region check and the write accept into the apply's region
arithmetic, and ``ftd_sync`` by 152 and 370 ps, through the candidate list
and back into the decision. Both were fixed in the RTL without a new
pipeline stage or a changed lag: the apply checks are judged from the held
slot in the apply's encode cycle and the table refusals are formed from
registers, and the decision takes the slot sample gap from the best offset
and a registered low-lane offset.

The radix-4 configurations are timed the same way by ``make synth-large-r4``
and ``make synth-small-r4``. On the RTL of 51021e1 the large-r4 netlist
has 1,000,095 cells and its worst slack is +290 ps, into ``ftd_sync``
(``u_decide``) as in the large build. The radix-4 units come next with
+718 ps into ``ftd_siso`` (the backward unit), +1,640 ps into ``ftd_llr``
and +1,667 ps into ``ftd_bm``, and the extrinsic banks at the engine level
have +1,692 ps.

Unit layouts
------------

``make pnr`` lays out every block of ``PNR_BLOCKS`` (the large build) and
of ``PNR_SMALL_BLOCKS`` (the units whose netlist the small build's
parameters change, at those parameters), and then prints the sign-off table
of all of them. It fails unless every one passes. Together these blocks
hold every cell of both builds. A unit is laid out whole unless it is past
40,000 cells, and ``ftd_sync``, ``ftd_siso`` and the engine level of the
large build are split as described below. ``make pnr-radix4`` does the
same for the blocks of the radix-4 configurations
(``PNR_RADIX4_BLOCKS``). ``make pnr-UNIT`` (for example ``make
pnr-ftd_bm``) lays out one, and ``make pnr-report`` prints the table of the
release blocks. The full-size attempts of units past 40,000 cells
(``PNR_WHOLE_BLOCKS``: ``ftd_sync``, ``ftd_siso``, ``ftd_sync_corr`` and
``ftd_llr_radix4``) and the smaller runs of whole units
(``PNR_REFERENCE_BLOCKS``: the ring and the channel RAM at reduced depth,
``ftd_ctl_seq`` alone, and the small build's synchronizer unit by unit)
keep their targets but are not part of the sign-off.

``make pnr`` runs ``PNR_JOBS`` layouts at once (3 unless set), heavy blocks
first. Detailed routing takes most of a layout's time and memory, so each
block runs the flow to global routing freely and then takes one of two
route slots (``syn/pnr/route_slot.sh``) for the rest, on
``PNR_ROUTE_CORES`` threads (4 unless set). The blocks of
``PNR_HEAVY_BLOCKS`` (the whole rings and the small build's
synchronizer), whose routes need 15 GB or more, take both slots. On an
8-core machine with 24 GB this keeps two routes of up to about 10 GB, or one
heavy route, in memory at once.

Each unit is elaborated alone from ``rtl/`` with the parameters of its build,
synthesized by the flow with ``-D FTD_ASAP7_MACROS`` so that the RAM wrappers
select the fake macros, and placed and routed in its own folder
``$(BUILD)/pnr/UNIT``. The settings are in ``syn/pnr/config.mk`` and the
constraints in ``syn/pnr/constraint.sdc``.

==========================  ================================================
Setting                     Value
==========================  ================================================
Clock ``clk``               3,000 ps
Port delay reference        clock pin of the first flop of the unit
Input delay                 900 ps maximum, 50 ps minimum, every data input
Output delay                900 ps maximum, -50 ps minimum, every output
Input drive, output load    ``BUFx2_ASAP7_75t_R``, 3 fF
Clock uncertainty           50 ps for setup, 20 ps for hold
Synthesis and repair        WC (slow) corner
Sign-off corners            WC and BC, extracted parasitics
Core utilization            50 % (40 % for ``ftd_in`` and ``ftd_sync``,
                            25 % for ``ftd_pi`` and the channel RAM,
                            35 % for ``ftd_ring``, ``ftd_siso``,
                            ``ftd_siso_seed``, ``ftd_siso_inbuf``,
                            ``ftd_pi_xram`` and ``ftd_pi_xbank``, 20 % for
                            ``ftd_llr_dec``, and 8 %, 15 % and 15 % for
                            ``ftd_sync_boundary``,
                            ``ftd_siso_join_alpha`` and
                            ``ftd_llr_reorder_radix4``, whose dies are set
                            by their pins or macros)
Macro halo                  2 um (4 um in x for ``ftd_ring``, ``ftd_pi``,
                            ``ftd_engine_channel`` and ``ftd_pi_xram``)
Timing repair               flow defaults, with a 10 ps hold margin (35 ps
                            for ``ftd_llr``, and a 50 ps setup margin and
                            the last pass for ``ftd_sync``,
                            ``ftd_sync_corr``, ``ftd_sync_corr_reduced``
                            and ``ftd_sync_decide``). The hold repair of
                            ``ftd_sync_boundary`` may add more buffers
                            than the resizer's default limit
==========================  ================================================

The port delays are taken from the clock pin of one flop of the unit rather
than from the clock port. In the subsystem every unit is fed by one balanced
clock tree, so the neighbouring flops that drive the inputs and capture the
outputs see about the same insertion delay as the unit's own flops. Before
clock tree synthesis the clock is ideal and the reference pin adds nothing.
Afterwards it carries the insertion delay of the unit's tree at each corner,
so a port path is timed like a path between two flops of the unit. If the
delays were taken from the clock port, every input would look early by the
whole insertion delay, and hold repair would pad each input path by about
that much. A fixed latency on a virtual clock does not fit either, because
the measured insertion delay runs from about 45 ps (``ftd_ctl_seq`` at BC)
to 305 ps (``ftd_llr`` at WC). Note that the model holds only if the
top-level tree balances the units to within their port hold slack.

The clock uncertainty stands for the skew between units on the
subsystem's tree and for jitter. A unit is laid out alone, so every port
path assumes that the flop on the other side sits at the insertion delay of
the reference flop, and the uncertainty is the budget that the top-level
tree may spend on the difference. Timing repair runs at both corners, so
hold is repaired at BC as well as at WC, and the 10 ps hold margin
(``HOLD_SLACK_MARGIN``) keeps the repaired paths above the uncertainty when
the detailed route lengthens or shortens their wires.

After the flow, ``syn/pnr/signoff.tcl`` reloads the final database with the
constraints of ``syn/pnr/constraint.sdc`` (not the copy written by the flow,
so that you can time an existing layout again after a constraint change) and
the parasitics extracted by OpenRCX at both corners, and writes
``signoff.rpt`` beside the flow reports. ``syn/pnr/check.py`` reads it with the
violation count of the detailed router and fails a unit on any of the
following:

- a missing report or figure, or a line it cannot parse,
- a signal net with two or more pins and no wire,
- a violation left by the detailed router,
- negative setup or hold slack at either corner, where the report's three
  decimals keep the sign of a slack that rounds to zero.

The slack is the worst over both path groups, the data paths of ``clk`` and
the recovery and removal checks of the asynchronous reset.

The units past 40,000 cells (``ftd_sync`` of the large build, ``ftd_siso``
and the engine level) are split where the hierarchy allows. Every cell of
``ftd_siso`` sits in one of the following blocks:

- the recursion units ``ftd_siso_unit`` (forward) and
  ``ftd_siso_unit_backward`` (acquisition and backward, a wrapper in
  ``syn/pnr`` that sets ``FORWARD`` to 0, which changes the butterfly
  wiring), each with its own branch metric pipeline (``ftd_siso_gamma``),
- the input buffer ``ftd_siso_inbuf``, the seed store ``ftd_siso_seed`` and
  the scheduler ``ftd_siso_sched``,
- the termination unit ``ftd_siso_term``,
- ``ftd_siso_join_alpha``, a wrapper in ``syn/pnr`` that holds
  ``ftd_siso_join`` and the alpha buffer (``ftd_siso_alpha``, the same RAM
  wrapper instance as in ``ftd_siso``), connected as ``ftd_siso`` connects
  them. ``ftd_siso_join`` holds the rest of the core's own level: the input
  FIFO and entry packing, the label and start-vector selects between the
  units, the alpha bypass and read select, and the output registers. The
  alpha buffer takes its write data from the join's flops. Laid out alone,
  its 192 data pins needed more hold buffers than the resizer adds to so
  small a block, so the two are laid out together.

``ftd_siso`` itself holds only these instances and their wiring. The
blocks are laid out at ``RADIX`` = 2. At radix-4 the recursion units are
laid out with their capture flops (see below), and ``ftd_siso_join`` takes
their combinational outputs, so its radix-4 form is in no layout.

The engine level is too large for one layout, and it is split in the same
way. At radix-2 its own level holds the sequencer, the decode slot select,
``ftd_bm``, ``ftd_siso``, ``ftd_llr``, the channel RAM, the extrinsic RAM
and the step join. The channel RAM is laid out whole as
``ftd_engine_channel``, a wrapper in ``syn/pnr`` that holds the same RAM
wrapper instance as the engine, and the extrinsic RAM as ``ftd_pi_xram``.
The decode slot select (``ftd_engine_slot``) is combinational from the
profile registers of ``ftd_csr`` to the sub-units, so it is laid out with
the sequencer whose register drives its select, as
``ftd_engine_seq_slot``, a wrapper in ``syn/pnr`` that connects the two as
the engine does. The step join (address pairing, a-priori read, the
abandoned-frame flag and the join FIFO) is the module ``ftd_engine_join``,
laid out on its own. At radix-4 the banked extrinsic access
``ftd_pi_xbank`` takes the place of the join and the two RAMs, and it is
laid out as a block of its own. What remains in ``ftd_engine`` is wiring
and constant ties. The reset synchronizer of the top level
(``ftd_rst_sync``) is laid out alone.

``ftd_sync`` of the large build is signed off unit by unit (see below).
Because the correlator ``ftd_sync_corr`` alone is past 40,000 cells, it is
laid out at a reduced size as ``ftd_sync_corr_reduced``, a wrapper in
``syn/pnr`` that sets the largest marker to 128 symbols instead of the
specification's 192. The correlator adds its taps in groups of eight and
its groups in blocks of 64 taps, so 128 keeps two of its three blocks and
every stage of its pipeline. Its parameter defaults to the specification's
value, so the netlist of both builds is unchanged. The small build's
``ftd_sync`` (39,269 cells in ``make synth-small``) is under 40,000 cells
and is laid out whole as ``ftd_sync_small``.

The ring floorplan
------------------

The ring RAM of ``ftd_ring`` was laid out as 81 ``fakeregfile_128x64`` (27
rows of three columns), which leave 3,762 um2 of standard cells, so the unit is almost all
macro. The macro placer packs them side by side in bands with the pins
(all on one long edge, in M4) facing the channels. With the default 2 um
halo two neighbours are 4 um apart, and the tap step cuts the rows 2 um from
every macro edge, so a band two macros deep holds no row at all. The
buffers that repair inserts at the macro pins then land up to 40 um from the
nearest row, while detailed placement moves a cell at most about 27 um
(500 sites or 100 rows).

The ring is therefore placed with a 4 um halo across the columns
(``PNR_HALO_ftd_ring`` in ``syn/pnr/pnr.mk``), so every channel keeps a 4 um
strip of rows and no pin is more than a few um from a legal site. The
vertical halo stays at 2 um, because no pin faces the gap between bands.
The die size is set by the utilization alone, so the wider halo costs no
area, and the utilization was raised from 30 % to 35 % at the same time. At
40 % the macro placer also fits the 81 macros with 8 um channels, but that
floorplan has not been taken through the flow. The ring RAM is now 26 rows
of ``fakeregfile_128x64`` and one of ``fakeregfile_64x64``, three columns
each. Its last 122 words are held in four ``fakeregfile_32x46``, with the
last 2 bits of each word in flops. The ring has not been laid out in that
form.

RAM mapping
-----------

With ``FTD_ASAP7_MACROS`` defined, the RAM wrappers in ``rtl/common`` build
each array from the fake macros of the PDK and a few flops. Each array is
tiled as follows:

- A register file (``fakeregfile_*``) can pack f words into one macro word,
  f being a power of two from 1 to 64, written through its bit mask. A packed
  word can straddle two columns (four 48-bit words fill three 64-bit
  columns).
- Full rows of one register file hold the first words. After rows of
  ``fakeregfile_128x64``, one row of ``fakeregfile_64x64`` can follow.
- The words past the macro rows (the depth tail) are held in a smaller
  ``ftd_ram_1r1w`` of their own, which is tiled by the same rule.
- An unpacked word wider than the macro can keep its last partial column in
  flops beside the macro rows (the width tail).
- An array of 4,096 bits or less can be held in flops alone.

Among all these candidates the wrapper keeps the one with the smallest
3 M + 4 F, where M is the number of macro bits and F the number of flop
bits. A depth tail is costed as flops at this step, although it is tiled
again afterwards. A tie goes to the smaller area (the LEF size plus the 2 um halo
on every side, and 0.76 um2 per flop bit), then to the earlier candidate.
The weights let a flop bit stand for 1.33 wasted macro bits, which is what
fits both builds and both radix-4 configurations within their limits. A
single-port array can also use ``fakeram_256x128``, ``fakeram7_2048x39`` or
``fakeram_512x8`` with a depth tail of flops, scored the same way. These are
the single-port macros that can win for some shape, and no array of the
design picks one.

Both wrappers include the macro table and the function that chooses the
tiling from ``rtl/include/ftd_ram_macros.vh``. ``ftd_ram_1r1w`` chooses among
the register files and ``ftd_ram_sp`` among every macro. A single-port array
on register files is built by ``ftd_ram_1r1w`` with both ports on the one
address. To add a macro shape, you extend that table and the instance list of
the wrapper that builds it.

An array of more than 4,096 bits always keeps a macro part, because the flow
refuses a larger array in flops. The depth tail is a nested ``ftd_ram_1r1w``
of the tail's depth, so a tail past 4,096 bits gets macros of its own and
only a small remainder stays in flops. Width tails are still split by bit
columns into flop arrays of 4,096 bits or less, named ``width_tail``. The
single-port macros of ``ftd_ram_sp`` keep their depth tail in flop arrays
split the same way, named ``depth_tail``. The memory report counts every
flop array of a tail wrapper with its array, whatever its size. The tail
wrapper is read in the same cycle as the macro rows, and its word is
selected beside the macro output in the next cycle, so the read path of the
outer rows is not lengthened. A word read from a macro of the tail passes
through the select logic of both wrappers. The 0.76 um2 per bit comes from
the synthesis step of ``make pnr-ftd_siso_inbuf``, run once with the six
banks in flops (11,705 um2 of cells) and once on macros (264 um2 of cells
beside the macros), over 14,976 bits. Read latency, held read data and the
old word on a read of the address being written are the same in every
mapping, and ``test-common-ram-macros`` checks each shape of the design on
the macro models, with a few more shapes that reach every form of tiling.

The ring sets ``WRITE_STAGE`` on its ``ftd_ram_1r1w``, which registers the
write enable, word address, slot selects and data beside each macro row and
each tail. Each slot select then drives the 48 mask pins of one row instead
of 1,296 pins across the array, and no write address bit reaches more than
the three macros of a row or the four macros of the tail. A write reaches
the array one cycle later, so a read in the cycle after the write still
returns the old word, and the flop model is delayed the same way. The row
registers are cleared in a cycle without a write to their row, because
synthesis would otherwise merge them into one. In a synthesis of
``ftd_ring`` alone as ``syn/synth.tcl`` does, on the earlier form of 81
macros without a tail, they added 1,620 flops and about 730 um2 of cells.
Every other instance leaves ``WRITE_STAGE`` at 0, and its netlist,
synthesized alone as ``syn/synth.tcl`` does and also elaborated on flops,
was identical before and after the parameter was added.

The table gives the mapping of each array shape of the large build, and the
small build has the same shapes. Tiles counts the macros of the outer rows,
and the ring's 81 include its row of three ``fakeregfile_64x64``. The tails
on ``fakeregfile_32x46`` are unfolded and keep their last bits in a width
tail, and the extrinsic RAM's tail packs 8 words into each macro word. The
flop bits are those of the width and depth tails together. The footprint
adds the LEF size of each macro with the 2 um halo and 0.76 um2 per flop
bit, in um2 for one instance. The two decision banks and the six
input-buffer banks are separate instances, because each has its own ports.

=================  ============  ======================  ====  =====  ==================================================  =========  =========
Array              Words x bits  Macro                   Fold  Tiles  Depth tail                                          Flop bits  Footprint
=================  ============  ======================  ====  =====  ==================================================  =========  =========
Ring               13,690 x 48   ``fakeregfile_128x64``     4     81  122 words on 4 ``fakeregfile_32x46``                      244     38,460
Channel RAM        6,690 x 48    ``fakeregfile_128x64``     4     39  34 words on 1 ``fakeregfile_32x46``, 2 in flops           160     18,456
Permutation RAM    1,115 x 120   ``fakeregfile_128x64``     8     15  91 words on 6 ``fakeregfile_32x46``                     2,548     10,166
Extrinsic RAM      8,920 x 7     ``fakeregfile_128x64``    64      7  728 words on 1 ``fakeregfile_64x64``, 216 in flops      1,512      4,798
Seed store         278 x 64      ``fakeregfile_128x64``     1      2  22 words in flops                                       1,408      2,000
Alpha buffer       64 x 192      ``fakeregfile_64x64``      1      3  none                                                        0      1,187
Decision bank      279 x 32      ``fakeregfile_128x64``     2      1  23 words in flops                                         736      1,024
Input buffer bank  64 x 39       ``fakeregfile_32x46``      1      2  none                                                        0        419
Reorder buffer     128 x 5       flops alone                       0  none                                                      640        486
=================  ============  ======================  ====  =====  ==================================================  =========  =========

In flops, an input-buffer bank takes about 1,907 um2 of cells, so the
macros of the six banks save about 8,900 um2 per engine. When the ring was
81 folded macros, the synthesis step of ``make pnr-ftd_ring`` gave 3,295 um2
of cells beside them and 3,179 um2 beside 107 macros of one word per row, so
the fold added 116 um2 of cells and saved 12,083 um2 of footprint.

Results
-------

Every layout below was made under the present constraints, with the clock
uncertainty and the hold margin, and timed by ``syn/pnr/signoff.tcl``.
Slack is in ps, areas are in um2, and the cell count includes the buffers
and clock tree of the flow but not the tap and filler cells. The last
column gives the commit whose RTL was laid out. Since those commits the
RAM wrapper has gained the registered write port of the ring, which leaves
the netlist of every other wrapper instance byte for byte as it was, and
several units have gained the ``RADIX`` parameter. At ``RADIX = 2`` their
logic was proved unchanged by Yosys equivalence (``equiv_induct``) for
``ftd_bm``, ``ftd_llr``, ``ftd_ring``, ``ftd_pi`` (its stream),
``ftd_siso_sched`` and ``ftd_siso_inbuf``. The RAM wrapper has since been
rewritten with one macro tiling whose rows register the write or pass it
through, and for each of the 17 parameter sets that the four configurations
and the layout wrappers elaborate its netlist was proved unchanged by Yosys
equivalence, as were ``ftd_siso`` at ``RADIX`` = 2 and ``ftd_engine`` after
their own levels moved into ``ftd_siso_join`` and ``ftd_engine_join``.
``ftd_siso_sched`` has also
gained unused ports. In ``ftd_csr`` the change is one bit of the ``BUILD``
constant, which is 0 at radix-2. ``ftd_ctl_seq`` was not proved, but its
radix-2 outputs in ``test-engine`` are the same cycle for cycle and its cell
count after optimization is unchanged.

================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
Unit                               Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result  RTL
================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
``ftd_ctl_sched``                  1,377       349        154       0      +788    +42.1      +976    +10.1  pass    a4644f8
``ftd_ctl_seq``                      813       269         97       0    +1,705    +25.8    +1,885     +9.3  pass    a4644f8
``ftd_bm``                         7,895     2,163      1,012       0    +1,274    +15.5    +1,677     +8.3  pass    a4644f8
``ftd_out``                       16,589     4,961      2,356       0    +1,187    +24.7    +1,655     +7.6  pass    09b3d89
``ftd_csr``                       16,666     3,793      2,059       0      +285    +56.9      +585     +5.6  pass    09b3d89
``ftd_in``                        26,536     7,834      3,284       0      +461    +15.1    +1,278     +9.5  pass    dfa9055
``ftd_siso_sched``                 2,371       726        299       0      +652    +30.4      +917    +12.4  pass    a4644f8
``ftd_siso_inbuf``                 3,390     5,422      1,807       6    +1,469    +90.2    +1,621    +30.6  pass    a4644f8
``ftd_siso_seed``                  6,621     5,125      1,682       3      +769    +19.9      +971    +10.4  pass    a4644f8
``ftd_siso_unit``                 16,333     4,208      1,963       0      +241    +68.6      +723    +10.9  pass    a4644f8
``ftd_siso_unit_backward``        16,872     4,374      2,033       0      +238    +75.4      +723     +8.7  pass    a4644f8
``ftd_pi``                        12,406    26,830      6,723      18    +1,209    +38.1    +1,654    +10.1  pass    a4644f8
``ftd_ring_reduced``              31,705    33,589     12,016      27      +616    +37.7    +1,386     +4.3  pass    7bb01fb
``ftd_llr``                       29,645    10,439      5,145       5      +814    +56.8    +1,088    +30.6  pass    585288a
``ftd_sync_prep``                  2,995       780        360       0    +1,303    +26.6    +1,695     +8.5  pass    51021e1
``ftd_sync_frame``                 4,981     1,289        612       0    +1,011    +18.7    +1,557     +7.8  pass    51021e1
``ftd_sync_decide``               11,180     2,775      1,320       0       +65    +19.3    +1,092    +13.2  pass    51021e1
``ftd_siso_term``                  7,113     1,742        828       0      +614    +15.1    +1,362    +11.3  pass    9973596
``ftd_siso_join_alpha``            8,893    10,348      1,731       3      +476    +40.7      +802     +5.2  pass    7de62cf
``ftd_engine_join``                1,144       421        156       0      +870    +21.4    +1,012     +9.4  pass    4d10401
``ftd_pi_xram``                    1,001     8,104      2,691       9    +1,493    +60.3    +1,663    +22.6  pass    33f5168
``ftd_engine_channel_reduced``     1,867    18,424      4,528      15      +591    +89.2    +1,316    +22.2  pass    aa5eb9b
``ftd_sync_boundary``              8,417     9,588      1,212       0    +1,041    +11.1    +1,099     +0.5  pass    6f163de
``ftd_sync_corr_reduced``         37,250     9,279      4,427       0     +82.8    +25.0    +1,113     +6.3  pass    a48cde0
``ftd_siso_unit_radix4_capture``  52,163    12,853      6,179       0      +7.1    +65.9    +1,083     +5.5  pass    51021e1
``ftd_llr_check_radix4``           2,266       608        251       0    +1,173    +29.4    +1,631     +9.0  pass    33f5168
``ftd_llr_ext``                    1,245       438        167       0    +1,534    +39.1    +1,807    +10.1  pass    33f5168
``ftd_llr_reorder_radix4``           297     1,104        137       1    +1,691    +36.8    +1,765    +10.0  pass    8699986
================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======

Every layout in the table has every net routed and no violation left by the
detailed router. The hold slack at BC sits near the 10 ps margin above the
uncertainty on most units, which shows that hold repair works at the fast
corner. The macros are six ``fakeregfile_64x64`` in ``ftd_siso_inbuf``,
three ``fakeregfile_128x64`` in ``ftd_siso_seed``, 18
``fakeregfile_128x64`` in ``ftd_pi``, and four ``fakeregfile_128x64`` and
one ``fakeregfile_32x46`` in ``ftd_llr``, nine ``fakeregfile_128x64`` in
``ftd_pi_xram``, 15 in ``ftd_engine_channel_reduced``, three
``fakeregfile_64x64`` in ``ftd_siso_join_alpha`` and one
``fakeregfile_32x46`` in ``ftd_llr_reorder_radix4``. The ``ftd_llr`` layout was made on
the RTL before its radix-4 check stage was merged into ``ftd_llr_check``,
and its radix-2 logic is proved the same as the present one. The ``ftd_siso_unit`` row is the
forward unit, and ``ftd_siso_unit_backward`` the acquisition and backward
units, which set ``FORWARD`` to 0. ``ftd_ring_reduced`` is the ring of the
large build at a third of its depth (36,864 symbols, set by the ring's
``SYMBOLS`` parameter through ``syn/pnr/ftd_ring_reduced.v``), with 27
``fakeregfile_128x64`` in nine rows of the same three columns as the full
ring.

Layouts of the code slot RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The code slots changed the RTL of ``ftd_csr``, ``ftd_sync``, ``ftd_ring``,
``ftd_ctl``, ``ftd_engine``, ``ftd_bm``, ``ftd_pi``, ``ftd_out`` and
``ftd_in``, so those blocks of ``PNR_BLOCKS`` were laid out again on that
RTL, under the same config and constraints. The table gives the runs that
finished. The commits differ because the blocks were started as their RTL
settled. ``ftd_in``, ``ftd_out`` and ``ftd_sync_frame`` have the same RTL at
a48cde0 and at the last commit, ``ftd_csr``, ``ftd_ctl_sched``,
``ftd_ctl_seq`` and ``ftd_engine_join`` at aacce0c, and ``ftd_sync_decide``
is of the last RTL of the synchronizer (53d0529).

===================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
Unit                  Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result  RTL
===================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
``ftd_ctl_sched``     1,430       363        160       0      +650    +45.3      +912     +9.8  pass    aacce0c
``ftd_ctl_seq``         826       269         97       0    +1,657    +26.6    +1,865     +9.1  pass    aacce0c
``ftd_csr``          24,212     5,439      3,006       0      +180    +29.2      +495     +1.8  pass    aacce0c
``ftd_engine_join``   1,144       421        156       0      +870    +21.4    +1,013     +9.4  pass    aacce0c
``ftd_in``           24,350     7,761      3,122       0      +446    +16.3    +1,279     +2.9  pass    a48cde0
``ftd_out``          16,855     5,035      2,395       0    +1,242    +29.1    +1,673     +8.1  pass    a48cde0
``ftd_sync_frame``    6,642     1,774        836       0      +331    +31.9    +1,232     +5.9  pass    a48cde0
``ftd_sync_decide``  16,455     4,170      1,981       0     +85.1    +25.7    +1,087     +8.4  pass    53d0529
===================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======

``ftd_sync_boundary`` did not pass in its first two runs on this RTL. The
code slots add the slot and stream bits to the registers at the boundary,
and in clock tree synthesis the hold repair of the flops that take their D
input straight from a port (1,563 endpoints) stopped at the resizer's
buffer limit after 1,624 buffers, with -30.7 ps of hold left. The first run
used the two-step repair of the release layout (4 ps margin up to the clock
tree), and the second a margin of -10 ps in that step, which left the same
figure because each endpoint needs a buffer of its own. The block's repair
steps raise the buffer limit (``syn/pnr/hold_buffers.tcl``), and in its
third run the repair after clock tree synthesis fixed 1,966 endpoints with
6,486 hold buffers. That run passes (see the next table). Its detailed route
was ended once by the kernel for lack of memory beside the other layouts
and resumed from the global route.

Layouts before the RAM retiling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks whose RTL had changed since their layout in the table above were
laid out again on the code slot RTL before the RAM wrappers were retiled
to meet the SRAM limits: ``ftd_sync_decide``, ``ftd_sync_frame``,
``ftd_out`` and ``ftd_pi``, ``ftd_bm``, ``ftd_sync_prep``,
``ftd_sync_boundary`` and the ring at reduced depth. Every one passed. The
table gives the runs, with the commit of the RTL laid out. The sources of
the blocks without a RAM macro are the same at that commit and at the
present one, except that the shared include of the synchronizer at 08828ef
holds one more localparam, which no block reads.

=====================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
Unit                    Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result  RTL
=====================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
``ftd_bm``              9,107     2,390      1,143       0      +523    +22.0      +852    +10.1  pass    08828ef
``ftd_sync_prep``       3,703       935        437       0    +1,253    +27.0    +1,674     +8.4  pass    d9015c5
``ftd_sync_decide``    15,277     3,933      1,855       0     +89.6    +27.6    +1,100     +7.3  pass    1b1236f
``ftd_sync_boundary``  13,371    10,097      1,600       0    +1,021    +12.2    +1,088     +8.4  pass    08828ef
``ftd_out``            17,314     5,118      2,442       0    +1,083    +30.9    +1,592    +10.1  pass    d9015c5
``ftd_pi``             12,952    27,068      6,794      18    +1,180    +28.8    +1,628    +10.7  pass    d9015c5
``ftd_sync_frame``      7,565     1,989        954       0      +358    +22.8    +1,245     +8.4  pass    b553339
``ftd_ring_reduced``   31,455    33,732     11,954      27      +697    +50.3    +1,420     +0.8  pass    172238f
=====================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======

The ring passes hold at BC by only 0.8 ps, although its hold was repaired
with the shared 10 ps margin. Its detailed route took 1 hour 38 minutes and
15.5 GB, from 9,923 violations after the first pass to none.

Layouts of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~

The small build's parameters (``ENGINES`` 1, ``LANES`` 1, ``LOGMAP`` 0)
change the netlist of ``ftd_in``, ``ftd_sync`` and its sub-units,
``ftd_ctl_sched``, ``ftd_out``, ``ftd_pi``, ``ftd_csr``, ``ftd_llr`` (the
3/4 scaling exists only at ``LOGMAP`` 0) and the recursion units (max-log
ACS), and of the ring. Each of these blocks is therefore also a block of
``PNR_SMALL_BLOCKS`` (``make pnr-small``), named with the suffix
``_small`` and elaborated at the small build's parameters through
``VERILOG_TOP_PARAMS`` in ``syn/pnr/config.mk``, with the floorplan, halo
and repair settings of its large-build block. The ring was to be laid out
as ``ftd_ring_reduced_small``, the reduced ring of the large build at
``ENGINES`` 1 and ``LANES`` 1, and is now laid out whole as
``ftd_ring_small``. The table gives the runs that finished, with the
commit of the RTL laid out.
The block's sources are the same at that commit and at the last one.

================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
Unit                               Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result  RTL
================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
``ftd_ctl_sched_small``            1,350       341        150       0      +724    +33.4      +948    +10.8  pass    08828ef
``ftd_siso_unit_small``           12,133     3,316      1,535       0      +963    +62.7    +1,526     +8.2  pass    08828ef
``ftd_siso_unit_backward_small``  11,821     3,198      1,477       0      +918    +72.3    +1,508    +10.0  pass    08828ef
``ftd_sync_prep_small``            3,253       835        385       0    +1,083    +29.3    +1,588     +8.6  pass    d9015c5
``ftd_out_small``                  9,003     2,724      1,251       0    +1,398    +16.8    +1,739     +9.2  pass    d9015c5
``ftd_sync_decide_small``         10,679     2,864      1,354       0      +327    +35.4    +1,223     +4.0  pass    1b1236f
``ftd_sync_frame_small``           7,755     2,040        972       0      +371    +23.2    +1,252     +6.5  pass    b553339
``ftd_pi_small``                   8,755    24,657      6,182      18    +1,130    +48.9    +1,602     +5.5  pass    08828ef
``ftd_sync_boundary_small``        9,642    10,060      1,328       0    +1,030    +12.3    +1,093     +2.9  pass    172238f
``ftd_in_small``                  24,293     7,426      3,069       0      +512    +26.3    +1,307     +5.6  pass    172238f
``ftd_csr_small``                 24,450     5,439      3,020       0      +305    +19.2      +613     +7.4  pass    172238f
``ftd_llr_small``                 22,936     8,904      4,440       5    +1,017    +55.1    +1,087    +29.8  pass    172238f
================================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======

These were the 14 small blocks of the sign-off before the ring and the
small build's synchronizer were taken whole. ``ftd_ring_reduced_small`` has
not been laid out. ``ftd_sync_corr_reduced_small`` was laid out on c3a33db
and passes (27,100 cells, +87.2 ps setup at WC, +6.8 ps hold at BC), and
``ftd_in_small``, ``ftd_csr_small``, ``ftd_out_small``,
``ftd_sync_frame_small`` and ``ftd_sync_decide_small`` were laid out again
on c3a33db with the same figures as above.

Layouts of the present RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAM wrappers were then retiled to meet the SRAM limits, first with
depth tails in flops and then with each depth tail tiled again into
macros (see the RAM mapping). With tails in flops, ``ftd_pi`` grew to
67,022 cells and ``ftd_ring_reduced`` to 60,686, and the kernel ended both
in their first pass of detailed routing, at 23.5 and 18 GB. With the tails
tiled again they have 24,786 and 29,109 cells. The blocks that hold a RAM
macro, and the new blocks of the engine's slot select and the reset
synchronizer, were laid out on the present RTL. The table gives the runs
that finished, with the commit of the RTL laid out. The RAM wrapper's
netlist is the same at those commits and at the present one for every
instance in these blocks, because the later changes touch only the staged
write of the ring's depth tail and the hierarchy of the engine.

==============================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
Unit                             Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result  RTL
==============================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======
``ftd_siso_inbuf``               3,878     5,025      1,693      12    +1,509    +55.0    +1,665    +16.3  pass    d2b77bd
``ftd_siso_join_alpha``          8,715    10,354      1,717       3      +561    +37.8      +838     +0.7  pass    d2b77bd
``ftd_pi_xram``                 10,455    10,696      3,631       8    +1,147    +44.0    +1,568    +13.1  pass    69975d5
``ftd_engine_seq_slot``          2,889     1,586        261       0      +971    +36.3    +1,065     +7.3  pass    e693606
``ftd_engine_channel``           6,099    47,707     12,015      40      +143    +84.6    +1,125    +25.2  pass    d9f15de
``ftd_rst_sync``                    14       118          2       0    +1,865    +23.1    +1,965    +12.6  pass    e693606
``ftd_engine_channel_reduced``   3,110    19,523      4,800      16     +75.2    +83.2    +1,067    +10.1  pass    ff191c6
==============================  ======  ========  =========  ======  ========  =======  ========  =======  ======  =======

The other release blocks hold no RAM macro, and their sources are the same
as at the commits of the tables above, where they pass: ``ftd_ctl_sched``,
``ftd_out``, ``ftd_bm``, ``ftd_sync_boundary``, ``ftd_in``, ``ftd_csr``,
``ftd_siso_sched``, ``ftd_siso_unit``, ``ftd_siso_unit_backward``,
``ftd_siso_term``, ``ftd_engine_join``, ``ftd_sync_corr_reduced``,
``ftd_sync_prep``, ``ftd_sync_decide`` and ``ftd_sync_frame`` of the large
build, and ``ftd_ctl_sched_small``, ``ftd_in_small``, ``ftd_csr_small``,
``ftd_out_small``, ``ftd_siso_unit_small`` and
``ftd_siso_unit_backward_small`` of the small build.

The macros are 12 ``fakeregfile_32x46`` in ``ftd_siso_inbuf``, 39
``fakeregfile_128x64`` and one ``fakeregfile_32x46`` in the whole channel
RAM ``ftd_engine_channel`` (laid out at 25 % utilization), three
``fakeregfile_64x64`` in ``ftd_siso_join_alpha``, seven
``fakeregfile_128x64`` and one ``fakeregfile_64x64`` in ``ftd_pi_xram``,
and 15 ``fakeregfile_128x64`` and one ``fakeregfile_32x46`` in
``ftd_engine_channel_reduced``, which is outside the sign-off. The hold of
``ftd_siso_join_alpha`` at BC passes by only 0.7 ps.

``ftd_ring_reduced`` on the present tiling (4d850ef, 29,109 cells, 31
macros) ended its first pass of detailed routing with 8,237 violations at
15.5 GB, and was stopped in its second pass at 80 % (3,629 violations,
16.8 GB) to give the release blocks memory. ``ftd_pi`` (24,786 cells, 21
macros) ended its first pass with 10,342 violations and was stopped in its
second at 60 % (7,148 violations, 13.6 GB) for time. ``ftd_siso_seed`` was
stopped for memory three times in its detailed route beside the other
layouts and the syntheses, and ``ftd_llr`` reached global routing.
``ftd_ring``, ``ftd_ring_small``, ``ftd_sync_small``, ``ftd_pi_small`` and
``ftd_llr_small`` have not been laid out on the present RTL, so ``make
pnr`` does not pass on it yet.

Full-size layouts
~~~~~~~~~~~~~~~~~

The units of ``PNR_WHOLE_BLOCKS`` have no passing layout at full size, and
the sign-off takes them at reduced size or unit by unit instead, as the
requirements allow for a block past 40,000 cells. Their attempts are kept
here. Figures before detailed routing are taken at the slow corner
on estimated parasitics. Detailed routing of the larger units needs 8 to
over 13 GB, so on this 23 GB machine only two of them fit at once, and one
layout (``ftd_llr``, first run of this round) was ended by the kernel for
lack of memory. The runs stopped for memory are not counted as attempts.

``ftd_ring`` (81 ``fakeregfile_128x64``). The first two layouts were made
under the former constraints. The first (30 % utilization) stopped in
detailed placement with over a thousand buffers that could not be placed
between the macros. The second (35 %, 4 um channels, 77,960 um2 die)
reached +7.1 ps of setup and +27.8 ps of hold after global routing, its
worst path running through a chain of 159 buffers on one slot mask of 1,296
macro pins, and its detailed route was killed for memory at 13 GB. The third layout, on the
registered write port, places the slot masks as nets of 48 pins. It had
+638 ps of setup after clock tree synthesis (36,584 cells before hold
repair), and hold repair against the new uncertainty inserted 7,561
buffers. Global routing then ran its overflow iterations for over an hour,
and the layout was stopped at the 18th of 30 to give ``ftd_sync`` the
memory it needed. After these attempts the ring was laid out at a third of
its depth with the same macro shapes and columns, and that layout passes
(``ftd_ring_reduced`` in the table). Its detailed route still needed about
15 GB and four passes to clear 9,867 violations. The whole ring is under
40,000 cells, so it is now a release block whole (85 macros on the present
tiling), and it has not been laid out whole on the present RTL.

``ftd_sync``. The first
layout, under the former constraints, ended global routing 15 ps short of
setup into the correlator. The second, with the port delays taken from a
flop clock pin but no clock uncertainty, was 130 ps short after clock tree
synthesis, from the input ``ftd_csr_frame_len`` through the frame-length
arithmetic into ``u_decide``. The profile inputs were then registered at the
unit's boundary and every constant derived from them formed in a
register (see the architecture chapter). The third layout, on that RTL
(dfa9055) and under the present constraints, had 56,322 cells and +96 ps
of setup after clock tree synthesis (658 hold buffers) and +50 ps after
global routing. Its detailed route needed about 15 GB and ended its first
pass with 15,825 violations. It was stopped in the second pass, at 12,211
violations, because it could not finish in the time left beside the other
layouts. The fourth layout, on the same RTL at 40 % utilization, reached
detailed routing in under half an hour, but its first pass grew to 14.6 GB with
6,465 violations at 70 % and the kernel ended it for lack of memory.
Because ``ftd_sync`` is past 40,000 cells, its sub-units are also in
``PNR_BLOCKS`` (``ftd_sync_boundary``, ``ftd_sync_corr``, ``ftd_sync_prep``,
``ftd_sync_decide`` and ``ftd_sync_frame``). ``ftd_sync_boundary`` holds
every register at the level of ``ftd_sync`` itself, which since the data
inputs were registered too (the line, the captured beat and its flags) is
only instances and wires, so the sub-unit layouts together cover all of
``ftd_sync``. ``ftd_sync_prep``, ``ftd_sync_frame``, ``ftd_sync_decide`` and
``ftd_sync_boundary`` pass (see the table). The first layout of
``ftd_sync_boundary`` (RTL 2c36b89) repaired hold with a 4 ps margin in
both repair steps, because at 10 ps the repair after clock tree synthesis
stopped at the resizer's buffer limit, and it failed by 0.8 ps of hold at
BC after the detailed route. The second runs to the clock tree with the 4 ps
margin and on with the usual 10 ps, and passes with +0.5 ps of hold at BC. The correlator alone has 46,186 cells, and its first layout was
stopped at the start of detailed routing to keep memory for the ring. It
has not been run again at full size. At reduced size
(``ftd_sync_corr_reduced``, RTL 33f5168) it had +55 ps of setup after global
routing, and its detailed route took the violations from 7,493 after the
first pass to 11 in the stubborn-tile passes, where the kernel ended it for
lack of memory at 10.8 GB beside a CI run. The second run (a48cde0, whose
correlator RTL is that of 33f5168) passes (see the table). Its detailed
route took 2 hours 18 minutes on a loaded machine, from 9,871 violations
after the first pass to 11 in the stubborn-tile passes and then none, and
needed up to 20 GB in those last passes. The first layout of ``ftd_sync_decide`` (RTL
51021e1, 9,740 cells after synthesis) was 1.7 ps short of setup after
clock tree synthesis and 0.3 ps short after global routing, and its
detailed route was stopped twice for memory beside the radix-4 layouts.
It is repaired with a 50 ps setup margin and its last pass, as
``ftd_sync`` is, and its second layout passes with +65 ps of setup at WC.
Its detailed route was stopped once for memory and resumed from the global
route.

``ftd_llr`` (one engine's unit, four ``fakeregfile_128x64`` and one
``fakeregfile_32x46``) passes, and its history is kept here. The first layout stopped in clock tree synthesis at
its hold buffer limit, because the port delays were then taken from the
clock port. The second, with the port delays taken from a flop clock pin
and no uncertainty, routed clean and failed by 0.012 ps of hold at BC. The
third, under the present constraints (RTL of a4644f8, 27,939 cells, 10,368
um2 die, 99 hold buffers in clock tree synthesis), routed clean with
+987 ps of setup and +27.6 ps of hold at WC and +1,109 ps of setup at BC,
and fails by 2.4 ps of hold at BC. The failing path runs from the flop
``ftd_llr_dw_valid`` of ``u_check`` through two gates into the write enable
of a decision-bank macro, whose clock pin is reached 27 ps after the flop's
at BC. The hold margin of 10 ps did not cover that skew after the detailed
route. A larger hold margin for this unit, or a delay cell on the macro
write enables, is the likely fix. The unit has a hold margin of 35 ps
(``PNR_FLOW_ftd_llr``). Its first layout with that margin was stopped for
memory in detailed routing, and the second passes (``ftd_llr`` in the
table, 1,624 hold buffers inserted after clock tree synthesis).

``ftd_engine_channel`` is the channel RAM of one engine (the wrapper
instance the engine holds, then 42 ``fakeregfile_128x64``). Its first
layout was -1,058 ps short of setup after clock tree synthesis, repair after
global routing reached +14.5 ps (5,536 cells), and it was stopped in the
first pass of detailed routing, at 8.6 GB, to give ``ftd_ring`` memory. It
was then laid out at 2,560 of its 6,690 words
(``ftd_engine_channel_reduced``), which needed a core utilization of 25 %,
because the macro placer found no tiling of its 15 macros at 35 %. The
whole channel RAM is under 40,000 cells and is now a release block, laid
out at 25 %. On the present RTL (40 macros) it passes (see Layouts of the
present RTL), after two runs stopped for memory beside the other layouts.

``ftd_siso`` was laid out whole and flat, macros included, so that its glue
(branch metrics, alpha buffer, termination) was timed. Its first layout had
78,657 cells and +487 ps of setup after clock tree synthesis (807 hold
buffers), and it was stopped in global routing because its detailed route
(about 18 GB for 60,000 cells) could not share the machine with the other
layouts. The earlier attempt with its sub-units as hard blocks did not
land: their abstracts block M7 above their M6 supply pins, and the block
inputs needed 230 to 270 ps of hold repair. It is signed off unit by unit
instead, with its own level in ``ftd_siso_term`` and
``ftd_siso_join_alpha``.

Radix-4 layouts
~~~~~~~~~~~~~~~

The radix-4 recursion unit was first laid out alone as
``ftd_siso_unit_radix4`` (forward, log-MAP, 49,938 cells after synthesis,
RTL 585288a). It was 370 ps short of setup after clock tree synthesis and
378 ps short after global routing, on 192 endpoints, all of them the
combinational outputs ``next_metrics`` and ``mid_metrics``. In ``ftd_siso``
those outputs reach a flop through at most a 2:1 select (the backward
unit's start vector, the seed capture and the alpha buffer's write data),
so the 900 ps output delay of a port between units does not describe
them. The unit is therefore laid out with one such select and flop per
state metric, as ``ftd_siso_unit_radix4_capture`` (forward) and
``ftd_siso_unit_radix4_backward`` (``FORWARD`` = 0), both through the
wrapper ``syn/pnr/ftd_siso_unit_radix4_capture.v``, and the unit alone has
left ``PNR_BLOCKS``.

``ftd_llr_radix4`` and ``ftd_pi_radix4`` are ``ftd_llr`` and ``ftd_pi``
elaborated with ``RADIX`` = 4 (``VERILOG_TOP_PARAMS`` in
``syn/pnr/config.mk``), with the settings of their radix-2 blocks.

``ftd_siso_unit_radix4_capture`` (RTL 51021e1, 50,242 cells after
synthesis, 668 hold buffers from clock tree synthesis) passes (see the
table). It had +85 ps of setup after clock tree synthesis and +37 ps after
global routing, and signs off with +7.1 ps at WC, so the two-step path
into a flop fits the cycle with the 50 ps uncertainty, with little to
spare. Its detailed route needs 15 GB and 1 hour 40 minutes, in four passes, to clear
11,640 violations. The first run was stopped for memory in its first pass,
and the second was resumed from the global route.

``ftd_llr_radix4`` (RTL 51021e1) has 57,960 cells after synthesis and
2,081 hold buffers from clock tree synthesis. It had +621 ps of setup
after clock tree synthesis and +584 ps after global routing. Its detailed
route grew past 16 GB in its first pass (9,676 violations at its end), and
the layout was stopped for memory. Because it is past 40,000 cells, it is
laid out unit by unit instead, as the blocks ``ftd_llr_lambda``,
``ftd_llr_ext`` and ``ftd_llr_dec`` (the same modules and parameters at both
radices, instanced twice for the lambda and extrinsic stages at radix-4),
``ftd_llr_reorder_radix4`` (``STEPS`` = 2) and ``ftd_llr_check_radix4``
(``RADIX`` = 4). The own level of ``ftd_llr`` (the merge of the two
minimum magnitudes and the done flag, a few dozen flops) is in no block.
``ftd_llr_ext``, ``ftd_llr_reorder_radix4`` and ``ftd_llr_check_radix4``
pass. The detailed routes of ``ftd_llr_lambda`` (at 6.6 GB) and
``ftd_llr_dec`` were stopped to keep memory for the release blocks, and
they have not been run again.

``ftd_pi_radix4`` (RTL 51021e1) has 16,191 cells after synthesis, 18
``fakeregfile_128x64`` and 331 hold buffers from clock tree synthesis. It
had +838 ps of setup after clock tree synthesis and +875 ps after global
routing. Its detailed route was stopped for memory, beside the radix-4
recursion unit, before its first pass ended. Two later runs (RTL aa5eb9b,
the same +875 ps after global routing) were ended by the kernel for lack
of memory in their first detailed-route pass, at 10.7 and 11.5 GB beside
the other layouts of the round, at 60 % and 80 % of the pass with 2,195
and 3,288 violations. It needs the machine nearly alone.

``ftd_siso_unit_radix4_backward`` has not been run, because its detailed
route needs about 15 GB as the forward block's did. It differs from the
forward block in the butterfly wiring only, as the radix-2 pair does.
``ftd_pi_xbank``, the banked extrinsic access that takes the place of the
engine's join and extrinsic RAM at radix-4, has not been laid out either.

Gate level
----------

``make gates`` runs two tests on the small-build netlist written by
``make synth-small``. The cell models are written by Yosys from the
functions in the platform Liberty files, and the fake macros use the models
in ``syn/models``.

- ``gates-reset`` starts the netlist from X in Icarus, holds reset for 16
  cycles and then checks on every cycle for 200 cycles that every control
  output is known (``m_axis_tvalid``, the AXI4-Lite ready, valid and
  response outputs and ``irq``). It then reads the ID register.
- ``gates-harness`` builds the top-level harness on the netlist with
  Verilator and runs a rate 1/3 case of 3 frames against the model.

Both tests pass on the small-build netlist of ``make synth-small`` on the
present RTL (a92daf1, 239,225 cells, ``RADIX`` at 2). The harness case runs
with the update-lag and record-gap checks and ends with 3 frame records
that match the model, in 73,536 cycles, all 3 decoded as sent, with no
gap inside a record and every register read at its lag bound matching. No netlist of a radix-4
configuration has been simulated. The Verilator build of the netlist
takes most of the 41 minutes (6.3 GB) of ``make gates`` on a loaded machine,
so it stays outside CI. The netlist build
passes the harness compiler flags without ``-O2``, because that flag would
override Verilator's ``OPT_SLOW`` and compile the cold code at full
optimization.
