Context manager
===============

The context manager (``bhr_ctx``) is the APB4 slave of the block. It holds the whole register map of the
interface specification, the shadow set and the two active banks of each of the four contexts, the
in-flight counts per context and epoch, the commit, abort and flush state, the fault records, the
performance counters and the interrupt. Other units see it through ``bhr_cfg_if`` and report to it through
``bhr_evt_if``. It has no RAM. Each context is an instance of ``bhr_ctx_context``, and the counters are in
``bhr_ctx_perf``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - APB4 inputs
     - Register access; ``pprot`` is ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - APB4 outputs
     - Read data and response
   * - ``irq``
     - output
     - Level interrupt
   * - ``cfg``
     - ``bhr_cfg_if.ctx``
     - Active banks, active ring, unbanked settings, epochs, ``init_done``, abort and flush levels, commit
       pulses, ring read pointers
   * - ``evt``
     - ``bhr_evt_if.ctx``
     - Acceptances, rays taken by the bin manager, INVALID results, retirements and publications, faults,
       ring pointers, bin state and performance events

APB access
----------

An access takes three cycles, because ``pready`` is low in its first access cycle. The request (``paddr``,
``pwrite``, ``pwdata`` and ``pstrb``) is captured in every cycle in which ``psel`` is high and the access does
not complete. In the next cycle the captured address is decoded, and the read data, the error response and
the target of a write are registered. The access completes in the cycle after that, once ``pready`` is high,
and everything that acts then comes from those flops, so no path runs from an APB input to anything but the
capture flops. A read therefore returns the register state of the cycle before completion, and a write takes
effect at the end of the access cycle. ``pready`` is high only in the cycle in which an access completes. It
is low while ``rst_n`` is low and until one cycle after ``evt.store_init_done``, when every bit of
``cfg.init_done`` rises, so the ray intake and the APB port open together. An access held on the port through
initialization completes in that cycle. An address whose bits 1:0 are not zero counts as unmapped.

The write to RING_RPTR is checked against the read pointer and the RING_WPTR of the cycle before completion.
The merged new pointer is formed in the decode cycle, and the write is refused unless the new pointer lies
from the old pointer to RING_WPTR in ring order. Two 32-bit compares decide that, which is the same as
refusing a step ``d`` = new minus old greater than the gap ``g`` = RING_WPTR minus old, both modulo 2^32. A
write to FAULT_INFO clears the record whatever its data and strobes.

Commit, retire and abort
------------------------

A write of CMD.COMMIT that completes in cycle *T* sets COMMIT_PENDING from *T* + 1. The fire condition of
the specification is evaluated from registered state, so the commit fires in *T* + 1 at the earliest. The ring
state that a commit with a new ring waits for (RING_WPTR equal to RING_RPTR and to the issue pointer) is
registered as well, so ``cfg.commit`` depends on no input of the unit. While both in-flight counts are zero no
entry can be issued or completed, so the ring state of the cycle before is exact when it matters. In the
fire cycle ``cfg.commit`` pulses, and at its end the shadow set is copied into the bank of the other epoch,
the ring registers into the active ring, EPOCH flips and EPOCH_SEQ increments, so all of them are visible
from *T* + 2. Each bank carries the sequence number of the commit that filled it (bank 1 starts at 0xFFFF).

.. list-table::
   :header-rows: 1

   * - Event
     - Takes effect
   * - Retire of the old epoch
     - At the clock edge where its in-flight count becomes zero, counting the events of that cycle, so
       RETIRED_SEQ and the retire bit change in the same cycle as the count reads zero. The hit unit sends
       a retire in the cycle after the handshake on the hit port, so a count falls one cycle after it. A commit whose old
       epoch is empty, with no ray of it accepted in the fire cycle, retires at the end of the fire cycle.
   * - A second commit
     - In the cycle after the retire of the first, since it waits for the same count
   * - ABORT_BUSY
     - Set at the end of the write, cleared at the edge where both counts become zero. An abort written while
       nothing is in flight reads busy for one cycle.
   * - FLUSH_BUSY
     - High while ``cfg.flush`` is high (from *T* + 1), in the cycle after it falls, and while
       ``evt.flush_busy`` is high

A ray accepted in the cycle its context's count reaches zero keeps ABORT_BUSY set, because the count
includes it. Writing COMMIT and ABORT together sets both, and the commit waits for the abort to finish.

Flush
-----

