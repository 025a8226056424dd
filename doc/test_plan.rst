=========
Test plan
=========

The block is verified at two levels. The top-level testbench (``dv/tb``) drives the four root ports
with AXI4 master models, serves the fabric channels of every slice with a fabric model and eight CPU
agents with small caches, and serves the memory masters with a home node model. A C reference model
(``dv/model``), reached over DPI, predicts every device response and checks every memory write and
every agent observation against the line values and the ordering rules of the interface
specification. Unit testbenches (``dv/unit``) surround one unit, or the slice core (bhm_trk, bhm_own,
bhm_snp and bhm_mem together), with their own models of the neighbouring units.

Every test is one line of ``dv/tb/tests.txt`` or ``dv/unit/<unit>/tests.txt``: a name, a build and
its plusargs. ``make test TESTS=<glob>`` builds and runs the matching tests with their fixed seeds,
from a random initial state and with the design's assertions on. A test that gives ``+seed=N`` also
runs with ``+verilator+seed+N``, which seeds the test sequence and the processes it forks. The
fabric model, every CPU agent, every home node model and every AXI master draw from generators of
their own (``bhm_tb_rng``), seeded from ``+seed`` and a fixed stream number, so their draws do not
depend on the order in which the simulator runs them. A test passes only when it prints
``TEST PASSED``. A test that fails and is listed in the README's known issues does not fail the run.
The mutant table (``dv/mutants/mutants.tsv``) names, for every deliberate one-line fault, the test
that must catch it.

Use cases
=========

The acceptance figures of the requirements are given here once. The tests of the following sections
refer to them by number.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - No.
     - Use case
     - Acceptance
   * - 1
     - Ordered posted writes at line rate
     - Four ports write strictly ordered 256-byte bursts to distinct lines that miss everywhere.
       Each port sustains at least 0.76 lines per cycle over 20,000 cycles, and eight CPU agents
       never see a new flag with old data.
   * - 2
     - Coherent reads
     - An idle coherent miss returns its first R beat within 176 cycles of AR, and every returned
       value matches the model. A read never passes an earlier posted write of its port, and a read
       fetched early is fetched again if its line is invalidated before its ordering point.
   * - 3
     - CPU snoops to bridge-owned lines
     - Every inbound snoop is answered within 64 cycles, with no deadlock while eight agents contend
       for 16 lines.
   * - 4
     - Bad input
     - At one fault per 100 requests every bad request gets SLVERR or DECERR and one log record, no
       good byte is corrupted, poisoned bytes reach memory only with their mark, and every request
       completes within the snoop timeout plus 2,000 cycles.
   * - 5
     - Observability
     - Directed APB tests of the counters, the error log and the interrupts.

Checks of every top-level test
==============================

The top-level testbench applies these checks in every test unless the test's row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - reference model
     - Every R and B response gets an allowed code, and every read returns the line's value at one
       instant after its ordering point. Every memory write matches an accepted device write or a
       CPU line, memory holds the current value whenever an inbound snoop is answered, and no agent
       sees a line without a write that its port ordered before an observed one. At the end every
       accepted write has reached memory and no request is outstanding.
   * - request watchdog
     - No request waits longer than ``req_limit`` cycles, 2,512 by default (the largest snoop
       timeout of 512 cycles plus 2,000). A write is timed from its last W or AW handshake and a
       read from its AR handshake to its response. Every test prints its longest request. The
       tests with ``+contention`` check every request against its contention bound instead (see
       Contention bound).
   * - answer order
     - An outbound snoop of a line whose handshake falls between an inbound snoop's handshake and
       its answer was sent while the inbound snoop was open, so the answer must follow that snoop's
       combined response, or come 1,024 cycles or more after the snoop (fabric rules, rule 7, and
       the inbound snoop answer table). The fabric model fails an answer sent earlier, and every
       test prints how many answers had such a snoop and how many were sent too early.
   * - inbound answer
     - Every inbound snoop is answered within its allowance, computed by the fabric model from what
       it observes (see Inbound answer allowance). The count of answers over their allowance is
       checked when the test ends, and every test prints its longest answer with the allowance of
       that answer.
   * - cycle watchdog
     - The test ends within 200,000 cycles.
   * - fabric and memory protocol
     - The fabric model rejects a reserved snoop type and an inbound answer without its snoop. The
       home node model rejects a memory transfer that is not one 64-byte INCR beat, a nonzero AWID,
       a second read with an outstanding ARID and RREADY low outside reset.

Top-level tests
===============

Writes, reads and attributes
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_read_coherent
     - 2
     - A read miss, a clean hit and a modified hit each take one snoop with the expected answer.
       The modified hit refreshes memory exactly once with the CPU line.
   * - top_write_coherent
     - 1
     - A partial write that misses is written once with its strobes, a partial write over a
       modified line is written as one merged line, and a full-line write over a modified line is
       written once with the CPU line dropped.
   * - top_nonsnooped
     - 2
     - Writes and reads to a non-snooped window, and with NS set in a window that honours it, issue
       no snoop and return the written data.
   * - top_bursts
     - 1, 2
     - Narrow, unaligned and WRAP bursts across lines are gathered and split correctly, and FIXED
       bursts are served in a non-snooped window.
   * - top_id_order
     - 1, 2
     - B and R keep per-ID order while the oldest requests wait on a slow line.
   * - top_counters
     - 5
     - The line, burst, snoop, response and inbound counters read the counts of known traffic.
   * - top_wrap_read_one_line
     - 2
     - WRAP reads whose container is larger than a line and starts inside one of its lines, so that
       line is touched by the first beats and again after the wrap: 8 beats of 16 bytes at 0x30, 16
       beats of 8 bytes at 0x38 and 4 beats of 32 bytes at 0x20 of a 128-byte container, and 8
       beats of 32 bytes at 0xA0 and 16 beats of 16 bytes at 0x50 of a 256-byte container. Port 1
       reads, and port 2 writes the whole split line 0 to 6 cycles after the AR, on lines that miss
       everywhere. P_RD_LINES(1) must advance by the number of lines of the container, every other
       line must take exactly one SR, the split line no more SRs than one plus the reads fetched
       again (REFETCH) and all of them from one tracker (the tracker index of the snoop tag). Every
       byte of the split line in both groups of beats must come from one value of the line, without
       or with the whole write. The reference model checks each group on its own.
   * - top_drained_sticky
     - 5
     - CTRL is written 0x5 and STATUS polled until DRAINED reads 1. The fabric then sends an inbound
       READ, and in a second series an INVALIDATE, to an idle line of each slice in turn, and
       WIN_BASE_LO(5) is written 0 to 9 cycles after the snoop's handshake. Every such write must
       complete without PSLVERR and read back, and STATUS must show DRAINED after it and after the
       answer. In one more round of each kind STATUS is read back to back across the snoop and must
       show DRAINED every time. Once DRAIN_REQ is cleared DRAINED must read 0 and a window write must
       get PSLVERR. Then every port is fed four-line writes and reads, so that AW and AR are
       presented in every cycle, and DRAIN_REQ is set at 16 different points of that traffic. When
       DRAINED reads 1, every burst accepted by any port must have had its B or last R, no AW or AR
       handshake may follow in the next 40 cycles, and DRAINED must still read 1.

Errors and reset
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_port_errors
     - 4, 5
     - Each port-level fault (4 KB crossing, FIXED or exclusive to a coherent window, blocked or
       unmapped window, forbidden burst, poisoned write under the forward policy) gets its code and
       exactly one record with port, ID and address. The first-error register, the non-fatal
       interrupt and its clearing are checked, and good traffic still works afterwards.
   * - top_memory_errors
     - 4
     - Random traffic without backpressure while every slice's home node returns SLVERR or DECERR on
       about one read and one write in 40. The model predicts each code and record.
   * - top_reset_traffic
     - 4
     - A reset in the middle of random traffic with backpressure, then traffic from the first cycle
       after reset. Registers return to their reset values and every request after the reset is
       checked.
   * - top_reset_one_cycle_1 to top_reset_one_cycle_6
     - 4
     - From the random power-up state of six seeds, i_rst_n is low for exactly one rising edge and
       every port presents an AW and an AR in the first cycle with i_rst_n high. The window table is
       at its reset value, so each request must be answered DECERR with one DECODE record. The
       windows are then programmed and checked traffic runs on every port. The same reset of one
       edge and the same requests follow from the drained state, with DRAIN_REQ set before the
       reset, and STATUS must then show DRAINED 0. Checked traffic runs again, and every record is
       matched to the model.

Use case 4
----------

The acceptance tests of use case 4 run random traffic over 1,024 lines of the coherent window with
eight agents loading and storing the same lines, port backpressure, memory AW, W and AR stalls on
10 % of cycles, outbound snoops answered after 40 to 59 cycles with their data up to 3 cycles
later, and memory reads answered after 160 cycles. BREADY and RREADY stay high. Every record is
read back while the traffic runs and matched to the model's predictions, and every poisoned line
is read back whole at the end.

Faults are injected at exactly one per 100 requests, counting every burst of the test (the final
read-back of the 32 poisoned lines included). One fabric fault of each kind (CLEAN on SRI or SI, a
duplicate, a missing, a late and a stray response) is queued ahead of the random phase and taken by
the first snoop it fits. The random phase leaves the first 100 requests per directed fault free
and then injects one fault at the middle of every further block of 100 requests, taking the kinds
in turn: the eight port faults (4 KB crossing, FIXED and exclusive to a coherent window, WLAST
early and late, blocked and unmapped window, poisoned write), a memory SLVERR on a read, a memory
DECERR on a write-back, a memory SLVERR on a refresh, and the five fabric faults. A memory error is
taken by the next access of its kind on any slice, and a fabric fault by the next snoop of a
chosen slice that it fits. At the end the test counts the faults injected (port faults sent,
fabric faults applied by the fabric model, error answers given by the home node models) and fails
unless the total is exactly the number of requests divided by 100, so a queued fault that was
never taken fails the test. It also fails if a kind was not injected. At 500 requests per port the
tests inject 20 faults in 2,032 requests, 5 directed and 15 in the random phase.

A memory error can still be queued when the random phase ends, because no access of its kind
followed it. Once the agents have stopped, the test then adds accesses of that kind on lines that
nothing else uses, until every queued error has been taken: single-line reads, full-line writes,
or for a refresh an agent store followed by a device read of the line, which is answered MODIFIED.
These accesses are not counted as requests, and each added line is loaded by an agent at the end.

Every request must complete within the snoop timeout plus 2,000 cycles, checked by the request
watchdog and by the test's own check of its longest request.

The stress tests run the same traffic at a higher fault rate: the directed fabric faults on top of
one port or fabric fault per 130 requests, and memory errors by count (one
read in 313 or 331 and one write in 307 or 337 on slices 0 and 1, and one refresh in 23 or 29).
Refreshes are the rarest of these accesses, about 20 per slice in a run, so when the random phase
has logged no memory SLVERR, no memory DECERR or no refresh error, the test adds accesses of that
kind on slice 0 or 1, in the same way as above, up to that slice's next error by count.
They inject one fault per 70 to 75 requests at their seeds, so they lie outside the conditions of
the completion bound and are checked against the contention bound (see Contention bound), printing
their longest request against the timeout plus 2,000 cycles as well.

At their own seeds in ``make test`` the four acceptance tests pass, each with exactly 20 faults in
2,032 requests (5 directed, 8 port faults, 3 memory errors and 4 more fabric faults) and every
record matched. Their longest requests are 2,413 cycles (``top_uc4_strict``), 1,852
(``top_uc4_ro``), 1,958 against 2,256 (``top_uc4_ro_ido``) and 1,770 (``top_uc4_fatal``). The
stress tests pass against the contention bound with their longest requests at 2,173, 1,722 and
1,973 cycles, within the timeout plus 2,000 as well. At ten times their length most runs of the
current RTL pass, and ``top_uc4_ro_ido`` misses its bound at some seeds (see Regression).

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_uc4_strict
     - 4
     - Use case 4 acceptance, every port strict, timeout 512.
   * - top_uc4_ro
     - 4
     - The same with ports 0 and 1 in RO mode and port 3 in RO_IDO mode.
   * - top_uc4_ro_ido
     - 4
     - The same with ports 0, 1 and 3 in RO_IDO mode and port 2 in RO mode, timeout 256.
   * - top_uc4_fatal
     - 4
     - The modes of top_uc4_ro under the fatal poison policy.
   * - top_uc4_stress_strict, top_uc4_stress_ro, top_uc4_stress_ro_ido
     - 4
     - The stress rate in the modes of the three acceptance tests, against the contention bound.

