Implementation
==============

The full design is synthesized at its default size and timed before
placement. Place and route takes the single-lane build, the channel buffer
whole at 32 bundles and the lane part by part at 4 antennas, because the
single-lane build is far past 40,000 cells. The synthesized netlists are
then run in simulation, the top level at its smallest whole build, to show
that they compute what the RTL computes and leave reset with known
outputs. Every run uses ASAP7 with one 3.0 ns
clock, the slow corner (WC) for setup and the fast corner (BC) for hold.

Synthesis
---------

``make synth`` synthesizes the lane once at 64 antennas and the top level
with the eight lanes as black boxes. Both use the stock flow's hierarchical
synthesis with the RAM macros as black boxes, and OpenSTA then times each
netlist before placement, with the lane linked into the top level as its
own timing model. The resizer fixes slew and capacitance by resizing but
inserts no buffers without placement, so the recovery and removal checks
of the asynchronous reset pins are left to the layout, where the reset tree
is built. Every data path is timed, among them the paths from the reset
synchronizer's port enable, a register of its own beside the one that
drives the reset net, through the port gating to the ports. The lane is driven by registers at the top level, so it
is timed alone with the layout's minimum input delay (30 ps).
``make synth-unit SYNTH_TOP=<module>`` times one unit alone at the default
size, and ``INPUT_MIN`` sets its minimum input delay. ``make synth-report``
writes the summary, which also lists every net with more than 130 loads
apart from clock and reset nets, and fails on an unparsed line or a missing
section.

A run passes when setup slack is non-negative at WC and hold slack at BC.
A path from a register to a RAM macro's write data that misses hold by
less than the macro's hold time in its liberty (50 ps) is counted apart
instead of failing the run. The clocks are ideal before the clock tree,
and the layout's hold repair buffers such paths after it, as it did in
every routed block.

Every register that steers a wide word has one copy per group of about 130
loads, so no net but the resets has more than 130 loads. The copies are in
the reorder buffer (bank grants, head pointer, read bank and output buffer
pointers, one copy per 128 bits), in the output side (router half select,
formatter queue and output buffer pointers, demapper slot and half flags,
precoder gain), in the channel buffer (normalizer controls, the lanes' fill
enables, the write data select and the read row select) and in the lane (one
column-store write enable per slice of three register files). The channel
buffer and the reorder buffer also register their RAM requests once more
beside the macros, one copy per group of four macros, and the reorder
buffer's path from its head pointer to the read enables ends at those
registers.

``make synth`` passes on commit fb9de34. Setup is met everywhere, with
+505.4 ps at worst in the ingress, and the only hold misses are the counted
ones, 7,243 pins (14,485 paths) at the top level and 2,048 pins (4,096
paths) in the lane, at worst -2.3 ps. The paths from the reset
synchronizer's port enable to the ports are timed with the other outputs
(+1,370.4 ps setup, +15.4 ps hold over all outputs). No net other than
clock and reset has more than 130 loads. Before buffering the reset net has
20,378 loads at the top level and 2,415 in the lane. The run took 65
minutes on an 8-core machine beside top-level simulations and a second
synthesis, with a peak of about 22 GB for both together.

