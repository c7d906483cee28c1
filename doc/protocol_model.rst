Defect-map protocol models
==========================

The defect-map cache serves lookups of the scheduler and the learner, fills lines from DRAM with up to eight interleaved read bursts and writes back the learner's entries. Its protocol is checked by two Murphi models, run by the rumur model checker at the smallest size at which requests collide. ``make model`` builds and runs both, outside CI. It fails when a model reports a violation or gives no verdict within five minutes.

Both models follow the specification's sections Mask step and Defect map and the interface note's DRAM port and Requests that meet. They were written before the cache RTL, from those documents and the shared interfaces alone.

Messages model
--------------

``dv/protocol/defect_messages.m`` treats every transfer as one atomic message and lets them arrive in any order. It contains the scheduler's lookups (tagged with slot and generation) and prefetches, the tag stage, miss-status registers, AR and R beats of several IDs interleaved, CRC-16 drops and error responses, the mask expander with its live check, the learner's lookup, pin, commit, AW, W and B, the abandon, jobs that leave their slot while their lookup is in flight, and one reset with reads or a write outstanding, after which the late responses are accepted and dropped. A message that no state expects is an assertion failure.

An entry is abstracted to its valid bit, its key and a version number that every commit steps. A read burst is two beats, and its last beat carries the verdict (OKAY, error response or CRC-16 drop).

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
     - 1 slot, 1 generation value, jobs on keys 0 and 2 with or without a prefetch
   * - learner
     - 1, on key 1, one commit an address (versions 0 and 1)
   * - resets
     - 1, at any point

Pipeline model
--------------

``dv/protocol/defect_pipeline.m`` is one rule a clock cycle. It holds every table of the cache: tags, line state, the learner's pin and the reader pins of the expander and answer stream, the LRU bit, the miss-status registers with their owners, the address and tag stage registers, the expander, the answer stream and the write-back. In each cycle at most one event comes from outside (an R beat or an R beat with an error, a B response OKAY or error, the learner's commit or abandon, the end of a slot's job, the start of a learner run), together with the scheduler's offer of a lookup or prefetch. The line-state events of the cycle take effect first, and the tag stage then decides hit, wait, miss or hold on the tables as they leave them. Only the stalls of the specification are modelled: the tag stage holds on a fill or write-back of its address, a set with every way pinned, no free register, or a busy expander or answer stream, and the address stage holds behind it. Where the specification is silent the model follows the rules F3 to F8 below.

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
     - 2 beats a read, 2 beats of a commit into the line, 1 answer beat, 1 M plane word
   * - scheduler
     - 2 slots, slot 0 looks up address 0 and slot 1 address 1, prefetches of address 2
   * - learner
     - 1, on address 0, one commit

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
   * - the learner's pinned line keeps its address until the write response or abandon
     - invariant
     - invariant
   * - no reader shares a line with a commit
     - assertion in the expander
     - invariant
   * - a stale lookup never writes the M plane, and no slot is made ready on another job's result
     - assertions
     - assertions
   * - every lookup, fill, commit and learner run can complete
     - liveness
     - liveness
   * - no state without an enabled rule
     - deadlock check
     - deadlock check

The liveness property asks that from every reachable state a state is reachable in which the cache is empty, the learner is idle and no result is owed. The one reset could make that trivially true, but every behaviour before the reset also occurs after a reset taken at the start, where no reset is left.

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
     - 649,480
     - 4,415,321
     - 46 s
   * - pipeline
     - 267,640
     - 2,369,012
     - 67 s

Both report no error. The times were taken with ``JOBS=2`` (two verifier threads) on a heavily loaded machine, and other runs took from 30 s to 51 s.

Each model also names the scenarios it must reach as cover properties, and a cover that is never hit fails the run, so that a property cannot pass only because its case is out of reach. The messages model reaches two lookups sharing one fill, interleaved beats of two reads, stale lookups in the cache and in the expander, a lookup waiting on a write-back, every register busy under a lookup, a commit waiting for a reader, the learner holding another key's entry, and a reset with reads and a write outstanding. The pipeline model reaches a lookup waiting on a fill, a fill owner waiting for the busy expander, a set with every way pinned under a lookup, every register busy under a lookup, a prefetch into a full set beside the learner's line, a commit waiting for a reader, a lookup waiting on a write-back and a stale lookup in the expander.

