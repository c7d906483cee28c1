Layout
======

The block is taken to a routed ASAP7 layout by ``make pnr``, outside CI. Each build is synthesized
on its own, then placed, given a clock tree and routed by the OpenROAD flow scripts, which take the
synthesized netlist in place of their own synthesis. Every build uses the one layout config
(``syn/config.mk``) and the one SDC (``syn/constraints.sdc``) at 480 MHz, and is timed at the slow
(WC, SS cells at 0.63 V and 100 C) and fast (BC, FF cells at 0.77 V and 25 C) corners. The tools
that run each step are listed in ``tools/README.rst``.

Builds
------

The whole block at Z = 256 has about 330,000 cells, past what the flow lays out in minutes, so we lay
it out at a reduced circulant size and place the full-size plane RAMs in a unit build.

.. list-table::
   :header-rows: 1
   :widths: 20 20 10 50

   * - Build
     - Top
     - Z
     - Purpose
   * - ``top_z16``
     - ``bs_ldpc_top``
     - 16
     - every unit, with the learner, the defect-map cache and the APP, sign and matrix RAMs on macros
   * - ``slot_buffer_z256``
     - ``bs_slot_buffer``
     - 256
     - the 18 channel-plane RAMs (``fakeram7_256x256``) of the three slots at full size

``BS_Z`` sets the circulant size. At Z = 16 the plane RAMs of the slot buffer fall under the
4,096-bit limit of the RAM wrapper and become flops, which is why the full-size unit build is needed.

Checks
------

A build passes when all of these hold:

- every net is routed and the router reports no DRC violation, and a DRC of the final layout finds
  none either
- the worst setup and hold slack are at least 0 at both corners, after the final extraction
- the routed netlist is proved equal to the RTL of the build
- for ``top_z16``, the synthesized netlist passes the smoke test of ``tb_top`` and, started from
  unknown state, leaves reset with every valid, ready, irq, pready and pslverr output known
  (``make gate-sim``)

``syn/final_checks.tcl`` runs after the flow's final report and writes the slack of each corner and
the unrouted net count, then runs the DRC. ``syn/check_layout.py`` reads these reports and the
router's own DRC report and fails the build on a violation, a missing report or a line it cannot
parse. Each build leaves its figures in ``build/pnr/NAME/summary.txt``.

Clock tree and port timing
--------------------------

Port delays are given against ``clk_ports``, a virtual copy of ``clk``. The neighbours' flops and
the reset synchronizer hang on the same clock tree as the block's registers, so the layout gives
``clk_ports`` the tree's arrival at the registers at every step: the soonest arrival for hold and
the latest early one for setup. Timed against the clock's source instead, every input path needs
the whole tree depth (240 to 640 ps at the slow corner in our builds) as hold padding, and on the
slot buffer the port paths ran past the repair's cap on buffers.

The tree is built with a skew limit of 60 ps, which the router otherwise sets at a tenth of the
period. ``syn/cts_repair.tcl`` runs after the tree, reports its latency and skew at each corner,
then repairs hold with a cap of 60 percent of the cells, then setup. For the whole block this is
the only repair after the tree, because the flow's own pass stops at a cap of 20 percent. The
slot buffer alone brings about 18,500 pins out, all six client ports at full width, and needs the
same cap.

Note that a latency report over both corners takes its earliest arrival from BC and its latest
from WC. The 240 to 501 ps and 261 ps of skew once given for ``top_z16`` were read that way. The
tree of the third attempt, on the same placement as the runs below, reaches the registers as
follows (rising edge, ``make pnr``, build ``top_z16``):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Corner
     - Latency, ps
     - Skew, ps
   * - WC
     - 418.7 to 476.3
     - 57.6
   * - BC
     - 255.5 to 291.7
     - 36.2

Hold repair on the whole block stays large, for two reasons that no setting of the tree changes:

- The clock uncertainty of 50 ps counts at hold as well. A register that keeps its value through a
  multiplexer on its own output is launched and captured by one clock pin, so the loop fails hold
  by a few picoseconds whatever the skew. At Z = 16 the plane RAMs of the slot buffer are built of
  such registers. After the tree 58,159 ends fail hold, and most of them are these loops.
- ``clk_ports`` has one latency for both corners, 255.5 ps early (the BC tree) and 452.2 ps late
  (the WC tree). Input paths are then checked for hold at WC against a launch about 200 ps too
  early, which gives the worst hold slack after the tree (-210.6 ps, ``sense_flush_ack``), and
  output paths at BC against a capture about as much too late. A timing mode for each corner
  would give each its own latency, but the flow scripts time one mode, so these paths are padded.

Results
-------

