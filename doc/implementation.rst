Implementation
==============

The block is built for ASAP7 at 384 MHz, a clock period of 2,604 ps. We
synthesize the whole design at full size to time it, and lay it out one unit,
or one part of a unit, at a time with the stock OpenROAD flow, because the
whole design at Z = 512 is about 2.0 million cells and 792 macros. Unit
netlists then go back into the top-level testbench for gate-level runs and a
reset check. Synthesis, layout and the gate-level checks run outside CI.

The figures come from the release tree unless a table or a row says
otherwise.

Synthesis
---------

``make synth`` synthesizes each unit with Yosys on ASAP7, with the RAM
wrappers mapped to the platform's fakeram and fakeregfile macros. OpenSTA then
times every unit alone, with 40% of the period (1,042 ps) on each port, and
the whole design linked from the unit netlists, all at the slow corner. Only
data pins are timed before placement. The flow buffers the reset tree during
placement, so recovery, removal and reset-pin transitions are left to layout.
``make synth SYNTH_UNITS="<units>"`` runs only the units named and skips the
whole design. The report in ``build/synth/report.txt`` lists the five worst
paths of each unit.

.. list-table::
   :header-rows: 1

   * - unit
     - in cl_top
     - cells
     - cell area (um2)
     - macros
     - worst slack alone (ps)
   * - cl_ldpc_lanes (64 lanes)
     - 16
     - 50,108
     - 6,845
     - none
     - 684.4
   * - cl_ldpc_engine without its 8 lane groups
     - 2
     - 115,916
     - 14,562
     - none
     - 917.5
   * - cl_dmem
     - 1
     - 431,988
     - 64,667
     - 144 fakeram7_128x64, 200 fakeregfile_128x64, 146 fakeregfile_64x64
     - timed in the whole design only
   * - cl_post
     - 1
     - 149,627
     - 19,862
     - 18 fakeram7_128x64
     - 318.7
   * - cl_soft
     - 1
     - 121,393
     - 16,432
     - 120 fakeregfile_128x64
     - 138.5
   * - cl_sense
     - 1
     - 67,838
     - 9,795
     - 6 fakeregfile_128x64, 1 fakeregfile_64x64
     - 266.7
   * - cl_sched
     - 1
     - 66,926
     - 9,318
     - 8 fakeregfile_64x64
     - 152.2
   * - cl_xor
     - 1
     - 66,662
     - 9,969
     - 84 fakeram7_64x28
     - 327.8
   * - cl_regs
     - 1
     - 17,598
     - 2,385
     - 7 fakeregfile_128x64, 17 fakeregfile_64x64
     - 214.6
   * - cl_axi
     - 1
     - 16,626
     - 2,534
     - 12 fakeregfile_32x46, 8 fakeregfile_64x64
     - 467.4
   * - cl_vref
     - 1
     - 4,961
     - 648
     - 21 fakeram7_64x21
     - 228.2
   * - cl_top, its own cells
     - 1
     - 63
     - 7
     - none
     - 1,271.7
   * - whole design
     - 
     - 1,967,618
     - 272,822
     - 792 (197,136 um2)
     - +141.5, no failing endpoint

The whole-design row and the unit rows of cl_ldpc_lanes, cl_ldpc_engine,
cl_dmem, cl_post, cl_vref and cl_top come from one ``make synth`` of
an earlier tree, whose units were synthesized in three parallel groups
(``SYN_UNITS`` with ``SYN_STEPS=synth`` in ``syn/synth.sh``) and then timed by
its ``chip`` and ``unit`` steps. Yosys took 42 minutes for cl_dmem, the
longest unit. The RTL of those units is the same in the release tree. The
rows of cl_sched, cl_sense and cl_axi come from ``make synth
SYNTH_UNITS="cl_sense cl_sched cl_axi"`` and that of cl_xor from ``make
synth SYNTH_UNITS=cl_xor``, both on the release tree. Those of cl_regs and
cl_soft come from ``make synth SYNTH_UNITS=<unit>`` on the tree before its
abort handling and read error flags, after each of them gained registers at
its boundary. The whole design was not timed again with these units. The
worst path of cl_xor now runs through the list address update of the
stripe list reader, whose two record queues add about 6,800 cells. The worst path of the whole design on the earlier tree lay inside
cl_soft, from one slot word register to another.

In the earlier tree the worst paths of cl_regs, cl_sense, cl_sched, cl_xor
and cl_soft alone ran from an input straight to an output (``log_valid_i`` to
``log_ready_o``, ``hist_upd_i`` to ``hist_req_ready_o``, ``desc_valid_i`` to
``desc_ready_o``, ``xor_cmd_i`` to ``xor_cmd_ready_o`` and ``soft_claim_i``
to ``inject_done_o``), each with the 40% budget on both sides of the
boundary, and such a path missed layout in cl_regs by 0.4 ps. Each of these
units now takes the transfer into a holding register (or registers the
output), so the ready no longer depends on a valid in the same cycle. A
check of the synthesized netlists of cl_sched, cl_sense, cl_soft and cl_xor
(Yosys or OpenSTA, asking for any path from an input port to an output port)
finds none, and for cl_regs the proof ``fv_regs_log`` shows that no log
ready depends on a log valid. The worst path of each now starts or ends at a
register, cl_sense's (266.7 ps on the release tree) from ``cfg_i`` into the
request queue.

The whole-design run also reports 20,975 maximum-transition violations. On an
earlier tree, OpenSTA's ``report_check_types -max_slew -violators`` put 18,949
of 20,956 on reset pins of the unbuffered reset tree and the rest on
high-fanout data nets, both of which the flow buffers after placement. The
release tree was not broken down that way.

Layout
------

Method
^^^^^^

``make pnr`` lays out the builds of ``pnr/units.txt`` one after another,
each in its own folder under ``PNR_WORK`` outside the tree, and
``make pnr PNR_UNIT=<build or unit>`` runs only the builds named. A line of
the list gives the build's name, its unit of cl_top, its top module, Z, its
parameters and defines, its core utilization and its placement density.
``pnr/config.mk`` hands these to the flow, with the RAM wrappers on the same
macros as in synthesis. Setup is repaired at the slow corner (WC), and the
routed build is timed at the slow and the fast corner (WC and BC). A build
passes with every net routed, no DRC violation left by the detailed router,
and no negative setup or hold slack at either corner. ``make pnr-report``
prints the result of each build from the flow's own metrics, and
``pnr/corners.tcl`` writes the worst slack of each corner into them.

A unit is laid out whole where it has at most about 30,000 cells, because a
layout takes about an hour per 30,000 cells on our machines. A larger unit is
laid out at Z = 256, at a reduced size or as sub-modules that are their own
tops with the unit's port budgets. Four size parameters exist for this, and
their defaults are the shipped sizes: ``JOBS`` of cl_sense (64 rows of the
job table in the unit), ``SLOTS`` of cl_soft (4), ``LANES`` of cl_soft (256,
the bits of a word that the slot RAMs keep and the loader maps) and
``QUEUE_COLUMNS`` of cl_post_out (24 at Z = 256). With fewer lanes, cl_soft
keeps the low lanes of each half beat, so both beats of a column still reach
the slot word register and every register group of the full unit is still
there. The dropped lanes load zero LLRs, so such a build is for layout only.

