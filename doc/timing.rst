Timing and area
===============

Bharal-RTU is synthesized for ASAP7 at 400 MHz, a period of 2,500 ps, and timed for setup at the slow
corner (SS, RVT cells). The RAM wrappers (``rtl/common/bhr_ram_*``) place every array over 4,096 bits on
the platform's fakeram and fakeregfile macros. Both shipped builds synthesize at full size within the
flow's 4,096-bit memory limit, with 239 macros in the full build on commit ``35cddc9`` (221 before motion
blur) and 45 in the sort-only build.

In their latest runs, on the present RTL, both builds meet 400 MHz on the netlist as written, the full build
with 159 ps and the sort-only build with 127 ps to spare, and the layout estimate meets it between registers
in both (see Whole builds). The full build's own figure misses by 128 ps, on the paths from ``rst_n`` to the
port controls. Every unit is laid out on its own with the unit budgets on its ports (see Layout), the hit
unit, the scheduler and the node cache on the RTL before their latest change. Neither build has been laid
out whole.

Running synthesis
-----------------

``make synth`` synthesizes both builds (``rtl/bhr_full.f`` and ``rtl/bhr_sort.f``) and every unit that has a
lint harness, then prints one line of figures per target. You can run one target with
``make synth-<target>``, such as ``make synth-full``, ``make synth-sort`` or ``make synth-sched``.
``SYNTH_THREADS`` sets the threads (the figures below were measured with 3 and 4). A unit is read through its lint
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
uncertainty. ``rst_n`` is timed as arriving a fifth into the cycle, because it drives the gates that hold
eleven port controls low in reset, and a path through such a gate to an output has only what the input and
output delays and the uncertainty leave (450 ps). Apart from these gates it drives only the top's reset
register. A unit's ports are timed as if they were ports of the top, so a path from a unit input straight to
a unit output (a ready that depends on a valid, an event that copies a configuration bit) has no time at all
in ``make synth-<unit>`` and always fails there.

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

Layout applies these budgets to the unit ports. The flow's configuration sets ``SDC_UNIT`` for every design
but ``bhr_top``, and the constraints then time each unit output as due 1,550 ps before the edge, each input
from another unit as arriving at 1,000 ps, and each feed-through with a ``set_max_delay`` that leaves it
250 ps inside the unit. The limit of ``set_max_delay`` is the sum of the input delay, the 250 ps, the output
delay and the uncertainty, because the timer adds the port delays and the uncertainty to such a path. A unit
input that is also a port of the top (the ray intake of the key generator, the APB port of the context
manager, the readies and the verdict port of the hit unit and the AXI inputs of the memory port) keeps the
top's arrival of 1,500 ps, and ``SDC_TOP_INPUTS`` lists these ports for each harness. ``rst_n`` keeps its
arrival of 500 ps, so a path from the reset to a unit output has 400 ps. The minimum delays are 50 ps on
every port.

In layout, every port of a unit is timed from the clock's arrival at a register of the unit
(``-reference_pin``), for its minimum and maximum delays alike, ports of the top and ``rst_n`` included. The
register at the other end of a port, in another unit, in the shader core that shares the clock or, for the
reset, the top's reset register, sits on the same balanced clock tree and receives its clock after about the
same insertion delay. Timed from the clock port, a path from a register to an output would pay the whole
insertion delay (up to about 500 ps) out of its 950 ps, a path from an input to a register would gain it,
and every input would need hold buffers for the whole tree. The reference is one register's clock pin, so
the skew between that register and the others is charged to the 50 ps of uncertainty.

The timer adds the reference pin's clock arrival to an input's arrival but not to the limit of
``set_max_delay``, so a feed-through timed from the tree would lose the insertion delay from its budget. In
layout the feed-throughs are therefore timed for setup from a virtual clock of the same period without a
tree (``clk_ports``), which carries the same maximum port delays and no minimum delays. Paths between
``clk`` and ``clk_ports`` are false paths, and so are the feed-throughs that ``clk`` launches, so each
feed-through is timed once against its limit and its hold is checked on the tree-timed ports. Synthesis
for layout reads the same budgets on ideal clocks, where both references are the same edge, while
``make synth-<unit>`` times every unit with the top's budget.

The traversal scheduler registers every input before it reaches slot state, a queue or an address adder,
and drives every output from a register through at most a few gates. Its inputs therefore need only arrive
1,000 ps before the edge, and its outputs are valid 1,000 ps after it, as the shared constraints assume. The
one path from an input to an output is ``head_count`` to ``take``: a 5-bit comparison with the offer
registered in the previous cycle and two ANDs, which the layout estimate of ``make synth-sched`` puts at
172 ps with the port's buffer. The scheduler's budget for that path is 200 ps, so the bin
manager must produce ``head_count`` from its registers and take ``take`` into its registers within the
other 2,250 ps, less the uncertainty. Layout gives the scheduler's feed-through this 200 ps limit
(``SDC_FEED_THROUGH``).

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

Both builds were first synthesized on the RTL of commit ``e8a7e58``, with the grouped release order and
before the release chains registered their link writes, with ``SYNTH_THREADS=3``, one after the other, on a
machine shared with other work (about 8 and 4 minutes). Slacks are in ps at the slow corner. Area is in
square micrometres and counts the macros. Registers are flops and do not count the macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 1,134,503
     - 726,977
   * - Registers
     - 201,810
     - 79,840
   * - Macros
     - 221
     - 45
   * - Area
     - 234,845
     - 143,572
   * - Worst slack, synthesis's own
     - 9
     - 1
   * - Estimate, register to register
     - 9
     - 47
   * - Netlist, worst slack
     - -301
     - -266
   * - Netlist, register to register
     - -301
     - -266
   * - Failing endpoints, in all and between registers
     - 11,564, 11,564
     - 11,601, 11,601

In neither build does synthesis build a memory of more than 4,096 bits from flops, so both pass the layout
flow's memory limit. The bin manager's link arrays are registers by design (see Arrays).

