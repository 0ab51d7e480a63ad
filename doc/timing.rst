Timing and area
===============

Bharal-RTU is synthesized for ASAP7 at 400 MHz, a period of 2,500 ps, and timed for setup at the slow
corner (SS, RVT cells). RAMs over 4,096 bits are mapped to the platform's fakeram and fakeregfile macros by
the RAM wrappers. Every figure in this document was measured by ``make synth``, and the layout figures by
``make pnr``. Both run outside CI, and both need the OpenROAD flow, whose folder ``FLOW_HOME`` names.
``tools/README.rst`` says which tool runs each step and which reports it writes.

Running synthesis
-----------------

``make synth`` synthesizes every unit that has a lint harness (``rtl/<unit>/lint.mk``) at full size, and the
full and sort-only builds once ``rtl/bhr_full.f`` and ``rtl/bhr_sort.f`` exist. A unit is read through its
lint harness in ``dv/<unit>``, because the harness gives the unit flat ports. Synthesis reads an interface
port of the top, but a type parameter of the interface then keeps its default, so the harness is needed.
The key and context harnesses hold both builds, so their figures are the sum of two instances. Units that
come in two builds by a parameter (``bin``, ``hit``, ``mem``) are synthesized once per build.

You can synthesize one unit with ``make synth-<unit>``, such as ``make synth-setup``. Each unit's netlist,
log and reports are placed in ``build/syn/synth/<unit>``. A unit fails if synthesis fails or a constraint is
not applied, and ``make synth`` then fails after the other units.

``SYNTH_MEMORY_MAX_BITS`` is the largest array that may be built from flops. It defaults to 4,096 bits,
the limit of the OpenROAD flow, so an array over it that does not go through a RAM wrapper fails the unit.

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

A port path therefore keeps 40% of the cycle, less the uncertainty. A unit's ports are timed as if they were
ports of the top, so a path from a unit input straight to a unit output (a ready that depends on a valid, an
event that copies a configuration bit) has no time at all and always fails.

Unit budgets
~~~~~~~~~~~~

The budgets above hold at the top's ports. Between two units the cycle is split between the unit that drives
a signal and the unit that receives it, as the table gives. A unit output that would need more than the
feed-through budget from a unit input gets a register on one side.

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
still fits. ``make synth-<unit>`` times every unit port with the top's budget, so its reports show each
unit input to register path 500 ps later than the unit budget, and every feed-through as failing. The
figures for the context manager, the hit unit and the memory port below are read from those reports in this
way: the delay of a path inside the unit is its arrival at the endpoint less the 1,500 ps input delay. The
condition on the units around a feed-through can only be checked by synthesis of a whole build.

Slack figures
-------------

Synthesis gives slack in three ways, and the table shows all three.

- Its own worst slack is the lower of its layout estimate and a timing of the netlist without wires.
- The layout estimate times each path with the buffers and wires that layout is expected to add. The table
  gives its worst path between registers.
- The netlist timed as written, with wires by fan-out and without the buffers that layout adds, is the most
  pessimistic of the three. The table gives its worst slack, its worst slack between registers, and the
  number of endpoints that fail in all and between registers.

The layouts of the FP32 adder and the ray setup (see Layout below) met the clock by more than either
synthesis figure for the same netlist. The ray setup, whose netlist failed by 287 ps between registers, met
by 331 ps after layout. So a register-to-register path that fails only on the netlist as written may well
close in layout, but that was seen on two blocks and is no rule.

Results
-------