``pnr/cl_pnr.sdc`` clocks the unit at 2,604 ps with 100 ps of setup
uncertainty. The ports stand for the registers of the neighbouring units,
which sit on the same balanced chip tree and so launch and capture at about
the time the unit's own flip-flops do. Once the flow has built the clock
tree, and again before the repair in global routing and at sign-off,
``pnr/port_clock.tcl`` finds the earliest and the latest clock arrival at
the unit's flip-flop clock pins in each corner. Macro clock pins are left
out, because the unit's tree reaches them well ahead of the registers (137
to 183 ps in cl_axi), a skew that a neighbour's register on a balanced chip
tree does not have. Internal paths are timed at every sink as usual.

Hold is timed against the clock itself. The minimum input delay is referred
to the clock pin of the earliest flip-flop and the minimum output delay to
that of the latest (``-reference_pin``), so each corner's hold check takes
that pin's arrival in its own tree. The two pins are the fast corner's
earliest and latest. The table gives their arrival at both corners beside
the flip-flop range, and a difference at the slow corner shows where another
flip-flop is the earliest or latest there. Setup is timed against virtual
clocks, because OpenSTA keeps one reference pin for a port's minimum and
maximum delay. The input clock takes the latest flip-flop arrival of either
corner and the output clock the earliest, so setup is exact for inputs at
the slow corner and on the safe side elsewhere. Before the tree is built
every clock is ideal.

The tree's delays move with the parasitics. In cl_regs the routed tree
reached its sinks about 90 ps earlier at the fast corner than the placement
estimate said, so hold is repaired with 20 ps to spare
(``HOLD_SLACK_MARGIN``) for the last move, in detailed routing. The reset
comes from the top's synchronizer register and is timed like any other
input, so its recovery and removal checks are made here.

.. list-table::
   :header-rows: 1

   * - port delay
     - inputs
     - outputs
   * - maximum, against ``port_in_clk`` and ``port_out_clk``
     - 1,042 ps
     - 1,042 ps
   * - minimum, against ``clk`` at a flip-flop clock pin
     - -20 ps, the clock-to-Q of a DFFHQNx1 at the fast corner (30 ps) less
       50 ps of skew between units
     - -64 ps, so that an output holds for the hold time of a DFFHQNx1 at
       the slow corner (14 ps) plus the same 50 ps

The maximum delays are the synthesis budget of 40% of the period on each side
of a unit boundary. The drive and load of the ports are those of synthesis.

The clock tree comes from the flow's clock tree synthesis with two settings.
``CTS_ARGS`` in ``pnr/config.mk`` asks for at most two macros on a clock
buffer, because a macro clock pin is about 25 fF and with the flow's default
of four pins on one buffer the clock reached cl_axi's macros 360 to 390 ps
after the edge. The flow builds one tree for the macros and another for the
registers, and it does not balance the two. In cl_axi the macro tree is 2 to
3 buffers deep and the register tree 5, so the registers get the clock up to
137 ps after the earliest macro at the fast corner and 183 ps after it at the
slow corner. Hold is then met with hold buffers, and ``pnr/port_clock.tcl``
raises the flow's limit on them from 20% of the instances to the instance
count, in clock tree synthesis and in global routing.

Laid-out builds
^^^^^^^^^^^^^^^

