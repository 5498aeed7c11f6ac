Load-store unit and cluster
===========================

The load-store unit (``jv_lsu``) serves the vector memory ops of the four contexts that share the vector unit. It takes each memory op's base and stride from the core's issue port, translates every element through a TLB shared by the contexts, with faults precise to the element, reads and writes memory over one AXI4 manager port, and exchanges data with the vector unit over the load and store streams and two streams added for it, index packets and store checks. The cluster top (``jv_cluster``) holds the vector unit (``jv_top``) and ``jv_lsu`` and gives each core one issue port. One 400 MHz clock and one synchronous active-low reset cover the cluster.

.. code-block:: text

    core c --issue (op, base, stride)--> jv_cluster --op--> jv_top --m_axis_index--> jv_lsu
      ^                                      |                 |  <--s_axis_check--
      +-- afull, trap, retire <--------------+                 |  <--s_axis_load---
                                             |                 |  --m_axis_store-->
                                             +--request------------------------------> jv_lsu --AXI4--> memory
                                                                                         +--walk request/response--> page-table walker
    APB4 --> jv_cluster: vector-unit registers at 0x0000, load-store registers at 0x1000        +--irq

The ports are given in the interface document (sections Cluster ports, Load-store unit ports, AXI4 port, Walk port and Load-store streams) and the signals between the units of ``jv_lsu`` in the load-store unit interfaces document.

Memory ops
----------

Every memory op moves one whole 512-bit register: 32 elements of 16 bits (LD, ST and the .H ops) or 16 elements of 32 bits (the .W ops). Element i of a 16-bit op is bits 16i+15:16i of the register and element e of a 32-bit op bits 32e+31:32e. In memory an element occupies its size in bytes from its address, least significant byte first.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - mode
     - ops
     - address of element i
   * - unit stride
     - LD, ST
     - base + 2i, so the op covers 64 contiguous bytes
   * - strided
     - LDS, STS (.H, .W)
     - base + i x stride, where stride is a signed 32-bit byte count; zero and negative strides are legal
   * - indexed
     - LDX, STX (.H, .W)
     - base + index[i], where index[i] is a 32-bit byte offset, zero-extended

An indexed .W op takes its 16 indices from register vb and an indexed .H op its 32 indices from the pair vb:vb+1, index i in bits 32j+31:32j of register vb + i div 16 with j = i mod 16. Virtual addresses are 48 bits, and every address sum is taken modulo 2^48, so an op wraps from the top of the address space to its bottom. Physical addresses are 40 bits. Pages are 4 KiB, and each context has its own address space.

Inside the vector unit an LDS or LDX behaves as an LD and an STS or STX as an ST. LDX and STX also read their index register and send it to the load-store unit as an index packet. A store sends only its data, and the load-store unit keeps the indices of an STX from its packet.

Cluster
-------

Each core has one issue port on ``jv_cluster``: write enable, the 52-bit op word, a 48-bit base and a 32-bit stride, and almost-full. The cluster writes every op to ``jv_top`` and, in the same cycle, every memory op (LD, ST and opcodes 8 to 15) to the request queue of ``jv_lsu``, eight entries per context. The core's almost-full is the OR of both blocks' almost-full, and both rise with three entries free, so a core that keeps the issue contract never meets a full queue in either block. A memory op that meets a full request queue is written to neither block and sets the request-overflow error bit of the load-store unit. ``jv_top`` reports in the write cycle whether it took the op, dropped it at a full queue, discarded it during a trap, or took it as illegal, and ``jv_lsu`` keeps that mark with the request, because an op that will never execute is answered without touching memory. The APB window of the cluster places the vector unit's registers at 0x0000 and the load-store unit's at 0x1000. ``jv_cluster`` holds no other logic.

Faults
------

Faults are kept per 16-bit slot of the register: a 16-bit element is one slot, and element e of a 32-bit op covers slots 2e and 2e+1. A unit-stride op is checked as 32 elements of 16 bits. An element faults when