Inbound snoops and same-line service
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_inbound_release
     - 3
     - Agents load and store twelve lines that the bridge owns behind a commit head stalled for 400
       cycles, and then eight agents contend for 16 lines that the four ports keep writing. Every
       value is checked, and every answer against the limit given under Measured targets.
   * - top_p2_cam_back_to_back
     - 1, 2
     - All four ports send requests to one line in the same cycles, so back-to-back requests meet
       in the same-line CAM.
   * - top_m1_read_keeps_sharer
     - 2
     - A read fetched before its ordering point, while an agent loads and then stores its line, is
       fetched again and returns the agent's value.
   * - top_r2_nonsnoop_read_refetch
     - 2
     - A non-snooped read ordered after a stalled write returns data fetched after its ordering
       point, although an agent writes the line meanwhile.
   * - top_p1_refusal_after_free
     - 3
     - An inbound snoop waits on the SRI of a write that is its port's commit head, so the release
       request meets the commit, and new writes to the slice take the tracker as soon as it is
       freed.
   * - top_p3_cam_holder_leaves
     - 2
     - A second request reaches the CAM in the cycles in which the line's active read leaves it,
       first at a MISS and then at the refresh handshake after a MODIFIED.
   * - top_p4_inbound_behind_alloc
     - 3
     - An inbound snoop to a line that the fabric still records as owned by the bridge meets a new
       write to that line in the CAM.
   * - top_p5_refetch_rejoins_idle_line
     - 2
     - A read that has left its line is marked by an inbound INVALIDATE and rejoins the line, idle
       or with a waiter, when it is fetched again.
   * - top_r2_read_election_starvation
     - 2
     - Two ports stream ordered partial writes to one line while a third port reads it. Every read
       returns within the completion bound.
   * - top_read_fetched_then_written
     - 2
     - A read whose ordering point has passed is fetched and a write of another port takes the line
       and completes before the read returns, then the same with the ordering point still ahead
       behind a stalled write, and with IDO where that write is of another class.
   * - top_inbound_quarantine_answer
     - 3
     - An inbound INVALIDATE reaches the line of a read whose SR is never answered (timeout 64) at
       100, 500 and 1,000 cycles after the SR, with the speculative read returning after 600 and
       1,100 cycles. Each answer must meet the quarantine and come within its allowance.
   * - top_sl1_handover_inbound_offsets
     - 3
     - Two partial writes of port 0 to one line, with an agent load whose inbound snoop reaches the
       slice at each offset from 24 cycles before to 8 cycles after the first write's memory data
       handshake. The model rejects a write that lands while an agent keeps a copy.
   * - top_sl2_yielded_write_stuck_head
     - 2, 3
     - Port 0's head waits 500 cycles for its SRI answer in slice 0 while port 1 reads eight lines
       that port 0 owns in slice 1. Every request within the completion bound, and at most three
       snoops per line (the write's, the read's and one reacquire).
   * - top_sl3_head_stream_read
     - 2
     - Port 0 streams partial writes to one line, four in flight, for 8,000 cycles while port 1
       reads it every 300 cycles. Every read within the completion bound.
   * - top_sl4_failed_first_of_chain
     - 4
     - The first of two writes to a line held by an agent fails on CLEAN to its SRI, times out, or
       skips its snoop (NS in a window that honours it, the agent loading between the writes). The
       second write must snoop: 2, 2 and 1 outbound snoops for the pair.
   * - top_sl5_released_answer_queued
     - 3
     - Sixteen owned lines of one slice behind a stalled head, four of them CPU-dirty, are snooped
       at once so that the answers queue. Every answer is RELEASED, and the fabric model fails a
       new SI or SRI of a line that reaches it before the answer to an inbound snoop that found the
       line owned.
   * - top_m6_successor_behind_queued_answer
     - 3
     - Port 0 writes a line twice. The first write commits, the home node holds its write-back, and
       an agent load of the line waits on it. Inbound snoops to eight lines that port 1 owns behind
       a stalled head and to seven lines the bridge has read arrive together, and the write-back is
       let go 0 to 46 cycles after them (24 rounds), so the answer to the line can queue behind
       theirs while the second write waits. The answer must follow the first write's data
       handshake, and the answer order check fails a second write's SRI that reaches the fabric
       ahead of the answer. Each round prints the answer's delay, the answers sent ahead of it and
       the second write's snoop time.
   * - top_c2_yield_refresh_backpressure
     - 2
     - A write owning a CPU-dirty line yields to a passed read while the home node holds the
       write-back of the CPU line for 300 to 450 cycles, then the same under W backpressure in 75%
       of the cycles. The model checks the read's value.
   * - top_c3_reads_against_owned_stream
     - 2
     - Port 0 owns 60 lines behind a head stalled for 480 cycles, and ports 1 to 3 read them for
       3,000 cycles. Every request, the last write of port 0 included, within the completion bound.
   * - top_c4_yield_quarantine_chain
     - 3, 4
     - Design review rows C-4 and H-2. At a timeout of 64 cycles port 0's head waits for a
       quarantine of its line, and its next two writes own lines of two other slices, each with a
       CPU line held. A passed read of another port waits for each line, the second 740 cycles
       after the first, until the write yields, and the home node holds the refresh of the CPU line
       while an agent load of the line reaches the slice. The answer to that load ends the hold, so
       the read must issue SR, which is never answered. Each line must see exactly one SR and take
       its fault, and every request must meet the completion bound of 2,064 cycles. That a read
       given a held line takes no SR is checked by top_c4_yield_no_snoop.
   * - top_c4_yield_no_snoop
     - 2, 4
     - At a timeout of 64 cycles port 0's head waits for the quarantine of its line in slice 0,
       while port 1 reads eight lines of slice 1 that port 0 owns behind it, four at a time 500
       cycles apart, and every SR to those lines is set to go unanswered. A read elected while the
       bridge holds its line must skip its SR, and the yielded write takes the line back without a
       snoop, so each of the eight lines sees exactly one outbound snoop (its write's SRI) and no
       SR. Every request within the completion bound of 2,064 cycles.
   * - top_c6_abort_after_yield
     - 2, 4
     - A write that is not its port's head owns its line and yields to reads while its last W beat
       is held, and the beat then arrives without WLAST. The burst gets SLVERR and one record, and
       every request completes within the bound while reads keep arriving.
   * - top_handover_same_port
     - 1
     - Two writes of port 0 to one line (partial or full, some lines CPU-dirty) take exactly one
       outbound snoop for the pair.
   * - top_handover_two_ports
     - 1
     - Writes of two ports to one line in the same cycle take exactly one outbound snoop.
   * - top_handover_agent_load
     - 1, 3
     - An agent load reaches the slice while the first of two writes waits for its memory data
       handshake, so the second write must snoop: exactly two outbound snoops for the pair.
   * - top_h2_inbound_around_yield
     - 3, 4
     - Design review row H-2. At a timeout of 64 cycles port 0's head waits for a quarantine in
       slice 0, and its next two writes own consecutive lines elsewhere, each with a CPU line held.
       A passed read of another port waits for each line, the second 740 cycles after the first,
       and an agent load of the line 200 cycles into the read's wait releases the write. The home
       node holds the write-back of the CPU line, and with it the RELEASED answer, until the read
       has waited 326 cycles, past YIELD_LIMIT, so the read is elected ahead of the released write
       without a hold and issues SR, which is answered after the timeout. Each line must see
       exactly one SR, its agent load answered RELEASED and its SR fault taken, and every request
       must meet its contention bound and every inbound answer its allowance. The test prints its
       longest request against the completion bound of 2,064 cycles as well.
   * - top_h2_nonsnooped_yield
     - 2, 4
     - Design review row H-2, the write that skipped its snoop. At a timeout of 64 cycles port 0's
       head waits for a quarantine in slice 0, and its next three writes skip their snoops and are
       owned at once: two with NS set in the window that honours NS, on lines of slices 1 and 2,
       and one in the non-snooped window, on a line of slice 3. A read of port 1 or 3, its ordering
       point passed, waits for each line. Each write must yield once its read has waited
       YIELD_LIMIT cycles, so every read is answered at least YIELD_LIMIT cycles after its AR and
       before its line's write reaches memory. A write that skipped its snoop holds nothing, so
       each read in the window that honours NS issues exactly one SR, the read in the non-snooped
       window none, and no write snoops. The SR of the slice 2 line is never answered, so that read
       gets SLVERR and its write reaches memory no earlier than 1,024 cycles after the SR. Every
       line is written to memory once, exactly the two timed-out reads get an error, the records
       match the model, and every request must meet its contention bound, because the two faults
       in eight requests are above the rate of the completion bound. The test prints its longest
       request against the completion bound of 2,064 cycles as well.
   * - top_h3_quarantine_end
     - 4
     - Design review row H-3 at the ports. At a timeout of 64 cycles a read's SR gets no answer, or
       a MODIFIED answer inside the quarantine, and a read of another port to the line waits. The
       waiting read's SR must come no earlier than the response bound of 1,024 cycles after the
       first SR and the return of the first read's speculative read, and no later than 16 cycles
       after the later of the two (the quarantine end) plus 15 cycles. The 15 cycles are what the
       idle read figure leaves from an AR handshake to its SR handshake (first R beat within 176
       cycles, memory R 160 cycles after its AR, the speculative read no earlier than the cycle
       after the SR), because the interface specification gives no figure from the end to the next
       snoop. Every SR of another waiting read of the slice whose handshake falls after the later of
       the two points and before this SR adds one cycle, because the channel takes one handshake
       per cycle. Five cases: a missing answer, a missing answer with the speculative read back
       1,100 cycles after its AR, a MODIFIED 500 cycles after the SR, and missing answers and
       MODIFIED answers 990 cycles after the SR on 16 lines of one slice at once. The test prints
       the worst SR against the latest end.
   * - top_isnp_miss_stream
     - 3
     - Port 0 owns eight lines of slice 2 behind a head stalled for 480 cycles, every other one
       with a CPU line held, and agents snoop all eight at once so that their RELEASED answers
       queue, four of them behind the write-back of the CPU line. Behind them the fabric sends 400
       inbound READs, one per cycle, to lines of slice 2 that the bridge has never held, each to be
       answered MISS. Every answer, the eight RELEASED answers included, must come within 64
       cycles. The test prints each RELEASED answer's delay, the answers sent ahead of it and, after
       a write-back, its delay from that write's data handshake.

Requests held near the bound
----------------------------

These tests hold a request back for reasons that the interface specification allows and check that
it still completes within the completion bound with the value the reference model allows.

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_ido_read_write_tail_wrap
     - 2, 4
     - An IDO read of port 0 (RO_IDO) is held behind two older reads of its AXI ID to a line whose
       SR is answered after 480 cycles, or its own SR is, while 320 to 704 write lines of another
       requester class stream through the port in 64-line bursts, and more than 256 of them must
       complete while the read is held. Some rounds have an older write of the read's class to the
       read's line still snooping at the AR. In the round that holds the IDO read behind port 1's
       read after a write of its class to the line, port 1's read is sent once that write has
       completed, because a read that meets the write at the slice takes the line by handover
       without an SR, and the IDO read is sent once port 1's SR has been issued. In eight more
       rounds the older write is answered after 470 to 473 cycles while 384 or 448 stream lines
       follow it, so the port's write table fills behind it. Every read returns within the bound with the right data.
   * - top_bound_read_nonhead_owner
     - 2, 4
     - Port 1 reads a line that port 0 (STRICT) owns with a write behind its commit head, whose SI
       is answered after 490 cycles. Rounds vary the line's CPU state, a partial or full write, a
       second write of the line behind the first, and a write of port 1 to the line ahead of its
       read. Every read returns within the bound.
   * - top_bound_four_ports_two_lines
     - 1, 2, 4
     - Four STRICT ports stream partial writes to two lines for 8,000 cycles, four in flight each,
       and read both lines every 200 cycles, while agents read them. Every request completes within
       the bound with the data the model allows.

Design review cases
-------------------

The rows of the design review are covered as listed there. These tests build their failing cases.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Test
     - Use case
     - What it checks
   * - top_dr1_full_line_release
     - 1, 3
     - A full-line write answered MODIFIED and released before commit lets the agent read the CPU
       line, and a full-line burst over a modified line aborted by a misplaced WLAST writes the CPU
       line back and logs one record.
   * - top_dr2_dirty_trackers
     - 1
     - Every write tracker of one slice holds a partial write to a CPU-dirty line behind a stalled
       commit head, and every write completes with the merged value.
   * - top_dr3_refresh_window
     - 2
     - An agent reads a line while the refresh after a MODIFIED answer to an SR is held back by the
       home node, and sees the CPU line. The refresh is written once.
   * - top_dr4_nonsnooped_flag
     - 1
     - Non-snooped data and a coherent flag of one strict port, with the data held back by the home
       node. An agent never sees the new flag with old data.
   * - top_dr5_read_behind_write_same_line
     - 2
     - A read behind its own port's write to a line held by another port's read returns the
       write's bytes, also when an agent takes the line while the write owns it.
   * - top_dr9_head_stall
     - 3
     - A commit head stalled for 210 cycles behind 120 owned lines, whose backlog eight agents
       snoop. Every answer is checked against the limit given under Measured targets.

Fabric faults
-------------

These tests inject faults through the fabric model, which tells the reference model what each
fault must cause. The request watchdog follows the completion bound of the programmed timeout
(the timeout plus 2,000 cycles). The random tests (``+test=fab_random`` and the occupancy test
``top_occ_no_leak_after_random``) queue one directed fault of every kind whose rate is set ahead of
their random phase, on a slice where that rate is set and that holds a line of the agents' pool,
and fail when a kind was never applied. Their coherent requests start on the pool's lines and the
agents own only those, so a slice without a pool line may see no snoop and no MODIFIED answer.

A fault that fails a request names the requests that could have issued its snoop. The model takes
those outstanding requests of the snoop's kind on the line and leaves out a request that the
election cannot have chosen yet: a read of a port while an older read of that port to the line has
not issued an SR since its AR, and a write ordered after an older write of its port to the line
that has not reached memory and cannot have failed. This takes the requests of one port to one
slice to arrive in port order, through the port's read or write queue. The model sees neither the arrival order of two
ports at the slice nor the commit head of a port, so it does not order candidates of different
ports.

The model counts the CPU lines that SRI and SI answers deliver with MODIFIED data. Each one must
reach memory in the next full-line write of its line, as the refresh of a released, yielded,
aborted or failed write or inside the commit of its holder, and a count left at the end of a test
is an error. A full-line write that equals the line's value while a CPU line is held can be either
of the two, when a pending device write carries the same bytes. The model then takes the device
write as landed but counts it for its port's order only at its B. If the device write's bytes
reach memory again before that B, the first write is taken as the refresh and the second as the
landing.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Test
     - Use case
     - What it checks
   * - top_dr1_wlast_abort
     - 4
     - A full-line write answered MODIFIED and then aborted by a WLAST missing from its last
       beat.
   * - top_dr6_duplicate_response_reuse
     - 4
     - Duplicate MISS answers at delays from 2 to 900 cycles while trackers are reused for
       CPU-dirty lines.
   * - top_dr7_late_modified_quarantine
     - 4
     - Late MODIFIED answers to SR, SRI and SI after the 512-cycle timeout, inside the quarantine,
       fail the request and refresh the CPU line once. A second request waits for the quarantine.
   * - top_r2_quarantine_short_timeout
     - 4
     - The same at the 64-cycle timeout.
   * - top_dr8_refresh_write_error
     - 4
     - An error on a refresh write is logged once and never reaches the read.
   * - top_dr10_stalled_port_trackers
     - 4
     - One port's commit head waits on a missing response while the other ports stream.
   * - top_r2_crossing_snoops
     - 3
     - Inbound snoops from agents cross the bridge's own snoops to the same line.
   * - top_r2_writeback_cancel
     - 2, 3
     - An agent writes a dirty line back around the bridge's snoop of it.
   * - top_r2_spec_read_after_snoop
     - 2
     - A speculative read and an agent write-back around the SR, with the SR handshake held back.
   * - top_fabric_each_fault
     - 4
     - Each fault kind once, each on a line of its own: CLEAN to an SRI and an SI, no answer to an SR,
       an SRI and an SI, MODIFIED without data on an SR and an SI, poisoned CPU lines on an SR and an
       SRI, and a stray response and a stray data beat on every slice.
   * - top_fail_before_validation
     - 4
     - At a timeout of 64 cycles port 0 writes four lines (AWLEN 3, AWSIZE 6) with random partial
       strobes and holds its last W beat. The SRI of line 0, 1 or 2, or its SI when that line is
       written whole, is answered CLEAN or not at all, and the last beat is sent once the line has
       failed, 60 cycles after the snoop's handshake for CLEAN and 360 cycles after it for the
       missing answer. Each of the 12 cases must get B SLVERR and exactly one record, CLEAN_INV or
       TIMEOUT with the failed line's slice and address. The failed line must not be written and
       every other line must be written once. Agent loads of the four lines then check memory
       against the model.
   * - top_fabric_random_faults
     - 4
     - 150 requests per port over 256 lines with every fault kind at one or two per 1,000 snoops,
       placed only where the model has a single request that the snoop can serve.
   * - top_fabric_contended_faults
     - 4
     - 200 requests per port over 48 shared lines with CLEAN on SRI or SI, missing, late and
       data-less answers at about one fault per 100 requests, placed on any snoop that a request of
       the model can have issued (``+fab_contended``). Where several requests of the line could
       have issued the snoop, the model accepts any one of them failing and checks that every fault
       failed exactly one request and every failed request has a fault of its own.
   * - top_fabric_window_answers
     - 4
     - The same traffic at a 128-cycle timeout with answers, or MODIFIED data beats alone, that
       complete between T + 1 and T + 252 cycles after the snoop. The model accepts the answer
       taken or the timeout declared, and the TIMEOUT record exactly when the request failed.
   * - top_fabric_window_directed
     - 4
     - One window answer at a time (MISS and MODIFIED to SR, SRI and SI, at T + 1, T + 128 and
       T + 249) with a request of another port behind it.
   * - top_fabric_poison_forward
     - 4
     - Random traffic in which about one CPU line per 100 requests is answered MODIFIED with poison
       marks. A read that returns them gets RUSER on the beats of poisoned bytes and logs RPOISON,
       and a line fetched more than once may log once per poisoned fetch. The RPOISON counter is
       checked.
   * - top_fabric_poison_fatal
     - 4
     - The same under the fatal policy: SLVERR for the line and a fatal RPOISON record.
   * - top_fabric_poison_fatal_one_line
     - 4
     - The shortest case found of the fatal policy with poisoned CPU lines: one request per port
       to one line, every MODIFIED answer poisoned, agents loading and storing the line. Its
       directed poison fault is queued on the slice of that line.
   * - top_poison_stale_fetch
     - 4
     - A read of port 0 behind a stalled write is fetched from a CPU line delivered with poison
       marks, made stale by an agent store, and fetched again from the still poisoned line, on four
       lines. The returned fetch must log RPOISON, and the stale one may.
   * - top_poison_fatal_clean_bytes
     - 4
     - Under the fatal policy, a 4-byte read (bytes 32 to 35) of a CPU line delivered with poison
       marks on 8 other bytes, on each slice, must return OKAY with its data.
   * - top_r2_writeback_race
     - 2, 3
     - As top_r2_writeback_cancel, with the home node accepting the agent's write-back of a line
       answered MODIFIED after the snoop and before the answer reaches the bridge, the latest
       acceptance that fabric rule 1 allows. Reads are included, so the refresh after an SR meets
       the accepted write-back.
   * - top_uc4_contended
     - 4
     - Use case 4 at the stress rate in RO mode with each fabric fault that fails a request placed
       on the first snoop of its slice that several requests of the model could have issued,
       checked against the completion bound. Every use case 4 test queues one fabric fault of every
       kind ahead of its random phase, as the random fabric fault tests do, so that each kind is
       applied however few SRI and SI snoops the handover leaves.

Refetch rules
-------------

These tests take the rules of a read fetched again from the interface specification (Line
transactions, Reads, steps 4 to 7) and check them at the ports. In every round a read of port 0
is ordered after a write of its own port whose AW has been accepted and whose W beats are held
back, so its ordering point stays ahead until the test sends the beats. The testbench records the
R handshakes of every port, the memory ARs and R beats of every slice and the error records read
back, and fails a memory AR whose ARID is still outstanding. A read's fetches are counted as its
SRs on the outbound snoop channel of its line, and its memory reads as the ARs of the line. Every
other check of the top-level tests stays on, with the request watchdog at the completion bound of
the programmed timeout.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Test
     - Use case
     - What it checks
   * - top_rf_refetch_failed_timeout
     - 2, 4
     - At a timeout of 64 cycles the read's SR gets no answer, so the read fails. An agent store
       to the line sends an inbound INVALIDATE 500 cycles after the SR, inside the quarantine, or
       1,100 cycles after it, once the quarantine has ended, and the older write is sent after the
       answer. In a third round the older write is to the read's line and gains it 1,100 cycles
       after the SR. The read must return SLVERR after the older write was sent, with exactly one
       SR and one memory read of its line (in the third round the write's SI is the only other
       snoop), one TIMEOUT record for the line and no REFETCH count.
   * - top_rf_refetch_failed_memory
     - 2, 4
     - The read's SR is answered MISS and its speculative memory read SLVERR. An agent store to the
       line sends an inbound INVALIDATE 250 cycles after the SR, after the error, or 80 cycles after
       it, while the memory read is outstanding. In a third round the older write is to the read's
       line and gains it after the error, and a fourth round repeats the first with DECERR. The
       read must return the memory's code, with exactly one SR and one memory read of its line, one
       MEM_SLVERR or MEM_DECERR record for the line and no REFETCH count.
   * - top_rf_refetch_spec_drain
     - 2
     - Design review row RF-2 at the ports, speculation on. An agent holds the line modified, the
       read's SR is answered MODIFIED after 40 cycles, and its speculative memory read returns
       after 900 cycles. Another agent's store sends an inbound INVALIDATE 100 cycles after the SR,
       and the older write is sent 100 cycles later. In the second round that agent writes the line
       back before the second fetch, so its SR is answered MISS. The read must be fetched exactly
       twice (two SRs and two memory reads of the line), the second memory read must come no
       earlier than the return of the first and the second SR only after the older write was
       sent, and the read must return a value that the reference model allows.
   * - top_rf_refetch_once
     - 2
     - Design review row RF-4 at the ports. The read is answered MISS, an agent store marks it 200
       cycles after its SR, RREADY of port 0 goes low 50 cycles later, and the older write is sent
       after another 50 cycles. RREADY stays low for 1,600 cycles. Every 300 cycles an agent
       stores to the line and writes it back, and the fabric sends an inbound INVALIDATE of its
       own. In the second round port 1 also writes the line three times meanwhile. The read must
       be fetched exactly twice (two SRs and two memory reads of the line), return only after RREADY
       is high again with a value that the reference model allows, and count at most one REFETCH.
       The test prints whether the second fetch started while RREADY was low.

Tracker occupancy
-----------------

These tests fill the trackers of slice 0 and count them where the interface shows them. A memory
read is outstanding from its AR handshake to its R beat, and its ARID is the read tracker index, so
the reads of slice 0 held at the home node are the read trackers in use. A write snoop is
outstanding from its handshake to its combined response, and bits 7:0 of its tag are the write
tracker index. Writes are counted there and not at the memory master, because every memory write
carries AWID 0 and the interface does not tie a write tracker to its memory write. The port of a
request is known from its address.

In every cycle of a fill the testbench checks that slice 0 holds at most 128 reads and 64 write
snoops, that no port holds more than 64 reads or 24 write snoops, and that no tracker index has two
write snoops outstanding. The home node model checks that every ARID is below 128 and has at most
one read outstanding. The expected share of each port follows from the caps and reserves of the
interface specification (Requests that meet): a port takes a free tracker below its cap unless
that would leave another port short of its reserve. A fill that stops short waits until nothing has
changed for 150 cycles (reads) or 40 to 60 cycles (write snoops) and then fails on the count.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Test
     - Use case
     - What it checks
   * - top_occ_reads_memory_held
     - 2
     - The home node takes every read of slice 0 and holds its R beats. Ports 0 to 3 in turn each
       send 48 coherent two-line read bursts whose lines all belong to slice 0. After each port
       has arrived the ports must hold exactly 64, 56, 4 and 4 reads, with all 128 ARIDs distinct.
       The R beats are then released and every read completes with the model's data.
   * - top_occ_writes_memory_held
     - 1
     - The home node holds every B of slice 0 and the fabric answers every snoop 440 cycles after
       its handshake, inside the 512-cycle timeout. Ports 0 to 3 in turn each send 40 one-line
       writes to slice 0, a quarter of them partial. The ports must hold exactly 24, 24, 15 and 1
       write snoops, all 64 on distinct tracker indices. After the release every write completes
       and every line is written to memory exactly once.
   * - top_occ_no_leak_after_random
     - 1, 2, 4
     - 150 random requests per port over 1,024 lines in the modes of top_uc4_ro, with the
       backpressure of use case 4, memory errors on slices 0 and 1 (refresh writes included) and
       every kind of fabric fault. The faults that need a MODIFIED answer (no data, poisoned data)
       are drawn at 20 per 1,000 snoops because few snoops are answered MODIFIED on so many lines,
       and the others at 1 or 2 per 1,000. The traffic is drained and its records matched. After
       2,000 idle cycles, 48 non-snooped reads from every port against held R beats must reach
       exactly 128 outstanding reads with distinct ARIDs and at least 4 per port, and 40 writes
       from every port with delayed answers exactly 64 write snoops and at least 1 per port. A
       tracker lost in the random phase shows as a short count.

Random traffic
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_random_strict
     - 1, 2, 4
     - 250 requests per port over 48 shared lines in strict mode, with port, memory and fabric
       backpressure and agents loading, storing and evicting the same lines.
   * - top_random_ro
     - 1, 2, 4
     - The same in RO mode with random attributes.
   * - top_random_ro_ido
     - 1, 2, 4
     - The same in RO and IDO mode with random requester IDs.
   * - top_random_calm
     - 1, 2
     - 250 requests per port over 48 lines in strict mode without backpressure.

Read return under load
----------------------

The random tests drop RREADY on single cycles and keep few requests queued, and the rate tests
read missing lines with RREADY high. These tests load the read return instead. Every port keeps
four requests queued ahead of its address channels, 80 % of them reads on eight IDs, so the port's
table of 64 read bursts stays nearly full. The reads are INCR bursts of 1 to 4 lines (line
aligned or not), WRAP bursts of a 2 or 4-line container starting at any of its lines, narrow WRAP
bursts inside one line and narrow INCR bursts across lines. The other 20 % are writes of the same
128 lines from every port, full or partial, INCR or WRAP, and one in ten of them poisoned. Eight
agents load, store and evict the same lines. RREADY drops on 6 % of cycles and then stays low for 1
to 24 cycles. The home node fails one memory read in 11 to 14 (SLVERR on slices 0 and 2, DECERR on
1 and 3) and answers reads 160 to 199 cycles after AR, and 25 % of the CPU lines delivered for a
MODIFIED answer carry poison marks (``+fab_poison=250``). Every record is read back while the
traffic runs and matched to the model.

The reference model checks the data, RRESP, RUSER and RLAST of every beat and the order of the
bursts of every ID. A monitor at the root ports also follows every burst and fails the test when a
beat of another ID comes between two beats of one line of a burst. The test fails as well when
its stimulus did not reach the return path: a port that never held an R beat with RREADY low,
fewer than four bursts outstanding on one ID, no memory read error in an R beat, no poisoned beat
(forward policy) or no RPOISON record. Requests are checked against the contention bound as in the
random tests, although the interface specification bounds no request while RREADY is low.

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_readpath_strict
     - 2, 4
     - 300 requests per port in strict mode under the forward poison policy.
   * - top_readpath_ro_ido
     - 2, 4
     - The same in RO and IDO mode.
   * - top_readpath_poison_fatal
     - 2, 4
     - The same in RO mode under the fatal policy, so poisoned writes fail at the port and a read
       of a poisoned CPU line answers SLVERR with a fatal record.

In ``make test`` on the current RTL ``top_readpath_strict`` and ``top_readpath_ro_ido`` pass, with
18 to 19 bursts outstanding on one ID at most and no beat of another ID inside a line.
``top_readpath_poison_fatal`` fails the inbound answer check: an INVALIDATE of slice 2 arrives 7
cycles before the line's next SI, which is answered MISS after 48 cycles, and the committed write
reaches its memory data handshake 17 cycles later with the memory channel idle, so RELEASED comes
74 cycles after the handshake against an allowance of 72. ``make regress`` ran the three tests at
seeds 1 to 5 and all 15 runs passed.

Memory and snoop data together
------------------------------

RREADY of the memory master is high in every cycle outside reset but the first, and the combined
response and snoop data channels have no ready, so a slice must take a memory R beat and a snoop
data beat in the same cycle. These tests make both arrive in most cycles of a run. The windows are
as after reset apart from the coherent window, speculation is enabled and the snoop timeout is 512
cycles. Lines L0 to L127 are distinct lines of slice 0. Agents hold every Li with i mod 4 not equal
to 3 MODIFIED, with a value that differs from memory, and the other lines miss everywhere. In cycle
i of the run port i mod 4 presents a one-line read of Li (INCR, 64 bytes, random ARID), so slice 0
takes one read per cycle and issues its SR with the speculative read. The fabric answers every SR
a fixed time after its handshake, MODIFIED with the line in the same cycle, and the home node
answers every read after its own trip, never stalled. The agents touch none of the lines during
the run.

Before the reads the testbench takes the expected value of every line from the reference model
(the CPU line for a held line, the memory line for a miss) and compares every R beat with it, with
RRESP OKAY and RLAST set. The reference model checks every beat as well. The test fails unless all
128 reads return, slice 0 issues 128 SRs and no other snoop, the answers are 96 MODIFIED and 32
MISS, 128 memory reads return, every held line is refreshed once with the CPU line, and at least
one memory R beat that arrives ahead of its SR's answer meets a snoop data beat. It prints the
handshake cycles of the port ARs, the SRs and the memory ARs, the measured trips and the number of
cycles in which both kinds of data arrive.

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_rbuf_memory_snoop_long_1 to top_rbuf_memory_snoop_long_3
     - 2
     - SRs answered 200 cycles after their handshake and memory reads 150 to 170 cycles after AR,
       so the memory data of later reads keeps arriving while the snoop data of earlier ones
       does, at seeds 1 to 3.
   * - top_rbuf_memory_snoop_short_1 to top_rbuf_memory_snoop_short_3
     - 2
     - The same with both trips 38 to 42 cycles, at seeds 1 to 3.

The home node has one R channel, so a beat whose trip of 150 to 170 cycles falls on a cycle
already taken waits, and measured memory trips reach 176 cycles in the long runs. In every row the
port ARs, SRs and memory ARs of slice 0 come in consecutive cycles. A memory R beat meets a snoop
data beat in 69 to 72 cycles of a long run, every time with the memory beat ahead of its SR's
answer, and in 93 to 95 cycles of a short run, 24 to 45 of them with the memory beat ahead
(``make test TESTS='top_rbuf_*'``).

Measured targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - top_perf_write_rate
     - 1, 3
     - Four ports stream strictly ordered 256-byte bursts to distinct missing lines for 20,000
       cycles after 2,000 cycles of warm-up while eight agents run flag-after-data checks. Each port
       must accept at least 0.76 lines per cycle, and every inbound answer must come within 64
       cycles.
   * - top_perf_read_latency
     - 2
     - Sixteen idle coherent misses, one at a time over every port and slice. The first R beat must
       come within 176 cycles of AR.
   * - top_perf_read_rate
     - 2
     - Four ports read 256-byte bursts of distinct missing lines over eight IDs, with a new AR
       queued whenever fewer than five wait, for 6,000 cycles after 1,000 cycles of warm-up. Each
       port must return at least 0.76 lines per cycle. The test prints the mean AR to first R
       latency.

Environment checks
------------------

These tests run the top-level environment against a serial behavioural model of the bridge
(``tb_loop``). A test with ``+expect_fault`` passes only when the checks report the fault planted in
that model.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - env_loop_directed
     - Directed writes pass against the behavioural bridge.
   * - env_loop_random
     - Random traffic passes against the behavioural bridge.
   * - env_loop_fault_merge
     - A partial write merged wrongly into a CPU line is reported.
   * - env_loop_fault_refresh
     - A released CPU line that is never written back is reported.
   * - env_loop_fault_early_answer
     - An inbound answer given before the write-back's data handshake is reported.
   * - env_loop_fault_early_b
     - A B response before the memory write completed is reported.
   * - env_loop_fault_answer_order
     - An inbound MISS decided on arrival and sent 50 cycles later, behind a snoop of its line
       issued meanwhile, is reported.

Unit tests
==========

Root port (bhm_port)
--------------------

The testbench models the ordering unit, the read return unit, the crossbar credits and the
completions, and checks every line, allocation and response against the AXI bursts it sent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - port_random
     - 3,000 random bursts with checks and errors: line splitting, masks, the bytes each read line
       returns, sequence numbers, ordering window room, read table entries, B and R in per-ID
       order.
   * - port_random_fatal
     - The same with poisoned writes under the fatal policy.
   * - port_backpressure
     - Every channel and credit throttled.
   * - port_many_ids
     - 256 IDs with slow heads and completions.
   * - port_ido_nospec
     - RO and IDO mode with speculation off and the shortest timeout.
   * - port_head_stall
     - A stalled ordering head with a full window of writes.
   * - port_slow_cpl
     - Line completions 100 to 400 cycles late.
   * - port_stream
     - Full-line write bursts must be accepted at 0.76 lines per cycle or more.
   * - port_latency
     - AR to read line at most 3 cycles and delivered line to R at most 1 cycle.
   * - port_narrow
     - Narrow and unaligned bursts only.
   * - port_reset
     - A reset in mid-traffic and an access in the first cycle after it.
   * - port_reset_one_cycle
     - Resets of one cycle, from random state at power-up and in mid-traffic, each with a drain
       request in the reset cycle and AW, W and AR in the first cycle after it.
   * - port_drain
     - A drain request stops AW and AR, and the port reports idle once empty.
   * - port_ro
     - RO mode attributes.
   * - port_wrap_revisit
     - WRAP reads of sizes 8 to 32 bytes that start inside a line of a container of 2 to 8 lines,
       among other reads on 16 IDs. Each read sends exactly one line per line touched, the start
       line with its whole span, and every beat of the start line returns data of its one
       delivered line.
   * - port_reduced_random
     - The checks of port_random at the port group's layout size, with a 128-entry ordering
       window, 64 read table entries, and 16 write and 16 read bursts.
   * - port_reduced_random_fatal
     - Poisoned writes under the fatal policy at the layout size.
   * - port_reduced_backpressure
     - Every channel and credit throttled at the layout size.
   * - port_reduced_many_ids
     - 256 IDs with slow heads and completions, filling the 128-entry window.
   * - port_reduced_ido_nospec
     - RO and IDO mode with speculation off and the shortest timeout at the layout size.
   * - port_reduced_head_stall
     - A stalled ordering head with a full window of 128 writes.
   * - port_reduced_slow_cpl
     - Line completions 100 to 400 cycles late at the layout size.
   * - port_reduced_stream
     - Full-line write bursts accepted at 0.76 lines per cycle or more at the layout size.
   * - port_reduced_latency
     - The latencies of port_latency at the layout size.
   * - port_reduced_narrow
     - Narrow and unaligned bursts only, at the layout size.
   * - port_reduced_reset
     - A reset in mid-traffic at the layout size.
   * - port_reduced_reset_one_cycle
     - The one-cycle resets of port_reset_one_cycle at the layout size.
   * - port_reduced_drain
     - A drain request in mid-traffic at the layout size.
   * - port_reduced_ro
     - RO mode attributes at the layout size.
   * - port_reduced_wrap_revisit
     - The WRAP reads of port_wrap_revisit at the layout size.

Ordering unit (bhm_ord)
-----------------------

The testbench models the slices' owned, done and failed reports and release requests, and checks
every commit against the mode rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ord_strict_stream
     - A strict stream commits at one write per cycle.
   * - ord_strict_random
     - Strict mode with releases, failures, aborts, non-snooped writes and head stalls.
   * - ord_ro_random
     - The same in RO mode.
   * - ord_ido_random
     - The same in RO and IDO mode, with class heads.
   * - ord_mixed_random
     - Modes mixed over the run, longer bursts, more faults.
   * - ord_mixed_seed7
     - The same with another seed.
   * - ord_head_stall
     - RO writes passing a stalled head, and releases refused exactly when committed.
   * - ord_reset_traffic
     - A reset in mid-traffic leaves no state behind.
   * - ord_fail_head_clean
     - Bursts of four lines whose leading lines fail 4 cycles after allocation and are passed at
       the head before the burst's validation 60 cycles after allocation, validated or aborted.
       Bursts with one failed line behind an owned line are mixed in.
   * - ord_fail_head_timeout
     - The same with the failures 300 cycles and the validation 360 cycles after allocation, in
       mixed modes with releases.
   * - ord_ro_stream_held
     - RO writes stream at 3,900 commits or more in 4,000 cycles past every 64th write, whose
       owned report is held for 150 cycles.
   * - ord_ido_stream_held
     - IDO writes of the other classes stream the same way past the held writes.
   * - ord_reduced_strict_stream
     - The checks of ord_strict_stream at the port group's layout size, a window of 128 entries.
   * - ord_reduced_strict_random
     - Strict mode with releases, failures, aborts, non-snooped writes and head stalls at the
       layout size.
   * - ord_reduced_ro_random
     - The same in RO mode.
   * - ord_reduced_ido_random
     - The same in RO and IDO mode, with class heads.
   * - ord_reduced_mixed_random
     - Modes mixed over the run, longer bursts, more faults at the layout size.
   * - ord_reduced_mixed_seed7
     - The same with another seed.
   * - ord_reduced_head_stall
     - RO writes passing a stalled head at the layout size.
   * - ord_reduced_reset_traffic
     - A reset in mid-traffic at the layout size.
   * - ord_reduced_ro_stream_held
     - The stream of ord_ro_stream_held at the layout size. The hold scales with the window to 75
       cycles, because with a hold of 150 cycles the 128-entry window fills behind a held write
       and the stream stops until that write is owned.
   * - ord_reduced_ido_stream_held
     - The stream of ord_ido_stream_held at the layout size, with the same 75-cycle hold.
   * - ord_reduced_fail_head_clean
     - The failed leading lines of ord_fail_head_clean at the layout size.
   * - ord_reduced_fail_head_timeout
     - The failed leading lines of ord_fail_head_timeout at the layout size.

Read return (bhm_dat)
---------------------

The testbench models the slices' ready reports and pull answers and the port's deliveries, and
checks per-ID order, ordering points and data.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - dat_idle_latency
     - An idle pull leaves in the cycle after its ready report and the line is delivered in the
       cycle after its data.
   * - dat_stream
     - Read return of at least 0.9 lines per cycle with near pull answers.
   * - dat_stream_far
     - The same with pull answers 10 cycles away.
   * - dat_random
     - Random traffic with pull and delivery backpressure.
   * - dat_order_points
     - Ordering points of reads among many writes, with IDO.
   * - dat_refetch
     - Refetch answers followed by new ready reports.
   * - dat_errors
     - Failed and local lines keep their code and carry no data.
   * - dat_one_id
     - One ID with long bursts.
   * - dat_many_ids_slow
     - 64 IDs with slow answers and deliveries.
   * - dat_reset_traffic
     - A reset in mid-traffic and allocation in the first cycle after it.
   * - dat_ido_lap
     - IDO reads among writes at the ordering unit's rates (bursts of up to 64 lines, the head
       passing up to 17 entries a cycle), with quiet periods after which every read must have
       been delivered.
   * - dat_reduced_idle_latency
     - The idle latencies of dat_idle_latency at the port group's layout size, 64 table entries and
       48 data slots.
   * - dat_reduced_stream
     - Read return of at least 0.9 lines per cycle at the layout size.
   * - dat_reduced_stream_far
     - The same with pull answers 10 cycles away.
   * - dat_reduced_random
     - Random traffic with pull and delivery backpressure at the layout size.
   * - dat_reduced_order_points
     - Ordering points of reads among many writes, with IDO, at the layout size.
   * - dat_reduced_refetch
     - Refetch answers followed by new ready reports at the layout size.
   * - dat_reduced_errors
     - Failed and local lines at the layout size.
   * - dat_reduced_one_id
     - One ID with long bursts at the layout size.
   * - dat_reduced_many_ids_slow
     - 64 IDs with slow answers and deliveries at the layout size.
   * - dat_reduced_reset_traffic
     - A reset in mid-traffic at the layout size.
   * - dat_reduced_ido_lap
     - The reads and quiet periods of dat_ido_lap at the layout size.

