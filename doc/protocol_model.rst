Defect-map protocol models
==========================

The defect-map cache serves lookups of the scheduler and the learner, fills lines from DRAM with up to eight interleaved read bursts and writes back the learner's entries. Its protocol is checked by two Murphi models, run by the rumur model checker at the smallest size at which requests collide. ``make model`` builds and runs both, outside CI. It fails when a model reports a violation or gives no verdict within five minutes.

Both models follow the specification's sections Mask step and Defect map and the interface note's DRAM port and Requests that meet, as they stand after the design review. They were written before the cache RTL, from those documents and the shared interfaces alone. The first versions modelled the protocol before the review, in which a lookup waited in the tag stage on a fill of its address and stale results were reported. Their findings (F1 to F8 below) went into the review.

Messages model
--------------

``dv/protocol/defect_messages.m`` treats every transfer as one atomic message and lets them arrive in any order. It contains the scheduler's lookups (tagged with slot and generation) and prefetches, the tag stage, miss-status registers with their sets of joined owners, AR and R beats of several IDs interleaved, CRC-16 drops and error responses, the owners of an ended fill or write-back served in turn, the mask expander, the learner's lookup, pin, commit, AW, W and B with the write-back's set of joined owners, the abandon, the learner's second fetch of a corrupt entry and the rebuild line that a second corrupt fetch leaves, jobs that leave their slot while their lookup waits anywhere in the cache, and one reset with reads or a write outstanding, after which the late responses are accepted and dropped. A message that no state expects is an assertion failure.

A job that leaves its slot lowers the slot's live bit, and in that same step the cache drops every lookup it holds for the slot. The slot's generation wraps over two values, and a job can make plain reads before its 3-bit read, so a new lookup can carry the generation of one that was dropped. This is the case of F1, and the model reaches it.

An entry is abstracted to its valid bit, its key and a version number that every commit steps. A read burst is two beats, and its last beat carries the verdict (OKAY, error response, or a CRC-16 drop on OKAY beats, which makes the entry corrupt). A corrupt verdict may come at any read, so it stands for a fault in DRAM and on the bus alike. A rebuilt entry takes the highest version, because nothing of the corrupt one is kept.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - keys
     - 3, keys 0 and 1 share address 0, key 2 has address 1
   * - cache
     - one set of 2 ways, 2 miss-status registers
   * - scheduler
     - 1 slot, 2 generation values, jobs on keys 0 and 2 with or without a prefetch, any number of plain reads
   * - learner
     - 1, on key 1, one commit an address (versions 0 and 1)
   * - resets
     - 1, at any point

Pipeline model
--------------

``dv/protocol/defect_pipeline.m`` is one rule a clock cycle. It holds every table of the cache: tags, line state, the learner's pin and the reader pins of the expander and answer stream, the LRU bit, the miss-status registers with their joined owners, the address and tag stage registers, the expander, the answer stream and the write-back with its joined owners. In each cycle at most one event comes from outside (an R beat, a last R beat with an error or with a corrupt entry, a B response OKAY or error, the learner's commit or abandon, the end of a slot's job, the start of a learner run), together with the scheduler's offers of a lookup and of a prefetch.

Within a cycle the slot whose live bit is low loses every lookup it has in the cache first. The line-state events then take effect, the owners of ended fills and of an ended write-back are served (one a unit a cycle, ahead of a hit), and the tag stage decides hit, join, miss or hold on the tables as they leave them. The address stage takes the learner's lookup first, then a scheduler lookup, then a prefetch, and a prefetch it cannot take is dropped. The expander may stall in any cycle, because the model shortens the plane to one word and the answer to one beat, while in the design the plane (144 words) takes far longer than the answer (17 beats). Without the stall a commit could never meet a fill owner still waiting for the expander.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - addresses
     - 3, all in one set, one key each
   * - cache
     - 2 ways, 2 miss-status registers
   * - bursts
     - 2 beats a read, 2 beats of a commit into the line, 1 answer beat, 1 M plane word with stalls
   * - scheduler
     - 2 slots, slot 0 looks up address 0 and slot 1 address 1, prefetches of address 2
   * - learner
     - 1, on address 0, one commit