Each context counts the rays ahead of the store. It adds every acceptance on ``evt.accept_*`` and subtracts
every ray that the bin manager takes from the intake queue (``evt.store_*``) and every INVALID result that
the return arbiter takes from the key generator (``evt.invalid_*``). Both of these events come one cycle
after the handshake they report, so the count may be one too high for a cycle and is never too low. It does
not depend on the depth of the key generator's pipeline or queue.

A FLUSH write that completes in cycle *T* copies the count, including a ray accepted in *T*, into a flush
count. ``cfg.flush`` pulses in *T* + 1 and then stays high while the flush count is nonzero. The flush count
falls by one with every ``evt.store_*`` of the context and is cleared once no ray of the context is ahead of
the store. The key generator keeps the rays of a context in order, so the rays accepted up to *T* are the
first to reach the bin manager. An INVALID result can overtake them, so it is not counted down, and the
flush count then covers a later ray instead. ``cfg.flush`` therefore stays high until the cycle after the
report of the last such ray, which is after the cycle in which the bin manager took it. The bin manager marks
every ray of the context that it takes while ``cfg.flush`` is high (see the bin manager's Releases section).
The count is 8 bits wide per context, and the checker asserts that it never wraps.

Fault records and counters
--------------------------

Each context keeps the address, kind and response of its first fault since the record was cleared, and a
16-bit count that saturates at 0xFFFF. When the memory port and the scheduler report a fault of one context
in the same cycle, the memory port's fault is taken as the first and the count grows by two. An OVERFLOW
fault records a zero response. The response is stored as the event carries it, so the record shows SLVERR or
DECERR as the memory port, the node cache or the scheduler received it. The twelve performance counters wrap
at 32 bits, hold while PERF_CTRL.FREEZE is set and read zero after a clear, even when an event arrives in the
clearing cycle. Events are registered before they are counted, which keeps the intake's handshake off the
counters, so a counter shows an event one cycle after it occurred. An event of a cycle with a clear or a
freeze is dropped at the register.

Interrupt
---------

``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE, registered and then gated by ``rst_n``, so it follows the
status and the enables one cycle later and is low from the first cycle of a reset. The fault bits follow the
fault counts directly. The ring bits compare RING_WPTR minus RING_RPTR with the active RING_WATERMARK over two registered
steps, so a ring bit follows a pointer change two cycles later. A retire that arrives in the cycle that
clears its bit leaves the bit set.

Choices where the specification is open
---------------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Behaviour
   * - TLAS_ROOT_LO and RING_BASE_LO low bits
     - Stored and read back as written, and not used by the hardware
   * - RING_SIZE above 16
     - Stored as written and passed to the active ring unchanged
   * - Sampling point of reads and checks
     - The cycle before completion, as described under APB access
   * - Two faults of one context in one cycle
     - The memory port's fault is the first

Verification
------------

The testbench ``bhr_ctx_tb`` drives the APB port with read, write and expect-error tasks and drives every
event input itself. A cycle model written from the interface specification runs beside the unit and compares
every ``cfg`` output, ``pready``, ``irq`` and every APB response in every cycle. Directed sections check each
register's reset value and access type against a table typed from the specification, the byte strobes,
unmapped and misaligned addresses, the shadow write refused while a commit is pending, RING_RPTR steps
backward, forward past RING_WPTR and across the 32-bit wrap, commit timing (*T* + 1 and *T* + 2), a commit
held by rays, by an abort and by a ring change, the retire sequence, the abort and flush status, the fault
rules including saturation and the stored response of each memory fault kind with SLVERR and DECERR
(literal FAULT_INFO values), flushes with a ray in the key pipeline, with three rays (one of them INVALID)
waiting in front of a full store beside a ray of another context, and with a later ray behind an INVALID
one, the counters with freeze and clear, the interrupt levels, the sequence numbers
across the 16-bit wrap, random traffic, and a reset in mid-traffic followed by an access in the first cycle
after it. A C program built from ``include/bhr_regs.h`` dumps the header, and the testbench checks every
offset, field and reset value in it against its own table. Checker modules ``bhr_ctx_chk`` and
``bhr_ctx_context_chk`` hold the APB rules and the count, commit, epoch and retire invariants.

``make test TESTS="ctx_full ctx_sort"`` runs the full build on seeds 1 to 3 and the sort-only build on seeds 1
and 2, each from a random start state. The wrap of the 32-bit performance counters is not exercised.
