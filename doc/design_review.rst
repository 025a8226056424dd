=============
Design review
=============

The architecture was reviewed twice. Both reviews worked concrete cases through it (requests that
meet on one line, full tables, errors and mode changes in mid-operation), and the first also
recomputed its budgets. Every fault that a case showed is listed below with the fix that was made to
the architecture. Where a fix introduced a rule of the interface specification, the fix column names
the section that states it.

Rows DR-1 to DR-10 come from the first review and rows R2-1 to R2-6 from the second. Row C-1 is a
later change of the architecture for a case that the top-level tests found. Its cases were worked
through the protocol models, and the change was then reviewed from the requirements, the plan and the
changed sections of the interface specification (Line transactions, Requests that meet, Ordering),
without the RTL. Rows C-2 to C-6 are the cases that review showed. Resets were not worked through in
that review. Rows SL-1 to SL-5 come from the review of a later change of the same-line rules (the
age election with an early reacquire, the yield to a read only after YIELD_LIMIT, and the handover
of ownership from write to write), which read the requirements, the changed plan, the fabric, line
transaction, inbound snoop, quarantine, ordering and same-line sections of the interface
specification and rows C-2 to C-6. Rows H-1 to H-3 come from working cases through the fix of row
C-4 (the hold kept through a yield, and the read that takes a held line without a snoop): inbound
snoops at each point around the yield, the refresh, the read's memory read outstanding, memory
errors and poison on it, speculation on and off, IDO reads, a handover after the read and a chain of
yields. That work read the changed sections of the interface specification (Line transactions,
Requests that meet, Inbound snoops, Snoop timeout and quarantine) and the snoop unit of the
microarchitecture. Rows CR-1 to CR-5 come from a review of the design and its test results after
the same-line rules were built. The protocol models (see *Protocol models*) found the cases of rows
M1, M6 to M8 and P1 to P5, and their findings M2 to M5 repeat rows R2-2, R2-3 and R2-5. A model
named in the last column checks the fixed architecture at small size. For the rows with a model finding it also
produces the failing case when the fix is switched off. A row whose covering test has not been
written yet says so and names the planned test. The fixes of rows C-3 to C-6, SL-1 to SL-5, H-1,
M7 and M8 are rules of the interface specification that the tracker implements, and the README's
known issues give the covering tests that still fail. Rows RF-1 to RF-7 come from a review of the
early refetch of stale reads and of the quarantine end output, which has its own section below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 11 27 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A full-line write answered MODIFIED dropped the CPU's line at once. When the write was
       released before its commit (or aborted by a WLAST fault), no one held the dirty data and an
       agent read the old memory value.
     - data corruption
     - MODIFIED data is kept for SI as for SRI. It is dropped at commit and written back on a
       release, yield, abort or failure (Line transactions, Writes).
     - top_dr1_full_line_release and, for the WLAST abort after MODIFIED, top_dr1_wlast_abort
       (both pass, make test)
   * - DR-2
     - With a shared pool of 32 buffers for CPU lines, 32 partial writes behind a blocked commit
       head took every buffer, and the head could never issue its SRI.
     - deadlock
     - One refresh buffer per write tracker, no pool.
     - top_dr2_dirty_trackers (passes, make test)
   * - DR-3
     - After an SR answered MODIFIED, an agent could read the line from memory before the bridge's
       refresh write had reached it.
     - data corruption
     - The bridge holds a line it received as MODIFIED data for an SR until an inbound snoop, which
       it answers after the refresh's data handshake (Fabric rules, rule 3).
     - message model runs (Protocol models) and top_dr3_refresh_window (passes, make test)
   * - DR-4
     - A non-snooped data write and a later coherent flag write of one strict port both committed,
       and the flag reached memory first, so an agent saw the new flag with old data.
     - ordering violation
     - A non-snooped write counts for its port only at its memory data handshake (Ordering,
       Writes).
     - top_dr4_nonsnooped_flag (passes, make test)
   * - DR-5
     - A read of line X allocated before an older write of its port to X and was fetched first.
       The write then committed, and the read returned data without the write's bytes.
     - data corruption
     - A read that has been fetched and not returned is fetched again when a bridge write gains
       ownership of its line, a reacquire included, before the read's ordering point has passed
       (Line transactions, Reads).
     - message model run of the read-behind-write program (Protocol models) and
       top_dr5_read_behind_write_same_line (passes, make test)
   * - DR-6
     - A duplicate MISS arrived after its tracker had been freed and reused for a new snoop with
       the same tag, and was taken as the new snoop's answer while a CPU still held the line dirty.
     - data corruption
     - The tag carries an 8-bit generation per tracker, responses are bounded to 1,024 cycles and
       the timeout is capped at 512 cycles (Tags and generations).
     - top_dr6_duplicate_response_reuse (passes, make test)
   * - DR-7
     - A MODIFIED answer that arrived after the snoop timeout was dropped as stray, and the CPU's
       dirty line was lost.
     - data corruption
     - The request fails at once and the line stays in quarantine, where a late MODIFIED is
       written back as a refresh (Snoop timeout and quarantine).
     - top_dr7_late_modified_quarantine (passes, make test)
   * - DR-8
     - A refresh write after an SR returned SLVERR from memory after the read had already been
       answered OKAY, so the error had no request to go to.
     - requirement missed
     - An error on a refresh write is logged only (Errors).
     - top_dr8_refresh_write_error (passes, make test)
   * - DR-9
     - The commit head advanced two entries per cycle while commit messages went out one per cycle.
       After a long head stall the messages lagged, and inbound snoops to the backlog waited past
       64 cycles.
     - requirement missed
     - A port commits at most one write per cycle and sends its message in that cycle. A slice takes
       one commit from every port per cycle, and a write-back that an inbound snoop waits for goes
       first (Requests that meet).
     - top_dr9_head_stall (passes, make test)
   * - DR-10
     - One port whose commit head waited for a missing response took every shared write tracker of
       every slice, and the other ports' requests exceeded the completion bound.
     - requirement missed
     - No port holds more than 24 write trackers or 64 read trackers of one slice, and the timeout
       is capped at 512 cycles (Requests that meet).
     - top_dr10_stalled_port_trackers (passes, make test)
   * - R2-1
     - With a 64-cycle timeout the quarantine ended at 128 cycles, and a MODIFIED line that arrived
       at cycle 600, within the 1,024-cycle response bound, was dropped as stray.
     - data corruption
     - The quarantine lasts until the response bound has passed, whatever the timeout (Snoop
       timeout and quarantine).
     - top_r2_quarantine_short_timeout (passes, make test)
   * - R2-2
     - An inbound snoop to a line waited for the bridge's new SRI to that line while the fabric
       queued the SRI behind the inbound snoop, or an early MISS was overtaken by the SRI and left
       two owners.
     - deadlock or data corruption
     - The fabric answers an outbound snoop while an inbound snoop to its line is unanswered, and
       observes a slice's answers and snoops in the order sent (Fabric rules, rules 6 and 7).
     - message model, findings M2 and M3 (Protocol models), and top_r2_crossing_snoops (passes,
       make test)
   * - R2-3
     - An agent answered MODIFIED from a write-back in flight, and the home node accepted that
       write-back after the bridge had committed its write, so the device bytes were overwritten.
     - data corruption
     - A write-back answered as MODIFIED is cancelled, or accepted before the answer reaches the
       bridge (Fabric rules, rule 1).
     - message model, finding M4 (Protocol models), top_r2_writeback_cancel and
       top_r2_writeback_race (make test). The failing case needs the home node to accept the
       write-back after the MODIFIED answer has reached the bridge, which fabric rule 1 forbids, so
       no fabric that keeps the rules produces it. top_r2_writeback_race produces the latest
       acceptance the rule allows, between the snoop and its answer
   * - R2-4
     - A non-snooped read was fetched before its ordering point and returned data older than an
       agent's memory write that the read was ordered after.
     - ordering violation
     - A non-snooped read whose ordering point has not passed at issue is always fetched again
       (Line transactions, Reads).
     - top_r2_nonsnoop_read_refetch (passes, make test)
   * - R2-5
     - A speculative memory read was served before an agent's write-back was accepted, while the
       snoop arrived after it and was answered MISS, so the read returned old data.
     - data corruption
     - The speculative AR is presented after the SR's handshake, and the home node returns data no
       older than the line at the AR handshake (Fabric rules, rules 1 and 2).
     - message model, finding M5 (Protocol models), and top_r2_spec_read_after_snoop (passes,
       make test)
   * - R2-6
     - Two ports streaming ordered writes to one line always had a commit head waiting, which the
       election preferred, so a read of the line from a third port was never served.
     - requirement missed
     - The election takes the oldest of the waiting reads and commit-head writes, and a read that is
       fetched again keeps its age. A read leaves its line when its SR is answered MISS or CLEAN, and
       a write that gains the line fetches again only the reads whose ordering point is still ahead
       (Requests that meet, Line transactions, Reads).
     - top_r2_read_election_starvation (passes, make test, longest read 1,067 cycles); the rule
       changes are checked by the message and pipeline model runs (Protocol models) and by
       top_read_fetched_then_written (passes, make test)
   * - M1
     - A read fetched early held its data when an agent's read of the line got MISS from the bridge,
       and the fabric stopped counting the bridge as a sharer. A later agent store then reached the
       line without an INVALIDATE, and the read returned the old value after its ordering point.
     - ordering violation
     - The fabric keeps the bridge as a sharer after an answered inbound READ and sends an
       INVALIDATE before it grants the line for writing (Fabric rules, rule 3).
     - message model (Protocol models) and top_m1_read_keeps_sharer (passes, make test)
   * - P1
     - A write at its port's commit head committed in the cycle its slice asked for a release, and
       its tracker was freed before the refusal arrived, so the refusal found no write to refuse.
     - protocol error
     - A write is not freed while its release request is unanswered.
     - pipeline model (Protocol models) and top_p1_refusal_after_free (passes, make test)
   * - P2
     - Two requests to one line reached the CAM in consecutive cycles, and the second compared
       before the first was allocated, so the line had two active trackers.
     - data corruption
     - The second CAM stage sees the allocation of the request one stage ahead.
     - pipeline model (Protocol models); top_p2_cam_back_to_back returns correct data but fails
       the completion bound and is listed in the known issues
   * - P3
     - A request matched the only tracker of its line in the first CAM stage, that tracker (a read
       answered MISS) left the line before the second stage, and the request joined a waiter set
       that nobody would elect from.
     - deadlock
     - The second CAM stage drops matches on trackers that have left the line since the first.
     - pipeline model (Protocol models) and top_p3_cam_holder_leaves (passes, make test)
   * - P4
     - An inbound snoop compared while a request to the same idle line was being allocated, and was
       answered MISS after the new tracker had issued its snoop, which left two owners.
     - data corruption
     - The inbound search sees allocations and snoop issues made since its first stage, and a MISS
       always reaches the fabric before a later snoop of the slice to the line (Inbound snoops).
     - pipeline model (Protocol models) and top_p4_inbound_behind_alloc (passes, make test)
   * - P5
     - A read answered MISS had left its line and was marked by an inbound INVALIDATE. When its
       pull found the mark, it rejoined the waiter set directly while no request was active on the
       line, and nobody elected it.
     - deadlock
     - A read that is fetched again rejoins its line through the CAM like a new request, ahead of
       new requests (Requests that meet).
     - pipeline model (Protocol models) and top_p5_refetch_rejoins_idle_line (passes, make test)
   * - C-1
     - Port 0 in strict mode has its commit head waiting on a line in another slice, and its next
       write owns line X without committing. A read of X from port 1, whose ordering point has
       passed, waits in the waiter set of X until port 0's head commits and the write's write-back
       has passed. Strict ordering chains such waits across the lines of a port, and requests
       exceeded the completion bound of the snoop timeout plus 2,000 cycles.
     - requirement missed
     - An owned write that has not committed also yields to a waiting read whose ordering point
       has passed. A read whose ordering point is ahead does not make it yield (Requests that meet).
     - slice_yield_read, slice_no_yield_ahead and slice_no_ping_pong (pass, make test), and the
       message and pipeline models (Protocol models). top_uc4_strict, top_uc4_ro and
       top_uc4_ro_ido now meet the bound (pass, make test). top_p2_cam_back_to_back, the four
       top_random tests, top_inbound_release, top_memory_errors and the random fabric fault tests
       still exceed it and are listed in the known issues
   * - C-2
     - Agent A holds X modified. Port 0's write W to X is answered MODIFIED and owns X without
       committing. A passed read of X from port 1 makes W yield. If the read were elected before
       W's refresh of the CPU line had its data handshake, its memory read could pass the refresh
       under memory W backpressure and return the old line.
     - data corruption
     - None needed in the design. A released or yielded write leaves its line only after the
       refresh's data handshake (Line transactions, Writes).
     - top_dr1_full_line_release covers the write-back before a release is answered.
       top_c2_yield_refresh_backpressure yields to a read with a held CPU line under memory W
       backpressure (written this round; result in the known issues and the test plan)
   * - C-3
     - Port 0 in strict mode owns 64 lines early, and other ports keep reading each of them with
       passed reads. Every write that is not the head yields, is elected again only as its port's
       commit head, and then waits for the active read's snoop and its own new snoop, about 60 to
       80 cycles a line. The last write completes after 3,800 to 5,100 cycles, where before the
       change the writes kept their lines and committed one a cycle.
     - requirement missed
     - A write yields to a read only once the read has waited YIELD_LIMIT cycles, and a released or
       yielded write is elected again by its age as soon as its line has no active request
       (Requests that meet, Election and Yield). With the fix of row C-4 a yield also costs no
       snoop unless an inbound snoop to the line comes between.
     - top_c3_reads_against_owned_stream (written this round; result in the known issues and the
       test plan). The message model checks the changed election and yield at small size
       (Protocol models)
   * - C-4
     - With a timeout of 64 cycles, a yielded write of a strict port becomes its head while the read
       it yielded to waits in quarantine for a response that never comes, up to the 1,024-cycle
       response bound. A second yield on the port's next line can meet the same fault, and the
       port's third write completes after about 2,230 cycles, past the 2,064-cycle bound. Before the
       change neither read would have snooped.
     - requirement missed
     - A yielding write keeps the bridge's hold on the line and passes it to the next election, after
       the data handshake of the refresh of a held CPU line. A read whose ordering point has passed
       and that is elected with the hold reads memory without a snoop and leaves the line at once, so
       the read that the write yields to never snoops or times out, and the write takes the line back
       by handover (Requests that meet, Yield, and Hold and handover). Rows H-1 and H-2 give the
       cases that remain.
     - top_c4_yield_quarantine_chain (result in the known issues and the test plan), and
       top_c4_yield_no_snoop (a yield to a passed read with SR faults injected, checking that no SR
       is issued for the yielded line and that every request meets the completion bound). Message and pipeline model runs (Protocol models), findings M7 and M8
   * - C-5
     - A write at its port's commit head that owns its line but whose burst is not yet validated
       yields to a passed read, is elected again at once as the commit head, and reacquires, once per
       snoop round trip until its last W beat arrives. Every reacquire refetches the line's reads
       whose ordering point is ahead.
     - none (snoops wasted, bounded by the burst's validation)
     - A write at its port's commit head never yields to a read, and a read that has waited
       YIELD_LIMIT cycles is elected with the commit heads by age (Requests that meet, Yield).
     - no top-level test yet
   * - C-6
     - A write that is not its port's commit head yields to a passed read and then has its burst
       aborted (WLAST misplaced) while it waits. Reads keep arriving, and a waiting write that is not
       a commit head is elected only when no read waits, so the aborted line could wait forever.
     - none
     - A yielded write keeps its age and is elected again as soon as its line has no active
       request, ahead of younger reads that have not waited YIELD_LIMIT cycles, and an abort is
       sent only to an owned write, so the line is acquired again and aborted at the cost of at
       most one snoop, none when the write takes the line back by handover (Requests that meet,
       Election).
     - top_c6_abort_after_yield (written this round; result in the known issues and the test plan)
   * - SL-1
     - Port 0 writes line X twice. The first write W1 has committed and an agent's inbound READ of X
       waits for its write-back. At that data handshake W1 is freed, W2 takes X by handover, and
       RELEASED for W1 goes out after it, so the agent gets a copy while W2 owns X. The agent keeps
       W1's value after W2's B, and after an INVALIDATE its write-back overwrites W2's bytes.
     - data corruption
     - No handover while an inbound snoop to the line is queued, being looked up, waiting on the
       freed write or answered and not yet sent, and a write's hold ends when the slice answers an
       inbound snoop to its line. The successor then issues SI or SRI after the answer (Requests
       that meet, Hold and handover, and Inbound snoops).
     - top_sl1_handover_inbound_offsets (written this round; result in the known issues and the
       test plan), message and pipeline model runs (Protocol models)
   * - SL-2
     - Port 0's commit head waits in another slice. Its write W owns X, and a read R of X from
       port 1 whose ordering point has passed waits past YIELD_LIMIT, so W yields. W is older,
       keeps its age, is elected again, reacquires, and yields again, so R is served only when W
       commits, with an SRI on every turn.
     - requirement missed (completion bound), snoops wasted
     - Reads that have waited YIELD_LIMIT cycles are elected with the commit heads, the oldest
       first, ahead of every other waiter (Requests that meet, Election).
     - top_sl2_yielded_write_stuck_head (written this round; result in the known issues and the
       test plan), message model run of the yield-to-read program (Protocol models)
   * - SL-3
     - Port 0 streams partial writes to X. Each becomes its port's commit head as its predecessor is
       freed, is elected first, takes X by handover and commits at once. A read of X from port 1
       waits while the stream lasts, past the completion bound.
     - requirement missed (completion bound)
     - The fix of SL-2.
     - top_sl3_head_stream_read (written this round; result in the known issues and the test
       plan), message model run of the handover program (Protocol models)
   * - SL-4
     - Agent A holds X clean. W1's SRI is answered CLEAN (an injected fault), W1 fails and is freed
       unwritten, and W2 took X by handover and wrote memory while A kept its old copy. A W1 whose
       SRI timed out behaved the same way.
     - data corruption from one injected fault
     - A hold begins only when MISS or MODIFIED makes a write owner and passes only from a write
       freed after its commit or abort. A failed write, a write in quarantine and a write that
       skipped its snoop hold nothing (Requests that meet, Hold and handover).
     - top_sl4_failed_first_of_chain (written this round; result in the known issues and the test
       plan), message model run of the handover program with CLEAN on SRI (Protocol models). The
       models do not cover the timeout and the non-snooped write
   * - SL-5
     - W owns X with no CPU line and is not its port's commit head. An inbound INVALIDATE is granted
       a release, and RELEASED queues behind answers to other lines. W is elected again at once and
       its SRI is sent first, so the fabric orders it ahead of the open inbound snoop, answers MISS,
       and grants X to the agent when RELEASED arrives. There are two writable owners, and W's
       bytes are lost to the agent's write-back.
     - data corruption
     - A released write is eligible for election only after its RELEASED answer has been sent
       (Requests that meet, Election, and Inbound snoops). Row M6 widens the rule to the whole line.
     - top_sl5_released_answer_queued (written this round; result in the known issues and the test
       plan), message model run of the yield-to-read program with RELEASED delayed (Protocol models)
   * - M6
     - Port 0 writes line X twice. W1 has committed, and an agent's inbound READ of X waits for its
       write-back. At the data handshake RELEASED is decided and queues behind answers to other
       lines, and there is no handover (row SL-1). W2 is elected and its SRI is sent before the
       RELEASED, so the fabric orders the SRI first and W2 owns and commits X. The fabric then
       grants the agent a copy of X with W1's value while W2 owns the line.
     - data corruption
     - A line elects no request while an answer to one of its inbound snoops waits to be sent, so
       every answer reaches the fabric before the slice's next snoop of the line (Inbound snoops).
       This contains the fix of SL-5.
     - message model run of the handover program (Protocol models) and
       top_m6_successor_behind_queued_answer (passes, make test), with the fabric model's answer
       order check in every top-level test

   * - M7
     - Port 0's full-line write of A commits and is freed while port 1's read of A waits, so the read
       is elected with the hold. The read's ordering point is ahead, behind port 1's write of B, and
       it reads memory without SR. An agent loads A and the inbound READ is answered MISS. With no
       SR since the hold began, the fabric owes no INVALIDATE, so it then grants A to the agent for
       writing without one, and the agent stores. The write of B commits, and the read returns A
       without the store, which came before its ordering point.
     - ordering violation
     - Only a read whose ordering point has passed takes a held line without a snoop. Any other read
       issues SR, and the hold ends (Requests that meet, Hold and handover).
     - message model, finding M7 (Protocol models). No top-level test yet (planned:
       top_m7_held_read_ahead_snoops)
   * - M8
     - An agent holds A modified. Port 0's write of A is answered MODIFIED and yields to a passed
       read of port 1. If the write passed the hold on before its refresh of the CPU line had its
       data handshake, the read would take A without a snoop, read memory ahead of the refresh and
       return the old line.
     - data corruption
     - None beyond the rule of row C-2, which now also orders the hold: a yielding write leaves its
       line, and passes the hold, only after that refresh's data handshake (Requests that meet, Hold
       and handover).
     - message model, finding M8 (Protocol models), and top_c2_yield_refresh_backpressure
       (result in the known issues and the test plan)
   * - H-1
     - With a timeout of 64 cycles, port 0's write W owns X behind a commit head that is held up. A
       read R2 of X from port 2, whose ordering point is ahead because an older write of port 2 has
       not committed, has waited YIELD_LIMIT cycles. A read R1 of X from port 1 whose ordering point
       has passed then waits as long, and W yields. R2 is older and ranks with R1 in group 1, so it
       is elected first and issues SR, which ends the hold. If R1 were older, R2 would still be
       elected ahead of W once R1 has left the line. When that SR gets no response, W waits out
       R2's quarantine, and two such cases on consecutive lines of a strict port break the
       completion bound as in row C-4.
     - requirement missed
     - While the hold can be used, a read whose ordering point has not passed is elected only when
       no other request of the line can be elected (Requests that meet, Election). R2 then waits
       until W has taken X back and yields to it once its ordering point has passed.
     - message and pipeline model runs (Protocol models) check that the rule is safe. No top-level
       test yet (planned: top_h1_ahead_read_behind_yield, the case above with R2's SR unanswered,
       checking that no SR is issued for X while W waits and that every request meets the
       completion bound)
   * - H-2
     - As row C-4, but an agent loads X in the cycles between W's yield and R1's election, so the
       inbound READ ends the hold, or W is a write that skipped its snoop (a non-snooped window, or NS
       honoured), which holds nothing. R1 issues SR, gets no response, and W waits out R1's
       quarantine. An inbound snoop that releases W before any yield has the same effect, because R1
       ranks ahead of the released write. Two such cases on consecutive lines of a strict port
       complete its third write after about 2,230 cycles, past the 2,064-cycle bound.
     - requirement missed (two injected faults, each meeting an inbound snoop or a write without a
       hold)
     - None yet. Electing a released write ahead of the reads would let repeated agent accesses to
       the line hold the read back instead.
     - top_h2_inbound_around_yield (result in the known issues and the test plan), and
       top_h2_nonsnooped_yield for the write that skipped its snoop, with one faulted line
   * - H-3
     - The snoop unit finds expired timers by scanning one group of 16 trackers per cycle and serves
       the entries it finds one per cycle, timeouts first, before it scans the next group. When a
       quarantine end falls due while many trackers have timer events due, for example after a
       responder has stopped answering, it waits for the rest of the current group, 11 other groups
       of up to 16 events, and up to 15 events of its own group. At full size it is served up to
       about 210 cycles late, about 1,240 cycles after the snoop handshake, and queued results ahead
       of it add one cycle each. Even with no other event it is served up to 15 cycles after its
       end at 1,028 cycles, so it reaches the tracker more than 16 cycles after the 1,024-cycle
       response bound. The specification allows 16.
     - requirement missed (the quarantine end, and the completion bound of the requests waiting on
       the line)
     - Quarantine ends no longer pass through the scan. Each tracker compares its end with a
       free-running count every cycle, at most one end falls due per cycle because a slice makes at
       most one snoop handshake per cycle, and the end bypasses the result queue (microarchitecture,
       Snoop unit). The end leaves on its own output and passes the queued results of its own
       tracker (row CR-4).
     - every snp_* test, and top_h3_quarantine_end
   * - CR-1
     - top_inbound_release and the random tests with agents. The eight agents take every owned
       line that is not a commit head, so each commit of a strictly ordered port needs a fresh
       acquisition of its line (an outbound snoop round trip and a memory write). With 64
       uncommitted write lines of a port its youngest request waits for 64 such steps, thousands of
       cycles past T + 2,000, whatever the election does. Two changes of the election rules were
       tried and neither met the bound.
     - requirement applied beyond its conditions
     - The completion bound is stated for the conditions of use case 4, in runs of any length. Under
       heavier load every request completes within a contention bound derived from the election
       and yield rules and the request's position (Requests that meet, Completion bound and
       Contention bound).
     - top_uc4_strict, top_uc4_ro, top_uc4_ro_ido and top_uc4_fatal at one fault per 100 requests
       in make test and make regress. top_inbound_release, top_random_*, top_memory_errors,
       top_fabric_contended_faults, top_fabric_window_answers, top_fabric_poison_* and
       top_h2_inbound_around_yield against the contention bound
   * - CR-2
     - The use case 4 tests queue one fabric fault of every kind ahead of their random phase, which
       raises the rate to one fault per 68 to 95 requests. Every one of 46 runs at ten times their
       length stopped at the request watchdog, 45 of them on reads.
     - acceptance of use case 4 unknown
     - One fault per 100 requests, the directed faults counted in. The earlier rate stays as a
       stress test against the contention bound. The two long runs traced (top_uc4_strict at seeds
       1 and 2) do not depend on the run length, and seed 1 fails at ordinary length as well. In
       both, a directed fault times out the first snoop of a line, a strictly ordered write of
       another port waits through its quarantine as its port's commit head, and that port's reads
       are fetched long before their ordering point. Those marked stale meanwhile were fetched
       again only when bhm_dat pulled them, one after another in the order of each ID, each
       holding a return slot of the port through its second fetch. Fetching a stale read again as
       soon as its ordering point has passed, with its pull still answered refetch, removes the
       serial refetches. The slice unit testbench, which took a second fetch's value only from the
       refetch answer on, now opens that window at the second fetch's start and fails a second
       fetch that starts before the read's ordering point.
     - make regress of the four use case 4 tests over 20 seeds at ten times their length, and
       top_uc4_stress_strict, top_uc4_stress_ro and top_uc4_stress_ro_ido against the contention
       bound. Of the long runs, only top_uc4_strict at seeds 1 to 3 ran with the change (README,
       Known issues)
   * - CR-3
     - slice_same_line expects every write of a line to take its own snoop, and slice_yield_read
       and slice_no_ping_pong bound a passed read's wait without YIELD_LIMIT. Each fails on the
       current rules, so mutants M11, M12 and M14, whose tests they are, cannot run.
     - lost unit coverage of the CAM and the admission
     - The checks follow the current rules: writes of one line share a snoop by handover, and an
       owned write yields to a passed read only after the read has waited YIELD_LIMIT cycles
       (Requests that meet, Yield, and Hold and handover).
     - slice_same_line, slice_yield_read and slice_no_ping_pong, and mutants M11, M12 and M14
   * - CR-4
     - A TIMEOUT or LATE_MOD result that is still queued in the snoop unit holds back its
       tracker's quarantine end. Behind a LATE_MOD completed at the response bound the end reaches
       the tracker 17 cycles after that bound, and behind a TIMEOUT whose record waits for the error
       path it comes later still.
     - specification missed by the design (16 cycles, Snoop timeout and quarantine)
     - The end reaches the tracker table on its own input and passes its tracker's queued results.
       A late flag with the end tells the table that a LATE_MOD result of the tracker is still on
       its way. The specification keeps its 16 cycles.
     - snp_late_edge, snp_quar_end_mix and snp_quar_end_64 against the specification's figure, and
       top_h3_quarantine_end
   * - CR-5
     - The hierarchical synthesis of bhm_top maps every instance on its own and had mapped six
       modules after three hours, so the whole block has no timing figure.
     - sign-off figure missing
     - Every distinct unit is synthesized once at full size, and the whole block is timed by
       linking those netlists under bhm_top in OpenSTA at the slow corner. Every path that crosses
       a unit boundary starts or ends at a register, except the own unit's release answer input
       (README, Known issues). Linked, the whole block did not fit in memory beside the other runs,
       so the slice and the port group were linked instead.
     - make synth, make synth-link