Before the change, every failing endpoint of the netlists as written was a register of the bin manager's
release chains (``u_bin.u_chain``: ``next_ptr``, ``follow_head``, ``link_size`` and ``follow_size``). The worst path, in both
builds, starts at ``release_ctx_q[0]``, reads the chain's empty flag and tail of that context, and ends at
the write select of one entry's next pointer (``next_ptr[851]`` in the full build, 47 cells deep with fan-outs
of 225 and 233). The layout estimate meets the clock on these paths (+9 ps in the full build), and the full
build's bin manager meets it in layout (+68.5 ps at the slow corner, see Layout). The sort-only chains,
twice as deep, grew from 228,028 to 435,669 cells with the waiting groups (``make synth-bin_chain_sort``),
and their netlist misses by 323 ps between registers.

Synthesis trades the time that its estimate leaves for area, so its figures move between runs of nearly equal
RTL, by 50 to 100 ps on the same path. Four runs of the full build during earlier changes to the hit unit,
the bin manager and the node cache gave -131, +6, -90 and -6 ps on the netlist as written, each time at a
different place, and two runs of the sort-only build gave +28 and -21 ps. The earlier release of the RTL
(commit ``2d37136``, before the grouped release order) met the clock on the netlists as written with 6 ps
(full) and 96 ps (sort-only) to spare.

.. list-table:: Latest paths of the whole builds
   :header-rows: 1

   * - Build and figure
     - Start point
     - End point
     - Slack
   * - Full build, netlist as written
     - ``u_bin.u_chain.release_ctx_q[0]``
     - ``u_bin.u_chain.next_ptr[851]``
     - -301
   * - Full build, estimate
     - ``u_bin.u_chain.release_ctx_q[1]``
     - ``u_bin.u_chain.next_ptr[9080]``
     - 9
   * - Sort-only build, netlist as written
     - ``u_bin.u_chain.release_ctx_q[0]``
     - ``u_bin.u_chain.next_ptr[17558]``
     - -266
   * - Sort-only build, estimate
     - the reset register ``rst_n_q``
     - ``m_axi_awvalid``
     - 0.6
   * - Sort-only build, estimate, register to register
     - ``u_bin.u_chain.u_out.g_flops.read_ptr[0]``
     - ``u_bin.u_chain.record_open_q[3]``
     - 47

After the release chains registered their link writes, the sort-only build was synthesized again on
commit ``bd34550`` with ``SYNTH_THREADS=3``, under a load of about 50, the full build on the same commit
after the layouts, under a load of about 13, and both builds again on commit ``26b94e6``, whose RTL is the
same, with ``SYNTH_THREADS=3`` under a load of 30 to 60.

Both runs of each build gave the figures below, and the netlists of commit ``26b94e6`` passed ``make gls`` and
``make gls-reset``.

.. list-table:: Both builds with the link writes registered (commit ``bd34550``)
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 1,117,499
     - 668,593
   * - Registers
     - 201,986
     - 80,106
   * - Macros
     - 221
     - 45
   * - Area
     - 233,713
     - 138,538
   * - Worst slack, synthesis's own
     - 2
     - 2
   * - Estimate, register to register
     - 2
     - 2
   * - Netlist, worst slack
     - -125
     - 18
   * - Netlist, register to register
     - -125
     - 18
   * - Failing endpoints, in all and between registers
     - 8, 8
     - 0, 0

Of the full build's 8 failing endpoints, 4 are in the box tester's slab stage
(``u_box.u_slab.g_place_child[2].g_place_axis[0].u_hi.s2_shift``, -125 ps from ``u_lo.s1_sub``), a unit that
the change did not touch, and 4 are the link write valid bits of the release chains
(``u_bin.u_chain.write_valid_q[1]`` to ``[4]``, -48 ps at worst). Their path starts at ``chain_head``, finds
whether the drain empties the chain in this cycle, which decides between a link and a new chain head,
and ends in the compare that drops the earlier of two writes to one entry. The full build's estimate has
its latest path in the hit unit (+2 ps).

Both builds were synthesized again on the motion RTL (commit ``35cddc9``) with ``SYNTH_THREADS=3``, one
after the other, beside layouts of other units (134 s and 202 s). Their netlists passed ``make gls`` and
``make gls-reset``.

.. list-table:: Both builds on the motion RTL (commit ``35cddc9``)
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 1,148,771
     - 668,593
   * - Registers
     - 207,422
     - 80,106
   * - Macros
     - 239
     - 45
   * - Area
     - 243,405
     - 138,538
   * - Worst slack, synthesis's own
     - -150
     - 2
   * - Estimate, register to register
     - -1
     - 2
   * - Netlist, worst slack
     - 61
     - 18
   * - Netlist, register to register
     - 93
     - 18
   * - Failing endpoints, in all and between registers
     - 0, 0
     - 0, 0

Both netlists as written meet the clock. The full build's own figure misses by 150 ps on a path from the
hit unit's candidate queue to the output ``cand_data``: the queue's read pointer fans out through a tree of
inverters to 56 loads before the output's select. The same path had 2 ps to spare in the run on commit
``26b94e6``, whose hit unit RTL is the same, so the difference is synthesis's choice of buffer tree. The hit
unit's own layout times this port with its budget (see Layout). The estimate's worst path between registers
misses by 1 ps.

Both builds were synthesized again on the RTL of commit ``ceb7b6a``, whose release picker gives
each pick's valid bit and reason from its counts, by ``make synth`` with ``JOBS=3`` beside two layouts.
Their netlists passed ``make gls`` and ``make gls-reset``. On the RTL before that change (commit
``e746c43``) the full build had 1,164,879 cells in 245,816 um2, -76 ps by its own figure, 34 ps by the
estimate between registers and 103 ps on the netlist as written, and the sort-only build 668,593 cells,
2 ps and 18 ps.

.. list-table:: Both builds on the RTL of commit ``ceb7b6a``
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 1,164,711
     - 671,537
   * - Registers
     - 210,137
     - 80,106
   * - Macros
     - 239
     - 45
   * - Area
     - 245,711
     - 138,604
   * - Worst slack, synthesis's own
     - -113
     - 8
   * - Estimate, register to register
     - -18
     - 9
   * - Netlist, worst slack
     - 51
     - 127
   * - Netlist, register to register
     - 51
     - 127
   * - Failing endpoints, in all and between registers
     - 0, 0
     - 0, 0

