Timing and area
===============

Bharal-RTU is synthesized for ASAP7 at 400 MHz, a period of 2,500 ps, and timed for setup at the slow
corner (SS, RVT cells). The RAM wrappers (``rtl/common/bhr_ram_*``) place every array over 4,096 bits on
the platform's fakeram and fakeregfile macros. Both shipped builds synthesize at full size within the
flow's 4,096-bit memory limit, with 205 macros in the full build and 45 in the sort-only build.

The block does not close 400 MHz. Synthesis's own figure meets the clock by 5 ps in the full build and
misses it by 22 ps in the sort-only build, the netlist as written misses it by 278 ps in the full build and
by 74 ps in the sort-only build, and neither build has been laid out. The paths that still fail are
listed below.

Running synthesis
-----------------

``make synth`` synthesizes both builds (``rtl/bhr_full.f`` and ``rtl/bhr_sort.f``) and every unit that has a
lint harness, then prints one line of figures per target. You can run one target with
``make synth-<target>``, such as ``make synth-full``, ``make synth-sort`` or ``make synth-sched``.
``SYNTH_THREADS`` sets the threads (the figures below were measured with 4). A unit is read through its lint
harness in ``dv/<unit>``, which gives it flat ports. The key and context harnesses hold both builds, so their
figures are the sum of two instances. Units that come in two builds by a parameter (``bin``, ``hit``,
``mem``) are synthesized once per build.