Slacks are in ps at the slow corner. Area is in square micrometres and counts macros. Where the estimate
lists no path between registers among its latest paths, the table says none listed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack
     - Estimate, register to register
     - Netlist, worst
     - Netlist, register to register
     - Failing endpoints
     - Failing, register to register
   * - bin, full build
     - 165,215
     - 27,063
     - 16
     - 46,636
     - -601
     - 182
     - -608
     - 60
     - 26
     - 0
   * - bin, sort-only build
     - 435,843
     - 54,426
     - 32
     - 104,777
     - -78
     - 11
     - -601
     - 18
     - 42
     - 0
   * - ctx (both builds)
     - 43,776
     - 11,019
     - 0
     - 6,276
     - 28
     - 274
     - -137
     - 275
     - 137
     - 0
   * - fp
     - 9,075
     - 1,273
     - 0
     - 1,322
     - -767
     - 236
     - -789
     - 119
     - 148
     - 0
   * - hit, full build
     - 75,358
     - 16,029
     - 20
     - 16,061
     - -606
     - 40
     - -612
     - 323
     - 3
     - 0
   * - hit, sort-only build
     - 9,820
     - 393
     - 0
     - 836
     - -600
     - none listed
     - -603
     - 1,693
     - 3
     - 0
   * - mem, full build
     - 2,970
     - 710
     - 0
     - 399
     - -589
     - none listed
     - -592
     - 1,305
     - 3
     - 0
   * - mem, sort-only build
     - 12,696
     - 2,381
     - 4
     - 2,804
     - -641
     - 159
     - -650
     - 177
     - 60
     - 0
   * - key (both builds)
     - 53,840
     - 12,488
     - 18
     - 9,329
     - -662
     - 97
     - -676
     - -150
     - 250
     - 238
   * - box
     - 145,823
     - 21,186
     - 28
     - 25,508
     - 3
     - 3
     - -320
     - -320
     - 2,394
     - 2,394
   * - tri
     - 106,835
     - 17,696
     - 28
     - 21,384
     - 8
     - 8
     - -285
     - -285
     - 858
     - 858
   * - inst
     - 75,729
     - 15,980
     - 20
     - 14,462
     - 7
     - 7
     - -285
     - -285
     - 430
     - 430
   * - ncache
     - 109,550
     - 26,319
     - 16
     - 28,485
     - 8
     - 41
     - 48
     - 48
     - 0
     - 0
   * - sched
     - 261,637
     - 53,982
     - 48
     - 50,831
     - -117
     - 54
     - -656
     - -251
     - 130
     - 126
   * - setup
     - 34,334
     - 7,608
     - 0
     - 5,172
     - 153
     - 153
     - 24
     - 24
     - 0
     - 0

The bin manager keeps its link arrays in registers: the next pointers (10,240 bits, 22,528 in the
sort-only build) and the packet sizes beside them (5,120 and 10,240 bits). In one cycle they take an
append and up to three link writes (four in the sort-only build), and the drain reads a pointer and a
size. The PDK's macros have one port (fakeram) or one read and one write port (fakeregfile), so a macro
would hold releases back, and releases must never wait. Each entry is written by a register of its own,
so synthesis builds the arrays as registers and the memory limit does not apply to them. Synthesized
alone, ``bhr_bin_chain`` (the arrays with their write decoders and read multiplexers, the chains and the
drain) gives these figures:

.. list-table::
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
     - 4,479
     - 32
     - 591
   * - ``make synth-bin_chain_sort``
     - 228,028
     - 34,706
     - 31,066
     - 9,555
     - 203
     - 327

The arrays' register area is their bit count times the area of the register cell that synthesis chose
(``DFFHQNx1``, 0.2916 square micrometres).

Four units and both builds do not pass ``make synth``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - key, box, tri, inst
     - The queue ``u_queue`` (``u_intake_queue`` in key) is a ``bhr_fifo`` of 6,272 to 8,336 bits in flops,
       over the 4,096-bit limit
   * - full build
     - ``rtl/top/bhr_top.sv`` does not elaborate: ``bhr_inst`` has no ports ``cfg`` and ``evt``
   * - sort-only build
     - The key generator's intake queue is over the limit, as in that unit

With the limit raised for the run (``make synth-<unit> SYNTH_MEMORY_MAX_BITS=16384``, 32768 for the
sort-only build), these units give the figures below. They are measurements only, because layout
refuses such arrays.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack
     - Estimate, register to register
     - Netlist, worst
     - Netlist, register to register
     - Failing endpoints
     - Failing, register to register
   * - key (both builds)
     - 91,263
     - 23,448
     - 0
     - 13,471
     - -678
     - 7
     - -683
     - -245
     - 339
     - 327
   * - box
     - 162,477
     - 27,119
     - 16
     - 27,073
     - 2
     - 2
     - -280
     - -280
     - 2,263
     - 2,263
   * - tri
     - 122,477
     - 22,313
     - 20
     - 23,076
     - 5
     - 5
     - -266
     - -266
     - 1,051
     - 1,051
   * - inst
     - 98,221
     - 22,608
     - 8
     - 16,852
     - 12
     - 1
     - -352
     - -352
     - 525
     - 525
   * - sort-only build
     - 609,084
     - 102,949
     - 36
     - 130,903
     - 35
     - 35
     - -288
     - -230
     - 708
     - 532