- its address is not a multiple of its size in bytes,
- its page has no mapping in its context,
- its page lacks the permission that it needs (read for a load, write for a store), or
- it belongs to a load and the read beat that carried it returned SLVERR or DECERR.

Elements are translated in ascending order, and accesses stop at the first element that faults in alignment or translation. No later element of the op is accessed. A read error is found only when its data returns, so elements above it may have been read already. Reads have no side effects that software could see, because the unit also reads for loads that are later squashed.

The fault mask of an op, the load beats' TUSER or the store check, has the bits of exactly one element set: the lowest element that faulted, over every cause. A 16-bit element sets one bit and a 32-bit element two. The vector unit traps with cause memory fault when the op is the oldest of its context, and the trap element is the lowest set bit. A faulting load writes no register and a faulting store writes no memory. Software restarts the whole op after it has handled the fault. The data of a faulting load's beats is not specified.

Accesses
--------

An access is one TLB lookup and at most one AXI4 transaction, and the unit makes at most one access per cycle. A unit-stride op touches two or three 32-byte blocks and at most two pages. Each page's part of it is one access and one INCR burst of 32-byte beats that starts at the block holding the part's first byte, so an op whose base is a multiple of 32 is one access and two beats. A strided or indexed access covers the current element and the elements that directly follow it in the same 32-byte block, up to four in all, and it is one single-beat transaction. Write strobes select the bytes of the elements. Where two elements of one store cover the same byte, the higher element's value remains, whether they share an access or not.

The AXI4 ID of a transaction is its context, so the responses of one context return in order and its writes take effect in the order issued. A write's W beats are never ahead of its address. RREADY and BREADY are high outside reset, because every load op reserves its rows of the load RAM before its first read and every write's data is already in the store RAM.

Translation
-----------

The TLB holds 32 entries, tagged with context and virtual page number, fully associative and replaced by pseudo-LRU. Access generation and the store writes have one lookup port each. A miss sends a walk request on the walk port, tagged with the context and the lookup port, unless a walk with that tag is outstanding, so at most one walk per context and port is in flight. The walker answers each request once, in any order, and the tag of a response says which access it serves. Hits of every context continue while walks are outstanding.

A response with a mapping fills an entry, and its permissions are cached with it. A response with no mapping is not cached, and the element faults. Every response also serves the access that waits for it, which looks up again within two cycles, so an access makes progress even when its result was not cached. A result kept for a waiting access is dropped when that access dies at a trap of its context and when an invalidation of its context and page takes effect after the response, so an access restarted after a trap never uses a translation older than the last invalidation.

Software invalidates entries through TLB_INVAL, for whole contexts or for one page of them. A lookup from the second cycle after the APB write completes misses the invalidated entries. A walk of a context that is in flight when an invalidation of that context takes effect still serves its access but is not cached, so a mapping that was changed before the invalidation never enters the TLB through a walk that read the old tables. Software must drain a context's stores before it changes a mapping that they use, because stores are translated again when they write (see Stores).

Loads
-----

A load op reserves two rows of its context's 32 in the load RAM when its first access is picked, so one context can have 16 load ops in flight, which covers a read latency of 24 cycles at one beat per cycle. The read data of a context arrives in order and is collected in its own 512-bit assembly register. When the op's last read has returned, its two beats are written to the load RAM and offered on the load stream with their fault masks, in program order per context, round robin over the contexts that have a complete beat. Beats of dead load ops go behind the complete beats of live ops of other contexts, except that a dead beat that has waited through fifteen live beats goes next, so a context that floods the stream with dead ops after a trap takes at most one beat in sixteen while the others keep it full, and its dead beats are never starved. A context's own live loads after a trap wait behind its dead beats, because positions are kept. The rows are freed when beat 1 is accepted.

Stores
------

A store op reserves a pending entry (20 per context) and rows of the store RAM (32 per context) when its first access is picked: two data rows, and for an STX also two or four rows for its indices. Access generation then translates every element as for a load, without touching memory, and the unit sends the store's check with its fault mask. The pending entry records the physical ranges that the store will write: one per page part for a unit-stride store, because the two pages need not be adjacent in physical memory, and the hull of its elements' physical bytes for a strided or indexed store.