Before relying on the models we seeded faults into copies of them and checked that each was caught: a tag stage that does not see a fill completion or a commit start of its own cycle, a prefetch that may take the learner's pinned way, a lookup that does not wait on a fill, a commit that does not wait for readers, a stale result accepted, an expander that reads the registered live bit, and a write response that waits for the tag stage. The last is a deadlock of the lookup and the write-back while jobs keep running, which only the liveness property finds in the messages model. Without the rules of F1 and F2 the models give the traces below.

What the models leave out
-------------------------

- One slot in the messages model, so there two jobs never have lookups in the cache at once. Its slot is freed when its job starts the learner, which allows more interleavings than the scheduler does. The pipeline model has two slots, each with one lookup address.
- The liveness property asks only that completion stays reachable, so starvation is not checked. In particular the priority of F5, which keeps a run of hits from starving a fill owner, is modelled but not proved necessary.
- One generation value, which is exact under the rule of finding F1 and not otherwise. F1 itself was found with two values and a plain read.
- Each cycle of the pipeline model takes one outside event, so two events of one cycle (an R beat with a B response, for example) are not combined.
- Entry contents, the CRC-16, slot promotion and the learner's scan are abstracted to a version and a verdict, and the M plane to one word.
- Replacement is checked only in the pipeline model, because the messages model has two addresses for two ways.
- A write that ends with an error response is taken to have reached DRAM, and a torn one shows as a later CRC-16 drop.
- The statistics (``DEFECT_HITS``, ``DEFECT_MISSES``, ``DEFECT_BAD``, ``LEARN_COMMITS``, ``LEARN_ERRORS``) are not modelled.

Findings
--------

The models found two holes in the protocol as specified and needed six rules that the specification leaves open. Each is proposed for the specification in plain words below. The models hold the proposed rules.

F1, generation wrap
~~~~~~~~~~~~~~~~~~~

A lookup can outlive its job (the 3-bit decode passes, or the read ends with an error) and stays in the cache until it is answered. The cache and the scheduler tell a live lookup by {slot, generation}, and the generation of the slot wraps after 64 requests. With two generation values the messages model found this trace:

1. A job on key 2 sends its lookup with generation 1, which misses (read burst on ID 0).
2. The job ends. Its lookup is stale and still waits for its fill.
3. The next job of the slot, on key 0, makes one plain read (generation 0) and then its 3-bit read (generation 1), and sends its lookup, so the slot is live with generation 1 again.
4. The old burst ends with an error response. Its MASK_BAD result carries {slot 0, generation 1} and is taken as the new job's result, which sets the new job's defect-bad flag and skips its mask step. An entry that passes would instead have written key 2's mask into the new job's M plane.

Proposed rule: the scheduler sends no lookup for a slot, and does not raise its ``slot_live``, while a result of an earlier lookup of that slot is still to come. The cache reports stale results as well, so the scheduler keeps one bit a slot. The read itself need not wait, only the lookup. With this rule {slot, generation} is unique among lookups in the cache whatever the wrap.

F2, responses of transactions cut by reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset the cache reuses the read IDs and write ID 0 at once. A late R beat of a read issued before reset that arrives after a new read with the same ID is taken for the new read's data (trace: the learner's lookup misses on ID 0, reset, a prefetch misses on ID 0, the old burst arrives). A late B is likewise taken for the response of a new write-back whose data has not reached DRAM (24-step trace). A write that reached DRAM after reset would also leave DRAM different from a line read after reset. None of this can be seen at the port.

Proposed rule: state that the block relies on the reset rule of the interface note (interconnect and slave reset with the block), that a response is accepted and dropped only when it arrives before the block issues a new transaction with its ID, and that a write outstanding at reset either reaches DRAM before reset ends or never. The messages model assumes exactly this.