The figures come from ``make pnr`` runs of the builds named, and each attempt below is a layout of
the build with the settings of its time. Slacks are worst slacks after the final extraction, in ps.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 12 12 10 18

   * - Build and attempt
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC, unrouted
     - Proof of the routed netlist
   * - ``slot_buffer_z256``, ports on ``clk``, default hold buffer cap
     - -92.3
     - -349.8
     - +835.3
     - -233.6
     - 0, 0
     - proved
   * - ``slot_buffer_z256``, ports on ``clk_ports``, ``syn/cts_repair.tcl``
     - +407.1
     - +37.2
     - +818.3
     - +1.9
     - 0, 0
     - proved

The slot buffer has 37,469 cells and the 18 ``fakeram7_256x256`` macros after synthesis. In the
first layout, hold repair stopped at the default cap after 13,290 buffers with the port paths still
failing, and the buffers it had placed on shared input nets cost the setup slack at WC. The second
attempt, with the ports on ``clk_ports`` and ``syn/cts_repair.tcl``, passes every check. Its tree
reaches the registers at 451 to 556 ps at WC (105 ps of skew), and the routed netlist holds 115,942
standard cells, 77,608 of them buffers, most placed by hold repair on the port paths.

``top_z16`` synthesizes to 248,507 cells and 33 macros (64,292 flops), with a worst setup slack of
+136 ps in synthesis' own estimate, and its netlist passes ``make gate-sim`` (the smoke test and
the reset check). ``make pnr`` has no proof of the synthesized netlist. The same job as the routed
proof, run on it with two threads, used up its budget of 1,500 s without an answer.

Its layout has not been finished. The first attempt, with the ports on ``clk`` and on the block as
it was before the learner followed Z, was stopped after the clock tree step with hold repair at its
cap after 55,556 buffers and the worst setup slack down from +289 ps to -24 ps. A run with
``clk_ports`` was stopped at the same step when the virtual clock was found still at zero latency
after the tree, before the alignment was moved into a hook. The run with the hook was still in
global placement after 20 minutes on a shared machine and was stopped.

The third attempt placed the block without the placer's timing and routability passes, built the
tree with the 60 ps skew limit and repaired once after it. It was run as the flow of ``make pnr``
for ``top_z16`` in two parts, through placement and then on to the end, after a first start of the
tree step had been killed when the shared machine ran out of memory. It reached detailed routing:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Result
   * - clock tree and repair
     - 58,159 ends failed hold after the tree (worst -210.6 ps) and 213 setup (worst -320.8 ps).
       Hold repair added 70,550 buffers, and setup repair 3,423 more and 468 for hold while it
       removed 1,622, which left +68.2 ps of setup and +0.5 ps of hold slack
   * - global route
     - worst setup slack +62.7 ps (WC), worst hold slack +0.7 ps (BC), no failing end, 1,804 more
       hold buffers, 344,473 cells in 54,341 um\ :sup:`2` (48 % of the core), a minimum period of
       1,877 ps on ``clk``
   * - detailed route
     - 3,838 violations after five rounds (1,612 metal spacing, 808 and 644 end-of-line rules,
       330 shorts, 275 corner spacing, 169 cut rules), when the router found the count no longer
       falling
   * - final report
     - stopped, because the extraction refuses a layout with shorts, so there is no slack after
       extraction, no DRC of the final layout and no proof of the routed netlist

Most of the violations lie on M4 along the channels of about 2.4 um between the register-file
macros, which the 2 um halo allows, and 2,320 of them involve a supply net.

The fourth attempt, the whole flow of ``make pnr`` for ``top_z16`` with a 5 um macro halo, placed
the macros about 5.8 um apart and ended the same way:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Result
   * - clock tree and repair
     - tree at 389.8 to 431.3 ps at WC (41.5 ps of skew) and 216.4 to 259.6 ps at BC; 58,293 ends
       failed hold (worst -201.3 ps), and repair added 70,409 hold buffers
   * - global route
     - worst setup slack +37.6 ps (WC), worst hold slack +1.4 ps (BC), no failing end, 352,602
       cells in 54,551 um\ :sup:`2` (48 % of the core)
   * - detailed route
     - 2,429 violations after four rounds (1,050 metal spacing, 499 and 379 end-of-line rules,
       246 corner spacing, 140 cut spacing, 115 shorts), 1,545 of them with a supply net
   * - final report
     - stopped at the extraction, on 122 faults

The violations are still on M4 at the macro edges. The pins of the register-file macros are 24 nm
squares on M4 at the edge, between the ends of the macros' own M4 supply stripes, and most
violations pair a wire to such a pin with the end of a stripe. A wider halo does not change that,
so the next step is the pin access of these macros or fewer of them (for example flops for the
smaller arrays), not the channel width.