The vector unit sends a store's data only after a clean check, and only when the store is its context's oldest op or follows a store that has sent its data, so every store that sends data retires. Store data of a context fills the oldest store of that context that is live and has no data yet. A retire pulse with ``retire_store`` marks the oldest live store of the context that has not retired. A retired store whose data has arrived is written: its element addresses are generated again, looked up on the write port and written, in program order per context and round robin over contexts. A write-port lookup that now finds no mapping or no write permission writes nothing for its elements and is reported as a store error, and its access counts as answered. The store's rows are freed when its last W beat has been accepted, or when its last access has failed its lookup, and the ranges and the pending entry are kept until every access of the store has received its write response or failed its lookup.

Ordering
--------

Within a context, memory ops take effect in program order. A load returns, for every byte, the value of the youngest store of its context that is older than the load, or memory's value if there is none.

Stores write memory only after they retire, so a younger load can find an older store still pending. A load access of the same context whose blocks overlap a range of a pending store waits until that store's last write response, and so sees its data. This holds for each part of a page-crossing store. An older load never sees a younger store, because a store retires only after every older op of its context and a load retires only after its data has arrived.

Nothing else is ordered. Ops of different contexts are not ordered with respect to each other, so a load of one context may see, byte by byte, either the value before or after a store of another context that is in flight. The elements of one load are read in any order. The memory must complete the transactions of one ID in the order they were issued, as AXI4 requires for overlapping addresses.

Positions, credits and reservations
-----------------------------------

The streams between the two blocks carry no op number. Each is matched to the ops by position, so everything that one block owes the other for an op is owed whatever became of the op (interface document, section Load-store streams). The unit answers every memory op at its position: two load beats for a load op, one check for a store op, and it consumes one index packet for every indexed op. An index packet may arrive while its op still waits in the request queue behind other ops of its context. The unit keeps it in the context's index rows, which the vector unit's credit keeps from overflowing, and counts the indexed ops written, so such a packet is never taken for a protocol error. An op that the vector unit dropped, discarded or found illegal is dead from the start, and an indexed op whose packet is void is dead from its packet. It is answered without any access, its beats carry zero data and no fault bit, its check has no bit set, and it never writes.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - resource
     - size
     - reserved
     - returned
   * - request queue
     - 8 per context
     - written by the core; almost-full with three entries free
     - when access generation takes the op
   * - index rows
     - 4 per context, of 256 bits
     - one credit per beat, held by the vector unit
     - one ``index_credit`` pulse per row from the cycle after the op has been translated to its end (for an STX, its indices are then in the store RAM)
   * - load RAM rows
     - 32 per context
     - two, at the first access of a load op
     - when beat 1 of the op is accepted
   * - pending stores
     - 20 per context
     - at the first access of a store op
     - when every access of the store has its write response or has failed its lookup, or when a dead store's check has been sent
   * - store RAM rows
     - 32 per context
     - two, plus two or four for an STX, at the first access of a store op
     - all at once, after the store's last W handshake or the failed lookup of its last access, or for a dead store once its check is closed
   * - read-address queue
     - 4
     - at the pick of a load access
     - at the AR handshake

A context that lacks any of these waits, and round robin gives its turn to the others. A context waiting for a walk, an index packet, a store range or a reservation never holds up another context.

Traps
-----

A load or store that is squashed in the vector unit stays in the load-store unit until it is answered. When ``trap_valid`` of a context rises, every op of that context written before that cycle becomes dead two cycles later, wherever it is in the load-store unit, except a store that has received its retire pulse, which is still written. An op written from the rise on is not affected by this trap: the vector unit discards the ops written up to its acknowledge, and an op written after an acknowledge in the first cycle of the trap record is live. A dead load picks no new access and is answered at its position, and the data and mask of its beats are not specified. A dead store never writes, still sends its check if that is owed, and frees its rows, ranges and pending entry. A load waiting on a dead store's range stops waiting. A walk in flight for a dead access completes and is cached as usual, and no later access is answered from its result without a lookup in the TLB. An index packet that the vector unit has started is completed and is taken by its dead op. The vector unit sends void packets for indexed ops that it squashes before their packets start, so an op that the load-store unit took as live can receive a void packet, and it is then dead too.