The full build's own figure misses by 113 ps on the paths from the hit unit's candidate queue
(``u_out_fifo`` read pointer) to ``cand_data``, and by 50 ps and 39 ps on the paths from ``rst_n`` to
``hit_valid`` and ``m_axi_awvalid``, which the estimate starts 459 ps after the edge, behind its own clock
tree. Its worst register-to-register path runs between two registers of a list queue of the scheduler
(-18.5 ps). Neither unit changed, and on commit ``e746c43`` the same estimate gave -13 ps on ``cand_data``
and met between registers, so the difference is synthesis's choice of structure in the whole build. The
layouts of the hit unit and the scheduler time these paths with their budgets and meet them (see Layout).

The present RTL mends those paths in the units. The hit unit's output buffers hold their head in a register,
so ``cand_data`` leaves a flop, and its update stage compares a triangle result and a verdict each with the
closest t of its own slot before ``tri_valid`` chooses. The scheduler's slot queues form their next fill,
occupancy and read position for both outcomes before the pop arrives. In the node cache a merge writes its
link a cycle after the search, and each replay list reads its second slot a cycle ahead of its pop. Both
builds were synthesized on it with ``make synth-full`` and ``make synth-sort`` (``SYNTH_THREADS=3``) beside
simulations, and their netlists passed ``make gls`` and ``make gls-reset``.

.. list-table:: Both builds on the present RTL
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Target
     - ``make synth-full``
     - ``make synth-sort``
   * - Cells
     - 1,174,384
     - 671,537
   * - Registers
     - 210,473
     - 80,106
   * - Macros
     - 239
     - 45
   * - Area
     - 246,876
     - 138,604
   * - Worst slack, synthesis's own
     - -128
     - 8
   * - Estimate, register to register
     - 70
     - 9
   * - Netlist, worst slack
     - 159
     - 127
   * - Netlist, register to register
     - 279
     - 127
   * - Failing endpoints, in all and between registers
     - 0, 0
     - 0, 0

On the RTL before the mends (commit ``226d014``) the same run of the full build gave -113, -18, 51 and 51 ps,
with ``cand_data`` at -113 ps, ``rst_n`` to ``hit_valid`` at -50 ps, a scheduler list queue at -18.5 ps and
the hit unit's ``tri_q_valid`` to ``u_update.s1_below`` at -6.9 ps by the estimate, and the node cache's
``next_slot`` links at 51 ps on the netlist as written. On the present RTL the estimate's paths from
``cand_data``'s buffer start at a register, the queue path and the update path are no longer among its worst
four between registers, and the netlist's worst endpoint under 200 ps is an input path of the context
manager (159 ps from ``ray_data``). The sort-only build's figures did not change.

The full build's own figure now misses only on the paths from ``rst_n`` to the port controls (-128 ps to
``m_axi_wvalid``). Each is the input buffer, two inverters and the port's gate, 168 ps, but the estimate starts
``rst_n`` 600 ps after the edge at the registers, because it takes the input as read all over the die. Its
500 ps arrival less the clock tree would give about 190 ps. The start was 459 ps on commit ``226d014``, 588 and
600 ps in runs whose RTL differed from it only inside the units, and 475 ps in the trial below, so the figure
follows where the estimate places the port gates. A trial that took the units' reset out of the eleven port controls and gated them at
the top with ``rst_n`` and a register of their own left only the gate behind the input buffer and missed by
35 ps. It changes the reset rule at the ports of the context manager, key generator, memory port and hit unit
and their benches, and was not kept.

In the sort-only build the latest path by the layout estimate runs from the reset register to
``m_axi_rready`` (8 ps). A run of that
build on
commit ``08d8af9``, in which the slots still compared themselves with the tail group in slot order, missed
by 198 ps on the netlist as written, with 75 failing endpoints, all in the release chains (``carry_head_q``,
``chain_tail``, ``tail_group``). That run's path, from ``release_ctx_q[0]`` through the slot order to the
follower of the last slot, led to the change of commit ``bd34550``.

Units
-----

Each row was measured by the ``make`` target in its second column. ``make synth`` runs every one of them
and both builds, in about 25 minutes with 3 threads and three targets at a time. Slacks are in ps, and area
is in square micrometres. A unit's worst slack is mostly that of a port path (see below).

Every row was measured on commit ``2d37136`` with ``SYNTH_THREADS=4``, one target at a time. The key
generator, node cache, triangle tester, instance transformer, memory port, ray setup and FP32 rows are the
same as in the run before, to the cell.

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
     - 43,083
     - 11,031
     - 0
     - 6,147
     - 8
     - 132
     - -150
     - 213
     - 293, 0
   * - Key generator, both builds
     - ``make synth-key``
     - 62,191
     - 14,260
     - 18
     - 10,511
     - -653
     - 375
     - -662
     - 287
     - 16, 0
   * - Bin manager, full build
     - ``make synth-bin_full``
     - 170,257
     - 27,101
     - 16
     - 47,060
     - -583
     - 269
     - -588
     - 508
     - 21, 0
   * - Bin manager, sort-only build
     - ``make synth-bin_sort``
     - 440,005
     - 54,469
     - 32
     - 105,307
     - -77
     - 210
     - -592
     - 203
     - 24, 0
   * - Bin manager, small sizes of the formal harness
     - ``make synth-bin_small``
     - 37,467
     - 10,547
     - 0
     - 5,566
     - -585
     - 865
     - -590
     - 821
     - 21, 0
   * - Traversal scheduler
     - ``make synth-sched``
     - 264,465
     - 53,569
     - 64
     - 55,086
     - -120
     - 148
     - -650
     - -174
     - 1,061, 1,056
   * - Node cache
     - ``make synth-ncache``
     - 111,459
     - 26,906
     - 36
     - 31,181
     - 2
     - 135
     - 93
     - 93
     - 0, 0
   * - Box tester
     - ``make synth-box``
     - 178,085
     - 26,311
     - 28
     - 29,490
     - 14
     - 145
     - 259
     - 259
     - 0, 0
   * - Triangle tester
     - ``make synth-tri``
     - 120,948
     - 18,708
     - 28
     - 22,936
     - -582
     - 407
     - -587
     - 338
     - 4, 0
   * - Instance transformer
     - ``make synth-inst``
     - 78,723
     - 15,711
     - 20
     - 14,533
     - 3
     - 452
     - 317
     - 417
     - 0, 0
   * - Hit unit, full build
     - ``make synth-hit_full``
     - 76,191
     - 16,292
     - 20
     - 16,159
     - -632
     - 263
     - -641
     - 259
     - 3, 0
   * - Hit unit, sort-only build
     - ``make synth-hit_sort``
     - 9,828
     - 396
     - 0
     - 838
     - -608
     - none listed
     - -610
     - 1,562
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
     - 12,641
     - 2,674
     - 4
     - 2,848
     - -699
     - 539
     - -715
     - 534
     - 254, 0
   * - Ray setup
     - ``make synth-setup``
     - 39,042
     - 7,502
     - 0
     - 5,616
     - 540
     - 590
     - 565
     - 565
     - 0, 0
   * - FP32 library harness
     - ``make synth-fp``
     - 10,646
     - 1,227
     - 0
     - 1,468
     - -771
     - 467
     - -795
     - 431
     - 140, 0

