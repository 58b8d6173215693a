=========================
Kouvola-SCL Design Review
=========================

1 Scope
=======

The architecture was reviewed before design work against the customer requirements, by working
concrete cases through it (requests that meet on one state, full queues, errors and resets in
mid-operation) and by recomputing its budgets. A second reading of the plan and the requirements
added the cases R2-1 to R2-4, and a review of the reliability gate's rule before its RTL added
G-1 to G-6. A later review of the interface specification against the requirements added IR-1 to
IR-9, and the fixes of IR-1 to IR-3 changed the scheduler, the register block and rate recovery.
Reviews of the RTL against the interface specification added RR-1 to RR-13, the review of
the UCI addition to the architecture added DR-14 to DR-18, and the review of the list size of 16
added DR-19 to DR-22. Each finding below
gives the failing case, its severity, the fix or
the reason for none, and the test or run that covers it. Test names are those of dv/tests.txt,
where a name without its seed suffix stands for every seed of that test.

2 Findings
==========

The findings and their coverage are listed below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A carrier abort or deadline retires table entries while the group's result waits in the
       result writer or its input is prepared in a core. The descriptor gets two records, or a
       refilled entry receives the old group's DCI.
     - Serious
     - One retire point per entry, the record hand-off. Aborts and deadlines only set cancel flags
       that each stage obeys
     - sched_deadline_rec, top_deadline_ring, top_deadline_decode
   * - DR-02
     - A carrier's deadline passes while 40 of its descriptors are still in the ring. They wait
       forever for a fill level, the context never closes and every commit is rejected.
     - Serious
     - Sticky expired flag per context and carrier. Late descriptors retire at once as DEADLINE or
       UNDERRUN
     - sched_deadline_ring, top_deadline_ring
   * - DR-03
     - The consumer index advances when a burst is issued. The host reuses the entries, the delayed
       read returns the new descriptors, the old ones never retire and the new ones decode twice.
     - Serious
     - The consumer index advances only when a descriptor's data has returned
     - sched_latency, top_ring_reuse
   * - DR-04
     - A reset in mid-packet is followed by the rest of the old packet, which is written as a new
       packet. A stale AXI response after reset is taken as new.
     - Serious
     - TUSER first-beat flag with resync. Bus partners share the block's reset, and software has
       ENABLE and IDLE for a quiet reset
     - front_softbuf, top_reset_mid, top_regs
   * - DR-05
     - A record write fails and the next succeeds. The host reads the previous lap's DCI_FOUND in
       the failed entry as new.
     - Serious
     - Sequence number and phase bit in every record
     - writer_seed1, top_rec_write_err
   * - DR-06
     - An SPC node of size 4 with 8 live paths makes 4 splits although only 3 positions are free
       after the parity fix, which breaks parity or duplicates a path.
     - Serious
     - min(L, size) - 1 splits, each flip also toggling the least reliable position
     - core_tb_s1 (counts SPC splits with 8 live paths), core_unit_awgn
   * - DR-07
     - A region starting at CCE 3 begins in lane 4 of a row. A whole-row write overwrites the
       previous carrier's LLRs, and the macros have no write mask.
     - Serious
     - Region bases in units of 4 CCEs (27 rows), exact sizes, whole-row writes with padding
     - front_softbuf, top_region_pack
   * - DR-08
     - The one-core build ran use case 1 with half the stated load.
     - Serious
     - Every build runs 384 candidates against the 150,000-cycle bound, and a miss is listed
     - top_one_core_uc1 (384 candidates)
   * - DR-09
     - Candidates under RNTI 0 and RNTI 1 share a decode. One survivor per group gives the first
       NO_DCI although a path passes for RNTI 0.
     - Minor
     - Best passing path per RNTI index, each member takes the best over its own mask
     - sched_dedup, top_dedup, core_tb_s1
   * - DR-10
     - Next-slot descriptors, or those of a carrier with a late stream, fill all 64 entries and
       starve ready work of other carriers.
     - Minor
     - Per-carrier cap on table entries (superseded by R2-1)
     - sched_cap, sched_cap_write, sched_cap_free, top_late_stream
   * - DR-11
     - The cycle table charged nothing for sum trees and the reliability ranking of special nodes.
     - Minor
     - Per-node latencies fixed in the specification and counted in the budget
     - core_tb_s1 (cycles against the per-node sums)
   * - DR-12
     - The LLR storage figure left out the register between crossbar and PEs.
     - Minor
     - Figure corrected to about 49 kbit per core, layout at reduced sizes or unit by unit
     - Figure only, no test
   * - DR-13
     - Use cases 2 and 3 in full exceed a ten-minute CI run.
     - Minor
     - CI runs reduced frame counts. The full runs are a separate make target
     - top_uc1, top_uc3 and top_noise_et in make test, and make full for the full runs
   * - DR-14
     - E_r = 8,192 (T = 128). The last write group of the coded-bit deinterleaver crosses three
       column ends near the tip of the triangle, and with the (i + j) mod 8 skew every column
       ends in the same bank, so one bank is hit four times in a group and LLRs are lost. The
       read side fails the same way at E_r = T(T + 1)/2.
     - Serious
     - A write group ends at its column's end and a read group at its row's end. A segment of
       8,192 LLRs holds rate recovery for 2,308 cycles
     - front_rate_recovery (E_r at N, at 820, 5,050 and 8,128 and at 8,192), the rate recovery
       checker (every triangle cell written once and read once after its write), top_uci_corners
   * - DR-15
     - The plan required use case 1 within 150,000 cycles in every build, which the one-core
       build meets only for payloads up to about 50 bits.
     - Serious
     - The one-core build keeps the release figure, and N = 512 decodes may not slow down with
       the UCI changes
     - top_uc1, top_one_core_uc1, core_tb_s1 (cycles per decode unchanged)
   * - DR-16
     - One core. Segment 0 of UCI U is in the input buffer behind decode X. An older UCI W
       becomes ready and takes the buffer that X frees, W's payload cannot enter the payload
       buffer that holds U's segment 0, W's result holds the core, and segment 1 never starts. A
       cancel after segment 0 leaves a partial payload with the same effect.
     - Serious
     - From segment 0's dispatch the core's next free input buffer is reserved for segment 1
       ahead of every group. A cancel clears the reservation, and the writer empties the payload
       buffer of a cancelled UCI without writing a slot
     - sched_uci_reserve, sched_uci_reserve_one_core, sched_uci_cancel,
       sched_uci_cancel_one_core, writer_uci_cancel, top_one_core_uci_dr16, top_uci_cancel
   * - DR-17
     - A = 12, E_UCI = 20. K = 18 <= E_r passes the check, N = 32 and shortening freezes 12
       positions, which leaves 20 free positions for the 21 of Q_I, so the code cannot be built.
     - Serious
     - The descriptor check is K + n_PC <= E_r in the scheduler, the model and the stimulus
       generator, and the code construction checker asserts that Q_I holds K + n_PC positions
       for every code it builds
     - sched_uci_checks (E_UCI = A + 8 and A + 9 for A = 12 to 19), top_uci_corners,
       top_uci_checks, codebuild, model_self, and the core's decodes of every construction in
       core_tb_uci_n, core_tb_uci_pc, core_tb_uci_sizes, core_tb_uci_modes, core_tb_uci_awgn,
       core_tb_uci_noise, core_tb_uci_random, core_tb_uci_mix, core_tb_uci_cancel and
       core_tb_uci_cycles
   * - DR-18
     - The skew fills the banks unevenly (976 + 16b cells in bank b at T = 128), so equal banks
       of 1,032 entries overflow at E_r = 8,192.
     - Minor
     - Eight banks of 1,088 entries
     - front_rate_recovery (E_r = 8,192), the rate recovery checker
   * - DR-19
     - L = 16, SPC node of size 8. Split 1 copies slot 2 into slot 5 and commits the metrics, but
       the copy of the node's state lands from a registered select a cycle later, in which split 2
       forms slot 5's candidates from its old occupant's flip state, so the survivors differ from
       the model. L = 8 fails the same way.
     - Serious
     - The node's word, SPC flip state, next penalty and an origin index into node statistics
       that stay in place until the node ends commit with the metrics. Only partial sums, decided
       payload and UCI bits, parity-check registers and the CRC state land one and two cycles
       later, before anything reads them, and a stopping decode lets them complete before the
       core returns to idle (Decoder Algorithm, section 12.4). The path checker asserts both and
       checks every split's flip penalty and word against a shadow of the node state
     - core_tb_corners_l16 (SPC and rate-1 nodes of size 8 whose splits copy a slot that the next
       split reads, counted from the model and required), core_tb_l16_s1, core_tb_mix_s2,
       core_tb_l16_unit_frames, core_tb_mix_unit_frames, and the path checker in every core and
       top-level test
   * - DR-20
     - Registering the decided bits ahead of the distributed CRC compare delays the last masked
       CRC bit of every DCI decode by a cycle, so core_tb_s1 becomes 220, 299, 423 and 610 cycles
       and use case 1 grows, against the rule that no L = 8 figure grows.
     - Serious
     - The CRC stage registers the terms that depend only on the node's information entries (check
       positions, masked or plain, RNTI bits and payload columns) a cycle ahead, which the node's
       timing allows, and keeps the compare and the parent select in the update cycle. No decode
       takes a cycle more, and the CRC checker asserts the entries' stability and compares every
       fail flag and mask with its own syndrome
     - core_tb_s1 and core_tb_uci_cycles (the released figures, which the testbench requires),
       top_uc1 (73,925 cycles), make synth (the CRC stage's endpoints)
   * - DR-21
     - A two-segment UCI of A = 1,706 and E_UCI = 16,384 at L = 16 needs about 9,100 cycles,
       above the 8,000-cycle bound of release 1.1, and no bound was stated for it.
     - Minor
     - A bound of 10,000 cycles from the dispatch on an idle block at L = 16, with a test that
       fails above it
     - top_uci_latency_l16 (9,331 cycles), top_uci_latency (6,960 cycles at L = 8)
   * - DR-22
     - The use-case 1 baselines and the core's cell count disagreed between sections of the
       plan, and the use-case 1 cycle count moves with the testbench's random draws.
     - Minor
     - L = 8 decode cycles may not grow, checked per decode, and use case 1 is run on the release
       1.1 RTL and on the new RTL with one testbench commit. One cell baseline
     - core_tb_s1, core_tb_uci_cycles, top_uc1 and top_one_core_uc1 on both RTL versions with the
       same testbench (README, measured results)
   * - R2-1
     - Slots n and n+1 are committed. Carriers 0 to 3 finish slot n and their rings move on to
       slot n+1, whose soft bits have not arrived. With a cap of 16 they take all 64 entries, and
       the 80 ready candidates of each of carriers 4 to 7 retire as DEADLINE.
     - Serious
     - The cap is at most 8 and defaults to 8, counting entries reserved by bursts in flight, so
       eight carriers always find room
     - sched_cap (four carriers full of next-slot candidates, four others decode),
       sched_cap_write and sched_cap_free (every burst checked against the cap and the held count
       of its decision cycle)
   * - R2-2
     - AL4 and AL16 candidates share one slot. A fixed gate threshold that ends AL4 noise rejects
       valid AL16 DCIs, whose metric grows with the extra repetitions.
     - Serious
     - The threshold is scaled by the sum of the candidate's absolute channel LLRs, and its
       defaults are tuned on every aggregation level
     - gate_unit, top_gate, dv/stim/tune_gate.py
   * - R2-3
     - After a host abort of carrier 2, abort-done rises while a cancelled group still waits in
       the table. The host posts the same candidate again, it joins the cancelled group and is
       never decoded.
     - Serious
     - Cancelled groups take no new members, and abort-done also waits for the carrier's
       cancelled entries to be handed off
     - sched_abort, top_abort_repost
   * - R2-4
     - Two failed writes to one result entry two laps apart leave a record whose phase bit matches
       the expected one, and the host accepts a stale DCI.
     - Serious
     - The host accepts an entry only when its sequence number equals the producer index
     - writer_seed1 (two failed writes to one entry two laps apart), top_rec_write_err
   * - R3-1
     - A demapper that streams without gaps writes the bank of its slot in every cycle. The
       reader of that bank waits until the stream pauses, and the slot's decoding stops.
     - Serious
     - Each bank is split into segments of 256 rows, one row of RAM macros. A read waits only for
       a write to its own segment, and a waiting read takes TREADY low for one cycle, at most one
       cycle in four, which bounds its wait to four cycles (Kouvola-SCL Interface Specification,
       section 4.4). A review of the rule added its port-level TREADY property, the cycle from
       which a row counts in the fill level and the figures for a reader that requests in every
       cycle.
     - front_softbuf (gapless demapper, reset in mid-traffic, first cycle after reset),
       front_integration, ksc_tb_bus_chk in every top-level test
   * - G-1
     - One gate threshold setting serves every aggregation level. The setting that keeps valid
       AL1 and AL2 DCIs at their 1% points ends 12% of noise candidates, and settings that end
       more reject valid AL1 and AL2 DCIs.
     - Serious
     - Settings per aggregation level (GATE_AL[a]). The threshold is fixed for the decode from
       R = min(N, E) - K and the channel reliability, and the defaults are tuned per code
     - gate_unit (each AL takes its own set), core_unit_gate (the other sets hold threshold 0),
       top_noise (figure per AL), make gate-eval
   * - G-2
     - Noise candidates of AL1 with A of 40 or more and of AL2 with A = 140. The list decoder fits
       noise about as well as a codeword when few frozen positions carry channel energy, so no
       threshold on the best metric ends them. The best threshold per code bounds the noise
       ended before the last leaf at 82.9%, against 90%.
     - Serious
     - A gate check also fails when every live path has failed its CRC. The metric term alone
       ends 60% of the evaluation noise (make gate-eval), the gate with both terms 3,999 of the
       4,000 candidates of the full run (make full)
     - top_noise, full_uc2_noise_gate, core_unit_gate, gate_unit
   * - G-3
     - Defaults tuned on the pooled DCIs of each aggregation level add 19 and 15 block errors in
       2,000 frames of AL2 with A = 99, against 5.
     - Serious
     - The tuning rejects none of the 1,000 correct frames of each code (AL and A), with Q 1%
       above what each needs, and the evaluation checks each code on 2,000 frames of other seeds
     - make gate-eval, full_uc3_mid_gate
   * - G-4
     - The register table still gave GATE_AL[a] the fields and reset values of the previous rule.
       A host programming them sets a threshold near 50 for AL4 and the gate rejects every DCI.
     - Serious
     - The register rows point to the fields and reset values of the gate section
     - top_regs (reset values taken from the gate section), regs
   * - G-5
     - Noise at the deviations of the AL8 and AL16 operating points, clipped at 8 LLR units per
       amplitude, and saturated soft bits of random sign are ended far less often than the noise
       of the test set.
     - Minor
     - The tuning and test noise spans deviations of 0.5 to 4.2 amplitudes at the specified scale
       of 4 units. Saturated and all-zero inputs are stated apart from the 90% figure
     - top_noise, full_uc2_noise_gate, full_uc2_zero_sat
   * - G-6
     - At 8 LLR units per amplitude a third of the AL16 soft bits clip at the 1% point, and the
       fixed-point decoder fails three times as many frames as the floating-point one (92 against
       28 of 2,000).
     - Serious
     - The soft-bit interface asks the demapper for 4 units per amplitude, which left 29 against
       23 on the same frames, and 24 against 23 with the de-repetition scale of RR-11 (Interface
       Specification, section 4.5)
     - top_uc3, full_uc3_lo, full_uc3_mid, full_uc3_hi
   * - IR-1
     - ENABLE is cleared while ring c holds descriptors below the snapshot of an ABORT[c] write.
       Nothing is fetched while ENABLE is 0, so the abort never completes and the host waits for
       ABORT_DONE until it sets ENABLE again.
     - Serious
     - While an abort is pending the aborting ring is fetched up to its snapshot whatever ENABLE
       is, and its descriptors retire as ABORTED without a decode. STATUS.IDLE reads 0 while an
       abort is requested or pending
     - sched_abort_disabled, top_abort_disabled, regs
   * - IR-2
     - ABORT[c] is written with RING_PROD 40 and RING_CONS 30, ENABLE is cleared and RING_SIZE of
       ring c is written, which resets its indices. The old snapshot stays, so the next 40
       descriptors posted on the reset ring retire as ABORTED.
     - Serious
     - A RING_SIZE write to a ring is ignored from its ABORT write until the abort completes
     - regs
   * - IR-3
     - A deadline expires while a dispatched AL16 group is in rate recovery. Rate recovery is not
       stopped by a cancel, so the record waits up to 654 cycles for the reads, and the stated
       bound left out rate recovery's own latency.
     - Serious
     - A cancel stops the reads of the group's job and closes its buffer short within 96 cycles,
       and a cancelled job that is offered is taken without a buffer. The bound becomes 300
       cycles plus the rest of a decode that is not cancelled on the same core (superseded by
       RR-10)
     - front_rate_recovery (cancels at E = 1,728), top_abort_race, top_deadline_race,
       top_abort_repost, top_deadline_decode, top_random
   * - IR-4
     - The interconnect interleaves read beats of ring 2 into a burst of ring 5. The
       specification did not say whether the block accepts this.
     - Serious
     - Read data of different rings may return in any order and interleaved, because each ring
       keeps its own indices (Interface Specification, section 7.2)
     - top_axi_interleave
   * - IR-5
     - An ABORT write and a deadline expiry reach one entry a few cycles apart. The specification
       says that the first cancel wins and that the abort wins in the same cycle, but not the
       cycle at which each port event reaches the table, so the outcome cannot be checked from
       the ports.
     - Serious
     - The cycle at which an ABORT write, an expiry, a stream beat and a returning descriptor
       act on the candidates is stated (Interface Specification, section 8.6), and the scoreboard
       and the scheduler checker apply it exactly
     - top_cancel_tie, top_fill_expiry, sched_cancel_order, sched_cancel_arrival, top_abort_race,
       top_deadline_race
   * - IR-6
     - Member A (mask {0}) decoded alone ends as CRC_EARLY_STOP, while the same frame shared with
       member B (mask {1}) gives A NO_DCI. The decoder document said that a member's result never
       depends on its group.
     - Minor
     - Only the DCI_FOUND result is independent of the group. The code of a member without a
       survivor can depend on it, as the Decoder Algorithm, section 7.5, states
     - top_dedup, top_random
   * - IR-7
     - RES_SIZE is written with 0. The specification said that only 1 to 12 are taken, while the
       register field and the RTL take 0 as a disabled ring.
     - Minor
     - A write of 0 to 12 is taken, and 0 disables the ring (Interface Specification, section
       5.4)
     - regs
   * - IR-8
     - A base register written while the block runs, RES_CONS written past RES_PROD, the context
       timers while ENABLE is 0 and DEADLINE[c] of 0 had no stated outcome.
     - Minor
     - Each has a row in the Interface Specification, section 12
     - top_config_edges (DEADLINE 0), top_reg_rules (RES_CONS past RES_PROD). The base writes
       and the timers with ENABLE 0 are not checked
   * - IR-9
     - A reported gate figure of 99.98% of noise ended counts the gate's CRC term, which is the
       event early termination also uses. The threshold term alone ends 60%.
     - Minor
     - The figure is reported with the share of each term, and the reliance on the CRC term is
       listed as a known issue
     - full_uc2_noise_gate, make gate-eval
   * - RR-1
     - ENABLE is cleared while a burst of ring 0 is outstanding and RING_SIZE of ring 0 is
       written. The indices are reset, the late beats move RING_CONS past RING_PROD, and every
       later RING_PROD write is refused, so the ring hangs.
     - Serious
     - A RING_SIZE write is ignored while the ring has a burst outstanding. Software clears
       ENABLE and waits for STATUS.IDLE before it writes RING_SIZE (Interface Specification,
       section 5.5)
     - ring_size_inflight
   * - RR-2
     - RING_PROD of a ring of size 0 is stepped by 1 and the ring is aborted. The ring is never
       fetched, so the abort never completes and STATUS.IDLE stays 0 until a reset.
     - Serious
     - A ring of size 0 has no room, so the step is refused with PROD_OVF (Interface
       Specification, section 7.2)
     - ring_size_zero
   * - RR-3
     - A RING_SIZE write clears RING_PROD one cycle before RING_CONS, and the scheduler checker
       fails in between on a legal resize of a used ring.
     - Minor
     - Both indices are cleared on one edge
     - top_reg_rules, regs_write_visible
   * - RR-4
     - A read in the transfer right after COMMIT, RES_SIZE or RING_SIZE returns the old context
       state or index.
     - Minor
     - The reads follow the write. The abort pending flags are the one stated exception
       (Interface Specification, section 5.1)
     - regs_write_visible
   * - RR-5
     - An expiry reaches a candidate in the table's insert stage one cycle before an ABORT write
       does, and the record reports ABORTED although the first cancel was the deadline.
     - Serious
     - The insert stage keeps the first cancel reason
     - sched_cancel_arrival, top_cancel_tie
   * - RR-6
     - COAL_COUNT is lowered below the number of records already written. The RESULT
       interrupt waits for the next record, which may never come.
     - Minor
     - The count is compared in every cycle, so RESULT fires at once (Interface
       Specification, section 11.1)
     - writer_seed1, writer_event_timing
   * - RR-7
     - A first beat arrives in the cycle of a COMMIT or just before its context closes, or after
       a dropped one-beat packet. The specification gave two outcomes or none.
     - Minor
     - The Interface Specification, section 4.3, states the cycles and the one outcome of
       each case
     - front_softbuf, writer_event_timing, top_close_stream
   * - RR-8
     - A group is cancelled after it is dispatched and before its core starts it. CNT_DECODE
       counts it, and CNT_EARLY counts PBCH decodes ended by early termination and failures at
       the last node, which the counter table did not say.
     - Minor
     - The counter table states what each counts (Interface Specification, section 5.7)
     - top_pbch (CNT_EARLY of PBCH decodes). CNT_DECODE of a dropped group is not checked
   * - RR-9
     - Early termination ends a decode inside a rate-1 node, while the Decoder Algorithm said
       that it is checked after each node.
     - Minor
     - The Decoder Algorithm, section 7.4, states the check after every bit decision
     - No test aims at it. The record code is the same either way, and only the cycle of the
       result differs
   * - RR-10
     - Carrier 5 is aborted while its group waits complete in core 0's input buffer behind an
       N = 512 decode of carrier 3. The group leaves the buffer only when that decode ends and
       its result has been handed off, some 650 cycles later, so the 300-cycle cancel bound left
       this case out (IR-3).
     - Serious
     - A core drops a cancelled group from its input buffer at once, also behind a running
       decode, and its members retire like a group that was never dispatched. The gate discards
       the dropped buffer's channel sum. The 300-cycle bound holds in every case (Interface
       Specification, section 8.5) and is asserted per entry, with the abort completion time for
       ENABLE 0 (section 8.4)
     - core_unit_cancel_buffered, core_unit_cancel_buffered_hold, sched_cancel_buffered (with
       CNT_DECODE of dropped groups), sched_abort_disabled, top_abort_disabled, top_cancel_bound (both
       cores, abort and deadline, writer held back)
   * - RR-11
     - AL16 frames at their 1% points, 4 LLR units per amplitude. Each channel LLR sums three or
       four soft bits and reaches 124, so the g stages above it saturate at 127, and the
       fixed-point decoder fails 56 of 4,200 frames where the floating-point decoder fails 21.
     - Serious
     - Rate recovery divides the de-repeated sum by 2^s with rounding, where s is the largest
       integer with N x 2^s <= E (Decoder Algorithm, section 10.1), so AL16 is halved and no other
       code changes. The AL16 gate defaults were retuned. 23 errors against 21 on the same frames
     - top_al16, model_self, front_rate_recovery, make gate-eval (per-AL figures)
   * - RR-12
     - A record's B handshake falls in the access-phase cycle of a write that clears CNT_RECORD.
       The write completes in that cycle (Interface Specification, section 11.1), so it must not
       be counted (section 5.7), but its count pulse reached the register block one cycle later
       and the counter read 1.
       CNT_DESC and CNT_DROPPED counted two and three cycles late in the same way.
     - Minor
     - The Interface Specification, section 5.7, names the handshake cycle of each of the three
       events and when a read shows it. The register block drops a count pulse whose event came
       in or before the cycle of a clear of its counter
     - writer_event_timing (CNT_RECORD and CNT_DROPPED), regs_count_clear (CNT_DESC), regs
       (the pulse window of each counter)
   * - RR-13
     - CARRIER_CAP is lowered from 8 to 4 while ring 2 holds 2 entries and a burst of 3 is
       sized, or a record of a ring at its cap is handed off while a burst of that ring is
       decided. The specification did not say which cap value and which count the rule takes in
       that cycle, so a test could not tell a burst past the cap from a legal one.
     - Minor
     - The Interface Specification, section 7.2, gives the decision cycle, the cap of that cycle
       and the count of a descriptor until its hand-off ends, and section 12 lists both meetings
     - sched_cap_write, sched_cap_free, and the cap check of every burst in the scheduler
       testbench
