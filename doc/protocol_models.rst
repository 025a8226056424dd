Protocol models
===============

Two Murphi models check the ownership, release and commit protocol of a slice with the rumur
model checker. The message model (``model/bhm_msg.m``) checks the protocol between the root ports,
one slice, the fabric and the CPU agents at the level of messages. The pipeline model
(``model/bhm_pipe.m``) checks one slice cycle by cycle: the two stages of the same-line CAM with its
request and inbound-snoop search ports, the tracker table with its waiter sets and election, and the
release and commit exchange with bhm_ord. Both run under ``make model``, outside CI. The make target
installs nothing, so the Debian package rumur must be present, and a missing tool, a violation or a
run past 300 seconds fails the target. ``make -C model counterexamples`` reproduces every
counterexample listed below by switching its rule off.

Message model
-------------

The model holds two root ports, one slice, three CPU agents with MSI caches, a home node with memory,
and two lines. Each port runs a program of up to two line requests in strict mode, except for one
read with IDO set in ``bhm_msg_v3``. The six programs are run as separate checks so that each one stays
inside the time limit.

.. list-table:: Port programs
   :header-rows: 1

   * - Run
     - Port 0
     - Port 1
     - Purpose
   * - ``bhm_msg_v0``
     - partial write A, partial write B
     - partial write B, partial write A
     - two ports writing both lines in opposite order, release and reacquire, flag-after-data
   * - ``bhm_msg_v1``
     - partial write A, read A
     - read A, full-line write B
     - same-port read behind a write on one line with the line held by the other port's read
   * - ``bhm_msg_v2``
     - full-line write A, read B
     - partial write B, read A
     - reads fetched ahead of their ordering point, full-line write with MODIFIED data, reads
       elected on a held line with their ordering point ahead
   * - ``bhm_msg_v3``
     - partial write A, read A with IDO in a requester class of its own
     - partial write B, read A
     - a read whose ordering point passes at once while the older write of its port, which does
       not order it, and the other port's write take its line
   * - ``bhm_msg_v4``
     - partial write B, partial write A
     - read A, partial write B
     - an owned write behind its port's commit head yields to a read whose ordering point has
       passed and that has waited past the yield limit, passes its hold to that read, which reads
       memory without a snoop, and takes the line back by handover; inbound snoops around the
       yield
   * - ``bhm_msg_v5``
     - partial write A, partial write A
     - read A (no second request)
     - a chain of two writes to one line with the handover, a read of the line meeting the chain
       and reading memory under the hold, and one injected CLEAN answer to the first write's SRI

A bridge tracker can be waiting in the line's waiter set, snooping (SR, SRI or SI with the
speculative memory read on SR), owned, committed with its write-back outstanding, releasing with the
held CPU line being written back, a read with a refresh write outstanding, a read answered MISS or
CLEAN that waits for its memory data and no longer holds the line, or a read ready with its
invalidation watch. The combined response, the inbound snoop and each memory handshake are separate
steps, so every interleaving of them is explored. The memory read samples memory when it returns, at
any time after its snoop is ordered, so it can return a value written after the read left its line.
The outbound snoops and the inbound answers of the slice travel to the fabric in one queue of four
entries. A RELEASED answer first waits in the slice for any number of steps, as it would behind
the answers to other lines, while MISS enters the queue at once. The combined responses and the
inbound snoops travel to the slice unordered. Agents may read, may write once in total, may write a
dirty line back, and may start two requests in total. A response in a state that does not expect
it, a second response, CLEAN on SRI or SI other than the injected one, and an inbound answer that
the fabric does not wait for are errors. The fabric keeps the bridge as a sharer after an answered
inbound READ only when an SR of the line has been ordered since the last answered inbound
INVALIDATE. That is the INVALIDATE duty of fabric rule 3 as the specification states it, and a
fabric that does more would hide finding M7.

A write holds its line from the MISS or MODIFIED answer that made it owner until the slice answers
an inbound snoop to the line. A write freed after its commit,
and a write that yields (after the data handshake of the refresh of a held CPU line), leaves the
hold to the line's next election. A write elected with the hold owns the line at once without a
snoop. A read elected with it whose ordering point has passed issues its memory read alone, leaves
the line at once and leaves the hold to the next election, and a read whose ordering point is ahead
issues SR and ends the hold. The hold is not used while an inbound snoop to the line is queued or
its RELEASED answer waits in the slice, and while it can be used, a read whose ordering point is
ahead is elected only when no other request of the line is eligible.

