Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Missed targets
--------------

- The learner's scan, lists and overflow selection are proved at 4 slots and Z = 16 only (``learn_scan``, ``learn_lists``, ``learn_select``). At the product's 64 slots they did not decide after two attempts. Earlier forms of the lists and selection harnesses ran k-induction, pdr and bounded runs of 10 to 20 minutes each, and the present forms, in k-induction at depth 1 with bitwuzla, were still in their induction step when cut at 9 to 10 minutes (``learn_lists-order`` after 7 minutes of it, ``learn_select`` after 2, its model having taken 7 minutes to build). At that size the properties rest on the learner checker's assertions in simulation. The proofs of the cache's lines and miss registers are bounded, ``defect_cache-ownership`` at 24 cycles with all traffic and ``defect_cache-answer`` at 40 with the learner alone, so neither reaches the end of a fill with scheduler traffic, a learner write burst, its write response or the re-read after a failed write-back. The receiver proof is bounded at 30 cycles with its report watchdog cut to 8, and the decoder's iteration limit is proved in passes, not cycles.
- CI on two cores (``.ci/run`` within 90 minutes, every build and step with half of its limit in hand) is not shown. A ``.ci/run`` of an earlier commit of this work, run under ``taskset`` on two CPUs (``nproc`` gives 2) while other work ran on the other six, was stopped after 51 minutes. By then its six Verilator builds had taken 3,054 s one after another (the Z = 256 top-level build 875 s and the decoder testbench 913 s, against half of the 1,800 s ``BUILD_TIMEOUT``), 27 of its 404 test runs had passed, and the scheduler's ownership proof had run pdr for 51 minutes beside them without an answer (``FORMAL_TIMEOUT`` 3,600 s). After that run the test-body units that Verilator compiles outside a group went to ``-O0``, the formal side moved behind ``make test`` on fewer than four cores, and the decoder testbench's tests moved into static class tasks whose units compile at ``-O0``, which took its build from 836 s to 275 s in ``make test ONLY='^dec_' JOBS=2`` on the shared machine (README, section Build and test). The scheduler's ownership proof then moved from pdr, which took 1,009 s in the last CI, to k-induction with lemmas, which passes in 10 s (``make formal``, the proof run alone). A second two-core run, of a commit with those changes and before the stress, meeting and mask-wait tests, was made under ``taskset`` while other work loaded the machine. Its Verilator builds took 1,298 s one after another, the longest the Z = 256 top level at 465 s, and ``make test`` (414 runs, none failed) and ``make coverage`` passed in about 63 minutes. It was stopped in ``make mutants``, so whether the whole run fits in 90 minutes on two cores is not measured. The mutant runs now end at their first error, which took ``make mutants`` from 495 s to 233 s on two jobs, and the tests added since add about 30 runs.
- Synthesis's own timing report of the whole block at Z = 256 (``make synth SYNTH_TOP=bs_ldpc_top``) misses 480 MHz by 379.3 ps (total -32,143.5 ps), and that of the decoder alone (``make synth SYNTH_TOP=bs_ldpc_decoder``) by 75.0 ps (total -2,022.9 ps). Every failing end is an output port or lies behind a register that also drives one. The report puts each output's 100.9 fF load on the cell that drives it (an OR3x1 into ``m_axi_araddr``, and an inverter that drives ``m_axi_arid`` and the address mux behind it), while synthesis builds for the buffer that the layout adds at every output. Its estimate of the layout with those buffers leaves 153 ps for the whole block, worst in the sense receiver's word queue, and 219 ps for the decoder. The layout of ``top_z16``, which has the same ports and loads, meets both corners. No RTL change was tried for it. Driving every output straight from a register with no other load is the next step. The worst internal paths move with any change of the text, as the learner's lists (``new_count_q``) and the cache's tag compares have shown between builds.

Verification weaknesses
-----------------------

