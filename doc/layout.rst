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
   * - ``ram_app_z16``
     - ``bs_ram_1r1w``
     - 16
     - one 1R1W RAM of 96 x 144 bits, the decoder's APP RAM at Z = 16, on four register-file macros
       (``fakeregfile_128x64``), to check their routing on its own

``BS_Z`` sets the circulant size. At Z = 16 the plane RAMs of the slot buffer fall under the
4,096-bit limit of the RAM wrapper and become flops, which is why the full-size unit build is needed.
A build may also set parameters of its top and defines, and name units that synthesis keeps (the
Makefile's ``PNR_BUILDS``). ``top_z16`` keeps the top's eight units and the decoder's ``bs_dec_*``
units, so that its netlist can be proved unit by unit.

Checks
------

A build passes when all of these hold:

- every net is routed and the router reports no DRC violation, and a DRC of the final layout finds
  none either
- the worst setup and hold slack are at least 0 at both corners, after the final extraction
- no pin or port exceeds its maximum transition or capacitance at either corner, after the final
  extraction
- the routed netlist is proved equal to the RTL of the build. For a build with kept units this is
  done in two steps: each kept unit of the synthesized netlist against its own RTL, with the kept
  units below it and the macros as boxes, then the routed netlist against the synthesized one,
  register by register
- for ``top_z16``, the synthesized netlist passes the smoke test of ``tb_top`` and, started from
  unknown state, leaves reset with every valid, ready, irq, pready and pslverr output known
  (``make gate-sim``)

``syn/final_checks.tcl`` runs after the flow's final report and writes the slack of each corner and
the unrouted net count, then a report for each corner of every pin and port over its transition or
capacitance limit, then runs the DRC. ``syn/check_layout.py`` reads these reports and the router's
own DRC report and fails the build on a violation, a missing report or a line it cannot parse. Each
build leaves its figures in ``build/pnr/NAME/summary.txt``, with the count of transition and
capacitance violations of each corner.

The unit proofs are one-way: every start state of the netlist must act as one of the source.
Where the source of a unit holds an x (a read past the end of an array or an open constant, as the
reference's findings list), the netlist may take any value there. This applies to seven units of ``top_z16`` (listed below), for
example to ``bs_slot_buffer``, whose plane RAMs of 144 words are read by an 8-bit address.

Clock, hold and port timing
---------------------------

Port delays are given against ``clk_ports``, a virtual copy of ``clk``. The neighbours' flops and
the reset synchronizer hang on the same clock tree as the block's registers, so the layout gives
``clk_ports`` the tree's arrival at the registers at every step. Timed against the clock's source
instead, every input path needs the whole tree depth as hold padding.

Every input but ``clk`` is driven by a ``BUFx2_ASAP7_75t_R``, and every output carries a load of
100.9 fF. The port delays give the wire across the die its share of the period, but without a
driver and a load an input is timed with an ideal edge and an output cell drives nothing, so every
port path looks better than it is. The load is the input pin of the same buffer (0.58 fF, its
figure at BC, which is the larger) and 580 um of wire at the platform's 0.173 fF/um for signal
wire. 580 um is the side of a square die that holds the whole block at Z = 256, 134,158 um\ :sup:`2`
of cells and macros after synthesis, at the layout's 40 % utilization. The SDC names the buffer
without its library, and each corner's mode times it with that corner's library (at ``raddr[0]`` of
``ram_app_z16`` the input slew is 20.4 ps at WC and 9.4 ps at BC).

Every output also carries a maximum transition of 320 ps, the limit that the library gives every
cell input at both corners and so the receiving buffer's. The library's limits apply to cell pins
and not to ports. Without the SDC's limit the edge at the far end of an output wire is neither
checked nor repaired, and an output buffer placed far inside the die drives the whole load through
that wire. The inputs need no limit of their own, because each input port is checked against its
driving cell's limits, 320 ps of transition and 92.16 fF of load.

Setup keeps a clock uncertainty of 50 ps, and hold has its own of 20 ps. A hold check compares a
launch and a capture on the same clock edge, so period jitter does not apply to it, and after the
clock tree is built the skew is in the propagated clock. With 50 ps at hold, every register that
keeps its value through a multiplexer on its own output failed hold by a few picoseconds, whatever
the tree. At Z = 16 the plane RAMs of the slot buffer are built of such registers, and 58,159 ends
failed hold after the tree in the last layout before this change.

Each corner is timed in a mode of its own (``syn/corner_modes.tcl``). In one mode for both corners
``clk_ports`` had one latency, the soonest arrival of the BC tree and the latest of the WC tree, so
input paths were checked for hold at WC against a launch about 200 ps before the WC tree reaches the
registers, and output paths at BC against a capture as much too late. Hold repair padded about 640
port paths by up to 210 ps. With a mode for each corner, ``clk_ports`` follows that corner's tree.
The flow reads the libraries and the SDC once for each mode, and the reports that loop over the
corners name each scene.

The tree is built with a skew limit of 60 ps, which the router otherwise sets at a tenth of the
period. ``syn/cts_repair.tcl`` runs after the tree, reports its latency and skew at each corner,
then repairs hold, then setup. For the whole block this is the only repair after the tree, because
the flow's own pass stops at a cap of 20 percent of new buffers. The hook keeps a cap of 60 percent,
which the slot buffer needed for its 18,500 port pins before the modes were split.

Register-file macros
--------------------

The pins of ``fakeregfile_128x64`` are 24 nm squares on M4 along one edge, 24 nm from the ends of the
macro's own wide M4 supply stripes, where the wide-metal rule asks for 72 nm. Of its 210 signal
pins, 131 lie that close to a stripe. (In ``fakeregfile_64x64`` and ``fakeregfile_32x46`` the stripes
start 72 nm from the pins.) Where an M5 track runs over the pin column, the router reaches many pins
with a via from that track. The via's M4 enclosure reaches toward the stripe ends, and the one M5
track cannot carry every pin, so nets also short on M5.

We laid out ``ram_app_z16`` twice (``make pnr``, build ``ram_app_z16``, with a 5 um macro halo):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Attempt
     - Result of detailed routing
   * - placement and grid of the flow, pin edges facing channels of 10 and 15 um
     - 915 violations after four rounds, all at the pin edges: on M4 395 metal spacing, 144
       shorts, 139 end-of-line keep-out, 99 end-of-line spacing and 52 corner spacing, and on
       M5 and V4/V5 86 more. 594 involve a supply net. The macro whose pin column lay off the M5
       tracks had 20 of them, the other three 263 to 362.
   * - no M5 in a strip of 0.15 um on either side of each pin edge (``syn/macro_pin_access.tcl``)
     - 0 violations, every pin reached by a straight M4 wire from the channel

With the strip the build passes every check of timing and routing. A third run, with the strip and
the timing mode for each corner, passes every check (figures below), and its routed netlist is
proved equal to the RTL. The strip applies to every register-file macro of every build, and the
macros stay in ``top_z16``.

Results
-------

Each build ran from synthesis through its proofs by the committed flow, on the current RTL and with
the ports' driving cells, loads and output transition limit, by ``make pnr`` with ``PNR_BUILDS`` set
to that build alone. ``top_z16`` ran on five cores. The two unit builds ran side by side on three
cores (``slot_buffer_z256``) and one (``ram_app_z16``). Slacks are worst slacks after the final
extraction, in ps.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 10 10 12 26

   * - Build
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC, unrouted
     - Proof
   * - ``top_z16``
     - +379.2
     - +45.4
     - +561.9
     - +9.5
     - 0, 0
     - synthesized netlist proved unit by unit, routed netlist proved equal to it
   * - ``slot_buffer_z256``
     - +896.2
     - +44.9
     - +1,216.4
     - +9.2
     - 0, 0
     - routed netlist proved equal to the RTL
   * - ``ram_app_z16``
     - +1,147.1
     - +27.6
     - +1,275.4
     - +6.3
     - 0, 0
     - routed netlist proved equal to the RTL

Every build passes every check on its first run. The routed netlists hold no taps or fillers, so the
standard cells below are logic, buffers and ties. Hold buffers are those that hold repair added
after the tree, after global route and on the extracted routes. Area and utilization count the
standard cells and macros against the core.

.. list-table::
   :header-rows: 1
   :widths: 22 16 14 12 18 18

   * - Build
     - Synthesized cells, macros
     - Routed standard cells
     - Hold buffers
     - Area, um\ :sup:`2`
     - Layout, proof
   * - ``top_z16``
     - 258,337, 33
     - 272,376
     - 2,925
     - 49,057 (42 %)
     - 7.5 min, 130 s
   * - ``slot_buffer_z256``
     - 37,468, 18
     - 52,068
     - 4,980
     - 57,269 (26 %)
     - 5 min, 10 s
   * - ``ram_app_z16``
     - 306, 4
     - 1,166
     - 279
     - 1,271 (33 %)
     - 103 s, 2 s

The machine was shared, with a load of 4 to 16 on its eight cores during the layout of
``top_z16`` and 9 to 15 during the unit builds, so the times are a guide only.

``top_z16`` synthesizes with a worst setup slack of +48 ps in synthesis' own estimate of the layout,
from the read pointer of the sense receiver's word buffer (``word_read_q``) to the read data
registers of a slot-buffer plane RAM. Synthesis' own report puts each output's load on the cell that
drives the port, where the layout adds a buffer, and gives -406.3 ps (total -12,286.8 ps). Its worst
path runs from the defect-map cache's read identifier (``ar_id_q``) through the read address select
to ``m_axi_araddr[17]``. After placement the worst setup slack at WC was -269.1 ps, on a path from
the reset input through the decoder front's plane read enable to the read data registers of a
slot-buffer plane RAM. Synthesis sets the reset input false-path, so only the layout times it. The
tree reaches the registers at 402.2 to 439.5 ps at WC (37.3 ps of skew) and at 230.7 to 263.4 ps at
BC (32.7 ps). Hold repair after the tree found 185 failing ends and added 774 buffers. Setup repair
then found 205 failing ends, worst by 268.5 ps, and mended all of them, with 15 more hold buffers.
After global route, 89 ends failed hold and 1,990 buffers were added. Detailed routing ended with no
violation. On the extracted routes no end failed hold, and the repair added 146 buffers at 288 ends
whose hold margin it judged too small and resized two cells over their transition limit.

The slot buffer's tree reaches its registers at 385.1 to 420.9 ps at WC and 223.2 to 258.7 ps at
BC. Hold repair added 1,189 buffers after the tree, 3,791 after global route and none on the
extracted routes, against 47,968 in its last layout before the hold uncertainty and the mode for
each corner.

No pin or port of any build exceeds its transition or capacitance limit at either corner. The
slowest edges at the ports are these:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Build
     - Output, WC
     - Output, BC
     - Input, WC
   * - ``top_z16``
     - 223.7 ps (``m_axi_wdata[101]``)
     - 152.1 ps (``m_axi_wdata[108]``)
     - 112.1 ps, 13.7 fF (``s_sense_tid[4]``)
   * - ``slot_buffer_z256``
     - 311.5 ps (``drain_port.rdata[1512]``)
     - 252.5 ps (``learn_port.rdata[733]``)
     - 156.6 ps, 19.4 fF (``rx_port.wdata[475]``)
   * - ``ram_app_z16``
     - 187.8 ps (``rdata[18]``)
     - 107.8 ps (``rdata[7]``)
     - 70.8 ps, 8.7 fF (``wdata[13]``)

Proofs of ``top_z16``
---------------------

The whole top against its RTL gave no answer in 1,500 s, so the build keeps its units through
synthesis, and ``make pnr`` proves its netlist in two steps. Each unit of the synthesized netlist is
proved against its own RTL, with the kept units below it and the macros as boxes. Then the routed
netlist is proved equal to the synthesized one, register by register, with the 33 macros compared
at their pins. Both steps passed on this layout, the second in 20 s on five threads. The unit
proofs took 110 s in all, with the reference of each unit built from its source. The equivalence
checker's time for each unit is:

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Unit
     - Cells
     - Time, s
     - x of the source
   * - ``bs_ldpc_top`` (top-level wiring)
     - 36
     - 1
     - none
   * - ``bs_slot_buffer``
     - 153,421
     - 39
     - any value
   * - ``bs_stuck_learner``
     - 28,658
     - 4
     - any value
   * - ``bs_defect_cache``
     - 24,443
     - 9
     - any value
   * - ``bs_apb_regs``
     - 14,905
     - 4
     - any value
   * - ``bs_dec_record``
     - 13,445
     - 3
     - none
   * - ``bs_dec_front`` (with its rotator)
     - 5,213
     - 1
     - none
   * - ``bs_output_formatter``
     - 3,735
     - 2
     - any value
   * - ``bs_sense_rx``
     - 3,262
     - 1
     - none
   * - ``bs_dec_back`` (with its rotator)
     - 2,477
     - < 1
     - none
   * - ``bs_job_scheduler``
     - 2,358
     - 1
     - any value
   * - ``bs_dec_check_node``
     - 2,074
     - 1
     - none
   * - ``bs_dec_issue``
     - 1,891
     - 1
     - any value
   * - ``bs_dec_qfifo``
     - 1,054
     - < 1
     - none
   * - ``bs_dec_fetch``
     - 792
     - 1
     - none
   * - ``bs_ldpc_decoder`` (wiring and RAM wrappers)
     - 419
     - < 1
     - none
   * - ``bs_dec_term``
     - 121
     - 1
     - none

A proof of an earlier routed netlist against the RTL of the whole top, with the stages of synthesis
as hints, gave no answer in 2,400 s on one thread.

Both tests of ``make gate-sim``, the reset from unknown state and the smoke test, pass on the
synthesized netlist of this build, which is the one laid out. We also ran them on its routed netlist
(``GATE_NETLIST`` set to the flow's final netlist), where they pass as well.

Earlier layouts
---------------

Layouts of ``top_z16`` on the RTL before the column-weight rule of the matrix check, the
scheduler's lookup fix and the review's module splits did not close. The last two met timing after
global route with about 70,000 hold buffers, then left 3,838 and 2,429 violations after detailed
routing (with macro halos of 2 and 5 um), most on M4 at the register-file pins, and the extraction
refused both layouts.