The first review also found the write completion FIFO of a slice too small for a 160-cycle write
response at line rate (128 entries against about 124 needed). It has 256 entries.

Early refetch and quarantine end output
=======================================

This review took two later changes of the design from the requirements, the interface
specification and the microarchitecture, without the RTL or the testbenches. In the first, a stale
read whose ordering point has passed is fetched again at once instead of at its pull. Its pull is
still answered refetch, and the next pull takes the second fetch. In the second, a quarantine end
leaves the snoop unit on its own output with a late flag and can pass its tracker's queued results
(rows H-3 and CR-4).

The cases were worked through the specification step by step, and cycle by cycle where the timing
decides. They were the early refetch meeting an owned write, a handover, a yield, and an inbound
INVALIDATE or READ on its line before, during and after the second fetch, a second stale mark
during the second fetch, a read in a burst that is partly pulled, a line in quarantine, the
speculative read of the first fetch still outstanding, poisoned data on either fetch, a failed first
fetch, a full read tracker pool and the per-port limits, a reset in mid-refetch, a pull in the cycle
of the early refetch decision, and late and missing answers around the quarantine end. The
completion bound and the contention bound were recomputed for both changes.

Most of these cases showed no fault. On a line whose active request is an owned or committed write,
the refetched read joins the waiter set like a new request. It reads memory only after that write's
data handshake or under the rules of the hold, so it sees the write. A handover or a yield after the
refetch marks nothing, because the read's ordering point has passed. An inbound READ never marks a
read, and an INVALIDATE before the refetch finds the read already marked. Each line of a partly
pulled burst takes its own instant, and the return slot kept for the line next to deliver lets a
refetched line be pulled again. Poison on either fetch follows the stated rules, because a stale
read is answered refetch even with poisoned data and only an answer with data or with SLVERR logs
RPOISON. A refetched read keeps its tracker, so a full pool and the per-port limits do not hold it
back. Rejoins take CAM stage 0 one per cycle ahead of new requests, so a burst of them delays a new
request by at most one cycle per read tracker of the slice (128 cycles). No term of either bound
names that wait, and the margin of T + 2,000 over a request's own path covers it. Reset empties the
tables and abandons a second fetch with every other transaction. In the contention bound, the early
refetch starts a second fetch no later than the pull did (except in the IDO case of row RF-3) and
adds the pull round trip of row RF-7 after it, so the R term and the double count of a read in
n_line keep their reasons. The F term does not hold (row RF-6).