- The bound on the scheduler's mask result (specification, section Cache) is proved from the fill's end, in the expander's part (``mask_expander``) and the tag stage's part (``defect_serve-bound``, with the expander replaced by its proved contract). The 4 cycles from the last beat to the fill's end are not part of these proofs. The tag stage's proof assumes that no scheduler lookup enters the stage with a tid already in the cache, which rests on ``job_scheduler-lookup`` and on the cache dropping every lookup of a slot whose live bit is low (specification, section Mask step), not on a count of requests, since a slot that skips owed generations can issue one identifier again sooner than 64 requests later.
- ``job_scheduler-lookup`` lets the flush acknowledge be high only while the request is high, one cycle less than the interface note allows the controller (section Reset). With that cycle pdr took 644 s on the proof alone (``make formal``, that proof's result target run alone) and had not decided it after 50 minutes of a CI run beside the other proofs, against about 90 s without it. ``job_scheduler-ownership`` and ``job_scheduler-order`` take the note's rule.
- ``dec_flip`` reaches a flip in the pass after the ending pass (DR2) only on the team's base matrix with every shift zero, where each lane decodes on its own on a graph with 4-cycles. On the team's own matrix no such frame is known: the test's earlier search and offline searches of about 12,700 frames with weak, wrong and erased bits found none. In every early-ended frame the slot model still flags any X write of a later pass.
- ``defect_fill_end_lookup``, ``defect_commit_waits_owner`` and ``defect_lookup_held_line`` place the last R beat or the lookup by a sweep of release times or delays, not at a cycle seen inside the cache. The cache timing cases are forced at the cycle only in the cache testbench (``cache_meet_*``). At the top level (``learn_set_race``, ``defect_fill_vs_hits``, ``defect_result_at_end``, ``defect_eight_reads``) they are still reached by choice of latencies.
- In ``learn_two_jobs`` only the rounds with a held fill change the promoted set. In its random rounds the entry a lookup gets depends on when the commit starts, which the ports do not show.
- The protocol models run at one set of two ways with two miss-status registers and take statistics and entry contents as abstract. The messages model never replaces a line, and liveness is checked as reachability, not as freedom from starvation. They were run again with the rebuild of a corrupt entry, which also covers the abandon that releases the learner's pin in its own cycle, and do not tell a corrupt entry in DRAM from a bit flipped on the bus.
- The stress tests (``stress_mix``, ``stress_reset``, ``stress_learn``) never let a scheduler lookup and a learner write-back of one entry overlap. The block model decides a lookup on the table as it stands at the request and cannot tell on which side of the commit the cache served it, so a job that could meet such a write-back is sent without its lookup and learn enable. Their bus faults fall only on the first fill of an entry that no read has touched, with its last beat held until the lookup that must meet the fault has joined, and they corrupt entries in DRAM only at the start and right after a reset, when no cached line can hide the change.
- No test meets the held line's way in the cycle after an answer start, and a deliberate test bug there passes the tests that come nearest (test plan, section Defect-map cache tests). The age matrix's tie rule is met only by two owners of one fill. No test ends a fill and a write-back with OKAY in one cycle.
- ``DEFECT_HITS`` is checked exactly only where jobs run alone (``defect_hit``, ``flow_stats_saturate``, ``defect_fill_end_lookup``) and within bounds elsewhere, because hit and miss counts depend on cache timing.
- The decoder takes a second frame while one runs, so a ready slot never waits behind another ready slot in the tests, and the decoder half of the order monitor only checks that the slot dispatched is a ready one.
- ``STALL_CYCLES`` is predicted exactly only for frames that start with the decoder idle. Only ``dec_hazard``, ``dec_shapes`` and ``flow_hazard_top``, which reorder the matrix, exercise the scoreboard within a frame.
- The defect-map rows of the interface note's table of requests that meet are not forced at the cycle. The matrix-write, locked-write and ``CPL_POP`` rows are, in ``meet_idle_matrix``, ``meet_idle_locked``, ``meet_submit``, ``meet_take``, ``meet_check`` and ``meet_push_pop``, where a transfer is judged one cycle before, in and one cycle after the cycle in which the last job leaves its slot, a queued job is taken, a completion is pushed or a matrix check ends. These events lie behind the ports, so each is placed by a sweep of reads against a status beat or an APB transfer, and its cycle rests on the note's rule that a read judged in the event's cycle shows the old state. A transfer cannot be judged within one cycle of a ``JOB_SUBMIT``'s last cycle on one APB port, and the nearest are judged 4 cycles before it and 2 after it.
- The cache testbench and its model, and the learner testbench and its model, were written by each unit's designer. The top-level models were written apart from the RTL but from the same specification text.
- Gate-level runs (``make gate-sim``) bind no checker and no cover point, and the order monitor sees the inner links idle. The probes of the cache's lookup port and of the scheduler's slot table, and ``defect_stale_on_port``, which needs them, are left out of a netlist build. ``make gate-sim`` passed on the synthesized Z = 16 netlist of the latest ``make pnr``, which is the one laid out, and on its routed netlist.
- Mutant M021 is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, and its control is refuted on the miter's internal assertion. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded.
- ``flow_stats_saturate`` took 254 s of its 300 s ``TEST_TIMEOUT`` in the simulator when run with four other tests beside it on six cores that other work also loaded.
- The simulator once restarted itself after an internal fault in ``defect_bad_after_pass`` and ran past the 300 s limit. The test passed in 6.8 s when run again.

Design weaknesses
-----------------

- Only the TLC middle-page 3-bit table was measured by ``make fer``. The hard and 2-bit tables and the other pages follow the rule of the channel model note without a FER run, and none was measured again under the check-node limit of 7.
- A flipped valid bit makes a defect entry silently absent, so its codeword has no mask until a learning job with evidence writes a new entry from empty. A corrupt entry is rebuilt only by a successful learning job on its codeword, and until then every mask-step lookup drops it. Two reads that are both hit by a fault on the bus would rebuild a good entry from one job's evidence (DM9, RB1).
- A promoted slot never sees evidence against it, so a position whose reads agree with the decoded data in every job stays masked (DM10).
- The cache's stages judge a slot's live bit on the previous cycle, so a lookup that has just gone stale can still count a hit or a miss, or issue a read, in its last cycle.
- The cache writes an entry back at about one beat every four cycles, reads all 17 beats of an absent entry before it reports, and holds an error write response while no miss-status register is free even when no lookup joined the write-back.
- The learner holds its lists in about 7,000 flops, and the merge shift fans out to about 2,700 of them.
- The sense port offers at most one request every two cycles, because the acceptance reaches the slot table a cycle late. A read takes 288 beats or more, so this costs no throughput.
- The ready queue takes one slot a cycle, so a mask step that becomes ready in the cycle a read ends enters a cycle later.
- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
- Z = 16 is the smallest reduced size: at Z = 8 the decoder's flip and parity reductions read 16 lanes of an 8-lane word, and the base matrix cannot be lifted without 4-cycles. At Z = 16 only ``smoke_z16``, ``learn_promote_z16`` and ``tid_wrap_late_z16`` run at the top level, because the other tests' error rates and stuck-cell counts are set for Z = 256.
- The decoder front gates its RAM read enables with the reset input itself, so that input reaches the read data registers of the slot buffer's plane RAMs within one cycle. Synthesis sets the reset input false-path and does not time it. In the layout of ``top_z16`` (``make pnr``) it was the worst path after placement, 269.1 ps short at WC, and the setup repair after the clock tree mended it.
- A controller that never sends the packet of a timed-out read leaves that identifier owed until the next reset. After 63 such losses in one slot, that slot's requests wait for good with ``STATUS.BUSY`` set, and no register shows the owed generations. The interface note requires the controller to send every packet, and a reset with its flush recovers the block.
- The unit proofs of ``top_z16`` let an x of the source take any value in the netlist in the units whose reference holds one, for example the reads of the slot buffer's plane RAMs past their 144 words. Under the stricter setting the slot buffer did not decide in 1,800 s.
- ``make -n pnr`` runs the builds and removes their build folders, because its recipe calls make.