In the table, "from other units" is the worst path that crosses the unit's
boundary, and for a lane part the worst path that crosses the part's.
Macros are fakeram7_256x256 in the channel buffer, fakeregfile_128x64 in
the reorder buffer and fakeregfile_32x46 elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 24 11 9 8 10 10 12 16

   * - block
     - cells
     - cell area (um^2)
     - macros
     - setup WC (ps)
     - setup from other units (ps)
     - hold BC (ps)
     - run
   * - top level
     - 12,421,921
     - 1,682,708
     - 1200 (541,818 um^2)
     - +505.4 (ingress)
     -
     - no failing endpoint outside the counted class
     - fb9de34, ``make synth``
   * - reset synchronizer
     - 3
     - 1
     - 0
     - +2,847.2
     -
     - +34.5
     - fb9de34, ``make synth``
   * - job engine
     - 28,383
     - 3,882
     - 0
     - +1,258.2
     - +1,258.2
     - +2.9
     - fb9de34, ``make synth``
   * - ingress
     - 77,500
     - 8,698
     - 0
     - +505.4
     - +505.4
     - +2.3
     - fb9de34, ``make synth``
   * - channel buffer
     - 213,637
     - 30,795
     - 160
     - +1,395.4
     - +1,395.4
     - +1.3
     - fb9de34, ``make synth``
   * - dispatcher
     - 48,992
     - 6,904
     - 0
     - +762.3
     - +799.0
     - +35.6
     - fb9de34, ``make synth``
   * - each of 8 lanes, at the top level
     - 1,416,943
     - 192,542
     - 114
     - +2,040.0 or more
     - +2,040.0 or more
     - +30.4
     - fb9de34, ``make synth``
   * - reorder buffer
     - 83,326
     - 12,760
     - 82
     - +1,820.6
     - +1,820.6
     - -2.3 (write data, counted apart)
     - fb9de34, ``make synth``
   * - output side
     - 634,504
     - 79,333
     - 46
     - +1,129.7
     - +1,166.5
     - -2.3 (write data, counted apart)
     - fb9de34, ``make synth``
   * - paths to the top level's outputs
     -
     -
     -
     - +1,370.4
     -
     - +15.4
     - fb9de34, ``make synth``
   * - lane alone
     - 1,416,943
     - 192,542
     - 114 (9,395 um^2)
     - +1,277.5 (coordinate update)
     -
     - no failing endpoint outside the counted class
     - fb9de34, ``make synth``
   * - lane: inner product
     - 610,752
     -
     -
     - +1,539.5
     - +2,520.0
     - +30.8
     - fb9de34, ``make synth``
   * - lane: residual update
     - 581,984
     -
     -
     - +1,550.1
     - +1,550.1
     - +36.7
     - fb9de34, ``make synth``
   * - lane: result path
     - 63,890
     -
     -
     - +2,131.3
     - +2,131.3
     - +46.9
     - fb9de34, ``make synth``
   * - lane: vector delay
     - 30,720
     -
     -
     - +2,669.5
     - +2,669.5
     - +36.7
     - fb9de34, ``make synth``
   * - lane: preprocessing post-path
     - 25,437
     -
     -
     - +1,494.8
     - +1,521.9
     - +30.8
     - fb9de34, ``make synth``
   * - lane: coordinate update
     - 17,007
     -
     -
     - +1,277.5
     - +1,277.5
     - +30.8
     - fb9de34, ``make synth``
   * - lane: fill row and layer tables
     - 40,246
     -
     -
     - +1,381.7
     - +1,381.7
     - +22.1
     - fb9de34, ``make synth``
   * - lane: column, symbol and z stores
     - 28,311
     -
     - 69
     - +2,018.9
     - +2,018.9
     - +13.8
     - fb9de34, ``make synth``
   * - lane: rx queue
     - 12
     -
     - 45
     - +1,803.9
     -
     - -2.3 (write data, counted apart)
     - fb9de34, ``make synth``
   * - lane: pass tags
     - 294
     -
     -
     - +2,398.9
     -
     - +30.8
     - fb9de34, ``make synth``
   * - lane: glue and entry delay
     - 18,290
     -
     -
     - +1,581.8
     - +2,881.4
     - +20.0
     - fb9de34, ``make synth``
   * - paths to the lane's outputs
     -
     -
     -
     - +1,643.4
     -
     - +39.9
     - fb9de34, ``make synth``
   * - channel buffer alone (288 bundles), on the RTL before the register
       copies
     - 285,484
     -
     - 160
     - +1,238.3
     -
     - +1.3
     - 81d510c, ``make synth-unit SYNTH_TOP=ldg_chan_buf``
   * - reorder buffer alone
     - 83,670
     -
     - 82
     - +1,236.3
     -
     - -2.3 (write data, counted apart, 5,170 pins, no address pin)
     - 2cd54ab, ``make synth-unit SYNTH_TOP=ldg_reorder``

Place and route
---------------