In ``bhm_msg_v4`` and ``bhm_msg_v5`` a waiting read can pass the yield limit at any step (one
nondeterministic event per line), which stands for YIELD_LIMIT. The first four programs take every
waiting read as past the limit at once, as the pipeline model does. In ``bhm_msg_v5`` the fabric can answer the first write's SRI with CLEAN once, leaving every agent
copy in place, and the write then fails unwritten.

Line values are abstract. A value holds the last device write to the line and a generation of the
bytes that CPU agents write (a full-line device write starts a new generation). The model keeps the
reference value of each line, which changes when an agent stores and when bhm_ord commits a write.
The values of a line follow one another in the order of the position of the last device write, then
of the CPU generation, so two values can be compared by age.

.. list-table:: Checks of the message model
   :header-rows: 1

   * - Check
     - Form
   * - At most one writable owner per line
     - No two agents hold the line modified, and no agent holds it modified while a bridge write owns,
       has committed or is writing back the line.
   * - Every accepted write byte lands exactly once
     - Every cached copy equals the reference value. Memory equals the reference value whenever no agent
       holds the line dirty, no write-back is pending, and no tracker holds CPU data or has a write
       outstanding. Every memory read returns a value no newer than the line.
   * - Port order of reads
     - A read returns a value that its line held at some instant after both its ordering point and the
       issue of its last snoop (for a read that takes a held line, of its memory read): the value is
       no older than the line's value at the later of those two events. The ordering point of the IDO read counts only the writes of its requester class.
   * - Flag-after-data
     - Once an agent has seen a write of a port, every later read by that agent of the line of an earlier
       write of that port returns that write or a later one.
   * - Progress
     - Every state in which a device request is outstanding has a move that needs no new agent request.
       Those moves cannot repeat without agent work, so every device request completes.
   * - Held line
     - While a hold waits for the line's next election, memory holds the line's current value and no
       agent holds a copy or a write-back of it.
   * - Bounded wait past the yield limit
     - While a read waits past the yield limit, every request elected on its line ahead of it is older,
       unless the read's ordering point is ahead and the election uses the line's hold, and at most
       six elections on the line pass it over (twice the number of other requests).

Pipeline model
--------------

The model holds one slice with three trackers, two lines and two ports, each with two line requests,
and the bhm_ord of each port. One Murphi rule is one clock cycle, and its parameters are the inputs of
the cycle: which port presents a request, whether the fabric answers the oldest outstanding snoop and
whether that answer is MODIFIED, which read answered MISS or CLEAN receives its memory data (in the
cycle of the answer or later), whether memory completes one write handshake, and whether an inbound
READ or INVALIDATE arrives (one per run). The owned report, the commit message, the release request
and the release answer each take one cycle. The per-port head, and with it whether a read's ordering
point has passed, is broadcast to the slice through a register. Three programs are run as separate
checks: the crossed writes of ``bhm_msg_v0`` (``bhm_pipe_v0``), the read-behind-write program of
``bhm_msg_v1`` (``bhm_pipe_v1``), and in ``bhm_pipe_v2`` port 0 writing B then A and port 1 writing
B then reading A. In ``bhm_pipe_v2`` the write of A owns its line behind its port's commit head while
the read of A waits, first with its ordering point ahead and then passed. A write holds its line
from its snoop answer as in the message model. A committed write freed by the memory handshake
passes the hold to the request that the election of that cycle picks. A write whose release is
granted passes it in the cycle of the grant, or of its refresh's data handshake when it holds a CPU
line, unless an inbound answer of the line has been decided by then. A write elected with the hold
is owned in that cycle. A read elected with it, whose ordering point has passed by the registered
head, is active for one cycle, then issues its memory read instead of SR, leaves the line and passes
the hold to the election of that cycle. An inbound answer is decided in one cycle and leaves the slice at the start of the next, ahead of the
snoops issued in that cycle. The pipeline model takes every waiting read as past the yield limit at
once (a limit of zero cycles), so it checks the cycle timing of the yield and leaves the limit
itself to the message model.

A cycle is evaluated in a fixed order, and a later step sees the results of an earlier step in the
same cycle: bhm_ord applies owned reports, commits at most one write per port, then answers release
requests; the slice takes the messages from bhm_ord, the snoop response, the memory write handshake
and the memory read data, pulls ready reads, raises release requests, decides waiting inbound snoops
again, issues the snoops of trackers elected in the previous cycle, places the request of CAM stage 2,
decides the inbound snoop in stage 2, and elects on every line whose active tracker left. A read that
is fetched again enters CAM stage 1 in the next cycle, ahead of a new request, and keeps its tracker
and its rank.