Crossbar (bhm_xbar)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - xbar_random
     - Every item is delivered once, in order, to its destination, credits return once, and the
       sideband is one cycle behind.
   * - xbar_random_slow
     - The same with slow senders, pops and readies.
   * - xbar_hotspot
     - All ports on one slice, with fair arbitration.
   * - xbar_stream
     - Request queues, response routes and the pull route at line rate (90% or more).
   * - xbar_reset
     - A reset in mid-traffic.
   * - xbar_backlog
     - The same with the queues kept nearly full by fast senders and slow pops.
   * - xbar_drain
     - One port's full write backlog (four lines in each of its four queues), popped as the slices
       admit lines, drains within seven cycles.
   * - xbar_reduced_random
     - The checks of xbar_random at the layout size, one port and two slices.
   * - xbar_reduced_random_slow
     - The same with slow senders, pops and readies.
   * - xbar_reduced_hotspot
     - Both slices send to port 0, and each must get a fair share of it. With one port there is no
       port arbitration at slice 0 to check.
   * - xbar_reduced_stream
     - Port 0 and slice 0 at line rate (90% or more). Slice 1 has no port to pair with and stays idle.
   * - xbar_reduced_reset
     - A reset in mid-traffic at the layout size.
   * - xbar_reduced_backlog
     - Nearly full queues at the layout size.
   * - xbar_reduced_drain
     - The port's full write backlog (four lines in each of its two queues, sharing one register
       file) drains within seven cycles.

Slice core (bhm_trk, bhm_own, bhm_snp, bhm_mem)
-----------------------------------------------

The testbench models the four ports' queues, the ordering unit in strict mode, the read return,
the fabric with one agent group per line, and the home node. It checks every read value against
the line's value at its pull, memory against the model at every inbound answer and at the end,
completion codes, and that a line has at most one outbound snoop outstanding. The small build has
16 read and 8 write trackers, the full build 128 and 64.

A read answered without a refetch must return a value that its line held between the read's
ordering point and the answer. A refetched read must return a value that the line held between the
start of its second fetch and the answer. The second fetch starts at the first outbound snoop or
memory AR that carries the read's tracker after its first fetch returned data. The speculative AR
of a first fetch answered MODIFIED is not counted, because it can reach the memory port after the
snoop data. Where no such start is seen, the refetch answer opens the window. Because a second
fetch is returned without a watch, a test fails when a second fetch starts before the cycle at
which the read's ordering point passed in the testbench's ordering model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - slice_basic
     - A few writes and reads to distinct lines.
   * - slice_rd_idle
     - Cycles from the queue head to the snoop and memory requests of an idle read, and from memory
       R to the ready report.
   * - slice_same_line
     - Back-to-back requests of every port to one and then two lines, then two writes of every
       port to a third line in the same cycles with the first answer held, so that every write of
       the chain waits when the first is freed. The chain must cost exactly one outbound snoop, and
       each of its writes must be owned once. The testbench fails a second snoop of a line while
       one is outstanding, in this test as in every other.
   * - slice_caps_small, slice_caps_full
     - A port's tracker caps and the other ports' reserved trackers while port 0's snoops are held.
   * - slice_insnp
     - The inbound answer in every state of a line: no tracker, snoop outstanding, read fetching
       (INVALIDATE forces a refetch), owned and released, committed, full line released with the CPU
       line written first, read with its refresh outstanding, aborted write with a CPU line.
   * - slice_yield
     - An owned write yields to another port's commit head waiting on its line.
   * - slice_random_1, slice_random_2, slice_random_3, slice_random_full
     - Random reads, writes and agent accesses on 3 to 12 lines, with varied memory and snoop
       latencies.
   * - slice_random_bp
     - The same with backpressure on the outbound snoop, completions and memory writes.
   * - slice_races
     - Requests and inbound snoops meeting on one line at every offset of a few cycles.
   * - slice_clean
     - CLEAN on SRI and SI fails the write with SLVERR and a record.
   * - slice_timeout
     - Snoop answers after the 64-cycle timeout fail their requests; late MODIFIED data is written
       back.
   * - slice_faults_mix
     - Timeouts and CLEAN answers with speculation off.
   * - slice_mem_rerr
     - Memory read errors fail their reads with SLVERR.
   * - slice_rate
     - The slice places one new line per cycle from four ports (0.95 or more).
   * - slice_poison
     - Poisoned writes mark their bytes, and reads of them are reported.
   * - slice_nonsnoop
     - Non-snooped lines mixed with coherent ones.
   * - slice_fail_free
     - Writes that time out or get CLEAN give their trackers and lines back. A write to a line in
       quarantine is snooped only after the response bound, late MODIFIED lines are written back,
       and every tracker serves good writes afterwards. One record per failure.
   * - slice_release_count
     - Each inbound snoop to an owned, uncommitted write makes exactly one release request, and the
       released write acquires its line again with one new snoop.
   * - slice_stale_own
     - A read that holds its data before its ordering point is fetched again when an older write of
       its port, a write of another port, or a write that skips its snoop (NS honoured on a
       coherent line) gains ownership of its line.
   * - slice_stale_poison_fatal
     - Under the fatal policy, a read whose first fetch is poisoned and whose line is invalidated
       before its ordering point is fetched again. It returns the line's data when the second fetch
       is clean, and SLVERR with one fatal RPOISON record when the second fetch is poisoned too.
   * - slice_poison_err_bp
     - With the error record channel stalled, five poisoned reads of two ports fill it, a sixth
       poisoned read is pulled and then a clean read of another port. The clean read is answered
       within 100 cycles while the poisoned read waits, and no record is taken while the channel is
       stalled. Afterwards every read returns its line's data and marks with six RPOISON records.
   * - slice_poison_err_pick
     - Four records leave one place in the error record channel, two poisoned reads are pulled back
       to back and then a clean read of another port. The clean read must be answered within 100
       cycles while the second poisoned read waits for room.
   * - slice_rbuf_reuse, slice_rbuf_reuse_small
     - Every read tracker reads a line that a CPU holds modified while the fabric holds its
       answers, 48 more such reads queue behind them, and then the answers come one per cycle, so
       refresh writes and answers contend for the read buffer and trackers are taken again at once.
       Every read must return its own line.
   * - slice_skid_full, slice_skid_small
     - The same with later reads of non-snooped lines and a one-cycle memory, so memory data
       arrives every cycle while snoop data is written. No memory data may be lost, so every read
       returns its own line.
   * - slice_rbuf_mem_with_snoop_full, slice_rbuf_mem_with_snoop_40_full
     - 128 reads of distinct lines, one per cycle with the speculative read, three of every four
       held modified by the CPU and the fourth missing everywhere. Every SR is answered a fixed 200
       cycles after its handshake, with the data in the response's cycle for a held line, and
       memory R comes 150 to 170 cycles after AR, so memory data of unanswered reads and snoop data
       of answered ones reach the read buffer in the same cycles. The 40 variant answers SRs after
       40 cycles and memory after 36 to 38. Every read must return its line's value, and the test
       fails unless at least one cycle brought both.
   * - slice_rbuf_mem_with_snoop_small, slice_rbuf_mem_with_snoop_40_small
     - The same with 64 reads on 16 read trackers. The trackers are taken within 16 cycles and
       held past the snoop answer, so the SR answer is placed at 172 cycles, just after the latest
       memory data, where the full build has 200.
   * - slice_rbuf_same_trk_m2_small, slice_rbuf_same_trk_m1_small, slice_rbuf_same_trk_0_small,
       slice_rbuf_same_trk_p1_small, slice_rbuf_same_trk_m1_full, slice_rbuf_same_trk_0_full
     - Reads of distinct lines that the CPU holds modified, one per cycle with the speculative
       read. SRs are answered 40 cycles after their handshake and memory R comes a fixed 40 to 43
       cycles after AR, so at the own unit the memory data of every read tracker arrives two cycles
       before, one cycle before, in the cycle of or one cycle after its MODIFIED line. These are the
       cycles in which the keep decision of the memory data meets the MODIFIED line. Every read must
       return the CPU line, memory must hold it after the refresh, and the test fails unless the
       row's offset was reached.
   * - slice_cpl_b_held
     - Three ports write 90 full lines each to one slice while the home node takes every write at
       once and holds back every B, so more write-backs reach their data handshake than the
       256-entry write completion queue holds. The queue must never hold more than its depth
       (assertion a_no_overflow), and every completion must reach its port with its own sequence
       number once the responses return.
   * - slice_poison_span
     - Reads of a line whose poison marks cover bytes 8 to 15, fetched from memory and from a
       MODIFIED answer, under both policies, returning bytes 0 to 7, byte 15 alone or bytes 16 to
       63. A read logs one RPOISON record with the policy's fatal flag, and fails with SLVERR under
       the fatal policy, exactly when its bytes include a marked one. Otherwise it returns the line
       without a record.
   * - slice_perf_refetch
     - Three reads marked stale while they fetch, then random traffic with agents on six lines. The
       slice's refetch counter event must pulse once for every refetch answer at the read return.
   * - slice_yield_read
     - Port 0's commit head owns its line and is stopped in the ordering model, and the write
       behind it owns a second line. A read of port 1, whose ordering point has passed, must be
       served within YIELD_LIMIT plus 400 cycles, and the write must yield exactly once and be owned
       again.
   * - slice_no_ping_pong
     - The commit heads of ports 0 and 1 own two different lines and are stopped in the ordering
       model. Port 0's next write owns a third line and port 1's next write waits for it, with no
       yield between them. A read of port 2 must then be served within YIELD_LIMIT plus 200 cycles,
       the owning write must yield exactly once and win the line again, and port 1's write must
       never own it.
   * - slice_elect_age
     - A released write rejoins its line's waiters with its age and is elected ahead of a younger
       waiting write when neither is its port's commit head.
   * - slice_handover_chain
     - Write chains of one port and of four ports on one line cost one outbound snoop each, every
       chained write is owned once, and a passed read inside a chain takes no snoop.
   * - slice_handover_agent
     - An agent load at every offset from 6 cycles before to 12 after the first write's data
       handshake: a line held by a handover is answered RELEASED, the second write snoops only after
       the inbound answer, and never keeps a line that the agent loaded.
   * - slice_handover_none
     - A write after a write that failed on CLEAN, after one that timed out, and after a
       non-snooped write takes its own snoop.
   * - slice_elect_late
     - A read waiting on an owned write is served no earlier than YIELD_LIMIT cycles after it joined
       and ahead of a younger waiting write, and within YIELD_LIMIT plus 400 cycles.
   * - slice_head_keeps
     - A commit head that owns its line never yields to a waiting read, and keeps its line.
   * - slice_release_order
     - Inbound snoops to idle and owned lines: MISS and RELEASED as the table requires, and a
       released write snoops again only after its RELEASED answer.
   * - slice_yield_skip, slice_yield_skip_ahead
     - A write yields once to a late passed read, the read takes the held line without a snoop,
       and the write is owned again by handover with no further snoop. With a read ahead of its
       ordering point also waiting, the yielded write is elected ahead of that read.
   * - slice_yield_to_head
     - An owned write yields once to another port's commit head, which is served, and is owned
       again afterwards.
   * - slice_handover_queued
     - An agent load of a line held by a committed write, sent at 15 offsets around the write's
       memory B. When the load's handshake comes before the B, the next write of the line must not
       own it by handover but issue its own snoop after the inbound answer. Loads must fall on both
       sides of the B. Then an agent load of another line waits on that line's outbound snoop
       while the chain is handed over, and the next write must own its line by handover.
   * - slice_handover_fast_read
     - A read to an idle line, sent at 21 offsets around a handover between two writes of another
       line, so that its fast snoop issue meets the pass. The write chain must cost one snoop and
       the read exactly one SR.
   * - slice_seen_full
     - A read fetched ahead of its ordering point, then a write of another port to its line whose
       SI is held while every write tracker fills up and further reads are admitted. The read must
       be fetched again once the write owns the line.
   * - slice_isnp_miss_stream
     - An agent load waits on a committed write whose write-back is held, first alone and then
       while 200 agent snoops to idle lines arrive one per cycle, each answered MISS. RELEASED must
       be valid at most 18 cycles after the write's data handshake both times.
   * - trk_quota
     - The admission quotas of both kinds, at full and reduced tracker counts, against a reference
       count of the reserve and cap rule under random takes and returns. Each quota must reach its
       cap where it can, hold a port back for the others' reserves, and admit some ports while
       refusing others.