Arbitration and isolation
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - resource
     - rule
   * - access generation
     - round robin among contexts whose current op can proceed; a context waiting on a walk, an index packet, a store range or a reservation is skipped
   * - TLB walks
     - one per context and lookup port; hits of every context continue under misses
   * - load RAM
     - 32 rows per context, reserved before the read, so RREADY never drops
   * - load stream
     - beats offered round robin among contexts with a complete beat, dead ops' beats behind live ones with one in sixteen at least (see Loads); the vector unit's landing RAM holds the beats of load ops not yet renamed
   * - store checks
     - round robin among contexts with a check ready; the vector unit accepts every check
   * - store data
     - rows reserved before the check, so the vector unit sends data only into reserved rows, and TREADY drops only for short RAM write contention
   * - index stream
     - credit per context, returned as rows free
   * - store writes
     - one access per cycle, round robin among contexts with a retired store whose data has arrived; single-beat writes of different contexts interleave, and a unit-stride burst is at most three beats

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - behaviour
   * - memory op written while the request queue is full (the core broke the issue contract)
     - op written to neither block; request-overflow error bit of the context
   * - misaligned element, translation fault, read error
     - precise memory-fault trap at the lowest faulting slot
   * - walk response with no mapping
     - the element faults; nothing is cached
   * - invalidation while a walk of that context is in flight
     - the walk's result serves its access and is not cached
   * - write response SLVERR or DECERR
     - write-error bit; the first failing write's AWADDR and the store's tag in STORE_ERROR; interrupt while enabled and not cleared
   * - write-port lookup with no mapping or no write permission
     - write-lookup error bit; the element's virtual address and the store's tag in STORE_ERROR; the element is not written; interrupt as above
   * - index beat that breaks the packet rule, or of a context with no indexed op written whose packet has not started
     - index-protocol error bit; a beat with no op waiting is dropped, any other is used by position
   * - store beat of a context with no live store waiting for data, or TLAST on the wrong beat
     - store-protocol error bit; a beat with no store waiting is dropped, any other is used by position
   * - store check of a context with no store op waiting for one
     - the vector unit's check-protocol error bit; the check is dropped
   * - APB access to an unmapped address
     - PSLVERR, read data zero, no effect

A write error is found after the store has retired, so it does not trap. The other elements and the later stores of the context are written as usual.

Reset
-----

One reset covers the cluster, and the memory and the walker are reset with it, so nothing owed before reset is sent after it. What each port does during reset and in the first cycle after it is given in the interface document, section Reset. The TLB is empty after reset, every queue, row, pending entry and credit is free, and the vector unit holds four index credits per context. The contents of the load and store RAMs are not reset and are never read before they are written.

Registers
---------

The load-store registers sit at 0x1000 in the cluster's APB window and are listed in the interface document, section Load-store registers.

Targets
-------