.. list-table:: Checks of the pipeline model
   :header-rows: 1

   * - Check
     - Form
   * - One active tracker per line
     - No two trackers of one line are active.
   * - Waiter sets
     - A line with a waiting tracker has an active tracker.
   * - Commit order
     - bhm_ord commits the writes of a port in sequence order.
   * - Release and commit exclusive
     - A granted release never meets a committed write, and every commit and release answer finds the
       tracker in a state that expects it.
   * - Inbound answers
     - An inbound snoop is never answered, and its answer never leaves the slice, while a tracker of
       its line has a snoop outstanding, owns the line, or has a write-back or refresh outstanding.
   * - Stale mark
     - A watched read is never returned after a write gained its line during the watch at a time when
       the read's ordering point had not passed in bhm_ord.
   * - Held line
     - A handover, and a read that skips its SR, happen only while the fabric still records the
       bridge as the line's owner: a write's snoop answer made it owner, and neither an inbound answer
       nor the SR of a read of the line has been decided since.
   * - Progress
     - No state before the last completion leaves every input without effect (rumur's stuttering
       deadlock check).

Decisions
---------

Writing the models required the rules below, and the specification must state each of them. A rule
that names a finding is needed at the model sizes: with it switched off, the model produces that
finding's counterexample. The other rules were chosen to write the models and were not switched off.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - The fabric treats the bridge as a sharer of a line after the bridge answers an inbound READ to it,
       so it sends an inbound INVALIDATE before granting the line to an agent for writing. It does so
       only when an SR of the line has been ordered since the last answered inbound INVALIDATE.
     - Finding M1.
   * - While an inbound snoop to a line is unanswered, the fabric orders and answers an outbound snoop
       of the same line.
     - Finding M2.
   * - The fabric observes the inbound answers and outbound snoops of one slice in the order sent.
     - Finding M3.
   * - An agent that answers MODIFIED from a pending write-back has that write-back cancelled, or the
       home node accepts it before the answer reaches the bridge.
     - Finding M4.
   * - The home node samples a bridge memory read no earlier than the ordering point of the snoop
       issued with it.
     - Finding M5.
   * - RELEASED is sent at the data handshake of the write-back of a held CPU line, or at once when the
       write holds none. An inbound snoop waiting on a committed write is answered at that write's data
       handshake. The fabric treats MISS and RELEASED alike.
     - Needed for the memory check.
   * - An inbound snoop is answered MISS when its line has only waiting trackers. A tracker that has
       been elected but has not issued its snoop counts as a snoop outstanding.
     - Defines the first row of the inbound table exactly.
   * - A read leaves its line when its SR is answered MISS or CLEAN, and its memory read completes
       under its watch. After MODIFIED it leaves at the data handshake of its refresh.
     - Shortens the time a read holds its line.
   * - A write that gains a line marks only the fetched reads whose ordering point has not passed. An
       inbound INVALIDATE marks every fetched read of the line.
     - A read whose ordering point has passed holds, or is fetching, a value that the line held after
       that point. The message model checks this with the exact ordering point, per requester class
       for the IDO read. The pipeline model judges the ordering point from the registered head, which
       lags, so it marks more reads and never fewer.
   * - A read refetched after its ordering point may return the value the line held at its second
       fetch.
     - Refetch carries no watch.
   * - The waiter set elects the oldest among its commit-head writes and the reads that have waited
       past the yield limit, and otherwise the oldest eligible waiter. Age is the order of arrival and
       is kept across refetch, release and yield, so a released or yielded write is elected again as
       soon as its line has no active request.
     - Findings SL-2 and SL-3 (``ELECT_PAST_READS``).
   * - An owned write that has not committed yields to a waiting write at its port's commit head,
       and to a waiting read whose ordering point has passed by the registered head and that has
       waited past the yield limit. A write at its port's commit head never yields to a read. A
       waiting read whose ordering point is ahead does not make it yield.
     - Keeps a read from waiting for the commit of a write that does not order it. A read fetched
       ahead of its point would be marked stale when the write gains the line again.
   * - A write begins to hold its line only at MISS or MODIFIED, so a failed write passes no hold.
     - Finding SL-4 (``HOLD_SNOOPED_ONLY``).
   * - No handover while an inbound snoop to the line is queued, being looked up, waiting on the freed
       write, or answered and not yet sent, and an inbound answer ends the hold of every write of the
       line.
     - Finding SL-1 (``HANDOVER_WAITS_INBOUND`` in both models).
   * - A line elects no request while a RELEASED answer to it waits in the slice. The narrower rule,
       in which only the released write waits for its own answer, is not enough.
     - Findings SL-5 (``ELECT_AFTER_ANSWER`` 0) and M6 (``ELECT_AFTER_ANSWER`` 1).
   * - The handover makes the successor owner with no CPU line and counts as gaining the line for the
       watch of its reads.
     - Needed for the memory check and the stale mark.
   * - A write that yields keeps its hold and passes it to the line's next election. When it holds a
       CPU line, it passes the hold only after the data handshake of that line's refresh.
     - Row C-4 of the design review. Passing the hold before the refresh's data handshake is
       finding M8 (``YIELD_AFTER_REFRESH``).
   * - A read elected with the hold issues its memory read alone and leaves the line at once, and the
       hold passes to the next election, only when its ordering point has passed. Otherwise it issues
       SR and the hold ends.
     - Row C-4, and finding M7 (``SKIP_PASSED_ONLY``).
   * - No read skips its SR while an inbound snoop to the line is queued, being looked up, waiting on
       the active request, or answered and not yet sent.
     - Kept so that a skip rests on the hold alone and has the condition of the handover. With it
       switched off (``SKIP_WAITS_INBOUND``) the message model finds no violation in ``bhm_msg_v4``
       and ``bhm_msg_v5``, because a read whose ordering point has passed may return any value the
       line holds after its election, and the next election checks the inbound snoops again. The
       pipeline model's held-line check fails (``bhm_pipe_v2``), which shows that the read then
       skips on a line that an answer has already given up, not that a wrong value is returned.
   * - While the hold can be used, a read whose ordering point is ahead is elected only when no other
       request of the line is eligible.
     - Row H-1 of the design review. The models check that the rule is safe. The quarantine that it
       avoids lies outside them.
   * - The election runs in the cycle in which the active tracker is freed, is a read answered MISS or
       CLEAN, completes its refresh, or is released, after the allocation of that cycle.
     - A request allocated in that cycle must take part.
   * - A read that is fetched again rejoins its line through the CAM like a new request, ahead of new
       requests, and keeps its tracker and its age.
     - Finding P5.
   * - CAM stage 1 compares against the table as registered at the start of the cycle. Stage 2 adds the
       allocation made by the request one stage ahead, and drops matches on trackers that have left the
       waiter set since stage 1.
     - Findings P2 and P3.
   * - Stage 2 of the inbound port decides against the table including the allocations and snoop
       issues made since its stage 1, and a waiting inbound snoop is decided again in every cycle.
     - Finding P4.
   * - A request enters the CAM only when a free tracker remains for it after the requests already in
       both stages.
     - Allocation in stage 2 cannot fail.
   * - In one cycle bhm_ord applies owned reports first, then at most one commit per port, then the
       release test-and-clear, so a release request for a write that commits in that cycle is refused.
       The owned report, commit message and release answer have equal latency.
     - The release of a committing write is refused.
   * - A committed write whose release request is unanswered is not freed until the answer arrives.
     - Finding P1.