The netlist, log and reports of each target are placed in ``build/syn/synth/<target>``, and
``tools/README.rst`` lists the reports. A target fails if synthesis fails, if a constraint is not applied,
or if an array of more than ``SYNTH_MEMORY_MAX_BITS`` (4,096, the flow's limit) is built from flops.

Constraints
-----------

The top and every unit read the same constraints, ``syn/bhr_top.sdc``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps, with 50 ps of uncertainty
   * - Data inputs
     - arrive at 1,500 ps (maximum) and 50 ps (minimum)
   * - Outputs
     - are due 1,500 ps (maximum) and 50 ps (minimum) before the next edge
   * - ``rst_n``
     - arrives at 500 ps (maximum) and 50 ps (minimum)

Logic outside the block takes 60% of the cycle, so a path from a top port keeps 40% of it, less the
uncertainty. The reset is synchronous but is not buffered before placement, so it is timed as data that
arrives a fifth into the cycle. A unit's ports are timed as if they were ports of the top, so a path from a
unit input straight to a unit output (a ready that depends on a valid, an event that copies a configuration
bit) has no time at all in ``make synth-<unit>`` and always fails there.

Unit budgets
~~~~~~~~~~~~

The budgets above hold at the top's ports. Between two units the cycle is split between the unit that
drives a signal and the unit that receives it, as the table gives. A unit output that would need more than
the feed-through budget from a unit input gets a register on one side.

.. list-table::
   :header-rows: 1

   * - Path inside a unit
     - Budget
   * - Register to a unit output
     - 950 ps after the clock edge, as for a top output
   * - Unit input to a unit output (a valid, ready or take through a few gates)
     - 250 ps
   * - Unit input to a register
     - 1,450 ps, counted from the input's arrival at 1,000 ps

An output therefore reaches the next unit by 1,000 ps, including the wire, and a path between registers of
two units fits the cycle less the uncertainty. A feed-through output may only feed a unit that registers it
within 1,200 ps, and be driven by a unit output that leaves its register within 700 ps, so that the chain
still fits. Because ``make synth-<unit>`` times every unit port with the top's budget, its reports show each
unit input to register path 500 ps later than the unit budget, and every feed-through as failing. The delay
of such a path inside the unit is its arrival at the endpoint less the 1,500 ps input delay. Whether the units
around a feed-through keep their side of the budget is checked only by synthesis of a whole build, where
these paths lie between registers.

The traversal scheduler registers every input before it reaches slot state, a queue or an address adder,
and drives every output from a register through at most a few gates. Its inputs therefore need only arrive
1,000 ps before the edge, and its outputs are valid 1,000 ps after it, as the shared constraints assume. The
one path from an input to an output is ``head_count`` to ``take``: a 5-bit comparison with the offer
registered in the previous cycle and two ANDs, which the layout estimate of ``make synth-sched`` puts at
163 ps with the port's buffer. The scheduler's budget for that path is 200 ps, so the bin
manager must produce ``head_count`` from its registers and take ``take`` into its registers within the
other 2,250 ps, less the uncertainty.

Slack figures
-------------

Synthesis gives slack in three ways, and the tables show all three.

- Its own worst slack is the lower of its layout estimate and a timing of the netlist without wires.
- The layout estimate times each path with the buffers, wires and clock tree that layout is expected to
  add. The tables give its worst path between registers.
- The netlist timed as written, with wires by fan-out and without the buffers that layout adds, is the most
  pessimistic of the three. The tables give its worst slack, its worst slack between registers, and the
  number of endpoints that fail in all and between registers.

A path counts as closed here only if it meets the clock on the netlist as written. The layouts of the FP32
adder and an earlier ray setup met the clock by more than the netlist figure for the same netlist, so some
of the netlist failures below may close in layout, but that was seen on two small blocks and is no rule.

Whole builds
------------

Slacks are in ps at the slow corner. Area is in square micrometres and counts the macros. Registers are
flops and do not count the macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 998,266
     - 483,851
   * - Registers
     - 193,893
     - 68,724
   * - Macros
     - 205
     - 45
   * - Area
     - 214,656
     - 114,742
   * - Worst slack, synthesis's own
     - 5
     - -22
   * - Estimate, register to register
     - 7
     - 80
   * - Netlist, worst slack
     - -278
     - -74
   * - Netlist, register to register
     - -278
     - -54
   * - Failing endpoints, in all and between registers
     - 683, 676
     - 19, 5
   * - Run time with 4 threads on a shared machine
     - 8 min 21 s
     - 5 min 16 s

In neither build does synthesis build a memory of more than 4,096 bits from flops, so both pass the layout
flow's memory limit. The bin manager's link arrays are registers by design (see Arrays). By the layout
estimate the latest paths of both builds end at top outputs. In the full build they are ``rst_n`` to
``irq`` (5 ps), then a path of the hit unit between registers (``tri_q_valid`` to the update stage's
``s1_within``, 7 ps) and ``ctx_select_q`` of the context manager through the ring-pointer check to
``pslverr`` (9 ps). In the sort-only build the path to ``pslverr`` is the latest (-22 ps).

Units
-----

Each row was measured by the ``make`` target in its second column. ``make synth`` runs every one of them
and both builds, in about 16 minutes with 4 threads. Slacks are in ps, and area is
in square micrometres. A unit's worst slack is mostly that of a port path (see below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Target
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack, own
     - Estimate, register to register
     - Netlist, worst
     - Netlist, register to register
     - Failing endpoints, in all and between registers
   * - Context manager, both builds
     - ``make synth-ctx``
     - 43,776
     - 11,019
     - 0
     - 6,276
     - 28
     - 274
     - -137
     - 275
     - 137, 0
   * - Key generator, both builds
     - ``make synth-key``
     - 57,239
     - 13,808
     - 18
     - 9,922
     - -649
     - 249
     - -663
     - 121
     - 12, 0
   * - Bin manager, full build
     - ``make synth-bin_full``
     - 165,585
     - 27,094
     - 16
     - 46,656
     - -601
     - 90
     - -608
     - 157
     - 26, 0
   * - Bin manager, sort-only build
     - ``make synth-bin_sort``
     - 435,984
     - 54,463
     - 32
     - 104,661
     - -99
     - 38
     - -805
     - 278
     - 26, 0
   * - Bin manager, small sizes of the formal harness
     - ``make synth-bin_small``
     - 37,276
     - 10,521
     - 0
     - 5,541
     - -584
     - 431
     - -589
     - 777
     - 25, 0
   * - Traversal scheduler
     - ``make synth-sched``
     - 256,419
     - 53,361
     - 48
     - 49,975
     - -112
     - 43
     - -634
     - -12
     - 8, 2
   * - Node cache
     - ``make synth-ncache``
     - 111,487
     - 26,874
     - 36
     - 31,208
     - 5
     - 50
     - 117
     - 121
     - 0, 0
   * - Box tester
     - ``make synth-box``
     - 157,098
     - 23,898
     - 28
     - 27,189
     - 32
     - 32
     - -127
     - -127
     - 121, 121
   * - Triangle tester
     - ``make synth-tri``
     - 111,045
     - 19,561
     - 28
     - 22,139
     - 11
     - 11
     - -73
     - -73
     - 4, 4
   * - Instance transformer
     - ``make synth-inst``
     - 71,898
     - 16,009
     - 20
     - 13,933
     - 8
     - 45
     - 77
     - 77
     - 0, 0
   * - Hit unit, full build
     - ``make synth-hit_full``
     - 75,358
     - 16,029
     - 20
     - 16,061
     - -606
     - 40
     - -612
     - 323
     - 3, 0
   * - Hit unit, sort-only build
     - ``make synth-hit_sort``
     - 9,820
     - 393
     - 0
     - 836
     - -600
     - none listed
     - -603
     - 1,693
     - 3, 0
   * - Memory port, full build
     - ``make synth-mem_full``
     - 2,979
     - 710
     - 0
     - 400
     - -588
     - none listed
     - -592
     - 1,464
     - 3, 0
   * - Memory port, sort-only build
     - ``make synth-mem_sort``
     - 12,696
     - 2,381
     - 4
     - 2,804
     - -641
     - 159
     - -650
     - 177
     - 60, 0
   * - Ray setup
     - ``make synth-setup``
     - 34,334
     - 7,608
     - 0
     - 5,172
     - 153
     - 153
     - 24
     - 24
     - 0, 0
   * - FP32 library harness
     - ``make synth-fp``
     - 9,075
     - 1,273
     - 0
     - 1,322
     - -767
     - 236
     - -789
     - 119
     - 148, 0

Paths that miss the clock
-------------------------

The tables group the failing endpoints of the netlist as written by cause. Synthesis trades the time that
its estimate leaves for area, so these figures move between runs of nearly equal RTL. The box tester's
bracket stage, for example, missed by 202 ps and 251 ps in two other runs of the full build with the same
box tester, and by 278 ps in the run below.

.. list-table:: Full build, ``make synth-full``
   :header-rows: 1

   * - Cause
     - Path
     - Worst slack
     - Endpoints
   * - Box tester bracket stage
     - ``u_span_pipe`` to ``widen_near_in`` and ``widen_far_in``
     - -278
     - 394
   * - Box tester clip stages
     - ``reduce_near`` to ``clip_entry`` and ``reduce_far`` to ``clip_exit``
     - -114
     - 107
   * - Instance transformer
     - the last stage of its ray setup's reciprocal (``u_setup.u_rcp_x``), the issue state's row select into
       the first stage of the transform multipliers (``issue_state`` to ``u_dir_mul`` and ``u_org_mul``), and
       the origin offset adder's normalize stage
     - -107
     - 51
   * - FP32 stages in the box tester
     - the slab subtraction's alignment and normalize stages (``g_diff_child[*]...u_sub``)
     - -106
     - 69
   * - FP32 stages in the triangle tester
     - the vertex subtraction's normalize stage (``g_rel_vertex[*]...u_sub``)
     - -77
     - 25
   * - FP32 stages in the key generator
     - the origin adders' alignment stage (``add_org`` and ``add_neg_min`` to ``g_add[*].u_add.s1_aligned``)
     - -55
     - 24
   * - APB read
     - ``paddr`` and ``psel`` to ``read_data_q`` of the context manager
     - -43
     - 7
   * - FP32 stages of the ray setup in the scheduler's admission
     - the reciprocal's last stage (``u_admit.u_setup.u_rcp_x``, ``u_rcp_y``)
     - -26
     - 6

.. list-table:: Sort-only build, ``make synth-sort``
   :header-rows: 1

   * - Cause
     - Path
     - Worst slack
     - Endpoints
   * - APB read
     - ``paddr`` to ``read_data_q`` of the context manager
     - -74
     - 14
   * - FP32 stage in the key generator
     - a multiplier's first stage (``g_mul[2].u_mul``, ``s1_part`` to ``s2_product``)
     - -54
     - 3
   * - Packet writer fault record
     - ``error_q_ctx`` of the writer to the address of its ``fault`` record (the ring base and size selected
       by context, then the entry address)
     - -17
     - 2

Between registers, the unit runs fail only in the box tester (the bracket, widening and clip stages and a
slab subtraction, -127 ps at 121 endpoints), the triangle tester (a plane subtraction into the edge
multipliers, -73 ps at 4 endpoints) and the scheduler (the refill issue slot into its read address buffer,
-12 ps, and the ray setup's reciprocal, -1 ps). The other failing endpoints of the unit runs are port paths,
timed with the top's budget as Constraints explains. The table gives the worst of each and the delay inside
the unit. Every one is within the unit budgets but ``flush`` to ``flush_busy`` in the sort-only bin manager,
which takes 255 ps against the 250 ps of a feed-through. No port path fails in the node cache, box tester,
triangle tester, instance transformer or ray setup.

.. list-table:: Port paths of the unit runs
   :header-rows: 1

   * - Unit
     - Path
     - Worst slack
     - Inside the unit
   * - ctx
     - the memory port's ``publish_*`` and ``mem_fault_valid`` and the ring's ``ring_wptr`` to the in-flight
       counts, fault counts and ring gaps (input to register)
     - -137
     - 1,057 ps
   * - key
     - ``ray_data`` and ``init_done`` to the ``accept_*`` events, ``ray_ready`` and ``perf_intake_stall``
       (feed-through)
     - -663
     - 113 ps
   * - bin, full build
     - ``flush`` to ``flush_busy``, ``ctx_abort`` to ``head_count`` and ``pkt_ready`` to ``perf_packet``
       (feed-through), and ``ray_valid`` to the intake's ``room`` (input to register)
     - -608, -28
     - 58 ps, about 950 ps
   * - bin, sort-only build
     - the same paths
     - -805, -11
     - 255 ps, about 930 ps
   * - hit
     - ``source_valid`` to ``source_ready`` (feed-through)
     - -612
     - 62 ps
   * - mem
     - the valid-to-ready feed-throughs of the fill, spill and refill ports
     - -592
     - 42 ps
   * - mem, sort-only build
     - ``pkt_data`` and ``pkt_valid`` to ``pkt_take`` and ``pkt_ready`` (feed-through), and ``ring`` and
       ``ring_rptr`` to the writer's room, next-address and fault registers (input to register)
     - -650, -160
     - 100 ps, about 1,080 ps
   * - sched
     - ``head_count`` to ``take`` (feed-through), and ``pkt_valid`` to the admission order count (input to
       register)
     - -634, -87
     - 84 ps, about 1,010 ps
   * - fp
     - the inputs to the first stages of the multiplier, the adder and the reciprocal, and ``a`` to
       ``widened`` through the combinational widening. The library is meant to sit behind registers
       where it is used, so these paths belong to the harness.
     - -789
     - 239 ps

The delay inside the unit is the slack's distance from the budget the shared constraints leave: a
feed-through has -550 ps before any gate, and an input-to-register path about 920 ps.

Arrays
------

The RAM wrappers place an array on macros when it holds more than 4,096 bits and the build defines
``BHR_USE_MACROS``, which ``make synth`` does. Each wrapper tiles the array with the macro whose tiling
has the smallest footprint. Arrays of up to 4,096 bits stay in flops.

.. list-table:: Macros, from the netlists of ``make synth-full`` and ``make synth-sort``
   :header-rows: 1

   * - Array
     - Macro
     - Full build
     - Sort-only build
   * - Bin manager ray store, two banks
     - ``fakeram7_256x256``
     - 8
     - 16
   * - Bin manager free lists
     - ``fakeregfile_128x64``
     - 8
     - 16
   * - Node cache data, two banks
     - ``fakeram7_256x256``
     - 4
     -
   * - Node cache tags, two banks
     - ``fakeregfile_64x64``
     - 4
     -
   * - Node cache MSHR requests
     - ``fakeregfile_128x64``
     - 4
     -
   * - Node cache box queues, two banks
     - ``fakeregfile_32x46``
     - 24
     -
   * - Scheduler stacks (box and leaf), groups, cursors and notes
     - ``fakeregfile_128x64``
     - 48
     -
   * - Ray copies in the box tester, triangle tester and instance transformer
     - ``fakeregfile_128x64``
     - 44
     -
   * - Hit unit candidate, result, hit and tie RAMs
     - ``fakeregfile_128x64``
     - 20
     -
   * - Packet writer tags
     - ``fakeregfile_128x64``
     -
     - 4
   * - Intake queues of the key generator, box tester, triangle tester and instance transformer
     - ``fakeregfile_32x46``
     - 41
     - 9
   * - Total
     -
     - 205
     - 45

Two arrays over the limit are flops by design, because they need more write ports than a macro has.
The bin manager keeps its link arrays in registers: the next pointers (1,024 by 10 bits, 10,240 in all, and
2,048 by 11 bits, 22,528, in the sort-only build) and the packet sizes beside them (5,120 and 10,240 bits).
In one cycle they take an append and up to three link writes (four in the sort-only build), and the drain
reads a pointer and a size. The PDK's macros have one port (fakeram) or one read and one write port
(fakeregfile), so a macro would hold releases back, and releases must never wait. Each entry is written by
a register of its own, so synthesis builds the arrays as registers and the memory limit does not apply to
them.

.. list-table:: The bin manager's link arrays alone (``bhr_bin_chain``, with the chains and the drain)
   :header-rows: 1

   * - Target
     - Cells
     - Registers
     - Area
     - Area of the arrays' registers
     - Estimate, register to register
     - Netlist, register to register
   * - ``make synth-bin_chain_full``
     - 93,540
     - 17,251
     - 13,324
     - 4,479 (15,360 bits)
     - 32
     - 591
   * - ``make synth-bin_chain_sort``
     - 228,028
     - 34,706
     - 31,066
     - 9,555 (32,768 bits)
     - 203
     - 327

The arrays' register area is their bit count times the area of the register cell that synthesis chose
(``DFFHQNx1``, 0.2916 square micrometres). They are about 2% of the area of ``make synth-full`` and
8% of that of ``make synth-sort``.

The largest memories that synthesis builds from flops in the full build are the node cache's fill buffer
(32 by 128 bits, a RAM wrapper at exactly the limit) and its MSHR next-slot links (256 by 8 bits, with 260
write ports). ``memories.rpt`` of each target lists every memory that synthesis built from flops.

Layout
------

``make pnr`` takes one unit, ``PNR_UNIT`` (``fp_add`` by default, the FP32 adder ``bhr_fp_add`` with its
own ports), from its synthesized netlist through the OpenROAD flow with ``syn/config.mk`` and the same
constraints, to a routed GDS. The flow times the slow (WC) and fast (BC) corners. Its results are placed in
``build/syn/pnr/<unit>``. The run fails on negative setup or hold slack or on a router DRC violation.

Only the adder has been laid out from the present RTL, by ``make pnr`` (1 min 16 s with ``JOBS=2``):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bhr_fp_add``
   * - Cells after synthesis
     - 1,038
   * - Area of cells after layout, utilization
     - 166 square micrometres, 50%
   * - Setup slack by synthesis: own, netlist, netlist register to register
     - 15 ps, -40 ps, 403 ps
   * - Worst setup slack after layout, slow corner
     - 92 ps (an input port to the alignment stage)
   * - Register-to-register setup slack after layout, slow corner
     - 646 ps
   * - Worst hold slack after layout, fast corner
     - 7 ps
   * - Router DRC violations, antenna violations
     - 0, 0

At the fast corner the timer passes over some timing arcs of the XOR and XNOR cells, because the platform's
fast-corner library describes them in groups that the slow-corner library lacks. Hold through those cells is
therefore not fully covered.

The ray setup was laid out once with an earlier FP32 library (``make pnr PNR_UNIT=setup``), and its
figures no longer apply. No other unit and neither build has been laid out, so routing with no DRC
violation and no negative slack at both corners is shown for the adder alone.

What was not run
----------------

- Layout of either build, and of any unit but the FP32 adder, at full or reduced size.
- Equivalence of a netlist with its RTL, and simulation of a netlist.
- Hold timing in synthesis, which times setup only.
