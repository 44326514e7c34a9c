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
from the netlists of ``make synth``. The engine units are the worst of
all engines, and ``top`` holds the engine registers outside its units.

==========  ========  ========
Unit           Large     Small
==========  ========  ========
``in``          +521      +521
``sync``        +326      +720
``ring``      +1,830    +1,685
``ctl``       +1,664    +1,719
``bm``        +2,064    +2,072
``siso``      +1,014    +1,014
``llr``       +1,673    +1,951
``pi``        +1,838    +1,774
``out``       +1,009    +1,175
``csr``       +1,376    +1,407
``top``       +2,387    +2,387
outputs       +1,796    +1,796
worst           +326      +521
==========  ========  ========

The worst path of the small build ends in the gain divider of ``ftd_in``,
and that of the large build in ``ftd_sync`` (``u_decide``). No path fails,
so the RTL was not changed for timing.

Unit layouts
------------

``make pnr`` lays out every unit listed in ``PNR_BLOCKS`` and then prints the
sign-off table. ``make pnr-UNIT`` (for example ``make pnr-ftd_bm``) lays out
one, and ``make pnr-report`` prints the table of the layouts that exist.
Each unit is elaborated alone from ``rtl/`` with its large-build parameters,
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
Core utilization            50 % (40 % for ``ftd_in``, 25 % for
                            ``ftd_pi``, 35 % for ``ftd_ring``,
                            ``ftd_siso``, ``ftd_siso_seed``,
                            ``ftd_siso_inbuf`` and ``ftd_engine_channel``)
Macro halo                  2 um (4 um in x for ``ftd_ring``, ``ftd_pi``
                            and ``ftd_engine_channel``)
Timing repair               flow defaults, with a 10 ps hold margin (and a
                            50 ps setup margin and the last pass for
                            ``ftd_sync``)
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

The units larger than about 40,000 cells (``ftd_sync``, ``ftd_llr`` and
``ftd_siso``) are split where the hierarchy allows. ``ftd_siso`` is laid out
as its recursion units, input buffer, seed store and scheduler. The
acquisition and backward units set ``FORWARD`` to 0, which changes the
butterfly wiring, so they are laid out apart from the forward unit as
``ftd_siso_unit_backward``, a wrapper in ``syn/pnr``.

The ring floorplan
------------------

The ring RAM of ``ftd_ring`` is 81 ``fakeregfile_128x64`` (27 rows of three
columns), which leave 3,762 um2 of standard cells, so the unit is almost all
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
floorplan has not been taken through the flow. The RAM mapping is unchanged, because with the 4 um halo
``fakeregfile_128x64`` at fold 4 still has the smallest footprint.

RAM mapping
-----------

With ``FTD_ASAP7_MACROS`` defined, the RAM wrappers in ``rtl/common`` build
each array from the fake macros of the PDK. The wrapper tiles the array with
every macro shape and keeps the one with the smallest footprint, counted as
the LEF size plus the 2 um halo on every side. A register file
(``fakeregfile_*``) can also pack 2, 4 or 8 words into one macro word, written
through its bit mask, and the fold with the fewest tiles is used. Four 48-bit
words, for example, fill three 64-bit columns exactly. The single-port macros
(``fakeram*``) have no write mask and are never folded. A single-port array
is built from register files, with both ports on the one address, when they
take less area.

Both wrappers include the macro table and the functions that tile, fold and
choose from ``rtl/include/ftd_ram_macros.vh``. ``ftd_ram_1r1w`` chooses among
the register files and ``ftd_ram_sp`` among every macro, with the single-port
macros winning a tie. To add a macro shape, you extend that table and the
instance list of the wrapper that builds it. When the table was moved there,
every wrapper instance of both builds was synthesized before and after the
move as ``syn/synth.tcl`` does, and the netlists of the 59 wrapper modules of
the large build and the 17 of the small build were identical.