Results
-------

``make model`` measured the figures below with two verifier threads on an eight-core machine shared
with other jobs, at a load average between 24 and 31, so the times are several times those of an
idle machine and vary with the load. Each run is limited to 300 seconds, and the whole target took
530 seconds with the compilation of each model. Every run reported no error.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time (s)
   * - ``bhm_msg_v0``
     - 563,923
     - 41
   * - ``bhm_msg_v1``
     - 1,411,314
     - 106
   * - ``bhm_msg_v2``
     - 463,808
     - 40
   * - ``bhm_msg_v3``
     - 857,231
     - 74
   * - ``bhm_msg_v4``
     - 768,532
     - 69
   * - ``bhm_msg_v5``
     - 75,860
     - 6
   * - ``bhm_pipe_v0``
     - 60,621
     - 33
   * - ``bhm_pipe_v1``
     - 61,644
     - 32
   * - ``bhm_pipe_v2``
     - 55,191
     - 30

Five programs are cut down to stay inside the limit (see Limits).

With its rule switched off, each model produced the counterexample of every finding below, at the
same load, with the final models. The runs were the ``ablate.sh`` calls that
``make -C model counterexamples`` makes, started one by one in the same order. The state count is
the verifier's when it stopped at the failing check. The held-line check now fails first in several
of them, at the point where the hold is passed on while an agent holds the line or a write-back of
it is pending, which comes before the wrong value that the same case reaches later.