In every slice test a release request must name a write that has reported OWNED and has not been
released since.

Snoop unit (bhm_snp)
--------------------

The testbench injects stray, duplicate, illegal and late answers and checks each result, timeout
window, and error record.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - snp_basic
     - Snoops with the 512-cycle timeout and no faults.
   * - snp_fast
     - One request per cycle with short answers; results in order.
   * - snp_faults_64, snp_faults_512, snp_faults_64_long
     - 40% faulty answers at the shortest and longest timeouts.
   * - snp_mixed_tmo, snp_mixed_tmo_long
     - Timeouts varied per request.
   * - snp_reuse
     - Four trackers reused at once with faulty answers (tag generations).
   * - snp_all_busy
     - Every tracker busy with a faulty answer.
   * - snp_err_stall, snp_err_owed, snp_err_owed_s3, snp_err_owed_512
     - Error records held back by the error unit; timeouts still declared within their window.
   * - snp_stray_flood, snp_stray_flood_mix
     - A stray answer in every free cycle while the error channel takes a record once in 24 cycles
       (the slowest service the error unit gives a source), then with 20% faulty answers and a
       channel ready in 5% of cycles. The stray backlog must reach 2,000, every stray and illegal
       record must arrive, and in the first row every TIMEOUT must leave within 40 cycles plus 24
       cycles for each of two queued records and for each TIMEOUT ahead of it.
   * - snp_reset_mid, snp_reset_one
     - Resets in mid-traffic, of three cycles and one cycle.
   * - snp_late_edge
     - Answers that arrive around the timeout.
   * - snp_packed_64, snp_packed_mix
     - Adjacent trackers snooped back to back with faults.
   * - snp_quar_end_64, snp_quar_end_512, snp_quar_end_mix
     - Every snoop faulty with every tracker busy, at the shortest and longest timeouts, and a mix
       with answers around the timeout. Every quarantine end must leave the snoop unit at most 15
       cycles after the response bound, which leaves the tracker one cycle of the specification's
       16. Every snoop unit test checks this figure and the end's late flag.

Memory master (bhm_mem)
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - mem_basic
     - Reads and writes are single 64-byte INCR beats, R passes on at once, B matches in issue order,
       and the data handshake is reported after AW and W.
   * - mem_backpress
     - AR, AW and W throttled with slow R and B.
   * - mem_urgent, mem_urgent_s5
     - Urgent writes go ahead of the normal queue.
   * - mem_errors, mem_errors_long
     - SLVERR and DECERR become completion codes and records.
   * - mem_err_stall
     - Error records held back by the error unit.
   * - mem_rate
     - Reads and writes issued at 95% of the cycles or more.
   * - mem_reset_mid, mem_reset_one
     - Resets in mid-traffic.

Registers (bhm_csr)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 6 64

   * - Test
     - Use case
     - What it checks
   * - csr_reset_values
     - 5
     - Every register and the configuration outputs after reset.
   * - csr_decode
     - 5
     - Unmapped, read-only and write-only addresses get PSLVERR as specified.
   * - csr_modes
     - 5
     - Global control, timeout range and ordering modes.
   * - csr_windows
     - 5
     - Window registers are written only while drained.
   * - csr_counters
     - 5
     - The 48-bit counters count their events and carry into the high word.
   * - csr_errors
     - 4, 5
     - First error, the record queue, its overflow count and the interrupts.
   * - csr_reset_first_cycle
     - 5
     - An APB access in the first cycle after reset.

Measured targets
================

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Figure of the requirements
     - Test limit
   * - top_perf_write_rate
     - 0.76 lines per cycle per port (use case 1), inbound answer within 64 cycles (use case 3)
     - 0.76 lines per cycle over 20,000 cycles, 64 cycles
   * - top_perf_read_latency
     - first R beat within 176 cycles of AR (use case 2)
     - 176 cycles
   * - top_perf_read_rate
     - 0.76 lines per cycle per port (sizing)
     - 0.76 lines per cycle over 6,000 cycles
   * - top_inbound_release, top_dr9_head_stall
     - inbound answer within 64 cycles (use case 3)
     - 64 cycles from the handshake for every answer. Neither test stalls memory or the outbound
       snoop channel or injects a fault, so the only allowance that can apply is that of an
       outbound snoop of the line answered after more than 40 cycles, and only the stalled head's
       snoop (400 and 210 cycles) is answered that late. Both tests print the count of answers
       whose allowance was above 64 cycles. The longest answers are 63 and 49 cycles (``make test
       TESTS='top_inbound_release top_dr9_head_stall'``).
   * - every top-level test without ``+contention``
     - completion within the snoop timeout plus 2,000 cycles (use case 4)
     - 2,512 cycles
   * - the tests with ``+contention``
     - completion within the contention bound (interface specification, Requests that meet)
     - each request's own bound
   * - slice_rate
     - one new line per cycle per slice, the sizing of the slices
     - 0.95 lines per cycle
   * - port_stream
     - 0.76 lines per cycle per port (use case 1)
     - 0.76 lines per cycle
   * - xbar_stream, mem_rate, dat_stream
     - one line per cycle per slice and port
     - 90%, 95% and 90% of the cycles

Raised limits
=============

A test may raise the request watchdog above 2,512 cycles only when it holds a device's R or B
channel, or a memory channel, low for long stretches, and only where this section lists it with its
figure and reason. Such a test prints its longest request. No acceptance test (use cases 3 and 4),
no random test without backpressure and no design-review test raises the watchdog.

No test raises the request watchdog. The random and reset tests stall their channels cycle by
cycle, which is not a long stretch, and the design-review tests may not raise it, so every test runs
at the bound. A test that fails it is listed in the README's known issues with its longest request.
The tests with ``+contention`` load the block beyond the conditions of the completion bound and
check each request against its contention bound in place of the watchdog (see Contention bound).
The use case 4 acceptance tests keep the watchdog at the timeout plus 2,000 cycles.

Inbound answer allowance
========================

The fabric model times every inbound snoop from its handshake to the cycle in which its answer is
valid, and checks it against an allowance that it computes from what it observes at the slice's
fabric and memory channels. The allowance is 64 cycles, extended in four cases:

* When the line's active request is in quarantine at any time between the handshake and the
  answer, the answer may come up to 64 cycles after the quarantine ends. The model takes that end
  as 16 cycles after the later of two points: 1,024 cycles after the handshake of the timed-out
  snoop, and the return of the first memory read of the line presented after that snoop. An
  outbound snoop counts as timed out when its complete answer (with the data of a MODIFIED) came
  more than TIMEOUT cycles after its handshake, or never came.
* Every cycle between the handshake and the answer in which the slice's memory AW or W channel
  has valid high and ready low adds one cycle.
* Every cycle between the handshake and the answer in which the slice's outbound snoop channel has
  valid high and i_osnp_ready low adds one cycle.
* Every cycle by which an outbound snoop to the same line, overlapping the wait, was answered after
  more than 40 cycles adds one cycle. A snoop still unanswered at the inbound answer counts up to
  that answer.

The home node model holds AWREADY or WREADY low only in the stalls that a test sets (a percentage
of cycles, or W held back for one line), and otherwise accepts W in the cycle of its AW or ahead of
it. The fabric model likewise holds i_osnp_ready low only at the rate a test sets. Stall cycles
therefore extend the allowance only in tests that stall the channel.

The check is on in every test. Each test prints its count of inbound snoops, the count answered
after more than 64 cycles, its longest answer with the allowance of that answer, and the count over
the allowance, also when it fails. A test that fails the check is listed in the README's known
issues with its figure.

Contention bound
================

Tests that load the block beyond the conditions of the completion bound carry ``+contention`` in
their row: ``top_inbound_release``, the four random traffic tests, ``top_memory_errors``,
``top_fabric_contended_faults``, ``top_fabric_window_answers``, ``top_fabric_poison_forward``,
``top_fabric_poison_fatal``, ``top_h2_inbound_around_yield``, ``top_h2_nonsnooped_yield`` and the
three use case 4 stress tests. In them the request watchdog is replaced by a check of every request
against its own contention bound L (interface specification, Requests that meet, Contention
bound). ``top_uc4_contended`` met the completion bound before the contention bound existed and
keeps the request watchdog. The testbench times every burst as the specification does, a write from the later of its
AW handshake and its last W handshake to the first cycle of its BVALID, and a read from its AR
handshake to the first cycle of RVALID with RLAST. Open requests are checked every 256 cycles and
every request again when it completes, so a deadlock stops the test at the first check after the
oldest bound has passed. No wall-clock limit takes part.

The testbench takes the terms of L from what it drives and observes:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Term
     - Taken as
   * - T
     - the timeout programmed when the request was accepted
   * - S
     - the longest complete answer so far of an outbound snoop to which the fabric model applied no
       fault, from the first cycle of its valid to its response or, for MODIFIED, its data beat
   * - M
     - the longest memory round trip so far, from the AR handshake to RVALID or from the W
       handshake to BVALID, over the four home node models
   * - W
     - 8 × (w + 1), with w the longest run so far in which a memory AW or W was presented with
       its ready low
   * - n_order
     - the write lines of the port's older bursts that passed the checks and have no BVALID yet
       when the request is accepted, and that the request waits for by the mode and attributes
       sampled at acceptance, directly or through one another
   * - n_line
     - for each line of the request, the requests of that line open at its acceptance and those
       that another port sends to the line while it is open, a read counted twice, plus one
       holder. The same is counted on the lines of the n_order writes, with one holder for every
       n_order write line
   * - k
     - the outbound snoops of those lines, handshaken while the request is open or up to 1,040
       cycles before its acceptance, whose complete answer came more than S cycles after the
       handshake or has not come, each adding F = 1,040 cycles
   * - i
     - the inbound snoop handshakes on those lines while the request is open
   * - placement
     - when, at its acceptance, the port has 24 open write lines (64 read lines) in the slice of
       one of its lines, or the four ports together 61 (116), L is counted from the last response
       of the port's open bursts of the same kind with a line in that slice
   * - AXI ID
     - the deadline is never before that of the previous burst of its ID, if that is still open at
       acceptance, plus the burst's beats

Where the specification leaves a choice, the testbench takes the one that gives the smaller bound.
The environment maxima are those observed up to the check, not the largest values the models can
produce. A request counts once, so an n_order write is not counted again in n_line. The terms of a
request's own lines are taken line by line, and the largest gives the burst's L. The lines of the
n_order writes are counted together for every line. The placement rule is applied only where the
counts above show that a cap can have been reached. F is taken as 1,040 cycles because every
memory read returns within M, far earlier than 1,024 cycles after its snoop. The counts that the
specification allows a testbench to raise (every older write without its B, every open request of
the line) are taken as allowed.

Each contention test prints its longest request with its bound and the timeout plus 2,000, the
request that came closest to its bound, and the counts of requests over their bound and over the
timeout plus 2,000. A request over its bound fails the test and prints its terms, its lines with
their outbound and inbound snoops, inbound answers and memory writes, and the fabric faults applied
from 2,048 cycles before its acceptance.

The contention tests ran at their normal length with::

   nice -n 10 make test JOBS=1 TESTS='top_uc4_stress_strict top_uc4_stress_ro top_uc4_stress_ro_ido top_inbound_release top_random_strict top_random_ro top_random_ro_ido top_random_calm top_memory_errors top_fabric_contended_faults top_fabric_window_answers top_fabric_poison_forward top_fabric_poison_fatal top_h2_inbound_around_yield top_uc4_contended'

.. list-table::
   :header-rows: 1
   :widths: 27 10 11 9 17 10 16

   * - Test
     - Longest request
     - Its bound
     - T + 2,000
     - Closest to its bound (cycles of bound)
     - Over T + 2,000
     - Result
   * - top_inbound_release
     - 4,503
     - 345,376
     - 2,512
     - 4,456 of 338,173
     - 388
     - pass
   * - top_random_strict
     - 5,185
     - 183,848
     - 2,512
     - 2,804 of 68,751
     - 737
     - pass
   * - top_random_ro
     - 4,472
     - 178,593
     - 2,512
     - 2,563 of 9,703
     - 701
     - pass
   * - top_random_ro_ido
     - 4,347
     - 171,277
     - 2,512
     - 2,751 of 8,056
     - 600
     - pass
   * - top_random_calm
     - 4,353
     - 105,368
     - 2,512
     - 2,986 of 70,968
     - 481
     - pass
   * - top_memory_errors
     - 3,686
     - 102,120
     - 2,512
     - 3,389 of 72,944
     - 242
     - pass
   * - top_fabric_contended_faults
     - 5,112
     - 93,243
     - 2,512
     - 5,065 of 84,496
     - 470
     - pass
   * - top_fabric_window_answers
     - 4,879
     - 110,118
     - 2,128
     - 4,497 of 67,796
     - 605
     - pass
   * - top_fabric_poison_forward
     - 3,817
     - 107,054
     - 2,512
     - 2,619 of 60,000
     - 278
     - pass
   * - top_fabric_poison_fatal
     - 4,213
     - 90,160
     - 2,512
     - 2,899 of 61,240
     - 391
     - pass
   * - top_h2_inbound_around_yield
     - 2,258
     - 15,192
     - 2,064
     - 2,258 of 15,192
     - 1
     - pass
   * - top_h2_nonsnooped_yield
     - 1,425
     - 5,600
     - 2,064
     - none over the timeout plus 2,000
     - 0
     - pass
   * - top_uc4_contended
     - 2,165
     - 47,448
     - 2,512
     - none over the timeout plus 2,000
     - 0
     - pass
   * - top_uc4_stress_strict
     - 2,173
     - 69,589
     - 2,512
     - none over the timeout plus 2,000
     - 0
     - pass
   * - top_uc4_stress_ro
     - 1,722
     - 58,701
     - 2,512
     - none over the timeout plus 2,000
     - 0
     - pass
   * - top_uc4_stress_ro_ido
     - 1,973
     - 52,333
     - 2,256
     - none over the timeout plus 2,000
     - 0
     - pass

``top_h2_nonsnooped_yield`` was added later and ran alone with ``make test JOBS=1
TESTS=top_h2_nonsnooped_yield``. Every contention test passes. No request exceeded its contention
bound, and no test stopped at the bound's watchdog. The bounds are loose at this load: those of the
longest requests are 5,600 to 345,376 cycles. L adds a step C = S + W + 64 for every older write line of the port without its B
and for every request counted on the lines, so a request behind the backlog of a strictly ordered
port gets a bound of many thousands of cycles. In ``top_inbound_release`` the 400-cycle answers to
the line held back in its first phase carry no fault, so they count in S and raise C for the whole
test. The checks therefore show that every request completes and that none is stuck, and the
request closest to its bound used 1 % to 34 % of it. Each test's figures against the timeout plus
2,000 are given beside them.

Planted fault
-------------

The failure path of the check was run on a deliberate test fault, which is not in the product. It
was applied to a copy of the testbench top only: from a chosen cycle to another the design's
memory B input was held low and the home node saw BREADY low, so the design took every memory
write response of that time late. The home node still presented each response on time, so M grew
only where a response waited at the home node behind a held one. With the hold from cycle 0 to
cycle 100,000, ``top_h2_inbound_around_yield`` stopped at the check of cycle 7,168 with
"contention bound: 1 requests open past their bound". The request reported was port 0's commit
head (a write accepted at cycle 120 and started at 121), open after 7,047 cycles against its bound
of 7,032 (T 64, S 40, M 160, W 904, C 1,008, three requests and a holder on its line, one faulted
snoop). No other check had failed before it. ``top_h2_nonsnooped_yield``, which writes one line
per slice, stopped the same way at cycle 3,840, its commit head open after 3,719 cycles against a
bound of 3,480. With the hold ended at cycle 3,650, between that bound and the next check of open
requests, the head completed after 3,537 cycles, and the test failed at cycle 3,659 with
"contention bound: 1 requests took longer than their bound", so the check at completion fails as
well. In ``top_h2_inbound_around_yield`` the hold ended at cycle 7,150 instead, and the head
completed after 7,037 cycles and passed. Its slices 2 and 3 each write two lines (a CPU line and
a device write), so the second response of each waited behind a held one and counted in M, and the
head's bound at its completion was 12,410 cycles (the terms of that bound were not printed).

A slower fabric or home node cannot show the failure path, because the testbench takes S, M and W
from what it observes. An outbound snoop answered D cycles later without a fault raises S, and with
it E and every step C, by D, so the bound grows at least as fast as the delay it must cover. An
answer later than the timeout without an injected fault makes the slice declare a timeout that the
reference model does not expect, and at a timeout of 64 cycles only 24 cycles remain above the
40-cycle round trip. This follows from how the terms are taken and was not run.

Mutants
=======

The mutants are deliberate test bugs, never switches of the design. Each row of
``dv/mutants/mutants.tsv`` is a one-line fault of the RTL, given by its file and line, its class
(control or data), its old and new text, the tests that must catch it and its result.
``dv/mutants/draw.sh COUNT SEED [FILE...]`` draws the lines with ``shuf`` from the committed RTL of
every unit, or of the files named (with ``SINCE=<commit>``, of the lines changed since that commit
only), and takes each line's fault from the first operator of the fixed
list in ``dv/mutants/operators.awk`` that applies. Half of a draw comes from control lines and half
from data lines, and when the files hold too few lines of one class the rest comes from the other.
Assertion code, comments and declarations are never drawn. Each draw is recorded in the table with
its seed and the commit it was drawn from, and later draws only add rows. A row leaves the table
only when its line is gone, and a comment line says so.

``make mutants`` (``MUTANTS='M01 M02'`` for some rows) applies each row to its own copy of the
committed repository and runs the row's tests there in order. A row is killed when a test fails by
one of its checks, an assertion or the testbench's cycle watchdog. A build error, the wall-clock
limit of 1,800 seconds, or a failure of the same test on an unmutated copy of the same run is never
a kill. A row whose line is found neither at its number nor by a unique match of its old text fails
the target. A second test in a row was written for a survivor of the first. A survivor that no test
can kill for a real reason is proved equivalent with eqy (``dv/mutants/equiv.py``). Two rows are
waived, and no further waiver is allowed.

.. list-table::
   :header-rows: 1
   :widths: 12 10 18 60

   * - Seed
     - Rows
     - Ids
     - Drawn from
   * - 1220
     - 30
     - M01 to M30
     - every unit
   * - 1221
     - 1
     - M31
     - every unit, after M23 left the table
   * - 1222
     - 2
     - M32, M33
     - every unit
   * - 1230
     - 3
     - M34 to M36
     - ``bhm_trk_quota.sv`` (one control line, and both of its data lines)
   * - 1231
     - 2
     - M37, M38
     - ``bhm_trk_rdret.sv``, which has control lines only
   * - 1240
     - 2
     - M39, M40
     - the lines of ``bhm_trk_yield.sv`` changed by the same-line logic (``SINCE``)
   * - 1241
     - 2
     - M41, M42
     - the lines of ``bhm_trk_elect.sv`` changed by the same-line logic
   * - 1242
     - 3
     - M43 to M45
     - the lines of ``bhm_trk_tbl.sv`` changed by the same-line logic. M43 and M44 are on the hold
       and handover lines.