The rows below were made by ``make pnr PNR_UNIT=<build>`` with the port
clock described above and printed by ``make pnr-report
PNR_REPORT_FORMAT=rst``. The RTL of every build is that of the release tree,
except two assertions of cl_regs, which synthesis leaves out.
The cell counts are the flow's own and include the tap cells. Times are in
ps. The insertion columns give the earliest and latest clock arrival at a
flip-flop clock pin of the routed tree at each corner. The port clock column
gives, for hold, the arrival of the two reference pins (the fast corner's
earliest and latest flip-flop) at each corner, and for setup the latencies
of the input and output virtual clocks. The run times are wall-clock minutes
on 4 cores of an 8-core machine shared with a second layout and with the
tests.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - macros
     - die (um)
     - insertion WC (ps)
     - insertion BC (ps)
     - port clock in/out (ps)
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - routed nets
     - DRC
     - run (min)
     - result
   * - cl_vref
     - cl_vref, Z = 512
     - 6,907
     - 21
     - 73.1 x 73.1
     - 188.6 to 213.2
     - 104.2 to 120.2
     - hold WC 188.9/210.8, BC 104.2/118.6; setup 213.2/104.2
     - 482.3
     - 58.8
     - 919.3
     - 13.3
     - 7,047
     - 0
     - 10
     - pass
   * - cl_post
     - cl_post_buffer, Z = 256, QUEUE_COLUMNS=12
     - 29,741
     - 10
     - 134.5 x 134.5
     - 245.9 to 287.6
     - 146.6 to 173.0
     - hold WC 251.4/282.8, BC 148.4/171.6; setup 287.6/146.6
     - -20.9
     - 70.6
     - 136.3
     - -5.3
     - 28,684
     - 0
     - 47
     - negative slack
   * - cl_sched
     - cl_sched_queues, Z = 512
     - 21,874
     - 0
     - 88.6 x 88.6
     - 176.1 to 201.7
     - 103.2 to 122.6
     - hold WC 177.0/201.2, BC 104.6/121.3; setup 201.7/103.2
     - 455.6
     - 83.4
     - 1018.9
     - 20.5
     - 20,576
     - 0
     - 20
     - pass
   * - cl_sense
     - cl_sense_hist, Z = 512
     - 2,538
     - 6
     - 95.6 x 95.6
     - 128.1 to 134.7
     - 70.9 to 73.7
     - hold WC 128.1/134.7, BC 70.9/73.5; setup 134.7/70.9
     - 46.6
     - 66.7
     - 212.6
     - 13.1
     - 1,888
     - 0
     - 6
     - pass
   * - cl_sense
     - cl_sense_jobs16, Z = 512, JOBS=16
     - 39,479
     - 7
     - 130.3 x 130.3
     - 242.1 to 292.6
     - 143.7 to 179.9
     - hold WC 242.2/279.1, BC 143.8/168.9; setup 292.6/143.7
     - 92.5
     - 64.9
     - 648.2
     - 15.3
     - 38,383
     - 0
     - 43
     - pass
   * - cl_xor
     - cl_xor, Z = 256
     - 56,508
     - 56
     - 152.7 x 152.7
     - 279.3 to 344.6
     - 168.1 to 220.3
     - hold WC 280.7/344.3, BC 171.6/220.0; setup 344.6/168.1
     - 295.7
     - 61.1
     - 843.6
     - 0.6
     - 53,655
     - 0
     - 57
     - pass
   * - cl_post
     - cl_post_syndrome, Z = 256
     - 39,722
     - 0
     - 115.3 x 115.3
     - 208.5 to 241.7
     - 122.8 to 146.4
     - hold WC 209.4/237.8, BC 124.4/145.6; setup 241.7/122.8
     - 239.5
     - 68.0
     - 712.3
     - 27.0
     - 38,165
     - 0
     - 53
     - pass
   * - cl_post
     - cl_post_out, Z = 256, QUEUE_COLUMNS=16
     - 43,123
     - 10
     - 145.0 x 145.0
     - 282.8 to 337.9
     - 166.7 to 205.9
     - hold WC 284.1/324.9, BC 166.7/199.7; setup 337.9/166.7
     - 14.5
     - 55.1
     - 141.4
     - -30.3
     - 41,800
     - 0
     - 56
     - negative slack
   * - cl_soft
     - cl_soft_map, Z = 256
     - 45,886
     - 0
     - 176.9 x 176.9
     - 215.5 to 273.9
     - 128.9 to 174.1
     - hold WC 217.3/273.5, BC 129.8/173.8; setup 273.9/128.9
     - 570.4
     - 65.9
     - 899.6
     - 2.5
     - 43,300
     - 0
     - 59
     - pass
   * - cl_regs
     - cl_regs, Z = 512
     - 29,657
     - 24
     - 146.8 x 146.8
     - 254.9 to 304.4
     - 153.0 to 185.9
     - hold WC 260.6/288.9, BC 155.6/178.0; setup 304.4/153.0
     - 392.4
     - 80.4
     - 839.5
     - 22.0
     - 29,596
     - 0
     - 43
     - pass
   * - cl_soft
     - cl_descr, Z = 256
     - 8,598
     - 0
     - 53.3 x 53.3
     - 106.8 to 125.6
     - 59.1 to 71.3
     - hold WC 106.8/124.8, BC 59.1/70.9; setup 125.6/59.1
     - 573.0
     - 67.9
     - 1005.3
     - 18.1
     - 8,327
     - 0
     - 11
     - pass
   * - cl_sched
     - cl_sched_abort, Z = 512
     - 17,412
     - 0
     - 78.6 x 78.6
     - 157.1 to 185.7
     - 88.5 to 108.2
     - hold WC 159.9/182.2, BC 91.0/105.3; setup 185.7/88.5
     - 19.0
     - 83.4
     - 183.9
     - 13.8
     - 16,381
     - 0
     - 16
     - pass
   * - cl_sched
     - cl_sched, Z = 512
     - 75,784
     - 8
     - 193.3 x 193.3
     - 296.2 to 335.3
     - 176.9 to 204.2
     - hold WC 296.2/331.9, BC 177.0/201.6; setup 335.3/176.9
     - 111.8
     - 81.5
     - 674.5
     - 17.6
     - 72,815
     - 0
     - 71
     - pass
   * - cl_ldpc_engine
     - cl_ldpc_out, Z = 256
     - 27,954
     - 0
     - 165.9 x 165.9
     - 208.9 to 274.0
     - 122.8 to 175.9
     - hold WC 208.9/272.3, BC 122.9/174.7; setup 274.0/122.8
     - 26.1
     - 5.7
     - 152.7
     - -59.2
     - 26,133
     - 0
     - 37
     - negative slack
   * - cl_dmem
     - cl_dmem_dispatch, Z = 256
     - 14,372
     - 2
     - 76.3 x 76.3
     - 169.9 to 191.5
     - 93.7 to 108.7
     - hold WC 170.9/190.3, BC 95.0/107.8; setup 191.5/93.7
     - 27.9
     - 65.5
     - 184.0
     - 8.7
     - 13,936
     - 0
     - 23
     - pass
   * - cl_ldpc_engine
     - cl_ldpc_ctrl, Z = 256
     - 11,078
     - 0
     - 57.2 x 57.2
     - 120.5 to 142.5
     - 66.1 to 83.0
     - hold WC 121.0/142.0, BC 67.3/82.6; setup 142.5/66.1
     - 11.5
     - 54.3
     - 190.4
     - 15.7
     - 10,441
     - 0
     - 22
     - pass
   * - cl_post
     - cl_post_crc, Z = 256
     - 3,989
     - 0
     - 38.9 x 38.9
     - 110.9 to 126.6
     - 56.9 to 65.8
     - hold WC 111.3/125.9, BC 57.3/65.1; setup 126.6/56.9
     - 801.6
     - 65.2
     - 1089.7
     - 16.2
     - 3,902
     - 0
     - 5
     - pass
   * - cl_post
     - cl_post_count, Z = 256
     - 3,505
     - 0
     - 45.8 x 45.8
     - 85.3 to 102.6
     - 45.7 to 57.8
     - hold WC 85.3/100.5, BC 45.8/56.1; setup 102.6/45.7
     - 998.3
     - 67.5
     - 1198.0
     - 17.8
     - 3,606
     - 0
     - 4
     - pass
   * - cl_dmem
     - cl_dmem_emem_q, cl_ram_ecc_1r1w, Z = 256, DEPTH=64,WIDTH=512
     - 14,493
     - 9
     - 92.1 x 92.1
     - 191.8 to 225.8
     - 112.2 to 136.9
     - hold WC 192.2/214.6, BC 112.7/129.5; setup 225.8/112.2
     - 786.4
     - 60.5
     - 1020.7
     - 17.0
     - 14,611
     - 0
     - 21
     - pass
   * - cl_dmem
     - cl_dmem_emem_sign, cl_ram_ecc_1r1w, Z = 256, DEPTH=277,WIDTH=256
     - 10,558
     - 15
     - 112.6 x 112.6
     - 174.3 to 203.3
     - 104.2 to 127.4
     - hold WC 182.5/203.3, BC 111.0/127.4; setup 203.3/104.2
     - 685.7
     - 89.3
     - 1000.8
     - 18.1
     - 10,688
     - 0
     - 18
     - pass
   * - cl_dmem
     - cl_dmem_emem_min, cl_ram_ecc_1r1w, Z = 256, DEPTH=114,WIDTH=256
     - 9,314
     - 5
     - 72.4 x 72.4
     - 153.2 to 172.7
     - 89.4 to 102.9
     - hold WC 155.4/172.7, BC 91.5/102.9; setup 172.7/89.4
     - 745.8
     - 65.3
     - 1054.4
     - 18.0
     - 9,239
     - 0
     - 17
     - pass
   * - cl_dmem
     - cl_dmem_emem_seen, cl_ecc_seen, Z = 256, WORDS=72,READ_LATENCY=2
     - 778
     - 0
     - 16.1 x 16.1
     - 91.4 to 103.1
     - 45.0 to 51.0
     - hold WC 91.6/103.1, BC 45.0/51.0; setup 103.1/45.0
     - 104.0
     - 67.0
     - 236.3
     - 20.6
     - 688
     - 0
     - 3
     - pass
   * - cl_soft
     - cl_soft_load, Z = 256
     - 27,626
     - 0
     - 153.1 x 153.1
     - 206.1 to 266.8
     - 120.0 to 169.8
     - hold WC 209.3/266.8, BC 122.5/169.8; setup 266.8/120.0
     - 145.0
     - 62.5
     - 845.2
     - 16.2
     - 25,618
     - 0
     - 36
     - pass
   * - cl_ldpc_engine
     - cl_ldpc_shifter, Z = 256, LANES=128,GROUPS=2
     - 22,904
     - 0
     - 148.6 x 148.6
     - 174.8 to 225.8
     - 103.6 to 142.1
     - hold WC 175.2/202.5, BC 104.5/126.5; setup 225.8/103.6
     - 1040.8
     - 58.5
     - 1176.9
     - 6.0
     - 21,270
     - 0
     - 32
     - pass
   * - cl_sense
     - cl_sense_ingest, Z = 512
     - 14,483
     - 0
     - 83.9 x 83.9
     - 143.1 to 172.6
     - 79.3 to 98.8
     - hold WC 143.2/171.9, BC 79.6/98.1; setup 172.6/79.3
     - 18.3
     - 64.3
     - 174.4
     - -3.1
     - 13,682
     - 0
     - 18
     - negative slack
   * - cl_axi
     - cl_axi_rd_buffer, Z = 512
     - 7,758
     - 4
     - 72.7 x 72.7
     - 150.9 to 179.5
     - 86.7 to 107.9
     - hold WC 150.9/177.8, BC 86.7/106.6; setup 179.5/86.7
     - 54.1
     - 83.1
     - 203.2
     - 12.1
     - 7,572
     - 0
     - 13
     - pass