.. list-table::
   :header-rows: 1

   * - Finding
     - Setting
     - Failing check
     - States
   * - SL-1
     - ``HANDOVER_WAITS_INBOUND`` off, ``bhm_msg_v5``
     - held line
     - 5,642
   * - SL-1
     - ``HANDOVER_WAITS_INBOUND`` off, ``bhm_pipe_v0``
     - held line
     - 6,561
   * - SL-2
     - ``ELECT_PAST_READS`` and ``BYPASS_AGE_CHECK`` off, ``bhm_msg_v4``
     - bounded wait past the yield limit (bound of elections)
     - 209,417
   * - SL-3
     - ``ELECT_PAST_READS`` off, ``bhm_msg_v5``
     - bounded wait past the yield limit (younger request elected ahead)
     - 172
   * - SL-4
     - ``HOLD_SNOOPED_ONLY`` off, ``bhm_msg_v5``
     - held line
     - 612
   * - SL-5
     - ``ELECT_AFTER_ANSWER`` 0, ``bhm_msg_v4``
     - at most one writable owner per line
     - 53,218
   * - M6
     - ``ELECT_AFTER_ANSWER`` 1, ``bhm_msg_v5``
     - at most one writable owner per line
     - 12,066
   * - M7
     - ``SKIP_PASSED_ONLY`` off, ``bhm_msg_v2``
     - port order of reads
     - 136,622
   * - M8
     - ``YIELD_AFTER_REFRESH`` off, ``bhm_msg_v4``
     - held line
     - 17,429
   * - M1 to M5
     - each fabric rule off, all programs
     - port order of reads (M1 and M5), progress (M2), one writable owner (M3), held line (M4)
     - 2,372,179, 75,952, 124,764, 97,469 and 55,831
   * - P1 to P5
     - each rule off, all programs
     - release and commit exclusive (P1), one active tracker (P2), waiter sets (P3 and P5),
       inbound answers (P4)
     - 22,835, 625, 10,590, 1,084 and 11,330

With the held-line check removed, ``YIELD_AFTER_REFRESH`` off in ``bhm_msg_v4`` fails the port
order of reads after 26,170 states: the read returns A without the agent's store. Runs with an error
placed in the rule showed that the cases of the change are reached: a read takes a held line without
a snoop in ``bhm_msg_v2`` to ``bhm_msg_v5`` and ``bhm_pipe_v2``, a write takes its line back by
handover after such a read in ``bhm_msg_v4`` and ``bhm_msg_v5``, and a read whose ordering point is
ahead is passed over under the hold in ``bhm_msg_v3``.

Two rules produced no wrong value when switched off. With ``SKIP_WAITS_INBOUND`` off, the message
model found no violation in ``bhm_msg_v4`` (757,825 states) or ``bhm_msg_v5`` (74,759 states), and
the pipeline model's held-line check failed in ``bhm_pipe_v2`` after 18,328 states (see
Decisions). With ``HOLD_DEFERS_AHEAD`` off, ``bhm_msg_v3`` found no violation (804,221 states), as
expected of a rule that only keeps a read's SR from ending the hold.

No run of the rules above found a counterexample to the read leaving its line at MISS or CLEAN or to
the marking of only the reads whose ordering point has not passed. In particular, in ``bhm_msg_v1``
and ``bhm_msg_v3`` a read whose ordering point has passed can have its memory data return after a
write of the other port has gained, committed and written the line, and the value it returns is
still one the line held after its ordering point.

Counterexamples and directed tests
----------------------------------

Each counterexample was found with the rule of the same name switched off
(``make -C model counterexamples``), in the program named with it where there is one. The design
is fixed by the rule in the table above, and each one is a directed top-level test.