The table holds 42 rows, 25 of them on control lines. M18, M23 and M27 left it because their lines
are gone. 36 rows are killed, M20 is proved equivalent by eqy, M25 and M26 are waived as
equivalent at the unit outputs (the table gives each reason), and M42, M43 and M45 survive. The
survivors are listed in the README's known issues, and neither a test nor an equivalence proof has
been made for them.

Rows M34 to M38 were run with ``make mutants MUTANTS='M34 M35 M36 M37 M38'``, and M11 to M14 and
M30 again with ``make mutants MUTANTS='M11 M12 M13 M14 M30'``, on the RTL before the tracker's
same-line logic. M34 to M36 are killed by ``trk_quota``, each at an assertion of the quota unit,
and M37 by ``slice_insnp``. M38, which makes the slice's refetch counter event fire in almost every
cycle, survived ``slice_insnp`` because no test checked that event, so ``slice_perf_refetch`` was
written and kills it. M11 to M14 and M30 are killed as before. M39 to M45 were drawn on the
same-line logic and run against it with ``make mutants MUTANTS='M39 M40 M41 M42 M43 M44 M45'``. M39
and M40 are killed by ``slice_elect_late``, M41 and M44 by ``slice_handover_chain``. M42 survives
``slice_handover_agent``, M43 survives ``slice_handover_chain`` and M45 survives
``slice_yield_skip_ahead``. The other rows were not run again on the current RTL, and their
results are those of their last runs. After the same-line logic was merged, the line numbers of
M06 to M08, M12, M13 and M30 were moved to the new places of their unchanged lines, found by a line
diff against the commit before the merge, and every row is now located at its recorded line. M12, M13 and M30 were then run on the merged RTL with ``make mutants MUTANTS='M12 M13 M30'`` and
are killed: M12 by ``slice_stale_own`` after ``slice_same_line`` passed, M13 by ``slice_random_1``
at the slice testbench's cycle watchdog, and M30 by ``slice_elect_age``. M06 to M08 have not been
run on the merged RTL.

After ``slice_same_line``, ``slice_yield_read`` and ``slice_no_ping_pong`` were brought onto the
current same-line rules, M11, M12 and M14 were run again with ``make mutants MUTANTS='M11 M12
M14'``. The unmutated copy passed ``slice_same_line`` and ``slice_stale_own``. M11 and M14 are
killed by ``slice_same_line`` at the testbench's check that a line has at most one outbound snoop
outstanding, and M12 by ``slice_stale_own`` at the memory master's assertion on speculative reads,
after ``slice_same_line`` passed. The chain check of ``slice_same_line`` fails under M41 (every
write of the chain took its own snoop), and ``slice_yield_read`` and ``slice_no_ping_pong`` fail
their wait bounds under M40, each applied by hand to a copy of the repository outside the table's
runs.

Three slice tests were written for the survivors M42, M43 and M45 and added as second tests of
their rows, and the rows were run with ``make mutants MUTANTS='M42 M43 M45'``. M43 moves the fast
snoop issue of a read that is activated in the cycle another line's election passes its hold, so
the read's tracker both takes the fast path and waits to issue the same SR again.
``slice_handover_fast_read`` sends its read at every cycle around such a pass and kills it at the
snoop unit's assertion that a tracker never has two snoops. M42 turns the inbound busy check of the
election into a check for snoops to other lines. Its first effect, a handover taken while a snoop
to the line is still queued, was not shown. With the mutant every snoop that reached the slice
before the holding write's B still stopped the handover, which the table's other conditions (the
snoop in the second lookup stage, and its wait on the holder) account for. The second effect is a
handover refused because an inbound snoop to another line is waiting, which costs the next write a
snoop that the handover rules do not allow. A second part of ``slice_handover_queued`` builds that
case, and with it ``make mutants MUTANTS='M42'`` kills M42. M45 is not equivalent.
With every write tracker busy the next free write tracker index is 0, so the admission of a read
clears the seen-read flag of a live write, which then owns its line without marking the reads
fetched ahead of their ordering points. ``slice_seen_full`` places the line's write in write tracker
0, holds its SI while every write tracker fills up and admits reads, and with the mutant the
watched read returns data older than its ordering point. The first version of the test let another
port's write take tracker 0 and did not kill M45, and the corrected test was run again with
``make mutants MUTANTS='M45'``.

Coverage
========

``make coverage`` builds every testbench again in its own folder (``$(BUILD)/cov``) with
Verilator's line and user coverage, runs the test list there (``TESTS='<glob> ...'`` for a subset)
and gives every test its own coverage data file. ``dv/coverage_report.py`` then merges the files
with ``verilator_coverage``, writes the annotated source (``$(BUILD)/cov/coverage/annotated``) and
a report (``$(BUILD)/cov/coverage/report.txt``) with the line figure of every file of ``rtl/``, its
branch points, every cover point not hit, every RTL line not reached and every branch arm not
taken, with the instances that missed it. The figures come from the
coverage data file alone, because ``get_coverage()`` returns 0 under Verilator. The target fails
when no data file can be read, when the RTL line or branch figure is below 90%, or when a cover
point is not hit. A test that stops at ``$fatal`` writes no data file, and the report names every test that has
a log but no data.

A line of ``rtl/`` counts when a line or branch coverage point of Verilator spans it, and it is hit
when that point was reached in any instance. Lines are excluded as follows, and the report lists the
excluded ranges of every file.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Excluded
     - Reason
   * - every line between ```ifndef SYNTHESIS`` and its ```endif``
     - Assertion code. It is not synthesized, and a failing assertion fails the test.

Cover points
------------

The cover points are covergroups in ``dv/tb/bhm_tb_cover.sv``, which is bound once into the
top-level testbench in the coverage build only. The request kind, the answers and the interrupts
are taken at the block's ports. The rest are read from inside the design by hierarchical reference,
as the table says.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Group
     - Bins
     - Observed at
   * - ``cg_request``
     - SR, SRI and SI crossed with MISS, CLEAN and MODIFIED and with the port mode (strict, RO
       honoured, RO and IDO honoured), 27 bins
     - the first answer to a live outbound snoop at the fabric ports. The mode is the one
       programmed for the port of the snoop's tracker (tracker table and mode register, by
       hierarchical reference).
   * - ``cg_nonsnooped``
     - read and write crossed with the port mode, 6 bins
     - allocation of a tracker that skips its snoop (tracker table, hierarchical)
   * - ``cg_error``
     - the 13 error codes, among them every fault kind of use case 4
     - error events accepted by bhm_err (hierarchical)
   * - ``cg_inbound``
     - the holder of the line at the inbound lookup crossed with READ and INVALIDATE, 20 bins
     - second stage of the inbound lookup in bhm_trk and the holder's tracker state (hierarchical)
   * - ``cg_answer``
     - MISS and RELEASED crossed with READ and INVALIDATE, 4 bins
     - the fabric ports
   * - ``cg_event``
     - release, yield, hand-over of a line to its waiters, refetch, replay, quarantine, inbound
       stall, and the rising edge of each interrupt
     - the slices' counter events, the yield requests and the hand-over flags of bhm_trk
       (hierarchical), the interrupt outputs
   * - ``cg_counter``
     - an increment of each of the 41 performance counters
     - the increments of bhm_csr_cnt (hierarchical)

The holder bins follow the rows of the inbound snoop answer table of the interface specification:
``none`` (no active request), ``unissued`` (active request that has not issued its snoop),
``snoop`` (outbound snoop outstanding), ``read_done`` (read whose snoop is answered or skipped),
``read_refresh``, ``write_nosnoop``, ``write_owned`` (owned write, committed or not, which asks
for a release), ``write_failed``, ``quarantine``, and ``other`` for any further tracker state. The
table's distinction between an owned write before and after its commit is made in bhm_own and is
not separated by these bins. The inbound stall is the event of the stall counter (an inbound snoop
that is not answered at once), which includes the stall on the line at the commit head without
separating it. The hand-over bin counts a tracker that leaves its line to its waiters. The
ownership handover from write to write without a snoop has no bin of its own.

Random draws in the two builds
------------------------------

Under Verilator, ``$urandom`` in a process without a process object of its own draws from one
generator shared by the simulation thread. Only the test sequence and the processes it forks have
such an object. The always blocks of the fabric model, the home node models and the AXI masters,
and the initial blocks of the eight CPU agents, therefore drew from the shared generator in the
order in which the scheduler ran them. That order follows Verilator's ordering of the generated
code, which changes when the cover points are bound in and the coverage counters are added, so the
coverage build ran other fabric, agent and memory traffic than ``make test`` at the same seed. A
trace (``+trace``) of ``top_fabric_poison_fatal_one_line`` in the two builds of the testbench
before the change shows it: at cycle 111 the builds log the AR of port 1 and the AW of port 2 in
opposite order, and the first inbound snoop of an agent comes at cycle 121 in one build and at
cycle 134 in the other. The random initial state takes no part, because Verilator derives the
initial value of every variable from the seed and the variable's own scope and name.

The models now draw from generators of their own (``bhm_tb_rng`` in the testbench package, one
per model instance and agent), seeded from ``+seed`` and a fixed stream number. The test sequence keeps its own generator, so
where it does not wait on the traffic it draws the same bursts as before (the four bursts of
``top_fabric_poison_fatal_one_line`` are logged at the same cycles). Every random test's fabric,
agent and memory traffic at a given seed differs from that before the change, so the results of earlier runs (the
Regression tables among them) were drawn with the old streams and cannot be repeated with this
testbench.

Both builds of this testbench give the same run at one seed. ``top_fabric_random_faults``,
``top_uc4_strict`` and ``top_fabric_poison_fatal_one_line`` were run in both (``make test`` and
``make coverage`` with ``TESTS`` naming the three) and their logs are the same except for the
command line and the run time. Traced, ``top_fabric_poison_fatal_one_line`` logs the same events
in both builds, and only the order of the lines within cycle 111 differs. The three pass in both
builds, with the longest request at 1,770 cycles in ``top_fabric_random_faults`` and 1,834 cycles
in ``top_uc4_strict`` (bound 2,512). The other tests were compared only through the pass or fail
of the coverage run below, and ``make test`` was not run again on the whole list.

The two failures of the coverage build before the change came from its other traffic:

* ``top_fabric_poison_fatal_one_line`` queues one poison fault on slice 1, which fits only a
  MODIFIED answer. In the coverage build the agents' stores fell differently, the SR of the line at
  cycle 411 was answered CLEAN where ``make test``'s build answered MODIFIED, and no later snoop of
  the line came within the 4,000 cycles that the test waits for its directed faults. The check
  failed without a fault of the design. The test depends on an agent store making the line
  MODIFIED before a snoop of slice 1, and at another seed it can fail the same way.
* ``top_fabric_random_faults`` stopped at the request watchdog at cycle 3,072 on the RTL of the
  previous round: port 3's read (ID 4, address 0x100018c0, accepted at cycle 369) and three other
  reads had no response after 2,512 cycles, and the longest completed request took 2,698 cycles.
  That traffic cannot be drawn again with this testbench, and the run was not traced. The same
  test at ten times its length stopped at the request watchdog at every seed of ``make regress``
  (see Regression).

Results
-------

The landed RTL was measured with the testbench described above. At the load of the machine the
build of the coverage testbench alone took about an hour with optimization, so it was built again
with ``SIM_OPT=-O0`` (the C++ of the models without optimization, which shortens the build and does
not change what is simulated), and the list was run in parts into the one build folder, in this
order::

   make coverage JOBS=2 SIM_OPT=-O0 TESTS='top_fabric_poison_fatal_one_line top_fabric_random_faults top_uc4_strict'
   make coverage JOBS=2 SIM_OPT=-O0 TESTS='csr_* dat_* mem_* ord_* port_* snp_* slice_* trk_*'
   make coverage JOBS=2 SIM_OPT=-O0 TESTS='<the other top-level tests of dv/tb/tests.txt>'

The last part, with the last 25 of its tests run beside it by ``dv/run_tests.py --jobs 1
--coverage``, was stopped when the time for the run ran out, and ``dv/coverage_report.py --build
build/cov`` (the report step of ``make coverage``) then merged every data file present. The figures
below are therefore those of a part of the list, not of the whole list, and the target as a whole
was not run to its end. Of the 225 tests of the list, 175 ran: the 119 unit tests of the csr, dat,
mem, ord, port, snp and trk folders and 56 top-level tests. 174 passed and wrote a data file.
``top_c4_yield_quarantine_chain`` failed at the request watchdog at cycle 2,304, as the README's
known issues describe it, and wrote none. Not run were the 7 crossbar unit tests (``xbar_*``), the 7
tests of the testbench against the loopback bridge (``env_loop_*``, which reach no RTL) and 36
top-level tests: ``top_random_strict``, ``top_random_ro``, ``top_random_ro_ido``,
``top_random_calm``, ``top_memory_errors``, the seven ``top_uc4_*`` tests other than
``top_uc4_strict``, ``top_perf_write_rate``, ``top_perf_read_latency``,
``top_fabric_contended_faults``, ``top_fabric_window_answers``, ``top_fabric_window_directed``,
``top_fabric_poison_forward``, ``top_fabric_poison_fatal``, ``top_r2_writeback_race``,
``top_poison_stale_fetch``, ``top_poison_fatal_clean_bytes``, ``top_ido_read_write_tail_wrap``,
``top_bound_read_nonhead_owner``, ``top_bound_four_ports_two_lines``, ``top_occ_reads_memory_held``,
``top_m6_successor_behind_queued_answer``, ``top_c4_yield_no_snoop``,
``top_h2_inbound_around_yield``, ``top_isnp_miss_stream``, ``top_inbound_failed_write``,
``top_inbound_failed_writeback``, ``top_inbound_nonsnooped_write``, ``top_inbound_quarantine_read``,
``top_ro_si_clean`` and ``top_h3_quarantine_end``. ``top_random_strict``, ``top_random_ro`` and
``top_m6_successor_behind_queued_answer`` were running when the run was stopped.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measured with ``make coverage`` in parts, as above
     - Result
     - Target
     - Status
   * - RTL lines, assertion code excluded
     - 3,591 of 3,602 (99.7%)
     - 90%
     - met
   * - RTL branch points, assertion code excluded
     - 5,689 of 5,942 (95.7%)
     - 90%
     - met
   * - cover points of ``dv/tb/bhm_tb_cover.sv``
     - 146 of 150 bins
     - every bin
     - not met in this part of the list

The four bins not hit are the holder ``write_nosnoop`` of ``cg_inbound`` (its point and its two
crosses with READ and INVALIDATE) and a partial write answered CLEAN in the RO and IDO mode of
``cg_request``. The directed test written for the ``write_nosnoop`` bins
(``top_inbound_nonsnooped_write``) and the tests of the RO and IDO mode with random traffic
(``top_uc4_ro_ido``, ``top_random_ro_ido``) did not run.

Branch points are counted once for every place where a testbench instantiates the module, with
the copies of a generate loop counted as one where Verilator names them so, and once for every copy
that a parameter makes distinct (the slices of bhm_mem and bhm_snp, for example). Lines are counted
once for the module. Per file:

.. list-table::
   :header-rows: 1
   :widths: 30 18 10 18 10

   * - File
     - Lines
     - %
     - Branch points
     - %
   * - ``bhm_csr.sv``
     - 187 of 188
     - 99.5
     - 74 of 76
     - 97.4
   * - ``bhm_csr_cnt.sv``
     - 69 of 69
     - 100.0
     - 6 of 8
     - 75.0
   * - ``bhm_dat.sv``
     - 288 of 288
     - 100.0
     - 430 of 430
     - 100.0
   * - ``bhm_err.sv``
     - 44 of 44
     - 100.0
     - 44 of 44
     - 100.0
   * - ``bhm_fifo.sv``
     - 16 of 16
     - 100.0
     - 480 of 490
     - 98.0
   * - ``bhm_mem.sv``
     - 115 of 115
     - 100.0
     - 311 of 336
     - 92.6
   * - ``bhm_mem_ramq.sv``
     - 12 of 12
     - 100.0
     - 66 of 84
     - 78.6
   * - ``bhm_ord.sv``
     - 189 of 189
     - 100.0
     - 181 of 190
     - 95.3
   * - ``bhm_ord_first.sv``
     - 11 of 11
     - 100.0
     - 14 of 14
     - 100.0
   * - ``bhm_ord_pick.sv``
     - 26 of 26
     - 100.0
     - 30 of 30
     - 100.0
   * - ``bhm_ord_select.sv``
     - 5 of 5
     - 100.0
     - none
     - -
   * - ``bhm_own.sv``
     - 286 of 286
     - 100.0
     - 616 of 624
     - 98.7
   * - ``bhm_own_buf.sv``
     - 157 of 164
     - 95.7
     - 140 of 162
     - 86.4
   * - ``bhm_own_cpl.sv``
     - 15 of 15
     - 100.0
     - 12 of 12
     - 100.0
   * - ``bhm_own_isnp.sv``
     - 98 of 98
     - 100.0
     - 82 of 84
     - 97.6
   * - ``bhm_port.sv``
     - 24 of 24
     - 100.0
     - 49 of 50
     - 98.0
   * - ``bhm_port_ar.sv``
     - 192 of 192
     - 100.0
     - 300 of 300
     - 100.0
   * - ``bhm_port_aw.sv``
     - 90 of 90
     - 100.0
     - 140 of 140
     - 100.0
   * - ``bhm_port_b.sv``
     - 88 of 88
     - 100.0
     - 215 of 220
     - 97.7
   * - ``bhm_port_r.sv``
     - 38 of 38
     - 100.0
     - 36 of 36
     - 100.0
   * - ``bhm_port_w.sv``
     - 90 of 90
     - 100.0
     - 137 of 150
     - 91.3
   * - ``bhm_ram_1r1w.sv``
     - 6 of 6
     - 100.0
     - 95 of 100
     - 95.0
   * - ``bhm_rr_arb.sv``
     - 31 of 31
     - 100.0
     - 177 of 190
     - 93.2
   * - ``bhm_slice.sv``
     - 24 of 24
     - 100.0
     - 41 of 48
     - 85.4
   * - ``bhm_snp.sv``
     - 230 of 230
     - 100.0
     - 676 of 728
     - 92.9
   * - ``bhm_snp_out.sv``
     - 57 of 57
     - 100.0
     - 149 of 154
     - 96.8
   * - ``bhm_snp_resq.sv``
     - 22 of 22
     - 100.0
     - 40 of 40
     - 100.0
   * - ``bhm_snp_tmr.sv``
     - 65 of 65
     - 100.0
     - 68 of 72
     - 94.4
   * - ``bhm_trk.sv``
     - 5 of 5
     - 100.0
     - 12 of 12
     - 100.0
   * - ``bhm_trk_adm.sv``
     - 95 of 95
     - 100.0
     - 78 of 78
     - 100.0
   * - ``bhm_trk_cam.sv``
     - 23 of 23
     - 100.0
     - 24 of 24
     - 100.0
   * - ``bhm_trk_elect.sv``
     - 48 of 48
     - 100.0
     - 45 of 60
     - 75.0
   * - ``bhm_trk_iss.sv``
     - 58 of 58
     - 100.0
     - 91 of 96
     - 94.8
   * - ``bhm_trk_quota.sv``
     - 51 of 51
     - 100.0
     - 40 of 40
     - 100.0
   * - ``bhm_trk_rdret.sv``
     - 80 of 80
     - 100.0
     - 168 of 168
     - 100.0
   * - ``bhm_trk_srch.sv``
     - 113 of 113
     - 100.0
     - 144 of 144
     - 100.0
   * - ``bhm_trk_tbl.sv``
     - 478 of 481
     - 99.4
     - 382 of 408
     - 93.6
   * - ``bhm_trk_yield.sv``
     - 45 of 45
     - 100.0
     - 48 of 48
     - 100.0
   * - ``bhm_win.sv``
     - 17 of 17
     - 100.0
     - 8 of 8
     - 100.0
   * - ``bhm_xbar.sv``
     - 80 of 80
     - 100.0
     - 19 of 20
     - 95.0
   * - ``bhm_xbar_route.sv``
     - 23 of 23
     - 100.0
     - 21 of 24
     - 87.5

The 11 RTL lines not reached are listed below. The descriptions come from a reading of the code in
an earlier round, matched by the line numbers and the shape of each block, and were not checked
against the landed code, because the RTL bodies are not read for verification. No test was written for them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lines
     - What they do (from the earlier reading)
   * - ``bhm_csr.sv`` 390
     - the empty default arm of the register write decode
   * - ``bhm_own_buf.sv`` 267, 268
     - a pull answer in the skid register that stays there for another cycle, because the output
       register is still occupied
   * - ``bhm_own_buf.sv`` 391 to 393, 397, 398
     - the skid register of the memory write output, filled when a new write arrives while the
       output is stalled and drained from there
   * - ``bhm_trk_tbl.sv`` 521 to 523
     - a read waiting for its memory data that still holds its line's token when the data
       arrives, and hands the line to its waiters then (lines 506 to 508 in the earlier reading)