Paths that miss the clock
-------------------------

This path between registers fails by the layout estimate, so it is expected to fail in layout too:


These paths between registers fail on the netlist as written but meet the layout estimate:

- tri: the first stage of the edge-function multipliers ``g_edge_prod[1]`` (a sheared coordinate through the
  partial products to ``s1_part``, -91 ps in ``u_right`` and -10 ps in ``u_left``, five endpoints). This is
  what is left of the FP32 paths in fp, setup, tri and inst after the library was rebalanced (see FP32
  library, Pipeline stages). Synthesis spends spare time on area, so the failing stage moves between runs of
  nearly equal RTL: earlier versions of the adder left its own first stage at -70 ps in tri, or the second
  stage of the reciprocal at -24 ps.
- box and key with the rebalanced library, from ``make synth-box synth-key SYNTH_MEMORY_MAX_BITS=16384``: in
  box the first stage of the slab subtraction ``g_diff_child[1].g_diff_axis[2]`` misses by -50 ps (29
  endpoints of FP32 stages), beside the box's own stages (``sort_items`` -204 ps, ``reduce_near``,
  ``clip_entry``, ``widen_near_in``, ``clip_exit`` and ``reduce_far`` -149 to -1 ps, 297 endpoints in all,
  estimate 22 ps). key meets with 127 ps between registers on the netlist. The rows of box and key above still
  give the earlier library.
- sched: only the FP32 stages of the ray setup inside admission (``u_admit.u_setup``), 126 endpoints, the
  worst the reciprocal's last stage (``u_rcp_y``, ``s11_est`` to ``y``, -251 ps). The scheduler's own
  paths between registers all meet the netlist timing.
- hit, full build: ``pick_q_valid`` of the result stage to the priority mask of its round-robin arbiter
  ``u_pick_arb`` over 256 slots (-198 ps, 254 endpoints), and ``present_q_slot`` to ``u_present_arb``
  (-20 ps).
- mem, sort-only build: ``done_ptr`` of the packet writer to ``entry_count``, ``entry_epoch``,
  ``issue_ptr`` and the stage queue (-135 ps, 232 endpoints).
- sort-only build: the packet read pointer of the bin manager (``u_bin.u_chain.u_out.read_ptr``) to the
  write address of the packet writer (``u_mem.g_writer.u_writer.aw_addr``), a path between two units
  (-221 ps), and the writer's ``issue_ptr`` to the chain's ``remaining`` and ``size`` (-33 ps). The key
  generator's adder and multiplier stages fail here too (-230 and -147 ps).
- box: the bracket stage (``u_span_pipe`` to ``widen_near_in`` and ``widen_far_in``, -171 and -166 ps) and
  the widening stage (``widen_near_in`` and ``widen_fwd`` to ``reduce_near`` and ``reduce_far``, -70 and
  -28 ps). The fold, clip and sort stages, which failed by up to 137 ps before the axes were folded with
  side-by-side compares, do not fail. By the layout estimate every stage of the box tester's own logic meets
  the clock, and its latest path is an adder's last stage. These netlist figures move from run to run,
  because synthesis trades the time that its estimate leaves for area and builds the compares as slow
  chains where the estimate allows. The widening stage gave -126 ps in the run before, with the same logic.

Port paths fail in ctx, key, bin, sched, hit, mem and fp, and in none of ncache, setup, box, tri and inst.
Most are paths from an input straight to an output, which the shared port budget cannot meet:

- ctx: the memory port's ``publish_*`` and ``mem_fault*`` events to the in-flight counts, RETIRED_SEQ and
  the fault records (-137 ps, 137 endpoints). Both come from registers of the memory port, and the longest
  takes 1,057 ps inside the unit, within the unit budget. No top port path of the unit fails.
- key: ``epoch``, ``init_done`` and ``ray_data`` to the ``accept_*`` events, ``ray_ready`` and
  ``perf_intake_stall`` (-683 to -572 ps).
- bin: ``ctx_abort`` to ``head_count``, ``flush`` to ``flush_busy`` and ``pkt_ready`` to ``perf_packet``
  (-608 to -572 ps), and ``ray_valid`` to the intake register and its store-entry count (-34 ps).