.. list-table::
   :header-rows: 1

   * - Finding
     - Counterexample
     - Directed test (stimulus and expected outcome)
   * - M1 (``RULE_READ_KEEPS_SHARER``)
     - Port 0 sends a full-line write of A and then a read of B, while the fabric still records the
       bridge as owner of B from an earlier write. The read fetches B while the write of A waits to
       commit. An agent read of B draws an inbound READ, which the bridge answers MISS. The fabric then
       drops the bridge, grants B to a second agent for writing without an inbound INVALIDATE, and that
       agent writes B. The write of A commits, and the read returns the old B although B changed before
       the read's ordering point.
     - Port 0 writes A with the snoop response for A held back, then reads B. Once the read's data is
       buffered, agent 1 reads B and agent 2 writes B, and then the response for A is released.
       Expected: the fabric model sends an inbound INVALIDATE for B before granting agent 2, the read is
       refetched, and it returns the B written by agent 2.
   * - M2 (``RULE_SNOOP_FIRST``)
     - A write to line A has completed and its tracker is free, while the fabric still records the
       bridge as owner. An agent read of A makes the fabric send an inbound READ. The next request to A
       issues its snoop first, so the bridge waits for that response, while the fabric keeps the snoop
       behind the agent request. Nothing moves again.
     - Complete a device write to line A. Then, in one cycle, start an agent read of A and a device read
       of A. The fabric model orders the bridge snoop ahead of the waiting agent request. Expected: the
       device read completes, the inbound READ is answered within 64 cycles, and no snoop times out.
   * - M3 (``RULE_IN_ORDER``)
     - A device read of A is answered MISS. An agent asks to write A, the fabric sends an inbound
       INVALIDATE, and the bridge answers MISS. The next device write to A sends SRI after that answer.
       The fabric takes SRI first, so the write owns A, then takes the MISS and grants A to the agent.
       The agent and the bridge both hold A writable.
     - Device read of A, then an agent write of A, then a partial device write of A sent within a few
       cycles of the inbound answer. The fabric model checks that it takes the inbound answers and
       snoops of the slice in the order sent. Expected: the SRI reaches the agent after its grant, is
       answered MODIFIED, and memory holds the device bytes over the agent's bytes.
   * - M4 (``RULE_CANCEL_WB``)
     - An agent holds A dirty and starts a write-back that the home node has not accepted. A partial
       device write's SRI reaches the agent, which answers MODIFIED from the write-back. The write
       commits and completes its data handshake, and the home node can then accept the old write-back
       over it, so the device bytes are lost. The run stops earlier, when the freed write passes its
       hold while that write-back is still pending (the held-line check).
     - Hold an agent write-back of A at the home node, send a partial device write to A, and release the
       write-back after the bridge's data handshake. Repeat with a full-line write. Expected: the
       write-back is cancelled, and memory holds the device bytes over the agent line (the device line
       for the full-line write).
   * - M5 (``RULE_SAMPLE_AFTER``)
     - An agent has written A and starts its write-back. A device read of A with no older write issues
       SR and its memory read. Memory is read before the home node accepts the write-back, and the snoop
       reaches the agent after it, so the agent answers MISS. The read returns A as it was before the
       agent's write, although that write was complete before the read was issued.
     - An agent writes A and starts a write-back that the home node model holds. Send a device read of
       A, let the memory model take the speculative read at once, and accept the write-back before the
       snoop reaches the agent. Expected: the memory model does not sample the read before the snoop's
       ordering point, and the read returns the agent's A.
   * - P1 (``HOLD_FOR_ANSWER``)
     - An inbound snoop waits on a line whose write becomes owned while it is its port's commit head.
       The owned report reaches bhm_ord and the write commits in the same cycle in which the slice sends
       the release request. The memory handshake of the write-back completes in the next cycle and frees
       the tracker. The refusal then arrives for a tracker that no longer holds the write.
     - Queue an inbound snoop to line A behind the SRI of a partial write to A that is its port's head,
       with the memory write channel ready every cycle, and send new writes to the slice that take the
       freed tracker at once (``top_p1_refusal_after_free``). Expected: the inbound snoop is answered
       RELEASED after the write-back handshake, and every value is correct.
   * - P2 (``FWD_ALLOC``)
     - Two requests to one line enter the CAM in consecutive cycles. The second compares before the
       first is allocated, finds no tracker, and becomes a second active tracker of the line.
     - Send writes to one line from two ports into one slice in consecutive cycles. Expected: one snoop
       for the line outstanding at a time, and the second write joins the waiter set.
   * - P3 (``MASK_LEFT``)
     - A request matches the only tracker of its line in stage 1. That tracker is a read whose SR is
       answered MISS before stage 2, so it leaves the line, and the line is left without an active
       tracker. The request joins the waiter set and is never elected.
     - Send a device read of A, and time a second request to A to reach the CAM in the cycle in which
       the read's snoop is answered, swept over the cycles around it, and the same after MODIFIED
       around the refresh handshake (``top_p3_cam_holder_leaves``). Expected: the second request
       becomes active at once and completes.
   * - P4 (``FWD_INBOUND``)
     - An inbound snoop compares in stage 1 while a request to the same idle line is allocated. Its
       stage 2 still sees no tracker and answers MISS after the new tracker has issued its snoop.
     - Complete a device write to A, so that the fabric still records the bridge as owner. Then send a
       second device write to A and an agent access to A at offsets swept over 16 cycles
       (``top_p4_inbound_behind_alloc``). Expected: the bridge answers MISS ahead of the write's snoop
       or waits for that snoop's response, and every value is correct.
   * - P5 (``REJOIN_CAM``)
     - A read answered MISS leaves its line and waits for its memory data. An inbound INVALIDATE to
       the line is answered MISS and marks the read. The read's data arrives, the pull finds it marked,
       and the read rejoins the waiter set directly while no request is active on the line, so it is
       never elected.
     - Send a device read of A with a long memory latency. After its MISS, an agent writes A, and in
       some rounds another port sends a request to A. Expected: the read is fetched again and
       completes within the completion bound with a value the reference model allows
       (``top_p5_refetch_rejoins_idle_line``).

   * - SL-1 (``HANDOVER_WAITS_INBOUND``)
     - ``bhm_msg_v5``: port 0's first write of A commits, and an agent's load draws an inbound
       READ that waits for its write-back. At the data handshake RELEASED is decided, and the hold
       is left to the second write, which would own A without a snoop. The fabric takes RELEASED and
       gives the agent a copy of A while the hold waits for that election (the held-line check).
       ``bhm_pipe_v0`` gives the same case cycle by cycle: the second write is handed a line that
       the fabric no longer records as the bridge's.
     - ``top_sl1_handover_inbound_offsets``: two writes of one line, with an agent load timed to
       wait on the first write's write-back, at every cycle offset around its data handshake.
       Expected: the second write issues SRI after the answer, and the agent's value and memory
       match the reference model.
   * - SL-4 (``HOLD_SNOOPED_ONLY``)
     - ``bhm_msg_v5``: the fabric answers the first write's SRI with CLEAN, so it never records the
       bridge as owner of A, and the write fails unwritten. The failed write passes a hold to the
       second write, and an agent's load is granted A without an inbound snoop while that hold waits
       for the election (the held-line check). Runs before the held-line check carried the case on:
       the second write owned A without a snoop while an agent was granted A for writing, and a run
       made before port 1's second request was removed from the program found the review's case
       itself, an agent that held A clean and kept its copy after the second write committed.
     - ``top_sl4_failed_first_of_chain``: CLEAN on SRI, a missing answer and a non-snooped write,
       each as the first of a two-write chain on one line with an agent holding the line.
       Expected: the second write snoops, and the agent's copy is invalidated.
   * - SL-5 (``ELECT_AFTER_ANSWER`` 0)
     - ``bhm_msg_v4``: port 0's write of A owns A behind its commit head. An agent's store draws an
       inbound INVALIDATE, the write is released, and RELEASED waits in the slice. The write is
       elected again and its SRI reaches the fabric first, is answered MISS, and the write owns A.
       The fabric then takes RELEASED and grants A to the agent for writing.
     - ``top_sl5_released_answer_queued``: inbound snoops to many owned lines at once, so that
       answers queue, with the early reacquire on. Expected: on every line RELEASED reaches the
       fabric before the line's next SRI or SI.
   * - M6 (``ELECT_AFTER_ANSWER`` 1)
     - ``bhm_msg_v5``: port 0's first write of A commits, and an agent's store draws an inbound
       INVALIDATE that waits for its write-back. At the data handshake RELEASED is decided and waits
       in the slice, and no handover happens. The second write, not the released one, is elected
       and its SRI reaches the fabric first. It owns A, and the fabric then takes RELEASED and
       grants A to the agent for writing. An earlier run found the same order with an agent load,
       which got a copy of A with the first write's value after the second write had committed.
     - Planned (``top_m6_successor_behind_queued_answer``): two writes of one line, an agent store
       timed to wait on the first write's write-back, and inbound snoops to other owned lines of the
       slice in the same cycles so that the answer queues. Expected: the second write's SRI reaches
       the fabric after RELEASED, and the agent's value and memory match the reference model.
   * - SL-3 (``ELECT_PAST_READS``)
     - ``bhm_msg_v5``: port 1's read of A arrives, then port 0's first write of A, its commit head.
       The read passes the yield limit, and the election picks the younger commit head. Each
       further write of a stream would repeat that step, which the two-write program cannot show.
     - ``top_sl3_head_stream_read``: a long same-line write stream from one port with reads of the
       line from another port. Expected: every read within the completion bound.
   * - SL-2 (``ELECT_PAST_READS`` with ``BYPASS_AGE_CHECK`` off)
     - ``bhm_msg_v4``: port 0's commit head (the write of B) is still snooping. Its write of A owns
       A, and port 1's younger read of A passes the yield limit, so the write yields. The write is
       older, is elected again, owns A and yields again, seven times until the bound of the check
       is reached. With the age check on, the same setting first finds SL-3's case.
     - ``top_sl2_yielded_write_stuck_head``: a stuck commit head in one slice, its owned lines in
       another read by a second port. Expected: every read within the completion bound, and the
       snoops per line counted.

   * - M7 (``SKIP_PASSED_ONLY``)
     - ``bhm_msg_v2``: port 0's full-line write of A, its commit head, owns A, commits and is freed
       while port 1's read of A waits, so the read is elected with the hold. Its ordering point is
       behind port 1's write of B, and with the rule switched off it reads memory without SR. An
       agent loads A, and the inbound READ is answered MISS. No SR has been ordered since the hold
       began, so the fabric drops the bridge and then grants A to the agent for writing without an
       inbound INVALIDATE. The agent stores, the write of B commits, and the read returns A without
       the store.
     - Planned (``top_m7_held_read_ahead_snoops``): port 0 writes A while port 1 writes B with its
       snoop answer held back and then reads A, so that the read waits while port 0's write commits
       and is freed. After the read's election agent 1 reads A and then writes it, and then the
       answer for B is released. Expected: the read issues SR, the agent's write draws an inbound
       INVALIDATE, and the read is fetched again and returns agent 1's A.
   * - M8 (``YIELD_AFTER_REFRESH``)
     - ``bhm_msg_v4``: an agent stores A. Port 0's write of A, behind its commit head, is answered
       MODIFIED and holds the agent's line. Port 1's read of A passes the yield limit and the write
       yields, and with the rule switched off it leaves the line and passes the hold while its
       refresh is still on its way to memory. The held-line check fails. With that check removed,
       the read takes A without a snoop, reads memory ahead of the refresh, and returns A without
       the agent's store.
     - ``top_c2_yield_refresh_backpressure``: a yield to a read with a held CPU line under memory W
       backpressure. Expected: the read is elected only after the refresh's data handshake and
       returns the CPU line.