``make pnr`` takes the single-lane build (``LDG_CFG_PNR``, a channel buffer
of 32 bundles) through the stock OpenROAD flow from ``syn/pnr/config.mk``
and ``syn/pnr/constraint.sdc``. The constraints give a 3.0 ns clock,
corners WC and BC, and separate minimum and maximum delays on every port
but the clock, with no timing exceptions. The wrappers' macros are placed
with their LEF and liberty views. ``syn/pnr/check.py`` fails a block unless
every net is routed, the router reports no DRC violation and setup and hold
slack are non-negative at both corners.

The port delays are taken from the clock at one of the block's own register
clock pins, so that after the clock tree the neighbouring blocks' launch and
capture see the same insertion delay. The maximum is 600 ps on every port.
The minimum is 30 ps on inputs (the launching flip-flop's fastest
clock-to-output) and -50 ps on outputs (a register file's hold). The clock
port is placed in the middle of the die's bottom edge (``syn/pnr/io.tcl``).

The channel buffer runs whole at 32 bundles and 16 antennas
(``make pnr-chan-buf``, ``PNR_CHAN_ANTENNAS`` also takes 32 and 64). At 16
antennas its synthesis (``make pnr-synth-chan-buf``) gives 33,084 cells,
against 42,979 at 32 antennas and 63,082 at 64. The block keeps its 24
fakeram7_256x256 macros at every antenna count, because the layer-table row
keeps the SRAM 2,048 bits wide. They take 66,045 um^2 of the block's
71,473 um^2 at 16 antennas and of its 72,637 um^2 at 32, so the area at 32
antennas is only 3% below that at 64.

The lane runs part by part at 4 antennas (``LDG_CFG_PNR_LANE``,
``make pnr-lane-<part>``, parts in ``PNR_LANE_PARTS``). The antenna count
sets the width of the lane's vector paths and stores, so the parts carry
only their 4 antennas. For example the inner product has 367 port bits
instead of 4,687, and the rx queue keeps its 1,024 bits in flip-flops
instead of 45 register files. The fill row register, layer tables and table
write-back form the part ``tables``, and the column, symbol and z stores
with their delays form ``stores``. What is left in ``ldg_lane`` (the job,
abort, pass and rx input registers, the loop registers and vector delay,
the stage decode) is the part ``rest``. It is ``ldg_lane`` with the other
nine parts taken out in synthesis (``syn/pnr/rest.tcl``), so the parts' pins
become its ports and a path between a part and the rest gets the port budget
on both sides. ``syn/pnr.mk`` lists the instances of each part. Ports that
only wire a lane port to a part, or that repeat another port, are left to
the lane. We do not use the flow's ``BLOCKS``, which would route every part
again inside one lane-sized die. The lane testbench also runs at this build
(``make test-lane-pnr``), and ``make test-chan-buf`` runs the
channel-buffer testbench at the channel buffer's layout size.

The detailed router's memory follows the die's row area more than its
thread count. It keeps a copy of the fixed shapes around each routed tile
until the tile's whole group is done, and over half of those shapes are the
cuts that join the M1 and M2 rails at every track (1,474,424 of them in the
layer tables). The stores, the layer tables and the channel buffer
therefore take the platform's power grid with one M1-M2 rail via per
0.54 um, which ``syn/pnr.mk`` writes from the platform's file. On the pass
tags it cut the router's first-pass growth by 37% with the same result, and
on the stores the router grew by about 0.60 MB per um^2 of standard-cell
rows.

Every block in the table is at 4 antennas except the channel buffer.
Insertion is the clock insertion delay at WC.

.. list-table::
   :header-rows: 1
   :widths: 16 13 9 11 11 8 14 8 10

   * - block
     - cells after synthesis, macros
     - nets routed, DRC violations
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - insertion (ps)
     - run
     - commit
     - result
   * - coordinate update (``make pnr-lane-update``)
     - 12,788
     - 13,856 of 13,856, 0
     - +567.2 / +1,555.7
     - +48.8 / +27.2
     - 118 to 154
     - 72 minutes, 6.0 GB
     - 370089b
     - passes
   * - pass tags, 12 stages as the lane builds them
       (``make pnr-lane-tags``)
     - 701
     - 1,453 of 1,453, 0
     - +1,637.7 / +1,728.3
     - +63.8 / +21.8
     - 122 to 139
     - 13 minutes, one thread
     - a40e9e6
     - passes
   * - rx queue (``make pnr-lane-rx_queue``)
     - 5,486
     - 5,655 of 5,655, 0
     - +1,736.7 / +2,088.4
     - +83.0 / +24.7
     - 123 to 147
     - 41 minutes, 4.7 GB
     - 370089b
     - passes
   * - inner product (``make pnr-lane-dot``)
     - 37,442
     - 37,118 of 37,118, 0
     - +1,088.1 / +2,108.2
     - +64.9 / +19.4
     - 142 to 183
     - 60 minutes, 4 threads, 14.3 GB
     - 5844d21
     - passes
   * - residual update (``make pnr-lane-resid``)
     - 34,292
     - 34,336 of 34,336, 0
     - +600.6 / +1,568.1
     - +36.1 / +23.1
     - 135 to 167
     - 63 minutes, 10.4 GB
     - 83a257f
     - passes
   * - post-path (``make pnr-lane-post``)
     - 22,494
     - 21,877 of 21,877, 0
     - +651.2 / +1,505.7
     - +42.3 / +19.2
     - 124 to 160
     - 81 minutes, 8.3 GB
     - 83a257f
     - passes
   * - result path (``make pnr-lane-result``)
     - 32,527
     - 36,734 of 36,734, 0
     - +1,215.5 / +1,625.1
     - +70.0 / +39.4
     - 184 to 272
     - 2 hours 18 minutes, 3 threads, peak 23.8 GB
     - 5844d21
     - passes, with the die sized for its 7,434 ports (10%, density
       0.30)
   * - fill row and layer tables (``make pnr-lane-tables``)
     - 38,294
     - 48,909 of 48,909, 0
     - +1,464.4 / +1,672.9
     - +37.9 / +19.6
     - 184 to 253
     - 1 hour 44 minutes, 6 threads, peak 13.3 GB
     - fcd9e89
     - passes. 9,932 ports on M4 to M7 one track apart, die 121.2 um
       square at 40%. The clock port is placed on M5 in the middle of the
       bottom edge with 1 um of the edge free of pins on each side
       (``PNR_CLOCK_KEEPOUT``), because the pin placer otherwise put pins
       on its neighbouring tracks, where the router left two spacing
       violations
   * - column, symbol and z stores (``make pnr-lane-stores``)
     - 37,721, 12 fakeregfile_32x46
     - 42,410 of 42,410, 0
     - +855.2 / +1,343.6
     - +50.1 / +13.9
     - 210 to 316
     - 45 minutes, 6 threads, peak 11.0 GB
     - cad6720
     - passes. 1,642 ports. Hold is repaired to a 50 ps margin, because
       the z store's register-file read addresses come from the ports
       through one buffer and lost about 28 ps of hold between global and
       detailed routing
   * - rest of the lane (``make pnr-lane-rest``)
     - not reported for this run
     - 12,300 of 12,300, 0
     - +1,373.7 / +1,603.9
     - +26.3 / +13.1
     - 133.9 to 166.0
     - 23 minutes, 2 threads, peak 4.1 GB
     - 738373b
     - passes. 3,839 ports on M4 to M7 one track apart
   * - channel buffer, 32 bundles, 32 antennas
       (``PNR_CHAN_ANTENNAS=32 make pnr-chan-buf``)
     - 42,979 (72,637 um^2), 24 fakeram7_256x256
     - not routed
     -
     -
     -
     - 2 threads, ended by the kernel at 20.0 GB
     - 81eba51
     - not routed: ended at 10% of the first detailed-routing pass with 893
       violations open. Macro placement took 10 minutes, global placement
       14 minutes and global routing 41 minutes at 4.3 GB, core
       245,257 um^2 at 30% for the macros with their 10 um halos
   * - channel buffer, 32 bundles, 16 antennas
       (``PNR_CHAN_ANTENNAS=16 make pnr-chan-buf``)
     - 33,084 (71,473 um^2), 24 fakeram7_256x256
     - not routed
     -
     -
     -
     - 2 threads, ended by the kernel at 22.0 GB
     - 441be54, whose channel buffer RTL is that of 81eba51
     - not routed: ended at 20% of the first detailed-routing pass with
       3,483 violations open. The router held 3.3 GB when it started,
       14.9 GB at 10% and 22.0 GB at 20%, with nothing else heavy running.
       Macro placement took 7 minutes, global placement 15 minutes and
       global routing 87 minutes at 3.2 GB, with no overflow (21% of the
       routing resources, 2,237,866 um of wire) and no setup violation
       after its repair. Core 160,847 um^2 at 45%, with 10 um macro halos
       left and right and 2 um above and below
   * - channel buffer, 32 bundles, 16 antennas, die sized to its RAM
       array (``make pnr-chan-buf``, the default)
     - 33,084 (71,473 um^2), 24 fakeram7_256x256
     - 59,607 of 59,607, 0
     - +560.1 / +1,400.4
     - +11.0 / **-24.6**
     - 358 to 601
     - 2 hours 42 minutes, 6 threads, peak 18.7 GB
     - 78ee367
     - fails hold at BC by 24.6 ps (total -177.2 ps) at RAM write data.
       Die 342 x 276 um, 13,021 um^2 of rows, 115,880 instances after
       routing (16,654 repair buffers)

The channel buffer at 16 antennas is placed on a die sized to its 24 RAM
macros. ``syn/pnr/chan_buf_macros.tcl`` places them in column pairs whose
pin edges face 12 um channels, the die (342 x 276 um) leaves a ring of rows
about 6 um wide, and the rows (13,021 um^2) hold the cells at density 0.45.
The ports are left unbuffered, because other routed blocks drive them, and
signals are routed up to M9 across the array. A first set-up with 10 um
channels and port buffers (commit 22b4e43) failed detailed placement in the
clock-tree step (DPL-0036), because 4,791 port buffers, 6,484 repair
buffers and 1,143 hold buffers filled its 10,850 um^2 of rows.

The committed set-up routes every net with no DRC violation and meets setup
at both corners, but misses hold at BC by 24.6 ps. The failing paths run
from the RAM wrapper's write-data registers to the macros' write data. The
flow builds one clock tree for the registers and one for the macros, and
at BC the macros' clock arrives about 75 ps after the registers' (360.6 ps
against 285.1 ps on the worst path), so a path of 101 ps from register clock
to macro pin meets 50 ps of macro hold 24.6 ps short. The hold repair after
global routing, with a 20 ps margin, reported its worst endpoint at -4.0 ps
when it stopped, and the slack fell to -24.6 ps on the extracted wires of
detailed routing. The stores, where the
same loss appeared, pass with a 50 ps margin. That margin has not been run
on the channel buffer. The detailed router peaked at 18.7 GB against an
estimate of 10.3 to 11.6 GB from the stores' 0.60 MB per um^2 of rows, so
row area alone does not predict it on a die this full of macro pins.
Global routing took 45 minutes with no overflow and detailed routing
1 hour 49 minutes in four iterations (18,797 violations after the first).

The rx queue's RAM reset was connected on commit bdcc2a1, after its routed
run.

Gate-level checks
-----------------

``make pnr-gates`` runs the channel-buffer testbench at the layout's size
(``LDG_CFG_PNR`` with ``PNR_CHAN_ANTENNAS`` antennas) on the channel
buffer's synthesized netlist, abort logic included, and
``make pnr-gates-chan-buf`` runs this part alone. It starts the netlists of
the channel buffer, the coordinate update, the rx queue, the inner product,
the post-path, the result path, the layer tables and the rest of the lane
from X in Icarus and checks that every control output is known after
reset. The residual update and the stores have no control output.

``make pnr-gates`` also synthesizes ``ldg_top`` at ``LDG_CFG_GATES`` (one
lane, 32 bundles, 16 antennas), runs the top-level case
``gates_mmse_short`` (an MMSE job of four REs with four 16-QAM layers,
checked by the model) on its netlist in Verilator, and starts that netlist
from X in Icarus (``make pnr-gates-top``). ``make test`` runs the same case
on the RTL (``test-top-gates-rtl``) together with the ten cases of this
build's own (Test plan, Reduced build).

Verilator builds of a netlist take the flip-flop cells from
``dv/gates/asap7_flops.v`` instead of the platform's UDP models. Verilator
5.052 evaluates those in an order that lets a flip-flop take its
neighbour's new value on the same edge, and with them the channel buffer's
netlist failed 18 of its 260 checks, its normalizer controls acting one row
early. ``dv/gates/sim_cells.py`` fails the build if a netlist uses a
sequential cell without such a model. Icarus keeps the platform's models.

The netlist of ``ldg_top`` is too large for one Verilator build, so
``dv/gates/split_netlist.py`` writes each of its modules to a file of its
own. Every module of ``GATES_TOP_BLOCK_CELLS`` cells or more (20,000 by
default, counting the smaller modules inlined into it) is built apart as a
library with ``--lib-create``, leaves first, before the testbench build
links them. Modules with the same text, such as seven of the demapper's
eight layers, are built once. The channel buffer's check uses the same build
(``GATES_CHAN_BUF_BLOCK_CELLS``), which keeps the flat netlist of the
layout build in one piece.

On commit 78ee367 the netlist of ``ldg_top`` (1,297,608 cells, 64 modules)
was synthesized by ``make pnr-gates-top`` in 1 hour 16 minutes at about
4.1 GB, beside the channel buffer's layout, and split into 35 blocks. The
block build, the testbench build, ``gates_mmse_short`` and the reset check
then took 24 minutes 19 seconds on six shared cores, with at most 3.5 GB
for one Verilator run (the precoder output block) and 13.2 GB for the
Icarus compile of the reset check.
On commit 4e07d4a, with the current RTL, ``make pnr-gates-top`` passes
again: synthesis took 68 minutes at about 4.4 GB beside ``make synth`` and
``make ci``, and the block build, testbench build, ``gates_mmse_short`` and
the reset check 27 minutes.

.. list-table::
   :header-rows: 1
   :widths: 24 22 26 12 16

   * - netlist
     - check
     - result
     - commit
     - make target
   * - ``ldg_top`` at ``LDG_CFG_GATES``
     - ``gates_mmse_short`` in Verilator
     - passes, every LLR and the completion record matching the model
     - 4e07d4a
     - ``make pnr-gates-top``
   * - ``ldg_top`` at ``LDG_CFG_GATES``
     - reset from X in Icarus
     - every control output known
     - 4e07d4a
     - ``make pnr-gates-top``
   * - channel buffer, 32 bundles, 32 antennas
     - channel-buffer testbench in Verilator
     - 260 of 260 checks pass
     - 81eba51
     - ``PNR_CHAN_ANTENNAS=32 make pnr-gates-chan-buf``
   * - channel buffer, 32 bundles, 32 antennas
     - reset from X in Icarus
     - every control output known
     - 81eba51
     - ``PNR_CHAN_ANTENNAS=32 make pnr-gates-chan-buf``
   * - channel buffer, 32 bundles, 16 antennas, netlist of its routed run
     - channel-buffer testbench in Verilator
     - 260 of 260 checks pass
     - 78ee367
     - ``make pnr-gates-chan-buf``
   * - channel buffer, 32 bundles, 16 antennas, netlist of its routed run
     - reset from X in Icarus
     - every control output known
     - 78ee367
     - ``make pnr-gates-chan-buf``
   * - coordinate update, rx queue
     - reset from X in Icarus
     - every control output known
     - 83a257f
     - ``make pnr-gates``
   * - inner product, result path, netlists of their routed runs
     - reset from X in Icarus
     - every control output known
     - 5844d21
     - ``make pnr-gates``
   * - post-path, netlist of its routed run
     - reset from X in Icarus
     - every control output known
     - 83a257f
     - ``make pnr-gates``
   * - fill row and layer tables, netlist of its routed run
     - reset from X in Icarus
     - every control output known
     - fcd9e89
     - ``make pnr-gates-lane-tables``
   * - rest of the lane, netlist of its routed run
     - reset from X in Icarus
     - every control output known
     - 738373b
     - ``make pnr-gates-lane-rest``
