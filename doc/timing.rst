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
     - 43,862
     - 10,765
     - 0
     - 6,234
     - -767
     - 1,269
     - -785
     - 485
     - 626
     - 0
   * - fp
     - 10,667
     - 1,397
     - 0
     - 1,566
     - -756
     - -130
     - -776
     - -191
     - 202
     - 78
   * - hit, full build
     - 70,558
     - 14,576
     - 18
     - 14,809
     - -612
     - 32
     - -623
     - -198
     - 760
     - 317
   * - hit, sort-only build
     - 9,805
     - 389
     - 0
     - 833
     - -603
     - none listed
     - -613
     - 1,888
     - 4
     - 0
   * - mem, full build
     - 2,975
     - 710
     - 0
     - 399
     - -575
     - none listed
     - -578
     - 1,217
     - 3
     - 0
   * - mem, sort-only build
     - 12,336
     - 2,210
     - 4
     - 2,726
     - -1,173
     - 325
     - -1,243
     - -135
     - 1,233
     - 232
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
     - 238,077
     - 38,367
     - 48
     - 46,414
     - -1,266
     - -736
     - -1,503
     - -670
     - 24,839
     - 18,030
   * - setup
     - 39,611
     - 8,269
     - 0
     - 6,011
     - 1
     - 1
     - -287
     - -287
     - 176
     - 176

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

These paths between registers fail by the layout estimate, so they are expected to fail in layout too:

- sched, admission: the busy and spill bits of all 256 slots (``state``) feed the search for the lowest free
  slot, whose result is decoded into the write of every slot's ``state`` in the same cycle (-736 ps
  estimated, -664 ps on the netlist, 15,616 endpoints).
- fp, reciprocal: the Newton stages ``s8_est`` and ``s8_err`` to the ``s9_prod`` partial products (-130 ps
  estimated, -168 ps on the netlist).

The estimate lists only the latest few paths of each kind, so in sched it does not tell whether these
further paths fail as well:

- sched, slot lists: a pop reads ``next_slot[head]`` (a 256-way read), and the pushes of the same cycle
  decode ``link_from`` into the write of ``next_slot`` (-670 ps on the netlist, 2,048 endpoints, and also
  ``head`` to ``count``, ``head`` and the refill address).
- sched, the ray setup inside the admission stage: the FP32 stages listed for setup below miss by 300 to
  534 ps on the netlist here, against at most 287 ps in the setup unit. The unit misses the clock by far,
  and synthesis then aims at what it can reach.

These paths between registers fail on the netlist as written but meet the layout estimate:

- The last stage of the FP32 multiplier (``s2_shift``/``s2_right`` to ``y``: shift, normalization and
  rounding), -191 ps in fp, -245 in key, -266 in tri, -280 in box, -287 in setup (``u_shear_x``) and -352
  in inst.
- The last stage of the FP32 adder (``s2_sum`` to ``y``: normalization and rounding), -135 ps in fp, -193
  in key, -271 in box, -231 in tri and -290 in inst, and its alignment stage (``s1_align`` to ``s2_sum``),
  up to -173 ps in tri.
- The reciprocal's stages in setup and inst (``s3_seed``, ``s5_sig``, ``s8_est``, ``s8_err`` and
  ``s11_est`` to the next stage), up to -273 ps.
- hit, full build: ``pick_q_valid`` of the result stage to the priority mask of its round-robin arbiter
  ``u_pick_arb`` over 256 slots (-198 ps, 254 endpoints), and ``present_q_slot`` to ``u_present_arb``
  (-20 ps).
- mem, sort-only build: ``done_ptr`` of the packet writer to ``entry_count``, ``entry_epoch``,
  ``issue_ptr`` and the stage queue (-135 ps, 232 endpoints).
- sort-only build: the packet read pointer of the bin manager (``u_bin.u_chain.u_out.read_ptr``) to the
  write address of the packet writer (``u_mem.g_writer.u_writer.aw_addr``), a path between two units
  (-221 ps), and the writer's ``issue_ptr`` to the chain's ``remaining`` and ``size`` (-33 ps). The key
  generator's adder and multiplier stages fail here too (-230 and -147 ps).
- box: the slab clip and sort stages (``reduce_far`` to ``clip_exit``, ``clip_fwd`` to ``sort_items``,
  ``reduce_near`` to ``clip_entry``), -137 to -36 ps.

Port paths fail in ctx, key, bin, sched, hit, mem and fp, and in none of ncache, setup, box, tri and inst.
Most are paths from an input straight to an output, which the shared port budget cannot meet:

- ctx: ``ring_wptr``/``ring_iptr`` to ``commit`` (-785 ps), and APB and retire inputs to the context
  registers and counters (-269 to -172 ps).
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
  count to the retire registers of the context manager (``retired_seq_q``, -288 ps).
- fp: every input to the first stage of the multiplier, and ``a`` to ``widened`` through the combinational
  widening (-776 ps). The library is meant to sit behind registers, so these paths belong to the harness.

Layout
------

``make pnr`` takes one unit, ``PNR_UNIT`` (``fp_add`` by default, the FP32 adder ``bhr_fp_add`` with its
own ports), from its synthesized netlist through the OpenROAD flow with ``syn/config.mk`` and the same
constraints. The flow times the slow (WC) and fast (BC) corners, and the table gives setup at the slow one
and hold at the fast one. Its results are placed in ``build/syn/pnr/<unit>``. The ray setup was laid out by
``make pnr PNR_UNIT=setup``.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bhr_fp_add``
     - ``bhr_ray_setup``
   * - Cells after synthesis
     - 958
     - 39,611
   * - Area of cells after layout, utilization
     - 159 square micrometres, 51%
     - 7,372 square micrometres, 49%
   * - Setup slack by synthesis: own, netlist
     - 16 ps, -48 ps
     - 1 ps, -287 ps
   * - Register-to-register setup slack by synthesis: estimate, netlist
     - 42 ps, -19 ps
     - 1 ps, -287 ps
   * - Worst setup slack after layout, slow corner
     - 80 ps
     - 311 ps
   * - Register-to-register setup slack after layout
     - 311 ps
     - 331 ps
   * - Worst hold slack after layout, fast corner
     - 5 ps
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