Rows RF-1 to RF-7 are the faults that the cases showed, with the fixes and tests the review
proposed. The protocol models still fetch a stale read again at its pull (README, Known issues), so
the rules of rows RF-3 and RF-4 are also cases for the pipeline model.

The specification now states the rules (Line transactions, Reads, steps 6 and 7) and the
microarchitecture the early refetch (Tracker and CAM), which answers row RF-1. Read from the RTL,
the design already behaves as the proposed fixes of rows RF-2 to RF-5 require. A read fetched again
while a memory read of its first fetch is outstanding waits in the drain state (RF-2). The early
decision is not taken in a cycle with a pull answer for the read, such a pull takes the ordinary
stale branch, and one flag owes the refetch answer (RF-3). The watch is cleared at the refetch and
set only at allocation, so later marks find nothing (RF-4). The early path requires an OKAY
response, and the answer pick gives a failed read its error code even when it is stale (RF-5).
At the ports, top_rf_refetch_spec_drain, top_rf_refetch_once, top_rf_refetch_failed_timeout and
top_rf_refetch_failed_memory check these rules and pass. The slice tests named in the table and
top_rf_ido_stale_pull were not written. The IDO case of row RF-3 is met only in part: a pull on
bhm_dat's judgement finds the read stale and starts its second fetch, so nothing hangs, but the
early refetch does not start on the class head, which is the likely cause of the long-run misses of
top_uc4_ro_ido (README, Known issues). Row RF-6 is not fixed and is listed in the known issues. The
cost of row RF-7 is kept, and the microarchitecture states it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 11 27 16

   * - ID
     - Failing case
     - Severity
     - Fix (proposed)
     - Covering test (planned)
   * - RF-1
     - The design fetches a stale read again as soon as its ordering point has passed (README, Known
       issues, and row CR-2), but the microarchitecture still describes only the pull that finds the
       read stale and answers refetch (Tracker and CAM). No document says when the second fetch may
       start, what a pull gets before, in or after the cycle of the early decision, or what stops a
       read from being fetched a third time. The reference model and the testbenches cannot take the
       cases of rows RF-2 to RF-5 from the documents.
     - specification gap
     - State the early refetch in Tracker and CAM (read return part) with the rules of rows RF-2 to
       RF-5, and state in Line transactions, Reads that a second fetch starts after the read's
       ordering point and happens at most once.
     - none (the tests of rows RF-2 to RF-5 check the rules once written)
   * - RF-2
     - Speculation on. Agent A holds X modified (v1, memory v0). Read R of port 0, whose ordering
       point has passed, issues SR at cycle 7 and its speculative read with ARID t at cycle 8, which
       returns at 168. MODIFIED with v1 arrives at 47, the refresh of v1 has its data handshake at
       about 55, and R leaves X holding v1. Agent B asks for X to write, so the fabric sends an
       INVALIDATE (rule 3), which is answered MISS after the refresh and marks R. R holds data and
       its ordering point has passed, so it is fetched again at once. X has no active request, and R
       issues SR at about 62 with a second speculative read of ARID t while the first is still
       outstanding. The interface allows one read per ARID. A home node that returned both would
       give the tracker v0 from the first read as the data of the second fetch. With the second SR
       answered MISS or CLEAN (B has not stored yet), R returns v0, which the line did not hold
       after R's ordering point. The drain state of Tracker and CAM covers only a read that has been
       answered or has failed.
     - specification gap (data corruption and a memory protocol error if built as described)
     - A stale read is fetched again only once no memory read of its tracker is outstanding. After
       MODIFIED it waits for its speculative read to return, as an answered read does in its drain
       state.
     - slice_refetch_spec_drain (the case above with memory R 160 cycles after AR and MODIFIED at 40
       cycles: no second AR of the tracker before the first R, and R returns v1 or B's value), and
       top_rf_refetch_spec_drain at the ports under the home node model's ARID check
   * - RF-3
     - The plan says only that a pull arriving after the early decision waits for the second fetch.
       A pull can also arrive first or in the same cycle. A strictly ordered port's head passes 40
       stale reads of one slice within a few cycles, the rejoins are picked one per cycle, and the
       pulls of the last of them reach the slice before their rejoin is picked. In RO_IDO mode an
       IDO read that is stale and holds data is pulled once the head of its requester class has
       passed, while the slice judges it against the port's head, which waits about 1,040 cycles on
       a write of another class in quarantine. If such a pull is answered refetch and starts the
       refetch and the early path fires as well, the tracker rejoins its line twice. If the refetch
       answer clears the mark before the early path looks at it, no second fetch starts and the next
       pull waits forever. If the pull waits for the early decision, the IDO read waits for writes
       of another class, which n_order of its contention bound does not count.
     - specification gap (a hang, two active requests on one line, or a missed contention bound,
       depending on the choice)
     - The second fetch starts exactly once, at the first of the early decision and a pull that
       finds the read stale. The read gets exactly one refetch answer, to the pull that starts the
       second fetch or to the first pull after it. A pull of an IDO read starts the refetch on
       bhm_dat's judgement, which is exact for its class.
     - slice_refetch_pull_offsets (a stale read's pull sent from 8 cycles before to 8 after its
       early decision, and a burst of 40 stale reads: exactly one second fetch per read, counted as
       the SRs and memory ARs of its tracker after its first data, one refetch answer per read, and
       a value of the read's window), and top_rf_ido_stale_pull (the IDO case above against the
       read's contention bound)
   * - RF-4
     - The specification returns a second fetch without a watch, and the R term of the contention
       bound counts one refetch per read. The microarchitecture marks every fetched read of a line
       on an INVALIDATE, and every fetched read whose ordering point may be ahead when a write gains
       the line, with no exception for a second fetch. With the early refetch a read can hold its
       second fetch, with its refetch answer still owed, for as long as its pull is held back. The
       root port keeps RREADY low, which AXI allows, so the port's return slots fill and R, stale
       and past its ordering point, is fetched again and not pulled. Agents store to X every 300
       cycles and each store's INVALIDATE marks R again. If the early refetch fires on each mark, R
       fetches X again after every store for as long as RREADY stays low, each time with an SR after
       which the fabric owes another INVALIDATE. A third fetch also follows when the rejoin clears
       the passed mark that a tracker keeps until it is used again (README, Known issues), because a
       write of R's own port that gains X during the second fetch then marks R as if its ordering
       point were ahead.
     - specification gap (unbounded wasted fetches, and the one refetch of the R term)
     - Each read tracker gets a refetched bit, set when the second fetch starts and cleared when the
       tracker is freed, which blocks every later mark and any further refetch, and the passed mark
       is kept through the rejoin. The owed refetch answer is a separate bit, cleared by that
       answer.
     - slice_refetch_once (the read return held back after an early refetch, with INVALIDATEs and
       owning writes of the read's own and other ports on its line during and after the second
       fetch: exactly two fetches and one refetch answer per read, a value of its window, and one
       REFETCH event per read)
   * - RF-5
     - T = 64. Read R of port 1 issues SR to X with its speculative read, gets no answer, and fails
       with SLVERR and a TIMEOUT record at about cycle 79. Its speculative data returns at 168, and
       R stays in quarantine until about 1,040. W, an older write of port 1 to X that reached the
       slice after R, waits through the quarantine as port 1's commit head (as in row CR-2). It then
       owns X and, if a failed read counts as fetched, marks R, whose ordering point lies behind W.
       W commits, R's ordering point passes, and R holds data, so the early refetch fires. If the
       pull is then answered refetch and the next pull takes the second fetch, the device gets OKAY
       for a line that logged TIMEOUT, although Snoop timeout and quarantine fails the line at the
       declaration. If the pull gets SLVERR, the second fetch is an SR for a read that is never
       returned, and when the responder is still silent it holds X in a second quarantine. A read
       whose memory read returned SLVERR and that is then marked stale meets the same choice. Line
       transactions, Reads fetches again every read whose watch has fired, and Errors fails these
       lines, so the specification gives both outcomes.
     - specification gap (an error answered OKAY, or a wasted fetch that can hold the line in a
       second quarantine)
     - A read that has failed by its own timeout or by a memory error is never marked stale and
       never fetched again, and its pull gets its error code. A stale read with poisoned data keeps
       the stated rule and is answered refetch.
     - slice_refetch_failed (the case above, and a memory SLVERR on the first fetch, each followed
       by an owning write of the read's port and an INVALIDATE: SLVERR or the memory code with one
       record, and no SR or memory AR of the tracker after the failure)
   * - RF-6
     - The quarantine end now leaves the snoop unit on its own output, but the tracker leaves the
       quarantine only once it has its TIMEOUT result, and that result reaches the tracker only when
       the snoop unit's event queue has room for its record. The specification (Errors) lets that
       take 24 cycles for every such result ahead of it. T = 512. A responder stops answering, and
       40 snoops of slice 0 in consecutive cycles get no answer while the ports and the slice's
       other units also log records, so the snoop unit gives up an event once in 16 to 24 cycles.
       The timeouts are declared from 512 cycles after each handshake. At 24 cycles per result the
       40th TIMEOUT reaches its tracker no earlier than 512 + 39 × 24 = 1,448 cycles after the first
       handshake, 1,409 after its own, and at 16 cycles per result no earlier than 1,136, 1,097
       after its own. Both are past the 1,040 cycles by which its quarantine must have ended. A
       LATE_MOD queued behind such results holds its tracker in the same way, because the results
       leave in order. The requests waiting on those lines wait longer than the F term of the
       contention bound, and an inbound snoop to such a line is answered later than its allowance,
       which counts from the quarantine end. The known issue on row H-3 names only a stalled record
       channel, and this case needs no stall.
     - requirement missed (the quarantine end, the F term of the contention bound and the inbound
       answer allowance)
     - Take the records off the result path. A TIMEOUT or CLEAN_INV result goes to its tracker
       without waiting for the error path, and its record waits in a queue with one entry per
       tracker, as the memory master's read error queue does, so no result waits behind a record.
       Errors then drops its wait of a snoop result for record room.
     - snp_quar_end_records (every tracker timed out at T = 512 with the error channel served once
       in 24 cycles: every TIMEOUT result and every announced LATE_MOD leaves the unit within 15
       cycles of its quarantine end), and top_rf_timeout_burst (the case above at the ports: the
       next request of each line snoops within the limit of top_h3_quarantine_end)
   * - RF-7
     - A pull that reaches the slice before the second fetch's result waits for that result and is
       then answered refetch, and bhm_dat pulls the line once more before it gets the data. The old
       rule made the same extra pull before the second fetch, where it overlapped the fetch. It now
       follows the fetch and adds a pull round trip through the crossbar and the read buffer to the
       read's latency. In the case of row CR-2, where many stale reads of a port pass their ordering
       point at once, every one of them whose pull arrives early pays it.
     - wasted work
     - Answer a pull that waited for the second fetch with that fetch's result, and pulse the
       REFETCH event at the early decision. The change keeps bhm_dat and the counter as they are, so
       leaving the cost is an acceptable choice if the documents state it.
     - slice_perf_refetch extended to print the cycles from a second fetch's result to its data
       answer for pulls that waited, and to check one REFETCH event per refetched read