A corrupt answer sends the learner's lookup again in the next cycle. When its second fetch ends corrupt, the line stays allocated to its address as a rebuild line held by the learner, and the tag stage sees it in that cycle. Lookups of the address wait on it in a set of their own, which joins the write-back when the commit starts, and prefetches complete on it. The learner never abandons a rebuild.

Owners that joined a write-back whose response is an error need a new read. Both models give them one with a free miss-status register and hold the B response (``m_axi_bready`` low) until a register is free (finding F9).

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Property
     - Messages
     - Pipeline
   * - no address in two lines or two miss-status registers
     - invariant
     - invariant
   * - a filling line has exactly one register of its address
     - invariant
     - invariant
   * - a line holds only the entry of its own address, never older than the last OKAY write
     - invariant
     - invariant
   * - a valid line equals DRAM
     - invariant
     - invariant
   * - a DRAM read never returns an entry older than a completed write
     - assertion at the last beat
     - assertion at the last beat
   * - a pinned line is never replaced
     - assertions where owners are served and at the miss
     - assertions in the expander and answer stream
   * - the learner's pinned line keeps its address until the write response or abandon
     - invariant
     - invariant
   * - a rebuild line is the learner's, held for its rebuild, and its waiting lookups sit on it
     - invariant
     - invariant
   * - no M plane or answer is built from a rebuild line
     - assertions where owners are served
     - assertions in the expander and answer stream
   * - no reader or waiting owner shares a line with a commit
     - assertions where owners are served
     - invariant
   * - a live lookup is held somewhere in the cache
     - invariant
     - invariant
   * - nothing is reported and no M plane word is written for a slot whose live bit is low
     - assertions
     - assertions
   * - a stale lookup never writes another job's M plane, and no slot is made ready on another job's result
     - assertions
     - assertions
   * - every lookup, fill, commit and learner run can complete
     - liveness
     - liveness
   * - no state without an enabled rule
     - deadlock check
     - deadlock check

Each lookup carries a stale bit that the design does not have. It is set when the lookup's job leaves the slot, so a lookup that the cache fails to drop is seen wherever it later acts. The invariant that a live lookup is held keeps a lost lookup from hiding behind the end of its job, which would otherwise drop it without a trace.

The liveness property asks that from every reachable state a state is reachable in which the cache is empty, the learner is idle and no slot is live. The one reset could make that trivially true, but every behaviour before the reset also occurs after a reset taken at the start, where no reset is left.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Rules fired
     - Time (``make model``)
   * - messages
     - 2,382,178
     - 16,983,722
     - 170 s
   * - pipeline
     - 302,946
     - 6,036,248
     - 187 s

Both report no error. The times were taken with ``JOBS=2`` (two verifier threads) on a shared machine, after the rebuild was added. Before it the models reached 1,189,886 and 182,044 states.

Each model also names the scenarios it must reach as cover properties, and a cover that is never hit fails the run, so that a property cannot pass only because its case is out of reach. The messages model reaches a lookup joining a fill, the learner and a slot owning one fill, a lookup joining a write-back, a failed write-back read again for its owners, fill owners waiting for the expander, a commit waiting for a fill owner, a lookup reusing the generation of a dropped one, interleaved beats of two reads, every register busy under a lookup, the learner holding another key's entry, the learner fetching a corrupt entry again, a lookup waiting on a rebuild line, a rebuild written back with a lookup joined and a reset with reads and a write outstanding. The pipeline model reaches a lookup joining a fill, the learner and a slot joining one fill, a lookup joining a write-back, a failed write-back read again, a fill owner waiting for the busy expander, a commit waiting for a fill owner, a hit held behind the busy expander, a set with every way pinned under a lookup, every register busy under a lookup, a prefetch into a full set beside the learner's line, the learner fetching a corrupt entry again, a lookup waiting on a rebuild line and a rebuild written back with a lookup joined. The first pipeline model without expander stalls missed the commit waiting for a fill owner, which is why the stall was added.

Before relying on the models we seeded faults into copies of them. Every fault was caught by at least one model:

.. list-table::
   :header-rows: 1
   :widths: 44 12 34 10

   * - Seeded fault
     - Model
     - Caught by
     - Steps
   * - a joined owner of a fill kept when its slot's live bit falls
     - messages
     - result reported for a slot whose live bit is low
     - 8
   * - the same
     - pipeline
     - the same
     - 6
   * - a lookup in the tag stage kept when its slot's live bit falls
     - messages
     - the same
     - 8
   * - the same, with the cache checking only the live bit and generation at the M plane and the result
     - messages
     - one slot joined twice to a fill
     - 9
   * - the expander kept when its slot's live bit falls
     - messages
     - M plane written for a slot whose live bit is low
     - 10
   * - lookups dropped on the registered live bit
     - pipeline
     - M plane written for a slot whose live bit is low
     - 6
   * - a slot's live bit raised for a new job without a low cycle
     - pipeline
     - one slot joined twice to a fill
     - 4
   * - a commit that starts while a fill owner waits
     - messages
     - invariant that waiting owners sit on a valid line
     - 12
   * - the same
     - pipeline
     - invariant that readers never share a line with a write
     - 11
   * - a joined owner of a write-back answered before the write response
     - messages
     - invariant that waiting owners sit on a valid line
     - 13
   * - the same, served as soon as the write is issued
     - pipeline
     - invariant that readers never share a line with a write
     - 11
   * - the same, with the write-back released when its owners are served
     - pipeline
     - lookup of a line written without its write-back
     - 9
   * - owners of a failed write-back dropped (F9)
     - messages
     - invariant that a live lookup is held
     - 17
   * - the same
     - pipeline
     - the same
     - 12
   * - a line not pinned for owners still to be served (F10)
     - messages
     - not caught, no line is ever replaced with two addresses for two ways
     - none
   * - the same
     - pipeline
     - expander reads a line it does not pin
     - 9
   * - a tag stage that does not see a fill completion of its cycle (F7)
     - pipeline
     - invariant of one line or register an address
     - 5
   * - a lookup of an address on a rebuild line treated as a miss (RB2 in the design review)
     - messages
     - invariant of one line or register an address
     - 15
   * - the same
     - pipeline
     - the same
     - 10

A step is one rule, so in the pipeline model one cycle. The copies are built and run like the models, with one verifier thread, and are not kept in the repository.

What the models leave out
-------------------------

- One slot in the messages model, so there the joined-owner sets hold at most one slot and the learner. Its slot is freed when its job starts the learner, which allows more interleavings than the scheduler does. The pipeline model has two slots, each with one lookup address, and no generations, since with the drop a slot never has two lookups in the cache.
- Each model has one set with two ways and two registers, so the third slot and the eight registers of the design are not covered.
- The liveness property asks only that completion stays reachable, so starvation is not checked. The priority of a fill owner over a hit and the order learner, scheduler, prefetch are modelled but not proved necessary. That a prefetch never waits is a rule for throughput and no property fails when it is broken.
- Every job may end at any time, and its end drops its lookup. A lookup that waits for ever somewhere in the cache is therefore seen by the liveness property only when it is the learner's, and a lost scheduler lookup only through the invariant that a live lookup is held.
- Each cycle of the pipeline model takes one outside event, so two events of one cycle (an R beat with a B response, for example) are not combined.
- Entry contents, the CRC-16, slot promotion, the used-slot count and the learner's scan are abstracted to a version and a verdict, and the M plane to one word. That an entry with no used slot gives MASK_NONE is a rule of the datapath and is left to the unit tests.
- Replacement is checked only in the pipeline model, because the messages model has two addresses for two ways.
- A write that ends with an error response is taken to have reached DRAM, and a torn one shows as a later CRC-16 drop.
- The statistics (``DEFECT_HITS``, ``DEFECT_MISSES``, ``DEFECT_BAD``, ``LEARN_COMMITS``, ``LEARN_ERRORS``, ``DEFECT_REBUILDS``) are not modelled.
- A corrupt verdict does not tell a fault in DRAM from one on the bus, so the rule that only a second corrupt fetch rebuilds (RB1 in the design review) is not a property of the models. The learner unit test checks it.

Findings
--------