An array of more than 4,096 bits always goes to macros, because the flow
refuses a larger array in flops. A smaller array goes to a macro only when
the footprint is below 0.76 um2 per bit, the cell area of a flop array. That
figure comes from the synthesis step of ``make pnr-ftd_siso_inbuf``, run once
with the six banks in flops (11,705 um2 of cells) and once on macros (264 um2
of cells beside the macros), over 14,976 bits. Read latency, held read data and the old word on a read of
the address being written are the same in every mapping, and
``test-common-ram-macros`` checks each shape of the design on the macro
models.

The ring sets ``WRITE_STAGE`` on its ``ftd_ram_1r1w``, which registers the
write enable, word address, slot selects and data beside each macro row. Each
slot select then drives the 48 mask pins of one row instead of 1,296 pins
across the array, and no write address bit reaches more than three macros.
A write reaches the array one cycle later, so a read in the cycle after the
write still returns the old word, and the flop model is delayed the same way.
The row registers are cleared in a cycle without a write to their row,
because synthesis would otherwise merge them into one. In a synthesis of
``ftd_ring`` alone as ``syn/synth.tcl`` does, they add 1,620 flops and about
730 um2 of cells. Every other instance leaves ``WRITE_STAGE`` at 0, and its
netlist, synthesized alone as ``syn/synth.tcl`` does and also elaborated on
flops, was identical before and after the parameter was added.

The table gives the mapping of each array and the next best candidate. The
footprint is computed from the LEF sizes, in um2 for one instance. The two decision banks and the six
input-buffer banks are separate instances, because each has its own ports.

=================  =============  ======================  ====  =====  =========  ==============================
Array              Words x bits   Macro                   Fold  Tiles  Footprint  Next best
=================  =============  ======================  ====  =====  =========  ==============================
Ring               13,690 x 48    ``fakeregfile_128x64``     4     81     37,644  49,727 (fold 1, 107 tiles)
Channel RAM        6,690 x 48     ``fakeregfile_128x64``     4     42     19,519  25,734 (``fakeram_256x64``)
Permutation RAM    1,115 x 120    ``fakeregfile_128x64``     1     18      8,365  9,117 (``fakeram_256x128``)
Extrinsic RAM      8,920 x 7      ``fakeregfile_128x64``     8      9      4,183  7,119 (``fakeregfile_64x64``)
Seed store         278 x 64       ``fakeregfile_128x64``     1      3      1,394  1,978 (``fakeregfile_64x64``)
Alpha buffer       64 x 192       ``fakeregfile_64x64``      1      3      1,187  1,394 (``fakeregfile_128x64``)
Decision bank      279 x 32       ``fakeregfile_128x64``     2      2        929  1,187 (``fakeregfile_64x64``)
Input buffer bank  64 x 39        ``fakeregfile_64x64``      1      1        396  419 (``fakeregfile_32x46``)
Reorder buffer     128 x 5        ``fakeregfile_32x46``      4      1        210  486 (flops)
=================  =============  ======================  ====  =====  =========  ==============================

In flops, an input-buffer bank takes about 1,907 um2 of cells, so the six
macros save about 9,000 um2 per engine. The synthesis step of
``make pnr-ftd_ring`` gives 3,295 um2 of cells beside the 81 folded macros
and 3,179 um2 beside 107 macros of one word per row, so the fold adds
116 um2 of cells and saves 12,083 um2 of footprint.

Results
-------

The table gives the layouts that passed. Slack is in ps, areas are in um2,
and the cell count includes the buffers and clock tree of the flow but not
the tap and filler cells. Every row is timed by ``syn/pnr/signoff.tcl``
against the present constraints. Apart from ``ftd_llr``, these layouts were
made while the port delays were still taken from the clock port, so they
still hold the hold buffers that their inputs needed then.