cl_axi_rd_buffer (with its per-beat read error flags), cl_ldpc_shifter at
half size, cl_sense_ingest, cl_sense_jobs16, the whole of cl_sched,
cl_sched_queues, cl_sched_abort, cl_xor, cl_post_syndrome, cl_post_out and
cl_soft_map were laid out last, and their RTL is that
of the release tree. The whole of cl_sched ran with the machine to itself. cl_sense_jobs16 is the whole of cl_sense with 16 of the 64 rows of its
job table, so it covers the abort handling of cl_sense and cl_sense_plan.
It was laid out before one edit of cl_sense that gave its three abort tests
one function, and Yosys proves the unit at its shipped size equivalent
before and after that edit (``equiv_induct``, every one of 21,637 points).
cl_sense_ingest misses hold by 3.1 ps at the fast corner on
``enable_i`` to ``claim_valid_o``, a path from an input straight to an
output that the sub-module build cuts (inside cl_sense it runs from the
reset release register to the job table). It passed on an earlier tree with
an older SDC and was tried once with the current one. cl_post_syndrome
passed once it had the machine to itself. An earlier attempt beside another
layout ran out of memory in detailed routing.

cl_post_out (``QUEUE_COLUMNS=16``, a column queue of 16 where the shipped
setting at Z = 256 holds 24) misses hold by
30.3 ps at the fast corner on its only path from an input straight to an
output, from ``column_valid_i`` through the injection match of its output
buffers to ``inject_done_o`` (one attempt). Inside cl_post the column valid
comes from a register of the check stage, so the path is one of the
sub-module build's cuts, as in cl_post_buffer. Setup is met at both corners.

cl_regs passes with the holding registers of its error log. Before them it
missed setup by 0.4 ps at the slow corner in two attempts with the earlier
port clock, on the combinational path from ``log_valid_i[3]`` through the
log arbiter to ``log_ready_o[1]``, which had only 420 ps between the two
port budgets. cl_soft_load missed hold at the slow corner by 2.0 ps with the
earlier port clock, on an input launched at the fast corner's earliest sink,
and passes with the current one.

cl_sense_hist failed its first attempt at 40% core utilization in macro
placement, which found no tiling for the six macros of the history table in
a die of 68.2 um (MPL-0003), and passed at 20%.

cl_ldpc_out misses hold by 59.2 ps at the fast corner on its only path from
an input straight to an output, from ``abort_i`` through the owner compare
to ``decode_abort_o`` (one attempt). The same path has 4.3 ps of setup slack
at the slow corner, so the hold buffers it needs would break setup. The
path is an artifact of the sub-module build: inside cl_ldpc_engine
``decode_abort_o`` goes straight to a register of cl_ldpc_ctrl, so it has
the whole period less one input budget, not 420 ps between two budgets. A
second attempt would need the output registered in cl_ldpc_out, which
delays the abort past the cycle in which the control may report the decode
done, and that change was not made. cl_ldpc_out is listed with this figure.

cl_post_buffer (``QUEUE_COLUMNS=12``, 40%) misses setup by 20.9 ps at the
slow corner and hold by 5.3 ps at the fast one, both on its path from an
input straight to an output, ``read_limit_i`` to ``read_done_o`` (one
attempt). Like the cl_ldpc_out path it is cut by the sub-module build, which
gives it 420 ps between two port budgets, and the setup virtual clocks
charge it with the spread of the flip-flop arrivals over both corners.