The scheduler's row above was measured before its refill was changed. On that run the netlist missed the
clock at 1,056 endpoints, bits 51 to 56 of the slot state ``u_sched.state[*]`` of the 256 slots, from the
refill's slot register ``u_sched.u_refill.hold_slot[5]``, by up to 174 ps: the slot's remaining group count
was read through a select of all 256 slots in the cycle of the write and then fanned out to every slot. The
refill now reads that count a cycle earlier, beside its buffer read, and registers it. ``make synth-sched``
on commit ``c40a1fc`` then gives 264,392 cells and 53,588 registers, and its netlist meets the clock between
registers with 14 ps (the layout estimate with 52 ps). Its only failing endpoints are the four bits of
``take``, the scheduler's feed-through, which a unit run times with the top's budget. Every other failing
endpoint of a unit run is a port path, timed with the top's budget as Constraints explains.

With motion instances (the wider step kind, the record line of the lookups and the second instance step),
``make synth-sched`` gives 263,672 cells and 53,891 registers, and its netlist meets the clock between
registers with 124 ps (the layout estimate with 68 ps). Besides the four bits of ``take`` it misses the
clock at one port path, from ``pkt_valid`` through the free-slot count of admission, by 32 ps with the top's
budget on the port.

Paths that missed the clock
---------------------------

Three paths missed the clock in earlier runs. The table gives their slack then and in the runs on commit
``2d37136``.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - Now
     - Change
   * - Full build, netlist as written (``make synth-full``): the node cache bank's install, from
       ``compare_op`` through the tag compare, the choice of the way and the decode of the set to the valid
       bits ``valid[set][way][context]``
     - -6 ps at 512 endpoints
     - no failing endpoint, worst path of the build elsewhere at 6 ps; ``make synth-ncache`` 93 ps between
       registers (65 before)
     - The install registers its set, way and bits and writes them a cycle later. The compare stage forwards
       that write to a lookup of the same set, so every lookup sees the same bits as before.
   * - Full build, synthesis's estimate: ``rst_n`` to ``m_axi_rready``, ``ray_ready`` and ``m_axi_arvalid``,
       through the reset's buffer tree and the gate that holds each port low
     - -8 ps at 3 endpoints
     - 63 ps (``rst_n`` to ``m_axi_arvalid``)
     - The units are reset from a registered copy of ``rst_n``, and ``rst_n`` itself drives only that flop
       and one AND gate in front of each port control.
   * - Sort-only build, netlist as written (``make synth-sort``): ``issue_ptr`` of the packet writer to its
       room register ``room1_q``, through a subtraction of ring pointers and the test against the entry mask
     - -21 ps at 1 endpoint
     - no failing endpoint, worst path of the build elsewhere at 96 ps; ``make synth-mem_sort`` 534 ps
       between registers (131 before)
     - The differences of the issue and completion pointers from ``cfg.ring_rptr`` are registered a cycle
       earlier, and the room registers add the last start to the one a registered rewind selects.

The reset paths follow from the interface, which requires the transfer controls to be low in every cycle in
which ``rst_n`` is low, and from the constraint that times ``rst_n`` as arriving at 500 ps. An AND of
``rst_n`` with its registered copy as the units' reset, tried first, did not help. Synthesis merged the AND
into the reset logic of every flop, so ``rst_n`` again reached the ports through the reset tree and two
gates, and the estimate gave -15 ps from ``rst_n`` to ``verdict_ready`` in the full build. With the units
on the registered copy alone, ``rst_n`` passes the port's buffer, two inverters and the gate of the port
(63 ps to spare in the full build, ``m_axi_arvalid``). The paths from the reset register through the units'
reset tree and their own port gates take the place of the old ones. They have 55 ps to spare in the full
build and 1 ps in the sort-only build, in both to ``ray_ready``, and in the sort-only build they are the
latest path of the build.

The port paths of the unit runs are within the unit budgets. The table gives the worst of each and the delay
inside the unit.