==========================  ======  ========  =========  ======  ========  =======  ========  =======  ======
Unit                         Cells  Die area  Cell area  Macros  WC setup  WC hold  BC setup  BC hold  Result
==========================  ======  ========  =========  ======  ========  =======  ========  =======  ======
``ftd_ctl_sched``            1,270       349        146       0      +818    +77.3    +1,017    +10.4  pass
``ftd_ctl_seq``                803       269         96       0    +1,754    +80.0    +1,935    +13.2  pass
``ftd_bm``                   8,147     2,163      1,030       0    +1,270    +68.1    +1,699     +9.5  pass
``ftd_out``                 18,996     5,038      2,538       0    +1,128    +67.1    +1,667     +5.2  pass
``ftd_in``                  24,609     7,834      3,144       0      +518    +77.1    +1,326    +10.0  pass
``ftd_siso_sched``           2,196       726        286       0      +722    +73.8      +977     +9.7  pass
``ftd_siso_inbuf``           3,835     5,422      1,840       6    +1,517   +110.0    +1,670    +55.2  pass
``ftd_siso_seed``            7,705     5,125      1,761       3      +820    +81.6    +1,022     +5.0  pass
``ftd_siso_unit``           16,383     4,208      1,967       0      +294    +75.9      +774     +9.1  pass
``ftd_siso_unit_backward``  16,528     4,374      2,008       0      +280    +74.2      +773     +6.9  pass
``ftd_csr`` (a)             15,273     3,800      1,963       0      +447    +78.0      +737    +11.0  pass
``ftd_pi``                  12,128    26,830      6,702      18    +1,255    +37.1    +1,703    +18.7  pass
==========================  ======  ========  =========  ======  ========  =======  ========  =======  ======

Every layout in the table has every net routed and no violation left by the
detailed router. At BC the worst hold path of most units runs from a flop
straight to an output port, and its slack (5 to 19 ps) is what the
top-level clock tree can spend on skew between two neighbouring units. The
macros are six ``fakeregfile_64x64`` in ``ftd_siso_inbuf``, three
``fakeregfile_128x64`` in ``ftd_siso_seed`` and 18 ``fakeregfile_128x64`` in
``ftd_pi``. The ``ftd_siso_unit`` row is the forward unit, and
``ftd_siso_unit_backward`` the acquisition and backward units.

``ftd_pi`` has been laid out on three RAM mappings. On the former one (five
``fakeram_256x128``) the layout at 35 % utilization stopped in clock tree
synthesis, because one of 1,338 hold buffers could not be placed, and the
one at 25 % passed with a 34,705 um2 die. On the present 18
``fakeregfile_128x64`` with the default 2 um halo the macros are packed
4 um apart, and detailed routing ended its first pass with 6,336 violations
(most of them end-of-line keep-outs and shorts on M2 and M3 at the macro
pins). That run was stopped to free memory. With the ring's 4 um channels
(``PNR_HALO_ftd_pi``) the first pass ended with 3,491 violations, the router
cleared them in five more passes, and the layout in the table passed with a
die 23 % smaller than on the former mapping.

(a) ``ftd_csr`` was laid out before the table-read change, which removed
its ``ftd_pi_busy`` input and sends a table read in its decode cycle. A
layout of the present RTL was stopped in detailed routing to free memory.

Unfinished and failed layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The other three blocks of ``PNR_BLOCKS`` have no passing layout after two
attempts each. Their best
figures are given below. Figures before detailed routing are taken at the
slow corner on estimated parasitics.

``ftd_llr`` (one engine's unit, four ``fakeregfile_128x64`` and one
``fakeregfile_32x46``). The first layout stopped in clock tree synthesis.
Hold repair found 867 endpoints with hold violations, inserted 5,767 buffers
and stopped at its buffer limit with the worst path, into the CRC register
of ``ftd_llr_check``, still at -67 ps. Every one of the violating paths
started at an input port. The port delays were then taken from the clock
port, so every input was assumed to change about the insertion delay of the
unit's tree (264 to 305 ps at WC, about 200 ps at BC) before the capturing
flops were clocked. With the port delays taken from a flop clock pin, the
same placement has no hold violation after clock tree synthesis. The second
layout (10,368 um2 die) needed no hold
buffer in clock tree synthesis and 7 after global routing, where it had
+1,023 ps of setup and +0.03 ps of hold slack.
Detailed routing finished with every net routed and no violation, and
sign-off gives +1,039 ps setup and +44.4 ps hold at WC and +1,159 ps setup
and -0.012 ps hold at BC (27,712 cells, 4,995 um2 of cells and macros), so
the second layout fails by 0.012 ps of hold at BC. The flow repairs hold at
the WC corner only, so the BC hold slack of a path from a flop straight to
an output is left to chance. Hold repair at both corners is the likely fix
and has not been made.