- sched: ``pkt_data`` to ``take`` (-1,503 ps), ``global_cfg`` to the leaf, spill and refill addresses
  (-906 to -801 ps), ``b_id`` to ``in_use`` (-755 ps) and ``lookup_ready`` to ``next_slot`` (-635 ps).
- hit: ``source_valid`` to ``source_ready`` (-623 ps), ``tri_valid`` to ``verdict_ready`` and
  ``hit_ready`` to ``retire_valid``, and ``tri_valid`` to the result arbiter, the finished bits and the hit
  RAM read address (-343 to -220 ps).
- mem: the valid-to-ready paths of the fill, spill and refill ports (-578 ps), and in the sort-only build
  ``ring_rptr`` to ``pkt_take`` and ``pkt_ready`` (-1,243 ps), ``pkt_data`` to ``aw_addr`` (-669 ps),
  ``ring`` to ``fault`` (-621 ps) and ``ring_rptr`` to the writer's registers (-284 to -232 ps).
- sort-only build: the intake's ``ray_valid`` through the acceptance event and an adder of the in-flight
  count to the retire registers of the context manager (``retired_seq_q``, -288 ps). That figure predates
  the context manager's change that adds the acceptance after the adders and tests for zero with it as one
  gate, and the build has not been synthesized since.
- fp: the inputs to the first stages of the multiplier, the adder and the reciprocal, and ``a`` to
  ``widened`` through the combinational widening (-789 ps). The library is meant to sit behind registers, so these paths belong to the harness.

Port budgets
------------

Inside the top a path between two units crosses an output of one and an input of the other, and the two
share one cycle. Each unit states here what its ports take of it.

The traversal scheduler registers every input before it reaches slot state, a queue or an address adder,
and drives every output from a register through at most a few gates. Its inputs therefore need only arrive
1,000 ps before the edge, and its outputs are valid 1,000 ps after it, as the shared constraints assume. The
one path from an input to an output is ``head_count`` to ``take``: a 5-bit comparison with the offer
registered in the previous cycle and two ANDs, which the layout estimate of ``make synth-sched`` puts at
171 ps. The scheduler's budget for that path is 200 ps, so the bin manager must produce ``head_count`` from
its registers and take ``take`` into its registers within the other 2,250 ps, less the uncertainty.

Layout
------

``make pnr`` takes one unit, ``PNR_UNIT`` (``fp_add`` by default, the FP32 adder ``bhr_fp_add`` with its
own ports), from its synthesized netlist through the OpenROAD flow with ``syn/config.mk`` and the same
constraints. The flow times the slow (WC) and fast (BC) corners, and the table gives setup at the slow one
and hold at the fast one. Its results are placed in ``build/syn/pnr/<unit>``. The ray setup was laid out by
``make pnr PNR_UNIT=setup``. The adder's column is for the rebalanced FP32 library. The ray setup was laid
out with the earlier library (a 3-stage multiplier and a 12-stage reciprocal) and has not been laid out since.
Its register-to-register slack after layout, and that of the adder, were read by OpenROAD's timer from the
routed DEF and SPEF at the slow corner.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bhr_fp_add``
     - ``bhr_ray_setup``
   * - Cells after synthesis
     - 1,038
     - 39,611
   * - Area of cells after layout, utilization
     - 166 square micrometres, 50%
     - 7,372 square micrometres, 49%
   * - Setup slack by synthesis: own, netlist
     - 15 ps, -40 ps
     - 1 ps, -287 ps
   * - Register-to-register setup slack by synthesis: estimate, netlist
     - 400 ps, 403 ps
     - 1 ps, -287 ps
   * - Worst setup slack after layout, slow corner
     - 92 ps
     - 311 ps
   * - Register-to-register setup slack after layout
     - 646 ps
     - 331 ps
   * - Worst hold slack after layout, fast corner
     - 7 ps
     - 1 ps
   * - Router DRC violations, antenna violations
     - 0, 0
     - 0, 0

At the fast corner the timer passes over some timing arcs of the XOR and XNOR cells, because the platform's
fast-corner library describes them in groups that the slow-corner library lacks. Hold through those cells is
therefore not fully covered.

What was not run
----------------

- Synthesis of the full build, and of the sort-only build at the flow's memory limit, for the reasons above.
- Layout of any unit but ``bhr_fp_add`` and ``bhr_ray_setup``, and layout of a build.
- Equivalence of a netlist with its RTL, and simulation of a netlist.
- Hold timing in synthesis, which times setup only.