.. list-table:: Port paths of the unit runs
   :header-rows: 1

   * - Unit
     - Path
     - Worst slack
     - Inside the unit
   * - ctx
     - the memory port's ``publish_*`` and ``mem_fault_valid`` and the ring's ``ring_wptr`` to the in-flight
       counts, fault counts and the APB error register (input to register)
     - -150
     - 1,070 ps
   * - key
     - ``ray_data`` and ``init_done`` to the ``accept_*`` events, ``ray_ready`` and ``perf_intake_stall``
       (feed-through)
     - -662
     - 112 ps
   * - key
     - ``keyed_ready`` to the write pointer of the intake queue (input to register)
     - -154
     - 1,074 ps
   * - bin, full build
     - ``ctx_abort`` to ``head_count`` and ``pkt_ready`` to ``perf_packet`` (feed-through)
     - -588
     - 38 ps
   * - bin, sort-only build
     - the same paths, and ``ray_valid`` to the intake's ``room`` (input to register)
     - -592
     - 42 ps
   * - hit
     - ``source_valid`` to ``source_ready`` (feed-through)
     - -641
     - 91 ps
   * - mem
     - the valid-to-ready feed-throughs of the fill, spill and refill ports
     - -592
     - 42 ps
   * - mem, sort-only build
     - ``pkt_data`` and ``pkt_valid`` to ``pkt_take`` and ``pkt_ready`` (feed-through), and ``ring_rptr``
       and ``ring`` to the writer's ring differences and next-address registers (input to register)
     - -715
     - 165 ps
   * - sched
     - ``head_count`` to ``take`` (feed-through), and ``pkt_valid`` to the free-slot queue's
       ``u_admit.u_free.stored`` (input to register, -36 ps, inside its budget by the 500 ps above)
     - -650
     - 100 ps
   * - tri
     - ``hold`` to ``tri_credit`` and ``perf_tri_test`` (feed-through, the pop gate)
     - -587
     - 37 ps
   * - fp
     - the inputs to the first stages of the multiplier, the adder and the reciprocal, and ``a`` to
       ``widened`` through the combinational widening. The library is meant to sit behind registers
       where it is used, so these paths belong to the harness.
     - -795
     - 245 ps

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
   * - Scheduler refilled groups, one copy per lane (box and leaf)
     - ``fakeregfile_128x64``
     - 16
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
     - 221
     - 45

Two arrays over the limit are flops by design, because they need more write ports than a macro has.
The bin manager keeps its link arrays in registers: the next pointers (1,024 by 10 bits, 10,240 in all, and
2,048 by 11 bits, 22,528, in the sort-only build) and the packet sizes beside them (5,120 and 10,240 bits).
In one cycle they take an append and up to three releases (four in the sort-only build), each with one
link write, or two when it joins a waiting group, and the drain reads a pointer and a size. The PDK's macros have one port (fakeram) or one read and one write port
(fakeregfile), so a macro would hold releases back, and releases must never wait. Each entry is written by
a register of its own, so synthesis builds the arrays as registers and the memory limit does not apply to
them.

.. list-table:: The bin manager's link arrays alone (``bhr_bin_chain``, with the chains and the drain)
   :header-rows: 1

   * - Target
     - RTL
     - Cells
     - Registers
     - Area
     - Area of the arrays' registers
     - Estimate, register to register
     - Netlist, register to register
   * - ``make synth-bin_chain_full``
     - link writes in the link cycle
     - 186,222
     - 22,213
     - 24,367
     - 4,479 (15,360 bits)
     - 64
     - -36
   * - ``make synth-bin_chain_full``
     - link writes registered (commit ``bd34550``)
     - 157,425
     - 22,400
     - 22,185
     - 4,479 (15,360 bits)
     - 115
     - 178
   * - ``make synth-bin_chain_sort``
     - link writes in the link cycle
     - 435,669
     - 45,333
     - 57,773
     - 9,555 (32,768 bits)
     - 16
     - -323
   * - ``make synth-bin_chain_sort``
     - link writes registered (commit ``bd34550``)
     - 394,898
     - 45,603
     - 53,259
     - 9,555 (32,768 bits)
     - 12
     - 191

The rows with the link writes in the link cycle are the figures of the earlier release of this document,
which were not measured again. Both include the waiting groups of the release order (see the bin manager
document). There the netlists missed 400 MHz register to register before repair, by 36 ps (full) and
323 ps (sort-only, 36,881 failing endpoints), on paths from the release registers through the chain's
empty flag and tail, the slot order and the tail group's record to the write selects of the next pointers
and to the followers. Before the waiting groups, the sort-only chains had 228,028 cells and met the clock
with 327 ps to spare.

The link cycle now decides each write (entry, or list for a follower) and registers it, together with
the source of each written value, and the write lands in the next cycle, where the drain reads it
through its register (see the bin manager document, Release order). Each release slot is compared with
its chain's tail group and that group's record from registers, ahead of the slot order, and every slot
reads its follower whether or not it joins. Both netlists then meet 400 MHz between registers, and
the cells fall by 15% (full) and 9% (sort-only). The cell reports were not compared in detail, so where
the cells went is not known. By the layout estimate the latest register path of the sort-only chains is
now the drain's read of a next pointer (from ``active_ctx`` through the chain head, the 2,048-entry read
and the bypass of the registered writes to ``chain_head``), 12 ps inside the clock. On the netlist as
written the worst register path has 191 ps to spare. The write ports themselves are not fewer. Each
release slot still writes one link, or two when it joins, because a release never waits, so an entry takes
up to 2 x (``releases_per_cycle`` + 1) writes and an append. ``bhr_bin_chain`` has not changed since commit
``bd34550``, so the rows of that commit are those of the present chains.

The arrays' register area is their bit count times the area of the register cell that synthesis chose
(``DFFHQNx1``, 0.2916 square micrometres). They are about 2% of the area of ``make synth-full`` and
8% of that of ``make synth-sort``.

The largest memories that synthesis builds from flops in the full build are the node cache's fill buffer
(32 by 128 bits, a RAM wrapper at exactly the limit) and its MSHR next-slot links (256 by 8 bits, with 260
write ports). ``memories.rpt`` of each target lists every memory that synthesis built from flops.

Layout
------

``make pnr`` lays out every unit of ``make help``'s lint list but the shared primitives, the FP32 library and
the bin manager's small formal size (``bin_small``), each through its lint harness, from one configuration
(``syn/config.mk``) and the shared constraints with the unit budgets (see Unit budgets). Each unit is
synthesized again with these budgets, taken through the stock OpenROAD flow to a routed GDS, and its routed
netlist is proved equal to its RTL. ``make pnr-<unit>`` does the same for one unit, such as ``make pnr-ctx``.
``make pnr-fp_add`` takes the FP32 adder on its own through the same steps, but it was not run with the
present settings. The flow's folders are placed in ``build/syn/pnr/<unit>``, and ``tools/README.rst`` lists
the steps.