The first models found two holes in the protocol as it stood before the review and needed six rules that it left open (F1 to F8). The review took all of them into the specification and the interface note, in the form given below. The models of the reviewed protocol found two further gaps (F9 and F10), and they hold the rules we propose for them.

F1, generation wrap
~~~~~~~~~~~~~~~~~~~

A lookup could outlive its job (the 3-bit decode passes, or the read ends with an error) and stayed in the cache until it was answered. The cache and the scheduler told a live lookup by {slot, generation}, and the generation of the slot wraps after 64 requests. With two generation values the first messages model found this trace:

1. A job on key 2 sends its lookup with generation 1, which misses (read burst on ID 0).
2. The job ends. Its lookup is stale and still waits for its fill.
3. The next job of the slot, on key 0, makes one plain read (generation 0) and then its 3-bit read (generation 1), and sends its lookup, so the slot is live with generation 1 again.
4. The old burst ends with an error response. Its MASK_BAD result carries {slot 0, generation 1} and is taken as the new job's result, which sets the new job's defect-bad flag and skips its mask step. An entry that passes would instead have written key 2's mask into the new job's M plane.

The reviewed specification removes the case: the cache drops every lookup of a slot in any cycle in which the slot's live bit is low, wherever the lookup waits, and the live bit is low for at least one cycle between two jobs. The messages model keeps two generation values and plain reads and reaches a lookup that carries the generation of a dropped one. It finds no violation, and the faults that keep a dropped lookup in the tag stage or in a joined-owner set are caught.

F2, responses of transactions cut by reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset the cache reuses the read IDs and write ID 0 at once. A late R beat of a read issued before reset that arrives after a new read with the same ID is taken for the new read's data, and a late B for the response of a new write-back whose data has not reached DRAM. The interface note now requires the interconnect and the slave to be reset with the block. The messages model keeps the weaker assumption that late responses may still arrive after reset, but only before the block issues a new transaction with their ID, and that a write outstanding at reset reaches DRAM before reset ends or never.

F3 to F8, rules now in the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- F3, a prefetch never waits. It completes at once on a valid line, a fill or a write-back of its address, and is dropped when it would wait for a way or a register or when the address stage cannot take it.
- F4, a dropped fill of the learner's lookup releases the learner's pin in that cycle, and a miss takes an invalid unpinned way first.
- F5, the owners of a fill wait for the expander or the answer stream in their miss-status register with the line pinned, and a waiting fill owner goes ahead of a tag-stage hit.
- F6, the cache judges an M plane write on the live bit of the same cycle, and the scheduler ignores a result of the cycle its job leaves the slot. The fault that drops lookups on the registered live bit is caught.
- F7, the tag stage decides on the line state and the registers as the events of its own cycle leave them. The fault that misses a fill completion of the same cycle is caught.
- F8 is superseded by the joined-owner sets. Every owner of a dropped fill gets the bad outcome, and a lookup that reaches the tag stage in the cycle of the drop misses and reads the entry again.

F9, owners of a failed write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lookup of a line under write-back joins the write-back and leaves the tag stage. The interface note says that such a lookup misses after an error response, but nothing makes that miss, because the lookup is no longer in the tag stage and the error response invalidates the line. A model that drops the joined owners at an error response loses their lookups (the invariant that a live lookup is held fails after 17 steps in the messages model). The slot waits while its result is outstanding, so the job would never complete.

We propose: on an error response with joined owners, the line stays allocated to its address and becomes filling, a free miss-status register takes the write-back's owners and reads the entry again, and the B response is held (``m_axi_bready`` low) until a register is free. The registers free themselves without any lookup, so the hold cannot deadlock, and the models find none. The architect should also say whether this read counts in ``DEFECT_MISSES``. The simpler alternative, MASK_BAD and ENTRY_BAD for the owners, would set the defect-bad flag of a job for a write error, against the interface note's definition of that flag.

F10, the line of a write-back stays pinned for its owners
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After an OKAY response the joined owners of the write-back are served in turn, and each needs the expander. The specification pins a line while its write-back waits for the response, and keeps a filled line pinned while its owners wait, but says nothing of the owners of a write-back after the response. Without that pin a miss replaces the line while an owner still waits, and the expander builds the M plane from another address's entry (seeded fault, caught by the pipeline model).