Limits
------

The message model checks strict ordering, with one IDO read in ``bhm_msg_v3``. The models leave out
RO writes and IDO writes, non-snooped windows, speculation switched off, every error path except
the one CLEAN answer to an SRI in ``bhm_msg_v5`` (so the snoop timeout and its quarantine, poison,
misplaced WLAST and aborts, and memory errors are left out), tracker reservations and per-port caps,
the replay queue, the arbiter over the request queues, and the order of device responses. A write
therefore passes its hold on only after its commit or when it yields. A write in quarantine, a
write that skipped its snoop and an aborted write are not modelled, and neither is the hold passed
on from an aborted write, nor the read that takes a held line while a memory error or poison
comes back for its memory read. Speculation is on for every read, so a read that takes a held line
without a snoop issues its memory read exactly as the speculative read of an SR. The message model
gives every request its own tracker and performs each agent-to-agent transfer at the home node in
one step. In every program but ``bhm_msg_v0`` the agents request only line A, so agent accesses to
line B are left out of those runs, and in ``bhm_msg_v5`` port 1 sends only its read. Agents meet
full-line writes in ``bhm_msg_v2``. Only RELEASED can wait in the slice, and a MISS is sent at
once. The first four programs take the yield limit as reached at once, so their reads never wait
below the limit. Without the snoop timeout the case of row H-1 of the design review cannot be
reached, so the rule that fixes it is checked for safety only. ``bhm_msg_v3`` exercises it.