A unit passes when every signal net is routed, the router reports no DRC violation, the worst setup slack
and the worst hold slack after the clock tree are not negative at either corner, slow (WC) or fast (BC),
at 2,500 ps with 50 ps of uncertainty, and the equivalence proof ends with a pass. The figures come from
``syn/pnr_summary.py``, which reads the flow's metrics and the corner report that
``syn/corner_report.tcl`` writes after the flow's final report. For each unit it prints the worst and
total setup slack at WC, the worst hold slack at BC and at WC, and the worst setup slack at BC. A missing
report or figure, or a line of the corner report that it cannot read or that appears twice, fails the
unit. So do a slack so large that the corner times no path, and a violation listed in the router's
report.

The corner report also holds five counts, and each must be 0:

.. list-table::
   :header-rows: 1

   * - Line
     - What is counted
   * - ``open nets``
     - Nets that the router's wiring check finds open, including nets that are routed only in part
   * - ``unclocked register pins``
     - Register and latch clock pins that no clock reaches, or whose clock is held constant
   * - ``unconstrained endpoints``
     - Outputs and register data pins that no path check times
   * - ``inputs without delay``
     - Inputs other than the clock that lack a minimum or maximum input delay
   * - ``outputs without delay``
     - Outputs that lack a minimum or maximum output delay

The last four come from the timer's ``check_setup``, one check at a time, and its listing of the
pins or ports behind each count is written to ``6_check_setup.rpt`` beside the corner report. Outputs
tied to a constant are not counted. The summary prints the open nets (``opens``) and the sum of the
other four (``gaps``), followed by a line for each count that is not 0.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40%, and 5% for ``hit_sort``
     - The sort-only hit unit has 9,619 port bits on 833 square micrometres of cells, so its die is sized
       for the pins.
   * - ``PLACE_PINS_ARGS``
     - a pin on every track
     - The units have more port bits than a pin on every second track gives room for at 40%.
   * - ``MACRO_PLACE_HALO``
     - 10 um left and right, 4 um above and below
     - The macros' pins lie along their vertical edges, and the wires to them need room.
   * - ``MACRO_HOLD_REPAIR_MARGIN``
     - 30 ps for ``bin_sort`` and ``bin_full``, 0 elsewhere
     - Routing took 13 to 24 ps of hold slack at the store macros' write-data pins, and without the margin
       ``bin_full`` missed hold there by 1.6 ps. The margin is added to
       the hold uncertainty of the macro clock pins before global routing and taken off before the final
       reports, which check hold with the constraints' own uncertainty. Added before the clock tree, it
       unbalanced the tree (latencies of 200 to 545 ps), which the port budgets do not allow.
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps, 25 ps for ``box`` and 20 ps for ``key`` and ``bin_sort``
     - No hold repair follows detailed routing, which took 10 to 13 ps from the hold slack of the repaired
       paths. In the box tester it left two paths between slab stages at -3.2 ps with 10 ps, in the key
       generator 1.2 ps, and in the sort-only bin manager at its full store one input path at -0.64 ps.
   * - ``FEED_THROUGH_PINS``
     - ``ctx_abort*`` and ``head_count*`` for ``bin_sort``, none elsewhere
     - The listed ports are placed as one group (``syn/pin_groups.tcl``, before pin placement). Without
       it the sort-only bin manager's ``ctx_abort`` pins lay on the bottom edge and its ``head_count``
       pins on the top, 569 um apart, and the feed-through between them missed its 250 ps by 72.7 ps
       after every repair.
   * - ``NUM_CORES``
     - 4 (``PNR_CORES``)
     - Two layouts run at a time (``PNR_JOBS``), and the proofs one at a time. The flow itself runs one
       stage at a time.
   * - ``ADDITIONAL_LEFS``
     - the platform's RAM macros, with a corrected abstract of ``fakeregfile_128x64``
     - The stock abstract cannot be routed within the M4 rules (see Macro abstract).

Macro abstract
~~~~~~~~~~~~~~

The platform's abstract of ``fakeregfile_128x64`` cannot be routed within the M4 rules. Its 210 signal
pins are squares of 0.024 um on M4 along its left edge, and its 88 ``VDD`` and ``VSS`` rectangles on M4
are 0.096 um wide and start 0.048 um from that edge, 0.024 um from the inner end of each pin. The M4
spacing table of the technology LEF asks 0.072 um between metal wider than 0.025 um and any other shape.
Of the pins, 78 lie level with a stripe 0.024 um away and 53 more have a stripe's corner within 0.054 um,
so a wire that lands on any of them breaks the rule however it is routed. ``fakeregfile_32x46`` and
``fakeregfile_64x64`` start their stripes 0.096 um from the edge, which leaves exactly 0.072 um, and the
``fakeregfile_32x46`` macros of ``key`` and ``inst`` route clean. Because both shapes lie inside the macro, no setting outside it can part them. The halo,
the macro's placement and orientation, the router's pin access and routing blockages all leave the pin
and the stripe where they are, and a wider halo was seen not to help. No such setting was run for this
reason.

Layout therefore reads a corrected copy of the abstract, which ``syn/macro_abstracts.py`` writes outside
the repository when the flow reads ``syn/config.mk``. The copy goes to ``$TMPDIR/bharal-rtu-lef``
(``/tmp`` where ``TMPDIR`` is unset, or ``CORRECTED_LEF_PARENT``), in a folder named after the stock file
and the script, and ``ADDITIONAL_LEFS`` lists it in place of the platform's file. The one change is the
left end of every M4 rectangle of ``VDD`` and ``VSS``, moved from x = 0.048 um to 0.096 um, as in the two
smaller register files. This leaves 0.072 um or more between every pin and every stripe. The pins, the
obstructions, the size and the Liberty timing are unchanged. The script fails, and the flow with it,
unless it moves exactly 88 rectangles. The macro has no GDS in the platform, so the abstract is all
there is of it, but a real macro in its place must keep the same spacing.

Results
~~~~~~~