``ftd_ring`` (81 ``fakeregfile_128x64``). The first layout (30 %
utilization) stopped in detailed placement. Repair after global placement
inserted 5,779 buffers for slew and load in 729 nets, and over a thousand of
them could not be placed legally between the macros (see the ring floorplan
above). The second layout, at 35 % with the 4 um channels (77,960 um2 die
against 90,760 um2), placed every cell, with at most 7.8 um of
displacement. Its repair step inserted 6,079 buffers in 773 nets. The worst
setup path after placement (-510 ps) runs through a chain of 159 buffers on
one slot mask of the ring RAM, a net of 1,296 macro pins. Repair after clock
tree synthesis removed 13 buffers and reached +6.9 ps, and hold repair
inserted 3,823 buffers and left +0.02 ps. Global routing ended with no
overflow and with +7.1 ps of setup and +27.8 ps of hold slack, with 40,685
cells and 28,606 um2 of cell area (macros included). Detailed routing was
killed for lack of memory at 13 GB, a tenth of the way through its first
pass (no violation so far), while other layouts shared the machine. The
ring needs a detailed route on a machine to itself. Since that layout, the
ring RAM registers its write port beside each macro row (see RAM mapping),
which cuts each mask net to 48 pins. The ring has not been laid out since.

``ftd_sync`` (48,457 cells after synthesis). The first layout, with the
port delays taken from the clock port, ended global routing 15 ps short of
setup at WC (5 endpoints, into the correlator's partial differences
``u_corr.part_differ_s1``) and was stopped in detailed routing to free
memory. The second layout started from the same placement with the present
constraints, a 50 ps setup margin for repair and its last pass
(``PNR_FLOW_ftd_sync``). After clock tree synthesis it was 130 ps short
(453 endpoints), the worst path running from the input
``ftd_csr_frame_len`` through the frame-length arithmetic into the best
candidate time of ``u_decide``, and it was stopped. Under the present
constraints an input path has 2,100 ps less the skew to the reference flop,
while the former constraints gave it the whole insertion delay (about
330 ps) on top, which is why the first layout came so close. The profile
inputs of ``ftd_sync``, which change only at an apply, have since been
registered at its boundary, and the constants derived from them are held in
registers. With ``ftd_sync`` synthesized alone and timed before placement
under the unit constraints, this moved the worst input path from -436 ps to
+257 ps (now from ``ftd_in_line`` into the correlator's first stage) and left
the worst register path at +455 ps. The unit has not been laid out again.

``ftd_siso`` as a whole, with its sub-units as hard blocks, was tried once
and did not land. Its power grid could not reach the sub-units, because
their abstracts block M7 above their M6 supply pins, and the sub-unit
inputs needed about 230 to 270 ps of hold repair at the block boundaries,
where the top-level tree does not balance the blocks' internal latency.
The glue of ``ftd_siso`` and the engine's own level are therefore in no
layout.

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
present RTL (181,095 cells). The harness case runs with the update-lag and
record-gap checks and ends with 3 frame records that match the model and
decode as sent, in 72,902 cycles, with no gap inside a record and every
register read at its lag bound matching. The Verilator build of the netlist
takes most of the 30 or so minutes of ``make gates`` on a loaded machine,
so it stays outside CI. The netlist build
passes the harness compiler flags without ``-O2``, because that flag would
override Verilator's ``OPT_SLOW`` and compile the cold code at full
optimization.