These cuts were made after runs past the limit or close to it. With agents free to request both
lines, ``bhm_msg_v1`` explored more than 3.3 million states in 356 seconds without finishing. With
the yield-limit event free in every program, ``bhm_msg_v2`` explored 2.87 million states in 287
seconds without finishing. With port 1's write of B and a CLEAN answer allowed on either write,
``bhm_msg_v5`` explored 1,374,285 states in 257 seconds. The hold kept through a yield and the
reads that take a held line without a snoop made ``bhm_msg_v2`` and ``bhm_msg_v3`` too large with
agents on both lines: ``bhm_msg_v2`` explored more than 1.65 million states in 312 seconds, and
``bhm_msg_v3`` more than 1.65 million states in 256 seconds with more than 100,000 states still
queued, both without finishing. Their agents were then restricted to line A.

The pipeline model carries no line data, so it checks the stale mark but not the values of reads,
and admits one inbound snoop per run. It takes every waiting read as past the yield limit at once,
so its election is the election of the message model with every read in the first group. Its
answers always leave in the cycle after their decision, so it does not reach SL-5 or M6, which need
an answer that waits in the slice. It has no agents, so it cannot show finding M7, and it checks the
read that takes a held line only by the held-line check.

Neither model checks a bound in cycles. The message model bounds the wait of a read past the yield
limit by elections (see Checks of the message model), which is what SL-2 and SL-3 break. With two
requests per port the programs are finite, so a stream of writes longer than two is not built, and
the checks find a younger request elected ahead of a waiting read rather than a read that waits
without end.

With the yield switched off (``YIELD``), neither model found a deadlock at these sizes, in runs made
before the same-line change that were not repeated. With two writes per port, a port's head is always
allocated before the port's second write, so the crossed ownership that the yield breaks is not
reached. The yield stays in the design, and a directed test must cover it.