Every row comes from one plain ``make synth`` and then one plain ``make pnr`` on a clean clone of commit
``bdb8b56``. The present RTL changes the hit unit, the scheduler and the node cache, which were not laid out
again, so their rows are of that commit's RTL. The runs were made on eight cores with only short unit
simulations beside them. Both passed: ``make synth`` in 7 minutes and ``make pnr`` in 77 minutes, with its default of two layouts at a time on four cores each and the proofs
one at a time. The commits after ``bdb8b56`` up to ``226d014`` change only documents and testbenches. Every unit gave the
cells and slacks of its earlier runs on the same RTL to the cell and to the 0.1 ps, the sort-only bin manager
those of its run with the pin group (commit ``e068a75``).

Cells are those of the routed netlist without fill cells, area is that of the cells and macros in square
micrometres, and slacks are in ps. Every row routes every signal net with no router DRC violation. The
layout time follows synthesis, and the proof time is that of the proof alone, without its wait for the
proof before it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Target
     - Cells after synthesis
     - Cells after layout
     - Area, utilization
     - WC setup WNS
     - WC setup TNS
     - BC hold WNS
     - WC hold WNS
     - BC setup WNS
     - Layout
     - Equivalence
   * - Context manager, both builds
     - ``make pnr-ctx``
     - 42,831
     - 64,460
     - 7,857, 51%
     - 63.1
     - 0.0
     - 7.3
     - 20.9
     - 277.2
     - 120 s
     - equivalent (16 s)
   * - Key generator, both builds
     - ``make pnr-key``
     - 45,395
     - 78,384
     - 11,192, 52%
     - 55.6
     - 0.0
     - 14.2
     - 29.2
     - 156.5
     - 117 s
     - equivalent (24 s)
   * - Ray setup
     - ``make pnr-setup``
     - 39,042
     - 54,305
     - 6,761, 48%
     - 732.0
     - 0.0
     - 8.8
     - 24.3
     - 830.6
     - 86 s
     - equivalent (14 s)
   * - Instance transformer
     - ``make pnr-inst``
     - 109,686
     - 158,161
     - 27,314, 46%
     - 573.2
     - 0.0
     - 6.5
     - 26.1
     - 750.9
     - 180 s
     - equivalent (45 s)
   * - Hit unit, full build
     - ``make pnr-hit_full``
     - 76,262
     - 121,654
     - 19,440, 48%
     - 81.8
     - 0.0
     - 7.6
     - 22.4
     - 167.2
     - 232 s
     - equivalent (36 s)
   * - Hit unit, sort-only build
     - ``make pnr-hit_sort``
     - 9,824
     - 13,484
     - 768, 5%
     - 68.0
     - 0.0
     - 7.8
     - 35.3
     - 162.2
     - 68 s
     - equivalent (1 s)
   * - Memory port, full build
     - ``make pnr-mem_full``
     - 2,973
     - 5,112
     - 546, 55%
     - 131.9
     - 0.0
     - 9.6
     - 28.7
     - 193.1
     - 53 s
     - equivalent (1 s)
   * - Memory port, sort-only build
     - ``make pnr-mem_sort``
     - 12,023
     - 19,401
     - 3,300, 47%
     - 25.3
     - 0.0
     - 8.6
     - 23.5
     - 146.8
     - 66 s
     - equivalent (3 s)
   * - Node cache
     - ``make pnr-ncache``
     - 111,980
     - 174,100
     - 36,190, 45%
     - 252.9
     - 0.0
     - 6.3
     - 22.3
     - 317.8
     - 215 s
     - equivalent (47 s)
   * - Box tester
     - ``make pnr-box``
     - 178,126
     - 244,354
     - 34,685, 47%
     - 551.4
     - 0.0
     - 13.5
     - 39.5
     - 755.8
     - 305 s
     - equivalent (79 s)
   * - Triangle tester
     - ``make pnr-tri``
     - 135,010
     - 189,103
     - 28,797, 46%
     - 190.2
     - 0.0
     - 6.7
     - 27.3
     - 219.9
     - 221 s
     - equivalent (58 s)
   * - Bin manager, full build
     - ``make pnr-bin_full``
     - 236,311
     - 307,150
     - 61,404, 44%
     - 26.6
     - 0.0
     - 7.8
     - 13.7
     - 118.6
     - 546 s
     - equivalent (147 s)
   * - Bin manager, sort-only build
     - ``make pnr-bin_sort``
     - 608,883
     - 829,786
     - 144,349, 45%
     - 29.1
     - 0.0
     - 9.7
     - 27.7
     - 161.2
     - 1,520 s
     - equivalent (1,685 s)
   * - Traversal scheduler
     - ``make pnr-sched``
     - 265,574
     - 403,265
     - 65,592, 47%
     - 45.7
     - 0.0
     - 5.2
     - 15.5
     - 124.6
     - 532 s
     - equivalent (885 s)