cl_dmem_bank (one engine's LLR banks with their 36 macros, 40%) failed in
its first attempt the way cl_axi does. After clock tree synthesis its
flip-flops got the clock 466.9 to 589.6 ps after the edge at the slow
corner and 310.5 to 416.0 ps at the fast one. 4,943 endpoints missed hold,
hold repair added 28,326 buffers and still left -93.0 ps at a macro's write
data pin, and detailed placement then failed (DPL-0036). Setup also missed
by 413.0 ps, before repair, on its only path from an input straight to an
output, which ends at ``inject_done_o``. The setup virtual clocks charge such
a path with the spread of the flip-flop arrivals over both corners (279.2 ps
here). A second attempt has not been made.

Builds with the earlier port clock
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rows below were made the same way with the earlier port clock, which
gave the virtual clocks one pair of latencies for both corners, measured at
every register and macro clock pin. Each hold check then took the fast
corner's earliest sink and each setup check the slow corner's latest. Here
the insertion columns include the macro clock pins, the port clock column
gives the latencies of the virtual clocks (hold, then setup), and the run
times are on 8 cores shared with another layout and with the tests. Some
rows predate edits of formatting, assertions and names, after which the
synthesized netlist of every changed module was the same as before or proven
equivalent to it with Yosys (``equiv_status``). The RTL of the RAM wrapper
build is that of the release tree. The cl_soft row comes from an earlier
tree, before cl_soft gained its registered injection report.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - macros
     - die (um)
     - insertion WC (ps)
     - insertion BC (ps)
     - port clock (ps)
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - routed nets
     - DRC
     - run (min)
     - result
   * - cl_dmem
     - cl_dmem_emem_app, cl_ram_ecc_1r1w, Z = 256, DEPTH=72,WIDTH=448
     - 12,323
     - 8
     - 92.1 x 92.1
     - 159.8 to 220.5
     - 99.5 to 152.7
     - 99.5 to 220.5
     - 721.9
     - 25.1
     - 990.8
     - 9.1
     - 12,363
     - 0
     - 87
     - pass
   * - cl_soft
     - cl_soft, Z = 256, SLOTS=2,LANES=128
     - 51,717
     - 18
     - 174.5 x 174.5
     - 229.7 to 380.6
     - 151.1 to 269.8
     - 151.1 to 380.6
     - 15.9
     - -11.2
     - 232.3
     - 15.9
     - 50,099
     - 0
     - 165
     - negative slack

cl_axi failed three times, twice with the earlier port clock and once with
the current one, and three times before them with older constraints, each in
the detailed placement that follows hold repair in clock tree synthesis.

.. list-table::
   :header-rows: 1

   * - attempt
     - die (um)
     - insertion at CTS, WC and BC (ps)
     - worst hold before repair (ps)
     - hold buffers
     - result
   * - 25% core utilization
     - 151.5 x 151.5
     - 294.1 to 476.9, 209.2 to 346.1
     - -270.4 at ``u_rd.r_data_q[78]``, slow corner
     - 9,113
     - 178 instances not placed
   * - 15% core utilization
     - 195.0 x 195.0
     - 273.4 to 453.3, 192.6 to 343.0
     - -240.1 at ``u_rd.r_data_q[29]``, slow corner
     - 9,366
     - 551 instances not placed
   * - 15%, port clock per corner (current SDC)
     - 195.0 x 195.0
     - not kept (the run was on another machine)
     - -99.5 at ``u_rd.r_data_q[29]``, slow corner
     - 11,307
     - detailed placement failed (DPL-0036)

The worst endpoints are the input registers of the R beats and of the write
clients' beats, which the register tree reaches up to 183 ps after the
earliest macro clock pin at the slow corner. An input launched at the fast
corner's earliest sink then needs about 270 ps of delay before them at the
slow corner, and the buffers for that crowd the input pins.

Clock tree settings alone do not fix it. On the placed design of the second
attempt, clock tree synthesis was run again with other settings of the flow
(without the rest of the layout). The best, ``-num_static_layers 1``, cut the
spread of the sinks at the slow corner from 180 to 85 ps and the worst hold
before repair from -240.1 to -184.8 ps, but hold repair still added 9,483
buffers and 359 instances were not placed. It also widened the spread of
cl_regs (133 to 157 ps), so it is not in ``pnr/config.mk``. Balancing options
(``-balance_levels``, sink clustering levels) changed nothing, because the
flow balances the mean latency of the macro tree with that of the register
tree and those already match. Every hold check at the slow corner launches
the inputs at the fast corner's earliest sink, so each input bit carries the
gap between the corners (130 to 150 ps) whatever the tree. Timed with a port
clock from the corner of each check instead, the same design's worst hold
before repair is -98.4 ps.

The third attempt used that port clock, now in ``pnr/cl_pnr.sdc``. The worst
hold before repair came to -99.5 ps, as the experiment said, but hold repair
added 11,307 buffers, more than before, and detailed placement failed again
(DPL-0036). Many of the new buffers sit on paths inside the unit, from
registers to the write data pins of the macros, which the port clock does not
touch. cl_axi is listed with these figures after three attempts. A way out
would be a clock tree that balances the macro and register sinks, which the
flow's clock tree synthesis does not offer, or a unit floorplan that gives
the macros rows of their own, and neither was tried.

cl_xor's 56 macros are placed by hand with ``pnr/macro_columns.tcl``
(``MACRO_PLACEMENT_TCL`` for this build only), because the flow's macro
placement left a channel between them that the power grid could not cover
at 40% core utilization (PDN-0179), and rows too short to place every
instance at 30%. The macros of a column abut, two columns stand back to back
with their pins facing out, and each pair starts on the pitch of the M5
power straps, so that every macro has a VDD and a VSS strap over its power
pins and the channels between pairs are 21.4 um wide. Everything is computed
from the macro and core sizes. The release tree's cl_xor, with the record
queues of its stripe list reader, passes this way at 40%. Its worst hold is
0.6 ps at the fast corner, so it has little margin there.

cl_soft was laid out whole with two of its four slots and 128 of its 256
lanes (``SLOTS=2,LANES=128``, 35%, 174.5 x 174.5 um). It routed with no
violation after five passes of the detailed router, and setup is met at
both corners, but hold misses by 11.2 ps at the slow corner. The two failing
endpoints start at inputs: the removal check from ``rst_ni`` to
``u_load.u_slot_fifo.write_ptr_q[0]`` (-11.2 ps) and ``rd_data_i[54]`` into
``u_map.map_raw_q[54]`` (-7.5 ps). The slow corner's hold check launches an
input at the fast corner's earliest sink (151.1 ps), while the capturing
registers get the clock 229.7 to 380.6 ps after the edge at the slow corner.
That is the pessimism of the earlier port clock, which the current one
removes. Hold is met at the fast corner (+15.9 ps). Clock tree synthesis
added 6,484 hold buffers and global routing 22. The detailed router peaked
at 19.2 GB, far above the estimate of 18 GB for 60,000 cells, and took 1 h
45 min of the 165-minute run. cl_soft is listed with this figure after one
attempt. A second attempt, with the current port clock, needs the machine
nearly to itself for about three hours and has not been made.

Builds from earlier trees
^^^^^^^^^^^^^^^^^^^^^^^^^

These builds passed on earlier trees, with an earlier SDC that timed the
ports against the ideal clock edge with a minimum input delay of 200 ps and a
minimum output delay of 0 ps. They were not laid out again.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - macros
     - die (um)
     - insertion delay WC (earliest/latest)
     - insertion delay BC (earliest/latest)
     - worst setup WC
     - worst hold WC
     - worst setup BC
     - worst hold BC
     - routed nets
     - DRC
     - run time
     - result
   * - cl_ldpc_engine
     - ``cl_ldpc_lanes``, one lane group of 32 lanes (``LANES=32``),
       Z = 512 (earlier tree and SDC)
     - 28,435
     - 0
     - 97.1 x 97.1
     - not recorded
     - not recorded
     - 871.1
     - 54.8
     - 1,215.0
     - 26.4
     - 27,727
     - 0
     - 164 min on 4 cores
     - pass
   * - cl_sense
     - ``cl_sense_ingest``, Z = 512 (earlier tree and SDC)
     - 13,055
     - 0
     - 83.9 x 83.9
     - not recorded
     - not recorded
     - 74.2
     - 40.9
     - 261.6
     - 30.2
     - 12,254
     - 0
     - 38 min on 8 cores
     - pass

Builds not laid out
^^^^^^^^^^^^^^^^^^^

The other builds of ``pnr/units.txt`` have no layout yet. Most were taken
through the flow's synthesis on an earlier tree, with
``make pnr PNR_UNIT=<build> PNR_TARGET=synth``.

.. list-table::
   :header-rows: 1

   * - unit
     - builds
     - cells after the flow's synthesis
     - macros
     - what the builds leave out
     - tree
   * - cl_ldpc_engine
     - ``cl_ldpc_shifter`` whole (``LANES=256``, ``GROUPS=4``), Z = 256
       (``cl_ldpc_ctrl``, ``cl_ldpc_out`` and the half-size shifter are laid
       out). One attempt on the release tree, alone on the machine with 7
       threads, passed global routing, and detailed routing was killed when
       it reached the machine's 24 GB
     - 34,490
     - 0
     - the engine's own logic, which is wiring and one buffer
     - earlier
   * - cl_top
     - none
     - 73 of its own
     -
     - only the units are laid out
     - earlier

The split builds ``cl_sched_core`` and ``cl_soft_slots`` missed their port
budgets alone before placement (by 352.7 ps from ``cfg_i`` into the job queue
pushes and by 175.0 ps from ``tap_i`` to ``rd_gnt_o``), because their ports cut
paths that lie inside the unit. They were replaced by the whole units: cl_sched
at full size, which passes with the machine to itself, and cl_soft with two
slots and 128 lanes
(41,129 cells against 75,480 with two slots alone and 101,624 at the shipped
size, from the flow's synthesis on the release tree).

Gate level and reset
--------------------

``make gate-netlist UNIT=<unit>`` takes the unit through the flow's synthesis
at the testbench's Z, and ``make gate-smoke UNIT="<units>"`` builds the
top-level testbench at Z = 256 with those netlists in place of the RTL and
runs ``smoke`` (``GATE_TESTS`` names other runs). ``UNIT=all`` names every
unit, so only the cells of the top itself stay RTL. The cl_ldpc netlist
calls the lane group netlist, so ``UNIT`` must name ``cl_ldpc_lanes`` with
``cl_ldpc``.

The netlists run in Verilator with the platform's combinational cell models,
the macro models in ``syn/models`` and the edge-sampled flop models of
``pnr/gate_flops.sv``. We leave out the platform's own flop models, because
Verilator turns their primitives into writes made while the clock is high, one
after another, and a flop can then take the value its neighbour got on the
same edge. Verilator needs about 18 KB per cell, which puts the whole top as
one model over 20 GB. Each unit netlist is therefore built on its own into a
library behind a wrapper of the same name (``--lib-create``), and
``GATE_SPLIT=0`` builds one model instead. The largest library, cl_dmem's,
takes 4.0 GB and 20 minutes. The ``memory`` run cannot use the cl_xor netlist,
because it upsets bits in cl_xor's array by name.

``make gate-xreset UNIT=<build>`` starts a netlist from X in Icarus with every
input at zero, releases the reset after 8 cycles and checks 4 cycles later
(at 31,248 ps) that every control output is known. The netlist is the routed
``6_final.v`` of that layout build under ``PNR_WORK``, with its clock tree and
hold buffers, and its top is the build's top module in ``pnr/units.txt``, so
the RAM wrapper builds are checked as ``cl_ram_ecc_1r1w`` and ``cl_ecc_seen``.
``GATE_XRESET_NETLIST`` and ``GATE_XRESET_TOP`` name another netlist and top.
Control outputs are those whose name contains valid, ready, irq or interrupt,
those with en, enable, re, we, ren or wen as a whole word, and the strobes
listed for the build as ``GATE_XRESET_CONTROL_<build>`` in ``pnr/pnr.mk``.
The check fails if a port cannot be read, if the clock, the reset or a
control output is missing, if the run ends before the check, or if an output
is not reported.
``make gate-xreset-selftest`` runs each of these cases on the small netlists
in ``dv/tests/cases/xreset``. ``UNIT=cl_top`` checks the whole netlist, which
is the flow's synthesis of the top's own cells with every unit netlist.

.. list-table::
   :header-rows: 1

   * - check
     - netlist
     - result
     - make target
     - tree
   * - top-level ``smoke``, Z = 256
     - every unit from the flow's synthesis at Z = 256 (cl_dmem 194,499
       cells, cl_ldpc 133,426 with 16 instances of the 54,529-cell lane
       group, cl_post 95,176, cl_soft 101,624, cl_sched 64,745, cl_sense
       61,706, cl_xor 31,197, cl_axi 16,564, cl_regs 16,339, cl_vref 5,601),
       the top's own cells in RTL
     - passed, with 194 checks and 1 completion equal to the model in every
       field, its payload delivered
     - ``make gate-smoke UNIT=all``
     - release
   * - top-level ``errors``, Z = 256
     - the same
     - passed, with 1,979 checks and 24 completions equal to the model
     - ``make gate-smoke UNIT=all GATE_TESTS="errors:1"``
     - release
   * - reset from X
     - the whole top at Z = 256: the flow's synthesis of the top's own 61
       cells and every unit netlist, cl_soft at its shipped size
       (1,156,706 cells, 456 macros)
     - 13 of 13 control outputs known. Icarus took 300 s and 12.3 GB to
       compile and 140 s and 4.6 GB to run
     - ``make gate-xreset UNIT=cl_top``
     - release
   * - reset from X
     - cl_soft at its shipped size, Z = 256 (101,564 cells, 60 macros)
     - 9 of 9 control outputs known. Icarus took 57 s and 1.1 GB to compile
       and 43 s to run
     - ``make gate-xreset UNIT=cl_soft GATE_XRESET_NETLIST=<1_2_yosys.v>``
     - release
   * - the reset check's own cases
     - the small netlists of ``dv/tests/cases/xreset``
     - each case passes or fails as it should
     - ``make gate-xreset-selftest``
     - release
   * - top-level ``xor``, Z = 256
     - every unit netlist of an earlier tree (1,158,133 cells, 456 macros)
     - passed in 863 s, with 5,624 checks, 98 XOR member decodes and 8
       rebuilt payloads
     - ``make gate-smoke UNIT=all GATE_TESTS="xor:1"``
     - earlier
   * - top-level ``smoke``, Z = 512
     - routed cl_vref (``6_final.v`` of ``make pnr``, 6,531 cells and 21
       macros with its clock tree and hold buffers), every other unit in RTL
     - passed, with 192 checks and 1 completion equal to the model
     - ``make gate-smoke UNIT=cl_vref GATE_Z=512 GATE_NETLIST=<6_final.v>``
     - release
   * - top-level ``valley``, Z = 512
     - the same
     - passed, with 8,160 checks and 8 completions equal to the model, after 8
       valley decodes of which 5 delivered their payload
     - ``make gate-smoke UNIT=cl_vref GATE_Z=512 GATE_NETLIST=<6_final.v>
       GATE_TESTS="valley:1"``
     - release

The netlists of the release rows took 49 minutes in the flow's synthesis and
32 minutes to verilate and compile, one after another, on a machine shared
with layouts. An earlier form of ``make gate-netlist`` gave
cl_soft the two-slot parameters of its layout build (75,480 cells), because an
empty parameter list took those of the build of the same name in
``pnr/units.txt``. Units are now synthesized at their defaults, and the
``smoke``, ``errors`` and whole-top reset rows above are from runs with cl_soft at its shipped
size, synthesized again on the release tree (10 minutes), beside the other
unit netlists, whose RTL is the same logic.

Of the routed netlists, only cl_vref's has run in the top-level testbench.
Its library took 22 s to verilate and compile, and the Z = 512 testbench 500 s
to build. We added the ``valley`` run because ``smoke`` makes no valley
decode, and it took about 9 minutes.

The reset check has run on the routed netlist of every release-tree build
whose layout finished but cl_ldpc_shifter (below), and all of them passed.
Cell counts leave out taps, fillers and decaps and give the macros apart. No
check took Icarus more than 6 s and 0.75 GB to compile or 5 s to run
(cl_sched).

.. list-table::
   :header-rows: 1

   * - build
     - routed netlist
     - control outputs checked
     - known after reset
     - make command
   * - cl_vref
     - 6,288 cells, 21 macros
     - 3
     - 3
     - ``make gate-xreset UNIT=cl_vref``
   * - cl_descr
     - 8,029 cells
     - 1
     - 1
     - ``make gate-xreset UNIT=cl_descr``
   * - cl_post_count
     - 3,099 cells
     - 1 (``done_o``)
     - 1
     - ``make gate-xreset UNIT=cl_post_count``
   * - cl_post_crc
     - 3,648 cells
     - 1 (``done_o``)
     - 1
     - ``make gate-xreset UNIT=cl_post_crc``
   * - cl_dmem_dispatch
     - 13,607 cells, 2 macros
     - 10, with ``abort_ack_o``, ``bank_loading_o`` and ``bank_decoding_o``
     - 10
     - ``make gate-xreset UNIT=cl_dmem_dispatch``
   * - cl_dmem_emem_app
     - 11,435 cells, 8 macros
     - 2 (``corrected_o``, ``uncorrected_o``)
     - 2
     - ``make gate-xreset UNIT=cl_dmem_emem_app``
   * - cl_dmem_emem_sign
     - 9,478 cells, 15 macros
     - 2 (``corrected_o``, ``uncorrected_o``)
     - 2
     - ``make gate-xreset UNIT=cl_dmem_emem_sign``
   * - cl_dmem_emem_min
     - 8,672 cells, 5 macros
     - 2 (``corrected_o``, ``uncorrected_o``)
     - 2
     - ``make gate-xreset UNIT=cl_dmem_emem_min``
   * - cl_dmem_emem_seen
     - 676 cells
     - 2 (``corrected_o``, ``uncorrected_o``)
     - 2
     - ``make gate-xreset UNIT=cl_dmem_emem_seen``
   * - cl_regs
     - 27,657 cells, 24 macros
     - 11
     - 11
     - ``make gate-xreset UNIT=cl_regs``
   * - cl_xor
     - 52,176 cells, 56 macros
     - 8, with ``inject_done_o`` and ``abort_ack_o``
     - 8
     - ``make gate-xreset UNIT=cl_xor``
   * - cl_dmem_emem_q
     - 13,561 cells, 9 macros
     - 2 (``corrected_o``, ``uncorrected_o``)
     - 2
     - ``make gate-xreset UNIT=cl_dmem_emem_q``
   * - cl_ldpc_ctrl
     - 10,464 cells
     - 12, with ``idle_o``, ``done_o``, ``app_read_o``, ``q_pop_o`` and
       ``stall_o``
     - 12
     - ``make gate-xreset UNIT=cl_ldpc_ctrl``
   * - cl_soft (``SLOTS=2,LANES=128``)
     - 48,514 cells, 18 macros
     - 9, with ``inject_done_o``
     - 9
     - ``make gate-xreset UNIT=cl_soft``
   * - cl_soft_load
     - 24,825 cells
     - 5
     - 5
     - ``make gate-xreset UNIT=cl_soft_load``
   * - cl_sched_abort
     - 16,419 cells
     - 6, with ``request_o``, ``timeout_o``, ``open_o``, ``sent_o`` and
       ``done_request_o``
     - 6
     - ``make gate-xreset UNIT=cl_sched_abort``
   * - cl_ldpc_out
     - 24,918 cells
     - 9, 6 of them named for the build
     - 9
     - ``make gate-xreset UNIT=cl_ldpc_out``
   * - cl_sched_queues
     - 20,751 cells
     - 1
     - 1
     - ``make gate-xreset UNIT=cl_sched_queues``
   * - cl_sense_hist
     - 1,462 cells, 6 macros
     - 4
     - 4
     - ``make gate-xreset UNIT=cl_sense_hist``
   * - cl_post_buffer
     - 27,956 cells, 10 macros
     - 4, 3 of them named for the build
     - 4
     - ``make gate-xreset UNIT=cl_post_buffer``
   * - cl_sched
     - 72,056 cells, 8 macros
     - 18, with ``idle_o``
     - 18
     - ``make gate-xreset UNIT=cl_sched``
   * - cl_sense_jobs16
     - 37,675 cells, 7 macros
     - 14
     - 14
     - ``make gate-xreset UNIT=cl_sense_jobs16``
   * - cl_sense_ingest
     - 13,420 cells
     - 11, 2 of them named for the build
     - 11
     - ``make gate-xreset UNIT=cl_sense_ingest``
   * - cl_axi_rd_buffer
     - 7,092 cells, 4 macros
     - 1
     - 1
     - ``make gate-xreset UNIT=cl_axi_rd_buffer``
   * - cl_post_syndrome
     - 38,042 cells
     - 1 (``done_o``)
     - 1
     - ``make gate-xreset UNIT=cl_post_syndrome``
   * - cl_post_out
     - 41,066 cells, 10 macros
     - 8
     - 8
     - ``make gate-xreset UNIT=cl_post_out``
   * - cl_soft_map
     - 42,321 cells
     - 2
     - 2
     - ``make gate-xreset UNIT=cl_soft_map``

The netlists of cl_vref, cl_descr, cl_dmem_dispatch, cl_dmem_emem_q,
cl_dmem_emem_sign, cl_regs, cl_ldpc_ctrl, cl_soft_load, cl_sched_abort,
cl_ldpc_out, cl_sched_queues, cl_sense_hist, cl_post_buffer,
cl_post_crc, cl_post_count, cl_dmem_emem_min, cl_dmem_emem_seen, cl_sched,
cl_sense_jobs16, cl_sense_ingest, cl_axi_rd_buffer, cl_xor,
cl_post_syndrome, cl_post_out and cl_soft_map come from their layouts with the current port clock, and the others from those with
the earlier one. cl_soft, cl_ldpc_out, cl_post_buffer, cl_post_out and
cl_sense_ingest are the routed netlists of builds with timing misses (see
Layout). cl_ldpc_shifter has no valid, ready, enable or interrupt output, so
the check has nothing to look at and stops with an error there. The two outputs of cl_ecc_seen are its inputs gated by a
first-report flag, so with the inputs at zero they are known whatever its
state, and that row tells us nothing about its reset.

The routed cl_sched_abort of the tree before its watchdog age flag passed
the check as well (16,006 cells, 6 of 6 control outputs known).

After reset only outputs outside the check stay X. At cl_top these are data,
address and payload bits (``m_axi_wdata_o``, ``m_axi_wlast_o`` and
``sense_req_o``). In the routed builds they are the read data of the RAM
wrappers, ``keystream_o`` of cl_descr, and payloads that go with a valid in
cl_vref, cl_dmem_dispatch, cl_regs (the descriptor and the history request)
and cl_xor (the rebuild beat and ``rebuild_error_o``), and in cl_soft and
cl_soft_load the read requests, the bank writes and the slot FIFO's head
(``slot_error_o`` among them), each with its valid low. The 1-bit ones
(``hist_req_write_o`` of cl_regs and ``rebuild_error_o`` of cl_xor, and
``m_axi_wlast_o`` of cl_axi on an earlier tree) each belong to a request
whose valid is low at the check.

CI time
-------

The aim for ``.ci/run`` is 30 minutes and the limit 120, on a machine that
may have only two cores, so the CPU time of ``make ci`` is what counts. The
``ci`` target lists its longest chains first (the Z = 512 top-level build and
runs, the coverage build with the Z = 256 top-level runs, the Z = 512 engine
build and runs, and ``make elab``) so that ``make -j`` starts them early.
Every build writes its wall, user and system seconds to ``build.time`` in its
folder, and every top-level, engine and coverage run to a ``.time`` file
beside its log.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time
     - CPU time
   * - ``.ci/run`` on the release tree, 8 cores of an idle machine, 90% of
       the compiles ccache hits, empty ``HOME``
     - passed, with the same results as the run below
     - 8 min 12 s
     - 2,006 s (33 min)
   * - ``.ci/run`` on the release tree, 4 cores (``OMP_NUM_THREADS=4``, which
       ``nproc`` follows) of an 8-core machine shared with two layouts,
       every compile a ccache hit, empty ``HOME``
     - passed: lint, elab, the unit and top-level tests (7 of 7 runs at
       Z = 512, 25 of 25 at Z = 256), 16 of 16 proofs, coverage 98.54% of
       lines and 97.09% of branches with 7 of 7 cover points, 27 of 27
       planted faults killed
     - 15 min 14 s
     - 2,261 s (38 min)
   * - ``.ci/run`` on the same RTL before the coverage point of the XOR
       command was moved, the same machine and cores, 18% of the compiles
       ccache hits
     - failed at the coverage stage on that cover point, so the planted
       faults did not run
     - 11 min 42 s
     - 2,634 s (44 min)
   * - ``.ci/run`` on an earlier tree, 4 cores (``taskset -c 0-3``) of a
       machine shared with two layouts, cold ccache, empty ``HOME``
     - passed: lint, elab, the unit and top-level tests (7 of 7 runs at
       Z = 512, 24 of 24 at Z = 256), 15 of 15 proofs, coverage 98.65% of
       lines and 97.22% of branches with 7 of 7 cover points, 27 of 27
       planted faults killed
     - 31 min 58 s
     - 5,126 s (85 min)
   * - ``.ci/run`` on an earlier tree, before the engine testbench went to
       ``-O1``, beside two layouts in detailed routing
     - passed (23 runs at Z = 256, 14 proofs)
     - 42 min 37 s
     - 6,465 s (108 min)

The release run's CPU time is well under the 75 minutes that keep a
two-core machine near 33 minutes, but every compile hit the cache. The
earlier tree's run, with a cold cache, took 85 minutes, over that figure.
All runs shared the machine with layouts of 4 threads each, and an idle
machine was not available. The stages below were made cheaper, measured one at a time with
``nice -n 10`` on the same shared machine (CPU seconds, user and system).

.. list-table::
   :header-rows: 1

   * - stage
     - before
     - after
     - change
   * - ``make tb-vref``
     - 87 s
     - 73 s
     - testbench C++ at ``-O1``
   * - ``make tb-xor``, ``make tb-sched``
     - 129 s, 100 s
     - 93 s, 60 s
     - testbench C++ at ``-O0``, because their runs take seconds
   * - ``make tb-top-reduced``
     - 871 s
     - 640 s
     - testbench C++ at ``-Og`` instead of ``-O1``
   * - ``make mutants`` (3 jobs)
     - 1,009 s
     - 722 s
     - planted copies built at ``-Og``, the engine testbench stopping at the
       first failed decode, and the build folder left out of the copies

Moving the engine's directed runs to a Z = 256 build was measured and would
cost 64 s more than it saves (275 s to build against 210 s saved on the
runs), so they stay at Z = 512.

After the release run the C++ of the Z = 512 engine testbench went from
``-O2`` to ``-O1``. We built both levels from an empty build folder without
ccache and ran the whole engine list on each, one after the other, with
``nice -n 10`` and ``make -j2``. Layouts and other builds kept the load
average of the 8-core machine between about 9 and 21 during both, which
inflates the figures (the before column is higher than the same stage in the
release run), so only the difference within the row should be read. Every
run wrote the same log at both levels apart from the simulator's own time
report, and that includes the cycle counts of the ``perf`` run.

.. list-table::
   :header-rows: 1

   * - stage
     - before
     - after
     - change
     - make target
   * - Z = 512 engine build and its 12 runs
     - 694 s and 894 s (1,588 s)
     - 460 s and 773 s (1,233 s)
     - testbench C++ at ``-O1`` instead of ``-O2``
     - ``make tb-engine``

At ``-O1`` the runs were not slower than at ``-O2`` on this machine (the
``random:1`` run took 175 s against 198 s), so the lower level saves the
build time and costs nothing at run time. Compiling the two proof harness
simulations (``make formal-sim formal-sim-block``) at ``-O0`` was measured
twice and gave 66 s against 58 s and then 51 s against 55 s, which is no
saving, so they keep Verilator's default level.

The parts below come from the build and run time files of the earlier
tree's run in the first table (4 cores, ccache). The last row is the rest of its total.

.. list-table::
   :header-rows: 1

   * - part of ``make ci``
     - CPU time
     - make target
   * - Z = 512 top-level build and its 7 runs
     - 607 s and 541 s
     - ``make tb-top-ci``
   * - coverage build and its 12 runs, 5 of them runs of the CI list
     - 412 s and 617 s
     - ``make coverage``
   * - the other 18 Z = 256 runs of the CI list, on the coverage build
     - 412 s
     - ``make tb-top-ci``
   * - Z = 512 engine build and its 12 runs, at ``-O2``
     - 579 s and 750 s
     - ``make tb-engine``
   * - builds without XOR and without history at Z = 256, and their 8 runs
     - 542 s and 138 s
     - ``make tb-top-reduced``
   * - planted-fault builds of the top-level and engine testbenches
     - 515 s
     - ``make mutants``
   * - elaboration in Yosys (218 s of it in ``check``)
     - 391 s
     - ``make elab``
   * - Verilator lint of the three builds, as Verilator reports it
     - 142 s
     - ``make lint-verilator``
   * - cl_vref and cl_xor testbench builds
     - 99 s
     - ``make tb-vref``, ``make tb-xor``
   * - the rest: slang lint, proofs, code table check, model tests, unit
       testbench runs, the scheduler testbench and the planted-fault runs
     - about 720 s
     - ``make lint-slang``, ``make formal``, ``make code-check``,
       ``make model-test``, ``make tb-sched``, ``make mutants``

The earlier tree's run took 1,339 s less CPU time than the run before it, more than
the engine change alone saved, so part of the difference is the load beside
it. Two further level changes were not measured, because the machine was too
loaded to finish them: the Z = 512 top-level build at ``-Og`` instead of
``-O1`` (a cheaper build against slower runs) and the coverage build at
another level.

In the earlier tree's run ccache counted every compiler call as cacheable,
and 59 of the 316 hit. A hit needs the same file compiled with the same
flags. The generated code of every build differs within one run, so from a
cold cache only the Verilator runtime and the C model sources hit, while a
second run of the same RTL hits on every call, as the release run did after
two runs of the same RTL on that machine.

Planted-fault stage
-------------------

The faults, the tests that catch them and the rules for a kill are described
in the verification document (Planted faults). In CI the stage runs last,
after every other stage has passed, with the rows of the units in
``MUTANT_UNITS_CI``, as many jobs as make was given and a 600 s limit per
run. Of the 30 rows of ``dv/mutants/mutants.tsv``, 27 run. M12 was proved
equivalent with eqy, and the survivors M06 and M23 are waived with their
reasons in the table. On the release tree all 27 were killed
(``make ci``, 242 s of wall time with 4 jobs).

What was not run
----------------

The whole design has never been laid out, and some builds of
``pnr/units.txt`` have no layout with the current SDC or none at all (see
Layout). The builds from earlier trees were not laid out again. The whole
design was not synthesized again after the boundary registers of cl_regs,
cl_sched, cl_sense, cl_soft and cl_xor went in, only those units alone. The top-level runs on the
RAM macro models (``TB_TOP_MACROS=1``) and the gate-level ``xor`` run were not
repeated on the release tree.

The gate-level runs use the flow's synthesized netlists, without clock tree or
hold buffers, in 2-state Verilator. Only cl_vref has run top-level tests as a
routed netlist (``smoke`` and ``valley``). The reset check has run on the
routed netlists of the release tree listed under Gate level and reset, and
not on builds without a layout.
