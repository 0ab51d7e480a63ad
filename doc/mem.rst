Memory port
===========

The memory port (``bhr_mem``) is the only AXI4 master of Bharal-RTU. It merges the line reads of the
node cache and the stack refills of the scheduler onto the read channels, and the stack spills and, in the
sort-only build, the ring entries of the packet writer onto the write channels. It routes read data and
write responses back by AXI ID. Every burst is INCR with 16-byte beats (``size`` 4), ``cache`` 0b0011 and
``prot`` 0, and never crosses a 4 KB boundary. The port is parameterized by ``BUILD``. The packet writer
exists only in the sort-only build, and the read and spill paths only in the full build.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``m_axi_*``
     - flat AXI4 master
     - Widths as in the interface specification (Ports)
   * - ``fill_rd``
     - ``bhr_axi_rd_if.port``
     - Line reads of the node cache, IDs 0 to 31, 4 beats
   * - ``refill_rd``
     - ``bhr_axi_rd_if.port``
     - Stack refills of the scheduler, IDs 32 to 47, 2 beats
   * - ``spill_wr``
     - ``bhr_axi_wr_if.port``
     - Stack spills of the scheduler, IDs 0 to 15, 2 beats
   * - ``pkt``
     - ``bhr_pkt_if.dst``
     - Packets from the bin manager (sort-only build)
   * - ``fault_res``
     - ``bhr_vr_if.src`` of ``hit_t``
     - FAULT results of failed ring entries, to the return arbiter
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - ``init_done``, ``ring`` and ``ring_rptr``
   * - ``evt``
     - ``bhr_evt_if.mem``
     - ``publish_*``, ``mem_fault*``, ``ring_wptr``, ``ring_iptr``, ``perf_node_fetch``

Requesters drive their own AXI IDs and burst lengths. A requester keeps ``ar_valid`` or ``aw_valid``, and
``w_valid``, high with its payload unchanged until the port takes it. Read data and write responses have no
ready, so a requester must take every beat in the cycle it is presented.

The port opens one cycle after every bit of ``cfg.init_done`` is set. Before that, every AXI valid and
both ``m_axi_rready`` and ``m_axi_bready`` are low, and no request is taken. Afterwards ``m_axi_rready``
and ``m_axi_bready`` stay high. Every AXI valid and both readies are also gated by ``rst_n`` itself, so
they are low from the first cycle of a reset, before the flops behind them clear.

Reads
-----

The node cache and the scheduler are arbitrated round robin, one read address per cycle, into a
two-entry skid buffer in front of ``m_axi_ar*``. Read data is registered and then presented to the
requester that owns the ID, so a beat reaches its requester one cycle after it is taken from the bus.
Beats of different IDs may arrive interleaved and in any order, and each beat carries its ID, ``resp``
and ``last``. An SLVERR or DECERR beat is passed on unchanged, and the requester ends the affected rays
and records the fault.

``evt.perf_node_fetch`` pulses one cycle after each read address with an ID below 32 is taken by the bus.

Writes
------

The spill path and the packet writer are arbitrated round robin, one burst at a time, into a two-entry
skid buffer in front of ``m_axi_aw*``. Each burst taken also enters a four-entry order queue. The data
channel serves the bursts of that queue strictly in order, so a burst's beats all leave before the next
burst's first beat. The port ends each burst by counting its beats against ``len``, and drives
``m_axi_wlast`` from that count.

A burst's data may leave before the slave takes its address, as AXI4 allows, but never before the port
has taken the address from the requester. A requester may present its data before or after its address.
When four bursts wait for their data, the port takes no further address.

Write responses are registered and routed by ID, IDs 0 to 15 to the spill path and 16 to 19 to the packet
writer. An error response of a spill is passed on with its ID, and the scheduler acts on it.

Packet writer
-------------

In the sort-only build the packet writer turns each packet of the bin manager into one ring entry. The
entry of a context is written at its ring's issue pointer, as one burst of 1 + 3 *n* beats on write ID
16 + context: the header beat of the Sort-only ring entry format, then each 384-bit ray as three beats,
bytes in little-endian order. ``cfg.ring[c]`` gives the ring's base and size.

Intake
~~~~~~

The writer drives ``pkt.take[c]`` high while context *c* can take one more packet:

- the issue pointer minus ``cfg.ring_rptr[c]`` is below the ring size
- fewer than eight entries of the context are in flight
- the context is not stopped by a write error

The two room conditions come from registers computed from the pointers of the cycle before, except
``cfg.ring_rptr``, which counts from two cycles before. The read and completion pointers only add room and a
rewind only removes entries, so their old values are safe. A start adds one entry, and starts are at least two
cycles apart because the address goes first, so registers for the room with one and with two more entries give
the exact room after the last start and after one in the current cycle. The ring fill is not subtracted in
the cycle before the room registers. The differences of the issue pointer and of the completion pointer from
``cfg.ring_rptr`` are both registered a cycle earlier. The room registers take the second after a rewind in
the last cycle and the first otherwise, and add the start of the last cycle to it through the entry mask.
Because software can never move RING_RPTR past RING_WPTR, this sum does not wrap. The table fill never
exceeds eight entries, so its low four bits are compared. The address of each context's next entry is registered the same way. A context starts nothing
in the cycle after a commit or a rewind, which may change its ring or its issue pointer. No path therefore
runs from ``cfg.ring_rptr`` or ``cfg.ring`` to ``take``, ``pkt.ready`` or the write address.