We propose: a line stays pinned until every owner of its fill or write-back has been served, and a commit of the line waits for all of them (rule 4 of the review names only fill owners).

Directed tests
--------------

Each finding gives a directed test at the block's ports. The AXI slave of the testbench must be able to hold a read burst or a B response and to answer SLVERR.

- T1, dropped lookup against a wrapped generation (F1). A job with last step mask-assisted on key A takes slot 0, and the slave holds the read burst of A's entry. The job's 3-bit decode passes and it completes OK. Further jobs in slot 0 make 63 more sense requests, and the last of them is the 3-bit read of a job on key B whose entry is cached with promoted positions and whose 3-bit decode fails. The slave then returns A's burst with SLVERR on its last beat. Expected: no result for A's lookup, B decodes with B's mask, its completion has the mask-applied flag set and the defect-bad flag clear, and ``DEFECT_BAD`` counts 1.
- T2, reset with reads and a write outstanding (F2). A learner commit is in flight (AW and W sent, no B) and two reads are outstanding when ``rst_n`` is asserted. The slave is reset with the block. Expected: the next lookups miss and read their entries with IDs from 0, and no statistic counts the abandoned transactions.
- T3, prefetch behind a fill (F3). Key A's prefetch misses and the slave holds its burst. A second prefetch of A is followed by a lookup of cached key C. Expected: C's result arrives while A's burst is still held, and exactly one AR carries A's address.
- T4, dropped learner fill (F4). The other three ways of the set of key A hold valid unpinned lines. The learner looks up A, which misses, and the slave answers with SLVERR. A lookup of key D of the same set follows. Expected: the learner abandons with the learned flag clear, D's miss takes the way A's fill left invalid, and ``DEFECT_BAD`` counts 1 with no AW.
- T5, fill owners against hits (F5). Lookups of key A from two slots join one fill, and while the burst is held lookups of cached keys hit back to back. The slave then returns A's burst. Expected: both A results come before any hit that reached the tag stage after the last beat, and each M plane holds exactly A's promoted positions.
- T6, live bit low while the lookup waits. A lookup of key A misses and the slave holds the burst. The slot's job ends, and the next job of the slot looks up cached key B. The slave then returns A's burst. Expected: no result and no M plane write for A, B's result as usual, and one AR for A. The same with the lookup joined to another slot's fill, and with the lookup in the expander.
- T7, fill end meets a lookup of its address (F7). Key A's prefetch misses, and a lookup of A reaches the tag stage in the cycle of the last R beat. Expected: one AR for A, the lookup hits, and a later lookup of A issues no AR.
- T8, dropped fill with joined owners. Key A's lookup misses, a lookup of A from another slot and the learner's lookup of A join, and the burst ends with SLVERR. Expected: both slots get MASK_BAD, the learner abandons, ``DEFECT_BAD`` counts 1 and A's address is read once.
- T9, lookup joins a write-back. The learner commits key A and the slave holds the B response. A lookup of A and a lookup of cached key C follow. Expected: C's result arrives while the B response is held, and A's M plane holds the new entry's positions after an OKAY response.
- T10, failed write-back with joined owners (F9). As T9, with SLVERR on the B response. Expected: one AR for A after the response, and A's result from the entry read back.
- T11, commit against a waiting fill owner. A slot's lookup and the learner's lookup of key A join one fill, and the expander is busy with a hit of another slot when the last beat arrives. The learner commits at once. Expected: the first beat of the commit is written into the line only after the slot's M plane has been built from the old entry.
- T12, replacement against owners of a write-back (F10). As T9 with an OKAY response, while misses of three other keys of A's set arrive and the expander is busy. Expected: none of them takes A's way before A's owner has been served.

At the top level T7 to T12 are the tests ``defect_fill_end_lookup``, ``defect_bad_fill_owners``, ``defect_join_writeback``, ``defect_writeback_error_owners``, ``defect_commit_waits_owner`` and ``defect_writeback_replace``. T7 and T11 place the last R beat by a sweep of release times, not at a cycle seen inside the cache.