The worst setup paths are feed-throughs and paths from a register to an output, which keep their budgets
with the clock tree's insertion delay of 400 to 500 ps on both ends (see Unit budgets). The scheduler's
runs from ``rst_n`` to ``pkt_ready`` and the sort-only bin manager's from ``rst_n`` to ``head_count[17]``. Inside
the units, the worst setup paths lie in a multiplier of the slab test (``box``) and of the row transform
(``inst``). Hold is closest in the scheduler (+5.2 ps, a refilled group register to a macro of the leaf
lane's refill buffer) and on delay-line and queue registers elsewhere, with the hold repair margins of
Settings.

The sort-only bin manager is laid out at its full store of 2,048 rays, with its 128 bins and three releases
a cycle. Its global routing held about 9 GB and its proof about 12 GB, so you should run it with no other
proof beside it. ``make pnr`` runs the proofs one at a time for that reason. A full ``make pnr`` writes
about 65 GB of layout databases into ``build/syn/pnr``, of which the sort-only bin manager takes 23 GB and
the scheduler 9 GB.


Equivalence
~~~~~~~~~~~

Each proof compares the routed netlist with a reference that synthesis writes of the RTL, with the macros
as boxes compared at their pins. Where the reference lists x values of the RTL, undriven nets or case
directives (``x``, ``undriven``, ``full_case``, ``parallel_case``), the RTL's x values are taken as don't
care: the netlist must agree with some value of each x, because synthesis was free to choose it. Elsewhere
they are free, and the netlist must agree whatever an x holds. The RAM wrapper's models write x to their
read data in every cycle that does not follow a read, so every unit with RAMs gets the don't-care claim,
which is weaker. With the x values free, the node cache's proof ended with no answer (exit 2) after
1,706 s, and again after 3,376 s with the reset named.

The sort-only bin manager's proof could not decide the release picker's valid and reason registers while
the lists took them from an OR over each pick's grant bits. On the RTL before commit ``f008a86``, the proof
of its routed netlist ran out of its wall budget of 3,600 s (``EQ_WALL_S``) with three points open, two
bits of the pick valid register and one of the reason register, with no other layout or proof on the
machine. The picker now gives each pick's valid bit and class from its running counts at the class ends,
which are the same functions (``doc/bin.rst``, Timing). The proof of the synthesized netlist then passed
in about 1,500 s beside a layout, and that of the routed netlist in 1,685 s in the plain ``make pnr``
of the Results.

The checker first follows the stages that synthesis writes, from the netlist back to the RTL. This walk
needs far more memory than the netlist suggests where the reference is large. In the traversal scheduler
the RTL's stage holds about 8.8 million nodes, mostly the reads of the 256-slot state array at a run-time
index (the two issue banks and the refill), which the reference writes as shifts of the whole 18,176-bit
array. There the checker held 7.6 to 9.9 GB when the kernel ended it for lack of memory, four times on the
synthesized netlist and once on the routed one, after up to 1,200 s of search, while layouts and proofs of
other units ran on the same 24 GB machine. The checker then starts again without the stages, and the
result of ``make pnr-<unit>`` ends in "without the stages". The walk that ran to its end, with nothing
else on the machine, held up to 12.1 GB, so you should run the scheduler's proof alone with at least
14 GB of memory free. ``make pnr-eq-sched`` reruns it on an existing layout.

Synthesis moves no register of the scheduler. Its record of registers lists 53,588 bits as kept, 346 as
merged with an equal bit and 1,319 as removed (constant or unread), and none as moved, and layout
synthesis sets no retiming. The refill's read-address register ``u_refill.u_ar.out_data`` is kept bit for
bit, and in the synthesized netlist each bit of ``ar_addr`` comes from it through one inverter, so the
spill-base add stays before it. A cheaper proof would need smaller reads of the state array in the RTL,
such as a read of only the fields needed (the group count and the spill count) from an array of those
fields. That was not done, because the proof decides as the RTL stands.

At the fast corner the timer passes over some timing arcs of the XOR and XNOR cells, because the platform's
fast-corner library describes them in groups that the slow-corner library lacks. Setup and hold through
those cells at the fast corner are therefore not fully covered.

Netlist simulation
------------------

``make gls`` runs one short top-level test on the netlist of each build, and ``make gls-reset`` runs the
``reset_known`` test on both: a reset from unknown values, initialization and 20 idle cycles. Both use the
netlists that ``make synth-sort`` and ``make synth-full`` write to ``build/syn/synth``, the platform's cell
models without timing, and the RAM macro models of ``dv/gls``. A netlist is simulated only if it was
synthesized from the present RTL. Synthesis writes a hash of what it read beside the netlist
(``rtl.sha256``): the file list and every list, source and included file that it names, the top, the
parameters and the defines. Before simulating, each run hashes the present tree the same way
(``syn/rtl_hash.py``) and fails if the hash differs or is missing, naming the files that changed. You then
run ``make synth-sort`` or ``make synth-full`` again. Every flop and every macro word starts
unknown. A run fails if any transfer control of a port, ``irq``, ``pready`` or ``pslverr`` is unknown in any
cycle after the first of reset (during reset and initialization each must be 0), if a payload that the
testbench reads is unknown while its valid is high (``hit_data``, ``cand_data``, the AXI address fields,
``wstrb``, ``wlast``, the strobed bytes of ``wdata``, and ``prdata`` of a read), and on every check of the
top-level testbench, including the comparison of each closest hit with the reference model.
``tools/README.rst`` gives the commands.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Test
     - Result
     - Cycles
     - Time
   * - ``make gls-reset-full``
     - full build
     - ``reset_known``
     - pass, every control known in every cycle after the reset, initialization 514 cycles
     - 546
     - 12 s
   * - ``make gls-full``
     - full build
     - ``full_scene`` on a small team scene: 32 rays, 32 closest hits compared
     - pass
     - 3,864
     - 43 s
   * - ``make gls-reset-sort``
     - sort-only build
     - ``reset_known``
     - pass, every control known in every cycle after the reset, initialization 1,026 cycles
     - 1,058
     - 11 s
   * - ``make gls-sort``
     - sort-only build
     - ``sort_basic`` with 8 warps: 135 rays (131 valid), 24 ring entries written, 131 rays published
     - pass
     - 2,819
     - 38 s

The table's runs used the netlists of ``make synth-full`` and ``make synth-sort`` on the RTL of commit
``e8a7e58`` with seed 1, and the same tests and seed on the RTL in the simulator gave the same cycle counts.
On commit ``26b94e6`` (the registered link writes of the release chains) all four runs passed again on the
netlists of that commit, with the RTL hash checked before each run, and with the same cycle counts (3,864,
546, 2,819 and 1,058). On the RTL of commit ``ceb7b6a`` all four runs passed on the netlists of
that commit, with the RTL hash checked before each run. ``full_scene`` then ran 3,818 cycles and compared 31
closest hits, ``sort_basic`` ran 2,565 cycles, and the two reset runs 546 and 1,058 cycles, with the
testbench of that commit. The times
are wall time on a shared machine. Copies of the netlists with one control output's driver, or the input of
the register behind ``ray_ready`` or ``irq``, tied to an unknown value failed ``make gls-reset``, and a copy
with one bit of ``hit_data`` unknown failed ``make gls-sort``. ``make gls`` takes whatever netlist the last
synthesis left and does not check that it matches the present RTL.

What was not run
----------------

- Layout of either build.
- Equivalence of the synthesized netlists of the whole builds with their RTL.
- Netlist simulation with timing (SDF), and of more than one short test per build.
- Simulation of a netlist from random two-state values, as the random-initial-state tests do with the RTL.
- Hold timing in synthesis, which times setup only.