The 253 branch points not reached are listed one by one at the end of
``$(BUILD)/cov/coverage/report.txt``, each with its arm, the number of places that missed it of all
that hold it, and those places by instance name. They fall into four groups by where they were
missed. The group says where a test could reach the arm. Why an arm is not taken inside its module
was not analysed, because that needs the RTL body, and no exclusion was added.

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Group
     - Points
     - Files, points and lines
     - Reason and whether a test can reach it
   * - Missed in every place
     - 50
     - ``bhm_csr_cnt.sv`` 2 (line 128); ``bhm_ord.sv`` 5 (line 183); ``bhm_own_buf.sv`` 12 (lines 264, 391, 397); ``bhm_trk_elect.sv`` 15 (lines 50, 51, 52, 53, 54); ``bhm_trk_iss.sv`` 3 (line 193); ``bhm_trk_tbl.sv`` 9 (lines 159, 521, 622); ``bhm_xbar.sv`` 1 (line 437); ``bhm_xbar_route.sv`` 3 (line 129)
     - No test in any testbench takes the arm. Whether it can be taken at all is open and needs the
       designer's reading. The bhm_own_buf and bhm_trk_tbl arms are those of the unreached lines
       above. The crossbar arms were measured at the top level only, because the crossbar unit
       tests did not run.
   * - Missed only in a unit testbench
     - 66
     - ``bhm_fifo.sv`` 1 (line 30); ``bhm_mem.sv`` 11 (lines 274, 281, 467, 507, 616, 621); ``bhm_own.sv`` 5 (lines 576, 607, 619, 715); ``bhm_own_buf.sv`` 9 (lines 358, 408, 410, 414); ``bhm_own_isnp.sv`` 2 (lines 164, 233); ``bhm_ram_1r1w.sv`` 5 (lines 28, 34); ``bhm_slice.sv`` 2 (lines 419, 432); ``bhm_snp.sv`` 10 (lines 262, 300, 315, 393, 394, 440, 477, 491, 624, 627); ``bhm_snp_out.sv`` 5 (lines 172, 233, 235); ``bhm_snp_tmr.sv`` 2 (line 111); ``bhm_trk_tbl.sv`` 14 (lines 504, 547, 557, 591, 601, 604, 612, 613, 661, 685, 713)
     - The top-level tests take the arm, and the unit testbench (mostly the slice testbench, full
       and reduced) does not drive that case. A unit test can reach it, because the same logic is
       reached at the top. No test was added for it.
   * - Missed in some copies of the top level
     - 73
     - ``bhm_fifo.sv`` 9 (lines 26, 45, 46); ``bhm_mem.sv`` 9 (line 618); ``bhm_mem_ramq.sv`` 18 (lines 98, 99); ``bhm_ord.sv`` 4 (lines 249, 392); ``bhm_own.sv`` 3 (lines 481, 554); ``bhm_port.sv`` 1 (line 341); ``bhm_port_b.sv`` 1 (line 226); ``bhm_port_w.sv`` 13 (lines 200, 201, 240, 324, 330); ``bhm_rr_arb.sv`` 13 (line 92); ``bhm_snp.sv`` 2 (line 457)
     - The arm is taken in other copies of the module at the top (another slice or port, or
       another instance of a shared FIFO, arbiter or RAM queue) but not in these. The directed
       tests place their case on one port or slice, and some queue instances are never filled by
       the tests. A test that places the case on the other copies can reach it where the copy's
       parameters allow it, which was not checked.
   * - Missed in every copy of the top level
     - 64
     - ``bhm_csr.sv`` 2 (lines 256, 303); ``bhm_mem.sv`` 5 (line 539); ``bhm_own_buf.sv`` 1 (line 260); ``bhm_port_b.sv`` 4 (line 156); ``bhm_slice.sv`` 5 (line 426); ``bhm_snp.sv`` 40 (lines 463, 465, 489, 603, 605); ``bhm_snp_tmr.sv`` 2 (line 149); ``bhm_trk_iss.sv`` 2 (lines 152, 166); ``bhm_trk_tbl.sv`` 3 (lines 479, 557)
     - A unit testbench takes the arm, but no top-level test that ran does (most of these are in
       the snoop unit). A top-level test can reach it only if the fabric, memory or port models can
       bring that input to the unit, which was not checked.

The 36 top-level tests that did not run may take some of the arms of the last three groups. In
this run no test failed in the coverage build except ``top_c4_yield_quarantine_chain``, at the
same cycle as the README's known issue gives for ``make test``. The two failures of the build before
the change are described under Random draws in the two builds.

Regression
==========

``make regress`` runs every random top-level test (the rows of ``dv/tb/tests.txt`` with
``+test=rand``, ``rand_nopressure``, ``uc4``, ``fab_random`` or ``mem_errors``) at ten times its
length over seeds 1 to 20 (``SEEDS=<n>``, ``TESTS='<glob> ...'`` for a subset). It is not part of
CI. A run takes the row's plusargs with ``+seed`` set to its seed and ``+requests`` multiplied by
ten, or ten times the test's own length where the row gives none (300 requests per port for
``rand``, 500 for ``uc4``, 150 for ``fab_random``). ``top_perf_write_rate`` runs at its own length
over seeds 1 to 5, and the read return tests (``+test=readpath``) at their own length over seeds 1
to 20. The runs are taken seed by seed, every test of the subset at seed 1 first, so a
regression stopped early has covered every test at its first seeds. The wall-clock limit of a run
is ten times that of ``make test``. Every run is printed as PASS or FAIL with its seed, followed by
the command that repeats it, which is also the first line of its log in ``$(BUILD)/tests``. With
``COVERAGE=1`` the runs use the coverage build folder and each keeps a coverage data file. The
known issues are not consulted, so a known failure fails the target.

The cycle watchdog of 200,000 cycles and the request watchdog keep their values, so a run whose
traffic outlasts 200,000 cycles fails at the cycle watchdog. A use case 4 run at ten times its
length takes about 40,000 cycles.

Use case 4
----------

The four use case 4 acceptance tests ran on the RTL before the tracker table split (whose
behaviour the split keeps, see README, Known issues), which fetches a stale read again as soon as
its ordering point has passed, and on the testbench before its per-model random generators, with::

   make regress TESTS='top_uc4_strict top_uc4_ro top_uc4_ro_ido top_uc4_fatal' SEEDS=20 JOBS=3

Every run injects exactly one fault per 100 requests (200 in its 20,032 requests), and its request
watchdog stays at the snoop timeout plus 2,000 cycles (2,512, or 2,256 for ``top_uc4_ro_ido``). On
the shared machine a run at ten times its length took 4 to 20 minutes, so the runner was stopped
after 40 runs had ended. The 40 runs that ended are seeds 1 to 10 of every test. 35 passed, and 5
failed, all of them runs of ``top_uc4_ro_ido`` (seeds 2, 4, 6, 7 and 9). The runs of seeds 11 to 20
did not end (three were started and stopped), so use case 4's long-run acceptance is not shown.

Each table gives every run that ended: its seed, its result, the longest request that completed
(as the reference model prints it at the end of the run, in cycles) and, for a failing run, the
first check that failed with the oldest request that the watchdog names. A run that stops at the
watchdog also fails, at that stop, the end-of-run checks of the requests and held CPU lines still
in flight, which follow from the stop. The request watchdog looks every 256 cycles, so a request
that completes a little over the bound between two looks is found by the test's own check of its
longest request at the end.

``top_uc4_strict``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=uc4 +modes=0 +seed=N +requests=5000``:

====  ======  ========  ============================================================
Seed  Result  Longest   First failing check (oldest request named by the watchdog)
====  ======  ========  ============================================================
1     pass    1,813
2     pass    2,003
3     pass    2,057
4     pass    1,828
5     pass    1,793
6     pass    1,915
7     pass    2,043
8     pass    2,103
9     pass    1,823
10    pass    1,782
====  ======  ========  ============================================================

``top_uc4_ro``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=uc4 +modes=1 +seed=N +requests=5000``:

====  ======  ========  ============================================================
Seed  Result  Longest   First failing check (oldest request named by the watchdog)
====  ======  ========  ============================================================
1     pass    2,051
2     pass    2,250
3     pass    1,854
4     pass    2,054
5     pass    2,077
6     pass    1,984
7     pass    2,352
8     pass    2,056
9     pass    2,270
10    pass    2,055
====  ======  ========  ============================================================

``top_uc4_ro_ido``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=uc4 +modes=2 +timeout=256 +seed=N +requests=5000``:

====  ======  ========  ============================================================
Seed  Result  Longest   First failing check (oldest request named by the watchdog)
====  ======  ========  ============================================================
1     pass    2,043
2     fail    2,177     request watchdog at 2,816: port 2 read, ID 3, 0x200006c0, accepted at 492
3     pass    1,987
4     fail    2,334     longest-request check at the end, cycle 33,713: port 1 read, ID 1, 0x20000000, accepted at 16,081
5     pass    1,824
6     fail    2,265     longest-request check at the end, cycle 33,951: port 3 read, ID 2, 0x10000040, accepted at 7,102
7     fail    2,230     request watchdog at 2,816: port 1 read, ID 4, 0x20000dc0, accepted at 326
8     pass    2,215
9     fail    2,257     request watchdog at 4,608: port 2 read, ID 5, 0x20000280, accepted at 2,339
10    pass    1,864
====  ======  ========  ============================================================

``top_uc4_fatal``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=uc4 +modes=1 +fatal +seed=N +requests=5000``:

====  ======  ========  ============================================================
Seed  Result  Longest   First failing check (oldest request named by the watchdog)
====  ======  ========  ============================================================
1     pass    2,148
2     pass    2,019
3     pass    2,246
4     pass    1,832
5     pass    2,046
6     pass    1,845
7     pass    2,309
8     pass    1,702
9     pass    2,116
10    pass    2,184
====  ======  ========  ============================================================

Every failure is in ``top_uc4_ro_ido``, whose bound is 2,256 cycles at its timeout of 256. Each
was traced from the testbench side, with ``+trace`` on the same build (the port, fabric and
memory events at the top's ports, which repeat the run exactly) and with the request trace that
the testbench prints when the watchdog fires. A snoop tag is {generation, tracker}, so the trace
shows which tracker snooped a line again.

.. list-table:: Traced failures
   :header-rows: 1
   :widths: 16 28 56

   * - Run
     - Request over the bound
     - What it waited for
   * - ``top_uc4_ro_ido``, seed 2
     - port 2 (RO) read, ID 3, 0x200006c0 (non-snooped, lines 0x80001b to 0x80001d), accepted at
       492, open after 2,324 cycles at 2,816, and the read of ID 3 at 0x1000d580 accepted at 511
       behind it
     - The directed late-answer fault takes an SR of line 0x4003c1 (slice 0) at cycle 129 and
       answers it at 669, after the timeout. Port 1's full-line write of 0x1000f000 (accepted at
       127) and port 2's write of 0x1000f056 (lines 0x4003c1 and 0x4003c2, RO clear, accepted at
       142) wait for the quarantine. Port 1's SI of the line goes out at 1,167 and its line reaches
       memory at 1,236, and port 2's write then takes the line by handover, writes it at 1,257 and
       has its B at 1,285. Port 2's later writes without RO complete behind it, so the ordering
       points of its reads of ID 3 accepted from 150 to 511 pass by 1,287 to 1,485 at the latest.
       Those nine reads (26 lines) then return one line at a time: the lines of the read of 150 at
       1,716, 1,764, 1,829 and 1,881, and the reads of 191, 298, 325, 397, 413 and 465 complete at
       1,883, 1,979, 2,223, 2,244, 2,298 and 2,642. Line 0x4002b4 of the read of 465 takes an
       inbound INVALIDATE at 2,337, is snooped again by the read's own tracker at 2,393 (MODIFIED,
       refresh written at 2,465) and returns at 2,624. The non-snooped reads of 325 and 492 give
       their first beat 178 and 136 cycles after the read ahead of them in ID 3, about one memory
       round trip, although their ordering points had passed about 600 and 1,160 cycles before their
       turn.
   * - ``top_uc4_ro_ido``, seed 7
     - port 1 (RO_IDO) read, ID 4, 0x20000dc0 (non-snooped, lines 0x800037 to 0x80003a), accepted at
       326, open after 2,490 cycles at 2,816, and three reads of ID 4 behind it
     - The directed missing-answer fault takes an SR of line 0x400008 (slice 3) at cycle 128. Port
       1's write of 0x10000200 (lines 0x400008 to 0x40000a, RO and IDO clear), accepted at 121,
       waits for the quarantine, issues its SRI at 1,166 and has its B at 1,259, and port 1's later
       writes without RO or IDO complete behind it. The ordering points of port 1's reads of ID 4
       accepted from 217 to 464 pass by 1,348 to 1,517. Those reads return at 1,734, 1,809, 1,823,
       2,274 and 2,545 (the 8-line read of 284 returns its lines from 1,899 to 2,274). The request
       becomes the oldest of ID 4 at 2,545 and returns three of its four lines at 2,571, 2,686 and
       2,790.
   * - ``top_uc4_ro_ido``, seed 4
     - port 1 (RO_IDO) read, ID 1, 0x20000000 (non-snooped, lines 0x800000 to 0x800003, RO set, IDO
       clear), accepted at 16,081, returned at 18,415 (2,334 cycles), found by the test's check at
       its end (cycle 33,713)
     - No fault delays its ordering point: every older write of port 1 has its B by 16,362. Port 1
       accepts 73 reads of ID 1 from cycle 11,000 to 18,000 (one every 96 cycles), and they return
       in AR order. A read spends a median 69 and a mean 115 cycles (up to 603) as the oldest open
       read of ID 1 before its last beat, longer on average than the gap between arrivals, so the
       queue of ID 1 grows from about 11,900 and the reads accepted from 13,000 wait 1,013 to 2,334
       cycles, almost all of it behind older reads of their ID. The request becomes the oldest of ID
       1 at 18,015 and returns its lines at 18,210, 18,265, 18,290 and 18,415, the first 195 cycles
       later, although its ordering point had passed about 1,650 cycles before. Port 1's R channel
       carries 780 beats in the 2,500 cycles from 16,000, so it is not the limit. Other IDs with as
       many reads in that window reach 1,338 to 2,046 cycles (port 3, ID 5).
   * - ``top_uc4_ro_ido``, seed 6
     - port 3 (RO_IDO) read, ID 2, 0x10000040 (line 0x400001), accepted at 7,102, returned at 9,367
       (2,265 cycles), found by the test's check at its end (cycle 33,951)
     - No fault delays its ordering point: every older write of port 3 has its B by 7,369. Port 3's
       reads of ID 2 accepted from cycle 4,500 to 7,240 wait 952 to 2,265 cycles, almost all of it
       behind older reads of their ID. The read ahead of it, the non-snooped 0x20000740 (4 lines)
       accepted at 6,958, becomes the oldest of ID 2 at 8,612 and returns its lines at 8,651, 8,768,
       8,978 and 9,177. Line 0x400001 of the request takes an inbound INVALIDATE at 8,239, about 870
       cycles after its ordering point, and the request's first beat comes at 9,366, 174 cycles
       after it becomes the oldest of ID 2 at 9,192. Its own tracker issues no SR of the line after
       its first fetch at 7,114.
   * - ``top_uc4_ro_ido``, seed 9
     - port 2 (RO) read, ID 5, 0x20000280 (non-snooped, line 0x80000a), accepted at 2,339, open
       after 2,269 cycles at 4,608
     - No fault delays its ordering point: every older write of port 2 has its B by 2,564. Port 2's
       reads of ID 5 accepted from 1,302 wait 1,614 to 2,257 cycles (the read of 2,253 completed at
       4,510 after 2,257 cycles), almost all of it behind older reads of their ID, which return one
       after another from 2,916 on. The request becomes the oldest of ID 5 at 4,558 and has given no
       beat by 4,608. This run was traced only this far.

Across the run of seed 4, a read that waited 500 cycles or more before it became the oldest of its
ID gave its first beat a median 19 cycles later when coherent (90th percentile 80) and 53 cycles
later when non-snooped (90th percentile 144).

The case, from the interface specification's point of view:

- Stimulus: several reads of one port and AXI ID outstanding at once (a busy ID sees a read
  about every 100 cycles in these tests), held behind a write of their port that waits for a
  quarantine (seeds 2 and 7), or only by the ordinary traffic of use case 4 (seeds 4, 6 and 9).
  Every run kept the conditions of the bound: 200 faults in 20,032 requests, outbound snoops
  answered within 62 cycles, memory R 160 cycles after AR, and eight agents over 1,024 lines.
- Expected: every request completes within the snoop timeout plus 2,000 cycles, 2,256 at the
  timeout of 256 (interface specification, Requests that meet, Completion bound).
- Seen: reads of one ID are returned one after another, and a read that reaches the head of its
  ID can still take about a memory round trip per line there, although its ordering point passed
  long before. This is seen for non-snooped reads that were issued before their ordering point
  and for a read whose watch fired after its ordering point (seed 6), so the fetch again at once
  is not seen at the ports in those cases. The wait of a read is then the sum of such turns for
  every older read of its ID. Whether a read was fetched again at its turn or waited for another
  reason inside the slice cannot be told at the ports.