A packet whose first ray is taken in the current cycle already counts in ``take``, so the bin manager may
pick the next packet in the cycle in which the previous one starts. The path from ``pkt.valid`` to ``take``
is combinational for that reason, and the bin manager must not make ``pkt.valid`` depend on ``take`` in the
same cycle.

The first ray of a packet is taken only while its context can start it and the previous entry's address has
gone to the arbiter. A packet offered for a context that a write error stopped after the bin manager picked
it waits until the context resumes. The writer then takes one ray per three cycles, because each ray is three
beats. Two staged rays let the next entry's address reach the order queue before the current entry's last
beat, so entries follow each other without a gap.

Entries in flight
~~~~~~~~~~~~~~~~~

Each context keeps a table of eight entries in flight with the ray count and epoch of each entry, and the
tags of their rays in a 512 x 16-bit RAM. An entry stays in the table from its first ray until it is
published or returned. Eight entries cover the round trip of an entry, which is its burst, the memory
latency and about six cycles of the port, for one context alone:

.. list-table::
   :header-rows: 1

   * - Rays per entry
     - Write latency
     - Data beats per cycle
   * - 16
     - 200 cycles
     - 100%
   * - 8
     - 100 cycles
     - 100%
   * - 1
     - 100 cycles
     - 28%

``make test TESTS=mem_sort`` measures these figures with one context, a write latency fixed at the value
shown and no backpressure, over 4,000 cycles. By the round trip above, 16-ray entries keep the port busy up to
a latency of about 330 cycles and 8-ray entries up to about 170. Entries of a few rays leave the port partly
idle, because eight of them carry only 32 beats in a round trip of about 110 cycles.

Completion and errors
~~~~~~~~~~~~~~~~~~~~~

Write responses of one ID return in issue order. On OKAY the oldest entry of the context is published:
``ring_wptr`` increments and ``evt.publish_*`` carries the context, the epoch and the ray count in the same
cycle. ``ring_wptr`` and ``ring_iptr`` are registers.

On SLVERR or DECERR the context stops taking packets and, two cycles after the response, raises
``evt.mem_fault`` with kind PACKET, the response as received and the entry's address. The ring base and
the entry's index in the ring are registered with the response, and the address is their sum, added in the
second cycle. It waits for the responses of its other entries in flight, which are not published whatever
they say, and reports every further error response in the same way. It then returns
every ray of the failed entry and of each later entry as a FAULT result (``tag``, ``ctx``, ``epoch``,
``inst_id`` 0xFFFFFFFF, every other field zero), one ray per cycle, sets the issue pointer back to
``ring_wptr`` and resumes. The next packet of the context is written to the failed entry. The contexts
return their rays one at a time, in round-robin order.

Connecting the port
-------------------

In the full build, connect ``pkt`` to an interface instance of its own. The port drives its ``ready`` and
``take`` low and keeps ``fault_res`` idle and the ring events at zero. In the sort-only build, tie the valids
of ``fill_rd``, ``refill_rd`` and ``spill_wr`` low. The port ignores them and the read channels stay idle.

Checks
------

``bhr_mem_chk`` is bound to the port and ``bhr_mem_writer_chk`` to the packet writer. They assert:

- stable payload while any AXI valid, or a requester's valid, waits for ready
- ``size``, ``burst``, ``cache`` and ``prot``, the burst length of each ID range, and IDs inside the map
- no burst crossing a 4 KB boundary, and 16-byte aligned addresses
- ``wlast`` on the last beat of each burst, in the order of the addresses, and read bursts of the expected
  length
- no response for an ID without a burst outstanding
- no AXI activity before initialization ends, and ``rready`` and ``bready`` high afterwards
- packet framing on ``pkt``, and room for every packet offered
- in-order completion, where ``ring_wptr`` moves by one with a publish event of its context, and the issue
  pointer moves by one or back to ``ring_wptr`` after a failure
- pointer order, ring and table bounds, and FAULT results that are well formed and stable while they wait

Tests
-----

``make test TESTS="mem_full mem_sort"`` runs both testbenches on three seeds. Each has a small AXI4 memory
model with a latency of 60 to 200 cycles, reordering across IDs, interleaved read data, random stalls on every
channel and SLVERR or DECERR at chosen addresses. The testbenches print what they covered and fail if any
listed case did not happen.

``tb_mem_full`` drives 32 fill IDs, 16 refill IDs and 16 spill IDs at random. It checks every read beat
against the expected memory (the model's background pattern, or the data of an earlier spill), the
response of every beat and every spill against the error map, and every spill in the model's memory. It runs
random traffic, heavy backpressure, full rate, and a reset in mid-traffic with a request in the first cycle
after it, and it checks that requests made before initialization wait.

``tb_mem_sort`` stands in for the bin manager and for software reading the rings. It builds each ring entry
from the Sort-only ring entry format and compares it byte for byte once published, with the burst length. It
runs packets of four contexts on rings of 1 to 16 entries, two rings held full and then released, errors
injected among several entries in flight, heavy backpressure on AXI and on the FAULT results, a reset in
mid-traffic with a packet offered in the first cycle after it, and the rate measurements above. It ends with
a write error on the oldest of eight entries in flight, once with 1-ray and once with 16-ray entries, while
the next packet waits for room with its last beat held on the port. Every ray
must end exactly once, published or returned as FAULT, and only rays of the failed entry and of the entries
in flight behind it may return.

The packet writer's own flops do not start from a random state in ``mem_sort`` yet, because the read check
of the tag RAM's checker starts from the random state too. Its queues and arbiters do.