Rules the specification leaves open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- F3, a prefetch never waits. The Cache section makes a lookup wait in the tag stage on a fill of its address and exempts a prefetch only from waiting for a pinned set or a busy register. A prefetch whose address is filling or being written back would hold every lookup behind it. We propose that a prefetch whose address has a valid line, a fill in flight or a write-back in progress completes at once and counts as a hit.
- F4, a dropped fill releases the learner's pin. When the learner's own fill is dropped, its line is invalid but still pinned until the abandon, and "a miss takes an invalid way first" would give that way to another miss. We release the pin in the cycle the fill is dropped, and the abandon that follows ENTRY_BAD releases nothing. The rule for misses should read "an invalid unpinned way".
- F5, the owner of a miss waits for its reader in the register. A miss leaves the tag stage at once. When its last beat arrives its owner needs the expander or the answer stream, which may be busy with a hit. The miss-status register keeps the owner and the line stays pinned until the unit is free, and a waiting fill owner takes the unit ahead of a tag-stage hit of the same cycle, so that a run of hits cannot starve it.
- F6, a result in the cycle its job ends is ignored. The cache judges an M plane word and the scheduler judges a result on ``slot_live`` and ``slot_gen`` of the same cycle. An early pipeline model that used the registered live bit accepted a result in the cycle its job left the slot.
- F7, a fill in flight is found by the registers. The tag stage finds a fill of its address by comparing the miss-status registers, and a valid line by tag and valid bit. A tag stage that sees the register freed by a last beat but not the line made valid in that cycle misses and allocates a second line for the address.
- F8, a lookup that waited on a dropped fill gets the bad outcome in the same cycle. A lookup that reaches the tag stage in the cycle a fill of its address is dropped did not wait, so it misses and reads the entry again.

Directed tests
--------------

Each counterexample gives a directed test at the block's ports. The AXI slave of the testbench must be able to hold a read burst and to answer SLVERR.

- T1, generation wrap (F1). A job with last step mask-assisted on key A takes slot 0, and the slave holds the read burst of A's entry. The job's 3-bit decode passes and it completes OK. Further jobs in slot 0 make 63 more sense requests, and the last of them is the 3-bit read of a job on key B with last step mask-assisted whose entry is cached with promoted positions, whose 3-bit decode fails. The slave then returns A's burst with SLVERR on its last beat. Expected: B's lookup is answered from B's entry only after A's result, B decodes with B's mask, its completion has the mask-applied flag set and the defect-bad flag clear, and ``DEFECT_BAD`` counts 1.
- T2, reset with reads and a write outstanding (F2). A learner commit is in flight (AW and W sent, no B) and two reads are outstanding when ``rst_n`` is asserted. The slave is reset with the block and then returns one stale R beat and one stale B before the first new transaction. Expected: both are accepted (``m_axi_rready`` and ``m_axi_bready`` high) and dropped, no statistic changes, and the next lookups miss and read their entries with IDs from 0.
- T3, prefetch behind a fill (F3). Key A's prefetch misses and the slave holds its burst. A second prefetch of A is followed by a lookup of cached key C. Expected: C's result arrives while A's burst is still held, and exactly one AR carries A's address.
- T4, dropped learner fill (F4). The other three ways of the set of key A hold valid unpinned lines. The learner looks up A, which misses, and the slave answers with SLVERR. A lookup of key D of the same set follows. Expected: the learner abandons with the learned flag clear, D's miss takes the way A's fill left invalid, and ``DEFECT_BAD`` counts 1 with no AW.
- T5, fill owner against hits (F5). Key A's lookup misses, and while its burst is held, lookups of cached keys hit back to back. The slave then returns A's burst. Expected: A's result comes after at most the one expansion already running, and A's M plane holds exactly A's promoted positions.
- T6, result in the cycle the job ends (F6). A unit test of the cache: ``slot_live`` of a slot falls in the cycle its result is presented. Expected: no M plane write in that cycle or later, and the scheduler keeps the slot's next job unaffected.
- T7, fill end meets a lookup of its address (F7). Key A's prefetch misses, and a lookup of A reaches the tag stage in the cycle of the last R beat. Expected: one AR for A, the lookup hits, and no second line holds A (a later lookup of A issues no AR).
- T8, dropped fill with a waiter (F8). Key A's lookup misses, a second lookup of A waits, and the burst ends with SLVERR. Expected: both slots get MASK_BAD, ``DEFECT_BAD`` counts 1 and A's address is read once.
- T9, commit start meets a hit. The learner holds key A's line and commits, and in the cycle its first beat is written a scheduler lookup of A reaches the tag stage. Expected: the lookup waits for the B response and its M plane holds the new entry's positions. With an error response it misses and reads A again.
- T10, prefetch into the learner's set. The learner looks up key A and holds its line, and before its commit prefetches of four other keys of A's set miss while the slave holds their bursts. Expected: the AW address of the commit is A's entry, a lookup of A after the B response hits without an AR, and the prefetch that finds every way pinned is dropped.
- T11, commit and write response against a waiting lookup. The learner commits key A, the slave holds the B response, and lookups of A and of a cached key C follow. Expected: C's lookup waits behind A's in the tag stage, and both complete once the B response arrives.