The requirements give no figures for this unit, so these are the specification's targets. They are measured at the cluster with a memory model of fixed 24-cycle read and write latency, with TLB hits and no stream backpressure unless stated, by the top-level tests named in the last column (``make test``). The clock target is measured by ``make synth`` and ``make pnr`` of ``jv_lsu``.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - target
     - scenario
     - test
   * - unit-stride load stream at least 0.9 beats per cycle
     - one context, 1,000 LDs, beats per cycle on the load stream from the first beat to the last
     - ``target_lsu_load_stream``
   * - unit-stride store stream at least 0.9 beats per cycle
     - one context, 1,000 STs, W beats per cycle from the first to the last; the run also reports the peak of pending stores
     - ``target_lsu_store_stream``
   * - one access per cycle for strided and indexed ops
     - a 32-element LDS.H with a stride of 32 bytes or more issues its 32 reads in 32 consecutive cycles; with a 2-byte stride each read carries four elements
     - ``target_lsu_strided``
   * - fair share
     - four contexts streaming unit-stride loads; each gets 25% ± 2 points of the load beats in every 1,024-cycle window after the first
     - ``target_lsu_share``
   * - isolation
     - contexts 1 to 3 streaming unit-stride loads keep at least 90% of the load beats per cycle that they get with context 0 idle, while context 0 floods indexed loads whose elements all miss the TLB or fault, and while it floods strided stores
     - ``target_lsu_isolation``
   * - element-precise faults
     - the trap element equals the model's lowest faulting slot in every memory fault of every test, and no faulting store writes memory
     - fault monitor in every test
   * - ordering
     - every load matches the model's memory image under random mixes of overlapping loads and stores in four contexts with traps, page-crossing unit-stride stores followed by loads of the second page, and reordered walk responses
     - ``lsu_random_mix``, ``lsu_page_cross_store_load``
   * - clock
     - 400 MHz at the ASAP7 slow corner
     - ``make synth``, ``make pnr``

These tests exist in the cluster testbench and, under the same names, in the unit testbench of ``jv_lsu``. The results of both testbenches are listed in the test plan.

Protocol model
--------------

The ordering, position and cancel rules are model-checked in Murphi before the RTL of ``jv_lsu_store`` and ``jv_lsu_agen`` is written. A message model runs the vector unit, ``jv_lsu``, the walker and memory as processes over bounded channels, and a pipeline model runs access generation and the store path of one context cycle by cycle, with the other context competing for the pick. Both check that every row, range and pending entry has one owner, that every load that retires returns the value of the youngest older store of its context or memory's, that no dead or faulting store writes and every store writes its own data in program order, that beats, checks and index packets arrive at their positions, and that every op is answered. ``make model`` runs them outside CI. Their sizes, run times and what they leave out are given in the document Protocol models of the load-store unit, next to the models.

The models depend on the rules below. Each is stated in the section named, of this document or of the load-store unit interfaces document:

- A taken indexed op whose packet is void is dead. A void index beat takes a credit and a row like any other beat, and an op frees its rows at its close, because an access that misses or waits for a range is picked again (Positions, credits and reservations; Index buffer).
- A dead op is picked once without a lookup and answered at its position, and a dead or faulting store has no range, so no load waits for it (Access generation; Store ops).
- The vector unit sends a store's data only after a clean check and only behind stores that have sent theirs, so every store that sends data retires (Stores).
- A miss, a range wait or a fault in the TLB stage squashes the later accesses of the same context, and a write-port miss squashes the later write picks (Access generation; Store ops).
- A store's ranges are known at its close, in P+2 of its last access, one cycle before its check (Store ops; Hazards).
- The cancel at a trap covers exactly the ops written before ``trap_valid`` rose (Traps; Trap cancel).

The pipeline model found three faults, two in its own first rules and one in a cancel that covered every op held two cycles after the rise of ``trap_valid``. Each is excluded by a rule above and becomes a test of the unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - case
     - rule that excludes it
     - test
   * - An ST and an LD of the same block are picked in consecutive cycles. With the store's range written with its check in P+3, the load's hazard check in its own P+2, in the same cycle, finds no range, and the load returns memory's old value.
     - ranges written at the store's close in P+2
     - ``lsu_hazard_store_load_back_to_back``
   * - The cancel of a trap takes effect in the cycle a squashed ST sends its check. A pending entry written in that cycle after the cancel has marked the others stays in the list, is never freed and keeps its reservation, so the op is never finished and a full list stops the context's stores.
     - the cancel covers an entry written in its own cycle
     - ``lsu_trap_in_store_check_cycle``
   * - An ST faults, the core acknowledges in the first cycle of the trap record and writes an LDX in the next cycle. A cancel of every op held two cycles after ``trap_valid`` rises also kills that live LDX, whose beats the vector unit then takes as its data.
     - only ops written before ``trap_valid`` rose are cancelled
     - ``lsu_trap_ack_early_then_op``