Before the early refetch the same 80 runs were made on the earlier RTL (``nice -n 10 make regress
JOBS=2 SEEDS=20`` with the same tests, finished run by run with the runner's own run function), and
4 passed (``top_uc4_strict`` at seed 6, ``top_uc4_ro`` at seed 9, ``top_uc4_ro_ido`` at seed 13
and ``top_uc4_fatal`` at seed 10). 72 stopped at the request watchdog on a read, three failed only
the test's own check of the longest request (2,575 to 2,641 cycles against 2,512) and one at a
reference model error. Every traced failure showed one case: a late or missing answer keeps a line
in quarantine for about 1,040 cycles, a write of the port waits for it at its commit head, and the
port's reads of one ID, fetched long before their ordering point and made stale while they wait,
were fetched again one after another at their turn to be returned. The early refetch was made for
that case. The passes of ``top_uc4_strict`` at seeds 1 to 3 measured after it (longest requests
1,716, 1,919 and 2,201 cycles) came from the earlier version of the test, which injected one fault
per 75 or 76 requests on its own schedule, so they are not runs of the acceptance test.

``top_uc4_ro_ido`` at seed 8 stopped at a reference model error at cycle 6,267 on the earlier RTL.
Port 1 (RO_IDO) wrote 0x10007ed3 (ID 13, lines 0x4001fb to 0x4001ff, RO and IDO clear, requester
class 7) at cycle 5,697, then 0x10002800 (ID 2, RO and IDO clear, class 0) at 5,707 with a
misplaced WLAST, and the non-snooped 0x200003c0 (ID 2, IDO set, class 0) at 5,821. The burst of
5,707 was aborted line by line, so its lines were counted at their aborts (interface specification,
Ordering), the write of 5,821 then waited for no older write of its class, and its first line
reached memory at 6,243. Line 0x4001fe of the write of 5,697 was owned and not committed, and an
inbound READ at 6,256 was answered RELEASED at 6,266 without a write-back, as the specification
requires for a granted release. The model carried the aborted burst's order on to every older write
of the port and so required the write of 5,697 to be visible, which the specification does not. The
model now carries the order of a line only while the line can land, and the run then stops at the
request watchdog at cycle 6,656 (a port 2 read of ID 5 at 0x10008580, accepted at 4,206). On the current RTL the run of seed 8 passes (see the table above).

The same four tests ran again on the design with the tracker table split and the testbench with
its per-model random generators, so with other traffic at each seed, at seeds 1 to 5::

   make regress TESTS='top_uc4_strict top_uc4_ro top_uc4_ro_ido top_uc4_fatal' SEEDS=5 JOBS=3

18 of the 20 runs passed. ``top_uc4_ro_ido`` failed at seeds 1 and 2, each at the test's check of
its longest request at the end of the run (2,271 and 2,298 cycles against 2,256). These two runs
were not traced.

====================  ======================================  =====================================
Test                  Longest request, seeds 1 to 5            Result
====================  ======================================  =====================================
``top_uc4_strict``    2,040, 2,164, 1,821, 1,784, 1,763         pass at every seed (bound 2,512)
``top_uc4_ro``        2,194, 2,205, 1,887, 2,303, 1,852         pass at every seed (bound 2,512)
``top_uc4_ro_ido``    2,271, 2,298, 2,030, 1,989, 2,169         fail at seeds 1 and 2 (bound 2,256)
``top_uc4_fatal``     2,178, 2,263, 2,236, 2,223, 1,807         pass at every seed (bound 2,512)
====================  ======================================  =====================================

Write rate
----------

``top_perf_write_rate`` ran at seeds 1 to 5 on the current RTL with::

   make regress TESTS='top_perf_write_rate' SEEDS=5 JOBS=2

beside the use case 4 regression, two of whose runs were held stopped meanwhile so that no more than
three runs went at a time. Every port must accept at least 0.76 lines per cycle over the 20,000
measured cycles (use case 1). Every seed passes. The lowest figure is 0.764 (port 1, seed 5), so the
margin depends on the seed.

.. list-table::
   :header-rows: 1
   :widths: 10 50 20 20

   * - Seed
     - Lines per cycle, ports 0 to 3
     - Longest inbound answer (cycles)
     - Result
   * - 1
     - 0.796, 0.798, 0.815, 0.804
     - 60
     - pass
   * - 2
     - 0.827, 0.831, 0.829, 0.848
     - 60
     - pass
   * - 3
     - 0.805, 0.815, 0.805, 0.818
     - 59
     - pass
   * - 4
     - 0.866, 0.891, 0.883, 0.873
     - 60
     - pass
   * - 5
     - 0.805, 0.764, 0.812, 0.798
     - 60
     - pass

The figures are the same as those measured at these seeds on the RTL before the early refetch.

Random traffic and fabric fault rows
------------------------------------

The twelve rows outside the use case 4 tests (``top_random_strict``, ``top_random_ro``,
``top_random_ro_ido``, ``top_random_calm``, ``top_memory_errors``, the six ``fab_random`` rows
``top_fabric_contended_faults``, ``top_fabric_window_answers``, ``top_fabric_poison_forward``,
``top_fabric_poison_fatal``, ``top_fabric_poison_fatal_one_line`` and ``top_fabric_random_faults``,
and ``top_uc4_contended``) were run on one build of an earlier RTL and testbench, beside ``make
coverage``, with these commands, and were not run again on the current RTL::

   nice -n 15 make regress JOBS=1 SEEDS=20 TESTS='top_random_strict top_random_ro top_random_ro_ido top_random_calm top_memory_errors top_fabric_contended_faults top_fabric_window_answers top_fabric_poison_forward top_fabric_poison_fatal top_fabric_poison_fatal_one_line'
   nice -n 15 make regress JOBS=1 SEEDS=20 TESTS='top_fabric_random_faults top_uc4_contended'

The second command was started once ``make coverage`` had ended, so that two runs went at a time
from then on. Both used the reference model as it was before the tracking of held CPU lines (see
Fabric faults), because their build was made before that change. All 240 runs ended, and every one
failed on the completion bound: 239 at the request watchdog, and one (``top_uc4_contended``, seed 2)
at the test's own check of its longest request at its end. None failed on a model data check, an
assertion or an inbound answer. ``top_fabric_random_faults`` and ``top_uc4_contended`` pass at their
normal length in ``make test``, and every one of their longer runs still misses the bound.

Each table gives every run of a row that ended: its seed, its result, the longest request that
completed (as the reference model prints it at the end of the run, in cycles) and the first check
that failed, with the first request that the watchdog names. The command above each table, with N
the seed, repeats a run, and it is also the first line of the run's log in ``$(BUILD)/tests``.
No bound was raised and no check was switched off.

``top_random_strict``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=rand +modes=0 +seed=N +requests=2500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,611     request watchdog at 2,816: port 2 write, ID 2, 0x10000080, accepted at 284
2     fail    2,596     request watchdog at 2,816: port 2 read, ID 7, 0x10000940, accepted at 272
3     fail    2,622     request watchdog at 2,816: port 2 read, ID 4, 0x1000030c, accepted at 299
4     fail    2,623     request watchdog at 2,816: port 0 write, ID 0, 0x10000340, accepted at 300
5     fail    2,601     request watchdog at 2,816: port 0 read, ID 68, 0x10000100, accepted at 283
6     fail    2,618     request watchdog at 2,816: port 0 read, ID 2, 0x10000b80, accepted at 285
7     fail    2,594     request watchdog at 2,816: port 3 read, ID 3, 0x10000b40, accepted at 303
8     fail    2,587     request watchdog at 2,816: port 3 read, ID 113, 0x1000088e, accepted at 303
9     fail    2,606     request watchdog at 2,816: port 0 read, ID 178, 0x100004a4, accepted at 303
10    fail    2,588     request watchdog at 2,816: port 0 read, ID 4, 0x10000500, accepted at 302
11    fail    2,570     request watchdog at 2,816: port 3 read, ID 6, 0x10000280, accepted at 284
12    fail    2,506     request watchdog at 2,816: port 0 read, ID 4, 0x10000580, accepted at 302
13    fail    2,620     request watchdog at 2,816: port 3 read, ID 8, 0x10000300, accepted at 295
14    fail    2,604     request watchdog at 2,816: port 0 read, ID 5, 0x10000700, accepted at 303
15    fail    2,583     request watchdog at 2,816: port 2 read, ID 4, 0x10000300, accepted at 261
16    fail    2,632     request watchdog at 2,816: port 2 read, ID 3, 0x200002c0, accepted at 288
17    fail    2,597     request watchdog at 2,816: port 3 read, ID 1, 0x10000655, accepted at 271
18    fail    2,632     request watchdog at 2,816: port 2 read, ID 1, 0x100009e7, accepted at 297
19    fail    2,578     request watchdog at 2,816: port 0 read, ID 137, 0x20000780, accepted at 296
20    fail    2,562     request watchdog at 2,816: port 2 read, ID 186, 0x1000076c, accepted at 270
====  ======  ========  ==========================================================

``top_random_ro``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=rand +modes=1 +seed=N +requests=2500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,611     request watchdog at 2,816: port 1 read, ID 3, 0x10000540, accepted at 303
2     fail    2,611     request watchdog at 2,816: port 1 read, ID 63, 0x10000180, accepted at 267
3     fail    2,610     request watchdog at 2,816: port 2 read, ID 7, 0x10000bc0, accepted at 299
4     fail    2,611     request watchdog at 2,816: port 1 read, ID 4, 0x100001c0, accepted at 302
5     fail    2,572     request watchdog at 2,816: port 0 read, ID 243, 0x10000800, accepted at 302
6     fail    2,607     request watchdog at 2,816: port 0 read, ID 2, 0x10000b80, accepted at 286
7     fail    2,600     request watchdog at 2,816: port 3 read, ID 2, 0x10000440, accepted at 303
8     fail    2,594     request watchdog at 2,816: port 3 read, ID 113, 0x1000088e, accepted at 303
9     fail    2,618     request watchdog at 2,816: port 0 read, ID 3, 0x10000680, accepted at 299
10    fail    2,628     request watchdog at 2,816: port 0 read, ID 4, 0x10000500, accepted at 296
11    fail    2,564     request watchdog at 2,816: port 2 read, ID 2, 0x10000580, accepted at 303
12    fail    2,577     request watchdog at 2,816: port 1 read, ID 176, 0x100000c0, accepted at 294
13    fail    2,582     request watchdog at 2,816: port 2 read, ID 7, 0x10000240, accepted at 295
14    fail    2,624     request watchdog at 2,816: port 2 read, ID 0, 0x10000bb7, accepted at 287
15    fail    2,589     request watchdog at 2,816: port 1 read, ID 7, 0x100004c0, accepted at 303
16    fail    2,629     request watchdog at 2,816: port 2 read, ID 3, 0x200002c0, accepted at 289
17    fail    2,595     request watchdog at 2,816: port 2 write, ID 3, 0x20000700, accepted at 277
18    fail    2,611     request watchdog at 2,816: port 2 read, ID 0, 0x10000297, accepted at 287
19    fail    2,589     request watchdog at 2,816: port 2 read, ID 7, 0x10000680, accepted at 302
20    fail    2,603     request watchdog at 2,816: port 2 read, ID 186, 0x1000076c, accepted at 275
====  ======  ========  ==========================================================

``top_random_ro_ido``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=rand +modes=2 +seed=N +requests=2500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,594     request watchdog at 2,816: port 0 read, ID 0, 0x10000880, accepted at 300
2     fail    2,601     request watchdog at 2,816: port 0 write, ID 24, 0x20000400, accepted at 269
3     fail    2,512     request watchdog at 2,816: port 2 read, ID 4, 0x1000030c, accepted at 301
4     fail    2,619     request watchdog at 2,816: port 0 read, ID 3, 0x10000400, accepted at 302
5     fail    2,555     request watchdog at 2,816: port 0 read, ID 243, 0x10000800, accepted at 302
6     fail    2,604     request watchdog at 2,816: port 0 read, ID 2, 0x10000b80, accepted at 286
7     fail    2,587     request watchdog at 2,816: port 0 read, ID 2, 0x20000c40, accepted at 303
8     fail    2,533     request watchdog at 2,816: port 3 read, ID 113, 0x1000088e, accepted at 303
9     fail    2,543     request watchdog at 2,816: port 3 read, ID 7, 0x20000b80, accepted at 302
10    fail    2,611     request watchdog at 2,816: port 0 read, ID 4, 0x10000500, accepted at 303
11    fail    2,510     request watchdog at 2,816: port 2 read, ID 4, 0x10000080, accepted at 303
12    fail    2,607     request watchdog at 2,816: port 1 read, ID 176, 0x100000c0, accepted at 294
13    fail    2,576     request watchdog at 2,816: port 1 read, ID 1, 0x100008c0, accepted at 295
14    fail    2,593     request watchdog at 2,816: port 1 read, ID 5, 0x20000000, accepted at 289
15    fail    2,571     request watchdog at 2,816: port 1 read, ID 237, 0x10000100, accepted at 303
16    fail    2,566     request watchdog at 2,816: port 2 read, ID 3, 0x200002c0, accepted at 291
17    fail    2,590     request watchdog at 2,816: port 2 read, ID 5, 0x10000b00, accepted at 281
18    fail    2,577     request watchdog at 2,816: port 0 read, ID 2, 0x100002c0, accepted at 278
19    fail    2,523     request watchdog at 2,816: port 2 write, ID 2, 0x10000640, accepted at 302
20    fail    2,548     request watchdog at 2,816: port 2 read, ID 186, 0x1000076c, accepted at 274
====  ======  ========  ==========================================================

``top_random_calm``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=rand_nopressure +modes=0 +seed=N +requests=2500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,625     request watchdog at 2,816: port 2 read, ID 145, 0x100001c0, accepted at 299
2     fail    2,575     request watchdog at 2,816: port 1 read, ID 63, 0x10000180, accepted at 256
3     fail    2,567     request watchdog at 2,816: port 1 read, ID 4, 0x100008c0, accepted at 286
4     fail    2,584     request watchdog at 2,816: port 0 read, ID 3, 0x10000400, accepted at 285
5     fail    2,601     request watchdog at 2,816: port 1 read, ID 7, 0x10000580, accepted at 291
6     fail    2,577     request watchdog at 2,816: port 0 read, ID 2, 0x10000b80, accepted at 283
7     fail    2,572     request watchdog at 2,816: port 1 read, ID 109, 0x20000140, accepted at 302
8     fail    2,566     request watchdog at 2,816: port 0 read, ID 1, 0x10000600, accepted at 288
9     fail    2,551     request watchdog at 2,816: port 0 read, ID 178, 0x100004a4, accepted at 260
10    fail    2,578     request watchdog at 2,816: port 0 write, ID 4, 0x100001ab, accepted at 288
11    fail    2,554     request watchdog at 2,816: port 0 read, ID 228, 0x100009a8, accepted at 299
12    fail    2,551     request watchdog at 2,816: port 1 read, ID 5, 0x20000880, accepted at 280
13    fail    2,559     request watchdog at 2,816: port 1 read, ID 1, 0x100008c0, accepted at 290
14    fail    2,587     request watchdog at 2,816: port 0 read, ID 3, 0x10000780, accepted at 303
15    fail    2,574     request watchdog at 2,816: port 0 read, ID 7, 0x10000084, accepted at 276
16    fail    2,578     request watchdog at 2,816: port 3 read, ID 243, 0x100004c0, accepted at 276
17    fail    2,567     request watchdog at 2,816: port 1 read, ID 5, 0x1000052c, accepted at 300
18    fail    2,568     request watchdog at 2,816: port 2 read, ID 2, 0x100003b0, accepted at 292
19    fail    2,575     request watchdog at 2,816: port 0 read, ID 0, 0x100001c0, accepted at 282
20    fail    2,586     request watchdog at 2,816: port 2 read, ID 2, 0x10000bf4, accepted at 253
====  ======  ========  ==========================================================

``top_memory_errors``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=mem_errors +modes=0 +seed=N +requests=1500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,609     request watchdog at 2,816: port 2 read, ID 145, 0x100001c0, accepted at 299
2     fail    2,544     request watchdog at 2,816: port 1 read, ID 63, 0x10000180, accepted at 256
3     fail    2,539     request watchdog at 2,816: port 1 read, ID 4, 0x100008c0, accepted at 286
4     fail    2,561     request watchdog at 2,816: port 0 read, ID 3, 0x10000400, accepted at 285
5     fail    2,549     request watchdog at 2,816: port 1 read, ID 7, 0x10000580, accepted at 291
6     fail    2,535     request watchdog at 2,816: port 0 read, ID 2, 0x10000b80, accepted at 283
7     fail    2,561     request watchdog at 2,816: port 1 read, ID 109, 0x20000140, accepted at 302
8     fail    2,584     request watchdog at 2,816: port 0 read, ID 1, 0x10000600, accepted at 288
9     fail    2,551     request watchdog at 2,816: port 0 read, ID 178, 0x100004a4, accepted at 260
10    fail    2,557     request watchdog at 2,816: port 0 write, ID 4, 0x100001ab, accepted at 288
11    fail    2,587     request watchdog at 2,816: port 0 read, ID 228, 0x100009a8, accepted at 299
12    fail    2,561     request watchdog at 2,816: port 1 read, ID 5, 0x20000880, accepted at 280
13    fail    2,591     request watchdog at 2,816: port 2 read, ID 2, 0x10000900, accepted at 283
14    fail    2,561     request watchdog at 2,816: port 0 read, ID 3, 0x10000780, accepted at 303
15    fail    2,555     request watchdog at 2,816: port 0 read, ID 7, 0x10000084, accepted at 276
16    fail    2,585     request watchdog at 2,816: port 3 read, ID 243, 0x100004c0, accepted at 276
17    fail    2,582     request watchdog at 2,816: port 1 read, ID 5, 0x1000052c, accepted at 300
18    fail    2,573     request watchdog at 2,816: port 2 read, ID 2, 0x100003b0, accepted at 292
19    fail    2,578     request watchdog at 2,816: port 0 read, ID 0, 0x100001c0, accepted at 282
20    fail    2,555     request watchdog at 2,816: port 1 read, ID 3, 0x10000000, accepted at 259
====  ======  ========  ==========================================================

``top_fabric_contended_faults``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +pool=48 +fab_contended +fab_clean_inv=1 +fab_missing=1 +fab_late=1 +fab_no_data=1 +seed=N +requests=2000``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,660     request watchdog at 2,816: port 0 read, ID 1, 0x10000180, accepted at 249
2     fail    2,621     request watchdog at 2,816: port 2 read, ID 2, 0x10000800, accepted at 302
3     fail    2,556     request watchdog at 2,816: port 0 write, ID 7, 0x10000340, accepted at 299
4     fail    2,576     request watchdog at 2,816: port 0 read, ID 5, 0x100006c0, accepted at 303
5     fail    2,587     request watchdog at 2,816: port 3 read, ID 7, 0x10000700, accepted at 284
6     fail    2,635     request watchdog at 2,816: port 0 read, ID 1, 0x10000000, accepted at 303
7     fail    2,592     request watchdog at 2,816: port 0 write, ID 6, 0x10000500, accepted at 298
8     fail    2,551     request watchdog at 2,816: port 1 read, ID 3, 0x100002f6, accepted at 298
9     fail    2,520     request watchdog at 2,816: port 2 read, ID 6, 0x10000100, accepted at 303
10    fail    2,613     request watchdog at 2,816: port 2 read, ID 28, 0x10000534, accepted at 285
11    fail    2,617     request watchdog at 2,816: port 1 read, ID 228, 0x100009a8, accepted at 287
12    fail    2,565     request watchdog at 2,816: port 0 read, ID 8, 0x10000b40, accepted at 303
13    fail    2,639     request watchdog at 2,816: port 1 read, ID 116, 0x100004c0, accepted at 303
14    fail    2,600     request watchdog at 2,816: port 3 read, ID 7, 0x10000840, accepted at 288
15    fail    2,577     request watchdog at 2,816: port 1 read, ID 3, 0x10000b00, accepted at 269
16    fail    2,577     request watchdog at 2,816: port 3 read, ID 7, 0x100000f1, accepted at 289
17    fail    2,642     request watchdog at 2,816: port 0 read, ID 6, 0x10000100, accepted at 286
18    fail    2,645     request watchdog at 2,816: port 3 read, ID 0, 0x10000712, accepted at 303
19    fail    2,641     request watchdog at 2,816: port 2 read, ID 7, 0x10000680, accepted at 303
20    fail    2,655     request watchdog at 2,816: port 2 write, ID 4, 0x10000662, accepted at 275
====  ======  ========  ==========================================================

``top_fabric_window_answers``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +pool=48 +fab_contended +timeout=128 +fab_window=3 +seed=N +requests=2000``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,184     request watchdog at 2,304: port 0 read, ID 3, 0x10000437, accepted at 172
2     fail    2,137     request watchdog at 2,304: port 1 read, ID 3, 0x10000229, accepted at 172
3     fail    2,153     request watchdog at 2,304: port 2 read, ID 139, 0x10000700, accepted at 168
4     fail    2,133     request watchdog at 2,304: port 3 read, ID 24, 0x100008c0, accepted at 175
5     fail    2,138     request watchdog at 2,304: port 2 read, ID 5, 0x1000098d, accepted at 175
6     fail    2,106     request watchdog at 2,304: port 0 read, ID 5, 0x10000a80, accepted at 175
7     fail    2,080     request watchdog at 2,304: port 1 read, ID 0, 0x100001c0, accepted at 164
8     fail    2,302     request watchdog at 2,560: port 0 read, ID 7, 0x10000a00, accepted at 404
9     fail    2,019     request watchdog at 2,304: port 2 read, ID 7, 0x100007c0, accepted at 172
10    fail    2,157     request watchdog at 2,304: port 2 read, ID 4, 0x100007b8, accepted at 175
11    fail    2,114     request watchdog at 2,304: port 2 read, ID 0, 0x1000036b, accepted at 170
12    fail    2,037     request watchdog at 2,304: port 2 read, ID 0, 0x100002c0, accepted at 171
13    fail    2,131     request watchdog at 2,304: port 1 read, ID 3, 0x10000500, accepted at 174
14    fail    2,266     request watchdog at 2,560: port 3 read, ID 0, 0x10000740, accepted at 423
15    fail    2,060     request watchdog at 2,304: port 1 read, ID 1, 0x10000ace, accepted at 173
16    fail    2,102     request watchdog at 2,304: port 3 read, ID 3, 0x20000840, accepted at 175
17    fail    2,069     request watchdog at 2,304: port 2 read, ID 146, 0x10000520, accepted at 168
18    fail    2,113     request watchdog at 2,304: port 2 read, ID 36, 0x100006b2, accepted at 174
19    fail    2,107     request watchdog at 2,304: port 0 read, ID 96, 0x100003c0, accepted at 175
20    fail    2,084     request watchdog at 2,304: port 0 read, ID 0, 0x10000040, accepted at 144
====  ======  ========  ==========================================================

``top_fabric_poison_forward``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +pool=48 +fab_poison=10 +seed=N +requests=2000``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,576     request watchdog at 2,816: port 0 read, ID 2, 0x100002d1, accepted at 302
2     fail    2,561     request watchdog at 2,816: port 0 read, ID 10, 0x1000084d, accepted at 301
3     fail    2,573     request watchdog at 2,816: port 0 read, ID 4, 0x10000180, accepted at 290
4     fail    2,570     request watchdog at 2,816: port 2 read, ID 3, 0x10000440, accepted at 300
5     fail    2,593     request watchdog at 2,816: port 0 read, ID 1, 0x20000500, accepted at 296
6     fail    2,532     request watchdog at 2,816: port 2 read, ID 3, 0x10000380, accepted at 303
7     fail    2,567     request watchdog at 2,816: port 0 read, ID 32, 0x100008cb, accepted at 293
8     fail    2,587     request watchdog at 2,816: port 0 read, ID 84, 0x100003f2, accepted at 303
9     fail    2,596     request watchdog at 2,816: port 3 read, ID 105, 0x20000340, accepted at 302
10    fail    2,561     request watchdog at 2,816: port 2 read, ID 28, 0x10000534, accepted at 285
11    fail    2,563     request watchdog at 2,816: port 1 read, ID 228, 0x100009a8, accepted at 287
12    fail    2,527     request watchdog at 2,816: port 0 read, ID 8, 0x10000b40, accepted at 303
13    fail    2,613     request watchdog at 2,816: port 3 read, ID 2, 0x10000900, accepted at 291
14    fail    2,560     request watchdog at 2,816: port 1 write, ID 163, 0x100004e3, accepted at 290
15    fail    2,551     request watchdog at 2,816: port 0 read, ID 237, 0x10000100, accepted at 283
16    fail    2,574     request watchdog at 2,816: port 3 read, ID 1, 0x10000980, accepted at 288
17    fail    2,638     request watchdog at 2,816: port 0 read, ID 1, 0x10000655, accepted at 273
18    fail    2,500     request watchdog at 2,816: port 2 read, ID 3, 0x100009c0, accepted at 303
19    fail    2,576     request watchdog at 2,816: port 2 read, ID 7, 0x10000680, accepted at 303
20    fail    2,574     request watchdog at 2,816: port 1 read, ID 2, 0x10000500, accepted at 278
====  ======  ========  ==========================================================

``top_fabric_poison_fatal``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +pool=48 +fab_poison=10 +fatal +seed=N +requests=2000``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,553     request watchdog at 2,816: port 0 read, ID 1, 0x10000180, accepted at 253
2     fail    2,538     request watchdog at 2,816: port 2 read, ID 4, 0x10000140, accepted at 279
3     fail    2,570     request watchdog at 2,816: port 0 read, ID 4, 0x10000180, accepted at 294
4     fail    2,560     request watchdog at 2,816: port 2 read, ID 3, 0x10000440, accepted at 301
5     fail    2,611     request watchdog at 2,816: port 3 read, ID 7, 0x10000700, accepted at 265
6     fail    2,516     request watchdog at 2,816: port 2 read, ID 3, 0x10000ac0, accepted at 300
7     fail    2,563     request watchdog at 2,816: port 2 read, ID 1, 0x10000800, accepted at 302
8     fail    2,550     request watchdog at 2,816: port 1 read, ID 189, 0x10000640, accepted at 302
9     fail    2,547     request watchdog at 2,816: port 0 read, ID 73, 0x100003c0, accepted at 301
10    fail    2,532     request watchdog at 2,816: port 0 read, ID 2, 0x10000800, accepted at 293
11    fail    2,595     request watchdog at 2,816: port 1 read, ID 228, 0x100009a8, accepted at 291
12    fail    2,544     request watchdog at 2,816: port 0 read, ID 98, 0x1000074e, accepted at 303
13    fail    2,608     request watchdog at 2,816: port 0 read, ID 55, 0x10000080, accepted at 301
14    fail    2,592     request watchdog at 2,816: port 1 write, ID 91, 0x10000800, accepted at 294
15    fail    2,550     request watchdog at 2,816: port 0 read, ID 237, 0x10000100, accepted at 278
16    fail    2,569     request watchdog at 2,816: port 3 read, ID 7, 0x100000f1, accepted at 293
17    fail    2,535     request watchdog at 2,816: port 0 read, ID 1, 0x10000655, accepted at 277
18    fail    2,504     request watchdog at 2,816: port 2 read, ID 111, 0x100001c4, accepted at 302
19    fail    2,544     request watchdog at 2,816: port 1 read, ID 7, 0x10000400, accepted at 292
20    fail    2,578     request watchdog at 2,816: port 1 read, ID 2, 0x10000500, accepted at 298
====  ======  ========  ==========================================================

``top_fabric_poison_fatal_one_line``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +pool=1 +fab_poison=1000 +fatal +seed=N +requests=10``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,667     request watchdog at 2,816: port 1 read, ID 6, 0x10000000, accepted at 133
2     fail    2,620     request watchdog at 2,816: port 3 read, ID 231, 0x10000000, accepted at 121
3     fail    2,674     request watchdog at 2,816: port 2 read, ID 4, 0x10000000, accepted at 130
4     fail    2,538     request watchdog at 2,816: port 3 read, ID 5, 0x10000000, accepted at 124
5     fail    2,613     request watchdog at 2,816: port 1 write, ID 68, 0x10000000, accepted at 118
6     fail    2,623     request watchdog at 2,816: port 1 read, ID 6, 0x10000010, accepted at 127
7     fail    2,690     request watchdog at 2,816: port 0 read, ID 6, 0x1000003e, accepted at 124
8     fail    2,638     request watchdog at 2,816: port 0 write, ID 7, 0x10000024, accepted at 117
9     fail    2,612     request watchdog at 2,816: port 3 read, ID 1, 0x1000003b, accepted at 126
10    fail    2,646     request watchdog at 2,816: port 1 read, ID 111, 0x10000000, accepted at 125
11    fail    2,491     request watchdog at 2,816: port 3 read, ID 2, 0x10000000, accepted at 128
12    fail    2,645     request watchdog at 2,816: port 2 write, ID 7, 0x1000001c, accepted at 129
13    fail    2,595     request watchdog at 2,816: port 3 read, ID 3, 0x1000001b, accepted at 124
14    fail    2,651     request watchdog at 2,816: port 0 read, ID 74, 0x10000000, accepted at 125
15    fail    2,689     request watchdog at 2,816: port 1 read, ID 224, 0x10000000, accepted at 127
16    fail    2,691     request watchdog at 2,816: port 2 write, ID 4, 0x10000000, accepted at 130
17    fail    2,537     request watchdog at 2,816: port 0 read, ID 5, 0x10000000, accepted at 128
18    fail    2,636     request watchdog at 2,816: port 3 read, ID 7, 0x20000000, accepted at 120
19    fail    2,601     request watchdog at 2,816: port 0 read, ID 4, 0x10000000, accepted at 123
20    fail    2,666     request watchdog at 2,816: port 2 read, ID 2, 0x10000000, accepted at 132
====  ======  ========  ==========================================================

``top_fabric_random_faults``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=fab_random +fab_clean_inv=2 +fab_duplicate=2 +fab_missing=1 +fab_late=1 +fab_stray=1 +fab_stray_data=1 +fab_no_data=1 +fab_poison=1 +seed=N +requests=1500``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,548     request watchdog at 2,816: port 3 read, ID 0, 0x10001b00, accepted at 295
2     fail    2,414     request watchdog at 3,072: port 2 read, ID 0, 0x200002c0, accepted at 529
3     fail    2,469     request watchdog at 3,072: port 1 read, ID 0, 0x10001c71, accepted at 447
4     fail    2,561     request watchdog at 3,072: port 2 read, ID 4, 0x10003b40, accepted at 511
5     fail    2,497     request watchdog at 2,816: port 3 read, ID 1, 0x10002b00, accepted at 302
6     fail    2,617     request watchdog at 3,072: port 3 read, ID 6, 0x20000600, accepted at 462
7     fail    2,444     request watchdog at 4,096: port 2 read, ID 5, 0x10001000, accepted at 1,564
8     fail    2,685     request watchdog at 3,072: port 3 read, ID 2, 0x10000340, accepted at 508
9     fail    2,476     request watchdog at 3,072: port 1 read, ID 3, 0x10002300, accepted at 496
10    fail    2,524     request watchdog at 3,072: port 2 read, ID 3, 0x10002640, accepted at 329
11    fail    2,483     request watchdog at 2,816: port 0 read, ID 6, 0x10001640, accepted at 296
12    fail    2,614     request watchdog at 3,072: port 2 read, ID 0, 0x10001940, accepted at 402
13    fail    2,473     request watchdog at 3,328: port 1 read, ID 3, 0x20000240, accepted at 805
14    fail    2,655     request watchdog at 3,072: port 2 read, ID 0, 0x100003b7, accepted at 419
15    fail    2,588     request watchdog at 3,072: port 2 read, ID 4, 0x10003237, accepted at 559
16    fail    2,498     request watchdog at 2,816: port 0 read, ID 7, 0x10002c0a, accepted at 291
17    fail    2,330     request watchdog at 3,584: port 1 read, ID 4, 0x100038c0, accepted at 822
18    fail    2,623     request watchdog at 3,072: port 0 read, ID 1, 0x100017de, accepted at 555
19    fail    2,629     request watchdog at 3,328: port 3 read, ID 3, 0x10000f40, accepted at 724
20    fail    2,630     request watchdog at 5,120: port 3 read, ID 7, 0x10002500, accepted at 2,468
====  ======  ========  ==========================================================

``top_uc4_contended``, repeated by ``$(BUILD)/sim/tb/sim +verilator+rand+reset+2 +verilator+seed+N +test=uc4 +modes=1 +fab_contended +seed=N +requests=5000``:

====  ======  ========  ==========================================================
Seed  Result  Longest   First failing check
====  ======  ========  ==========================================================
1     fail    2,402     request watchdog at 7,680: port 0 read, ID 6, 0x1000acfc, accepted at 5,073
2     fail    2,549     end-of-test check at 38,497: a request took 2,549 cycles, beyond the timeout plus 2,000
3     fail    2,591     request watchdog at 13,568: port 3 read, ID 0, 0x1000b2c0, accepted at 10,964
4     fail    2,506     request watchdog at 17,408: port 2 read, ID 1, 0x1000e000, accepted at 14,885
5     fail    2,451     request watchdog at 4,352: port 0 read, ID 7, 0x200006c0, accepted at 1,702
6     fail    2,621     request watchdog at 9,472: port 2 read, ID 1, 0x20000780, accepted at 6,926
7     fail    2,276     request watchdog at 9,472: port 2 read, ID 2, 0x1000bc80, accepted at 6,737
8     fail    2,226     request watchdog at 15,104: port 1 read, ID 3, 0x1000bb00, accepted at 12,589
9     fail    2,437     request watchdog at 18,176: port 1 read, ID 2, 0x1000a300, accepted at 15,634
10    fail    2,325     request watchdog at 4,608: port 2 read, ID 5, 0x1000d800, accepted at 2,063
11    fail    2,520     request watchdog at 3,072: port 0 read, ID 0, 0x10006480, accepted at 537
12    fail    2,534     request watchdog at 4,864: port 2 read, ID 4, 0x1000a880, accepted at 2,317
13    fail    2,545     request watchdog at 8,192: port 2 read, ID 6, 0x10006000, accepted at 5,651
14    fail    2,576     request watchdog at 22,784: port 0 read, ID 2, 0x100053c0, accepted at 20,216
15    fail    2,611     request watchdog at 7,680: port 1 read, ID 2, 0x10009140, accepted at 4,986
16    fail    2,225     request watchdog at 7,936: port 1 read, ID 2, 0x10007bc0, accepted at 5,392
17    fail    2,530     request watchdog at 17,664: port 3 read, ID 7, 0x100006c0, accepted at 15,113
18    fail    2,359     request watchdog at 5,120: port 0 read, ID 5, 0x10003880, accepted at 2,603
19    fail    2,177     request watchdog at 7,936: port 1 read, ID 4, 0x10009700, accepted at 5,244
20    fail    2,570     request watchdog at 6,656: port 0 read, ID 1, 0x20000800, accepted at 4,078
====  ======  ========  ==========================================================

Formal proofs
=============

``make formal`` proves small units and the counter logic of larger ones with SymbiYosys, and runs
the same properties as concurrent assertions in Verilator. Each unit has a wrapper in
``dv/formal`` that instantiates it, models its neighbours from free inputs and holds the auxiliary
registers that a property needs. Yosys reads the wrappers through ``read_slang``, which takes only a
clocked assertion of one expression, so every proved property is written that way. The wrapper
states the same property again with implications for Verilator. The unit's own assertions are not
part of the proofs, because ``read_slang`` elaborates the design with ``SYNTHESIS`` defined.

Every proof starts from reset and may meet further resets at any cycle. A proof is complete only
when its engine proves the property for every reachable state: ``abc pdr`` by property-directed
reachability, and ``smtbmc`` by k-induction at the depth given below (the base case and the
induction step both at that depth). Where a property is not inductive on its own, helper
invariants, asserted and proved with it, make the induction close at that depth. Each unit also has
cover statements, which show that the interesting cases (a full queue, the longest wait, a tracked entry leaving from the back of the queue, a late
answer) are reachable under the wrapper's environment.

Every SymbiYosys task and every simulation seed is a make target of its own, and ``make formal``
runs them ``FV_JOBS`` (6) at a time. A task that has not ended after ``FV_TIMEOUT`` (600) seconds is
stopped. The summary (``dv/formal/run.sh``) lists every task with its result and time and every
simulation seed with its result, and the target fails unless every task ended in PASS and every
simulation passed. A failed, undecided, stopped or missing task therefore fails the target. CI runs
``make formal`` beside the tests.

The induction steps run on bitwuzla, and the covers on yices except those of the quota and the
write credits, which are quicker on bitwuzla. The inbound snoop queue's induction step, which took
about 330 seconds on yices and was most of the earlier run time, takes about 20 on bitwuzla.

The simulation half is one Verilator testbench (``dv/formal/bhm_fv_tb.sv``) that holds every wrapper
at the sizes of its proofs, all driven by the same random stimulus. It applies a reset in about one
cycle of 2,000 and runs 200,000 cycles on each of the seeds 1, 2 and 3 with the unit's own
assertions on. A run passes when it prints ``TEST PASSED`` and reports no error. The credit
wrappers also print the number of lines sent (99,176 writes and 1,266 reads with seed 1, the reads
being limited by the burst tags). The inbound snoop queue wrapper draws its environment at every
reset, so about half of the cycles run under the bounded environment and check the answer bound.

Environments
------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Environment
   * - bhm_fifo_fv
     - Pops only when not empty, pushes into a full FIFO only together with a pop (the FIFO has
       no ready of its own and its users keep this rule). A free input picks the tracked entry at
       its push.
   * - bhm_rr_arb_fv
     - Free requests and advance. The watched requester is picked by a free input at reset.
   * - bhm_ord_first_fv
     - Free vectors of widths 1, 3, 13, 16 and 64.
   * - bhm_win_fv
     - A free window table and page. In half of the cycles every base, limit and page share their
       upper 33 bits, so that windows overlap often in simulation.
   * - bhm_trk_quota_fv
     - A tracker table that takes a tracker for a port only while the quota admits it, returns
       only trackers that a port holds, and reports a free tracker (i_avail) exactly when one is
       left after the cycle's take.
   * - bhm_credit_fv
     - bhm_port_w with full-line incrementing bursts inside one page, constant data and strobes,
       and the crossbar queue model (bhm_xq_model_fv) for the four slices. A queue is popped at
       random, and the credit of a pop returns after any delay, one credit per slice and cycle.
   * - bhm_rcredit_fv
     - bhm_port_ar with a free window table and free AR requests of up to 16 beats, no writes
       outstanding (so every read passes its ordering point at once), burst tags that come back
       only with a reset, a read return unit that keeps an offered index until it is taken, and the
       same queue model as bhm_credit_fv.
   * - bhm_own_isnp_fv, free
     - A fabric that does not reuse the watched tag while it is outstanding. A tracker CAM that
       accepts lookups at random and answers each accepted lookup, and each WAIT, with one result
       per cycle in any order (MISS, WAIT or HOLD, and a retry with HOLD at random). Owned writes
       that answer every held snoop once, RELEASED or MISS, after any delay.
   * - bhm_own_isnp_fv, bounded
     - The free environment with the bounds of the next table on the fabric and on the watched
       snoop. Every other snoop keeps the free environment's delays, WAIT results and retries.

The inbound snoop queue wrapper watches one fabric tag, picked by a free input at reset, so a
property proved of the watched snoop holds for every snoop. The bounded environment stands for the
specification's waits of an inbound snoop: a WAIT ends when the outbound snoop of the line is
answered, and a held snoop is answered after a write-back data handshake or the release round trip.
Each wait is given a small bound so that the proof stays short. The fairness of the lookup arbiter
is proved for bhm_rr_arb at 16 requesters (see Proofs) and is assumed here.

.. list-table:: Bounded environment of the inbound snoop queue
   :header-rows: 1
   :widths: 30 52 18

   * - Neighbour
     - Bound
     - Parameter
   * - fabric
     - none, an inbound snoop can come in every cycle
     - (none)
   * - tracker CAM, lookup port
     - i_ilk_ready is low for at most 1 cycle while a lookup waits
     - STALL_MAX = 1
   * - tracker CAM, results
     - the watched snoop gets MISS or HOLD within 4 cycles of its lookup handshake, with any WAIT
       results in between
     - RESULT_MAX = 4
   * - owned writes
     - a held watched snoop is answered within 5 cycles of the first cycle it is held
     - HOLD_MAX = 4
   * - retry
     - the watched snoop is sent back for another lookup at most once
     - RETRY_MAX = 1
   * - lookup arbiter
     - at most 15 lookups of other entries while the watched entry waits for its own
     - (assumed)

Under these bounds the watched snoop is answered at most 218 cycles after its handshake. The bound
is the sum of the longest stay in each state of its entry: 92 cycles in the lookup queue, 6 in the
lookup (1 stalled, 4 to the result and the result cycle), 5 held by a write and 16 in the answer
queue. The lookup queue and the lookup are passed twice because of the retry, and the handshake
adds one cycle. While the watched snoop is queued, the other entries make at most 15 lookups ahead
of it and send at most 30 answers, each answer holding the lookups for a cycle, and each of these
45 steps can take 2 cycles with the stall. In the answer queue no lookup starts, so each of the 15
other entries sends at most one answer ahead of the watched one, and the bound does not depend on
the arbiter or on the rate of inbound snoops. The wrapper computes the bound from its parameters,
but it has been proved only for the values in the table. It is an upper bound, and a cover shows an answer
at least 16 cycles after its handshake. The specification's 64 cycles are a figure of the whole
block under its own conditions and are measured by the top-level tests, not by this proof.

Proofs
------

Times are wall-clock seconds of one ``make formal`` run from an empty build folder on the shared
machine (load average 34 to 39 on 8 cores), one figure per case in the order the property names
them. The covers took 3 (FIFO), 5 (arbiter), 97 (first-set search), 5 (windows), 35 (quota), 84 and
16 (credits), and 64 and 121 (inbound snoop queue, free and bounded) seconds. The whole target took
290 seconds (``time make formal``).

The time depends on the machine's load, because every task gets only a share of a core. The same
target took 236 seconds at a load average of 27 to 36. At about 40 it took 338 seconds, and the read
tracker quota proof, the longest task, was stopped at an earlier limit of 300 seconds, so the limit
is now 600 seconds. With four checks at a time the same proofs took 274 seconds at a load average
of about 28 and 369 seconds at about 34.

.. list-table::
   :header-rows: 1
   :widths: 18 46 16 10 10

   * - Unit
     - Property
     - Engine
     - Depth
     - Seconds
   * - bhm_fifo
     - The count seen at the ports never exceeds the depth and equals ``o_count``. ``o_full`` and
       ``o_empty`` are asserted exactly at the depth and at zero. A tracked entry leaves after the
       entries ahead of it, with its data unchanged, so a push while full never overwrites a held
       entry. Depths 3 and 4.
     - abc pdr
     - unbounded
     - 5, 9
   * - bhm_rr_arb
     - The grant is one-hot, zero exactly when nothing is requested, only to a requester, and
       matches ``o_grant_idx``. A requester that keeps requesting sees at most N - 1 grants to
       others before its own. N of 3, 4 and 16.
     - abc pdr
     - unbounded
     - 3, 4, 20
   * - bhm_ord_first
     - ``o_any`` is the or of the vector, and ``o_idx`` is the lowest set bit by a reference loop.
     - smtbmc bitwuzla
     - 1
     - 131
   * - bhm_win
     - After a load, the hit flag, the kind and the NS flag are those of the enabled window with
       the lowest index that contains the page, and the slice is the fold of the specification's
       slice selection. A blocked window is returned as blocked, and no window as a miss.
     - smtbmc bitwuzla
     - 2
     - 6
   * - bhm_trk_quota
     - No port holds more than its cap. The free trackers always cover the reserve still owed to
       the ports below it, and a port below its reserve is admitted in the next cycle whenever a
       tracker is free. The admission output follows the specification's rule, and the free count
       and the per-port counts equal those of the table. The read and the write tracker counts of
       the package (at present 128 trackers, reserve 4, cap 64, and 64, 1, 24), and a small set
       (12, 2, 5) that the covers also use.
     - smtbmc bitwuzla
     - 2
     - 266, 82, 34
   * - bhm_port_w credits
     - For every slice, the port's credit counter, the line on its way, the queued lines and the
       credits on their way back add up to the queue depth (4). The counter therefore never exceeds
       the depth and never wraps below zero, and no line arrives at a full queue.
     - abc pdr
     - unbounded
     - 54
   * - bhm_port_ar credits
     - The same for the read credit counter, which both of its send paths (through the line queue
       and straight from the issue stage) decrement.
     - abc pdr
     - unbounded
     - 142
   * - bhm_own_isnp, free
     - Ready is never asserted while the 16 entries are in use, and no answer is sent without an
       accepted snoop. The snoop with the watched tag is answered only while it is outstanding, so
       never without its own acceptance and never twice, and its entry is never freed without its
       answer.
     - smtbmc bitwuzla
     - 2
     - 79
   * - bhm_own_isnp, bounded
     - The properties of the free environment, and the snoop with the watched tag is answered at
       most 114 cycles after its handshake. With the properties above, every accepted snoop is
       answered exactly once.
     - smtbmc bitwuzla
     - 2
     - 100

Not proved
----------

The answer bound holds only under the bounded environment above, and only for its parameter
values. The specification does not limit how often the fabric sends inbound snoops. When a snoop
is accepted in every cycle and each one misses at once, the MISS of the previous cycle's lookup
takes the single answer slot in every cycle, ahead of queued answers, so a RELEASED answer waiting
in the queue is held for as long as the stream lasts. This was found by reasoning while the bound
was set up, which is why the bounded fabric leaves a cycle between snoops. It has not been shown in
a trace or a top-level test, and whether the tracker's lookup port can return a MISS in every cycle
was not examined.

The crossbar holds the request queues and returns a credit one cycle after a pop, but the credit
counters are in the root port (bhm_port_w for writes, bhm_port_ar for reads). They are therefore
proved in those modules against a model of the queues that allows any return delay, and the
crossbar's own queue logic is not part of these proofs.

A counterexample found by ``abc pdr`` in the FIFO proof stops the task with an error in the
witness conversion of this SymbiYosys version. The task still fails the target. The trace is then
obtained by running the same task with ``smtbmc`` in ``bmc`` mode.
