# Bensheim-IOCU

Bensheim-IOCU is a four-port I/O coherence unit. It takes PCIe root-port traffic on four 512-bit AXI4
slave ports and makes every device read and write coherent with the CPU caches through a snooping
fabric. Writes become visible in PCIe order, reads return the newest data of the line, and malformed
requests, poisoned data and misbehaving snoop responders are contained.

```
   root port 0..3 (AXI4 slave, 512 bit)                       APB4
        |         |         |         |                         |
   +----v----+----v----+----v----+----v----+               +----v----+
   | bhm_port (x4): burst split, checks,   |<--------------| bhm_csr |--> irq
   | per-ID B/R order, bhm_win lookup      |               +----^----+
   +----+-------------------+--------------+                    |
        |                   |                              +----+----+
   +----v----+         +----v----+                         | bhm_err |
   | bhm_ord |         | bhm_dat |  (x4, one per port)     +----^----+
   +----+----+         +----+----+                              |
        |                   |                                   |
   +----v-------------------v-----------------------------------+----+
   |            bhm_xbar: credited request and response crossbar      |
   +----+--------------+--------------+--------------+---------------+
        |              |              |              |
   +----v----+    +----v----+    +----v----+    +----v----+
   |bhm_slice|    |bhm_slice|    |bhm_slice|    |bhm_slice|   bhm_trk, bhm_snp,
   |    0    |    |    1    |    |    2    |    |    3    |   bhm_own, bhm_mem
   +--+---+--+    +--+---+--+    +--+---+--+    +--+---+--+
      |   |          |   |          |   |          |   |
   fabric memory  fabric memory  fabric memory  fabric memory
```

## Features

- Four AXI4 slave ports with 512-bit data, INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, PCIe attributes (requester ID, RO, IDO, NS, poison) in AxUSER.
- Four address-interleaved slices, each with 128 read and 64 write trackers, a two-stage same-line
  CAM, its own snoop channels to the fabric and its own AXI4 memory master.
- PCIe write ordering per port (strict, RO honoured, RO and IDO honoured) with a 256-entry ordering
  window, ownership acquired out of order and committed in order.
- Inbound snoops to lines the bridge owns, with release and reacquire of uncommitted lines.
- Sixteen address windows (coherent, non-snooped, blocked), APB4 registers, error log and
  performance counters.

## Layout

| folder | contents |
|---|---|
| rtl/ | the design, one module per file, file list `rtl/bhm.f` |
| doc/ | interface specification with the register map, microarchitecture, design review, protocol models |
| sw/ | C register header `bhm_regs.h` |
| dv/ | C reference model, top-level testbench, unit testbenches, mutants |
| model/ | Murphi protocol models |
| syn/ | elaboration check, synthesis and layout configuration, gate-level check |

## Use

The test command is `make lint test mutants elab`. `.ci/run` installs what it needs and runs these
targets, with the elaboration beside the others.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced tracker build (16 read, 8 write) |
| `make test` | every test of `dv/tb/tests.txt` and `dv/unit/*/tests.txt` (`TESTS=<glob>` for a subset) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make elab` | Yosys reads the whole design at the reduced tracker counts and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | every test with Verilator line and user coverage in `$(BUILD)/cov`, merged into the RTL line and branch figures and the testbench's cover points (not in CI) |
| `make regress` | the random top-level tests at ten times their length over 20 seeds (`SEEDS=<n>`), each run with its seed and command (not in CI) |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, first-set search, window decode, tracker quota, port credits and inbound snoop queue, and the same properties in Verilator (not in CI) |
| `make model` | the Murphi models under rumur (not in CI) |
| `make synth`, `make synth-<block>` | synthesis and setup timing on ASAP7 (not in CI) |
| `make pnr`, `make gls` | layout of bhm_err, bhm_mem and bhm_csr at full size, of the reduced slice and of one port group, and the gate-level reset check (not in CI) |

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | 0.745, 0.763, 0.768 and 0.761 (missed on port 0) | `make test TESTS=top_perf_write_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 175 | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 58 of 2,989 | `make test TESTS=top_perf_write_rate` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only, full size | no negative slack | port group +76.0 ps, bhm_xbar +55.8 ps, bhm_err +1,001 ps, bhm_csr +626 ps, bhm_own +83.2 ps, bhm_snp +67.7 ps, bhm_mem +912.6 ps, `bhm_rr_arb` at 192 requesters +394.4 ps. Missed: bhm_trk -87.4 ps at 226 endpoints and the full slice -112.5 ps at 191 endpoints, both mapped hierarchically. The own, snoop and memory figures are of the RTL before this round's write path changes. The whole block has no figure | `make synth-<block>` (see `syn/results.rst`) |
| hold slack after clock tree synthesis, both corners | no negative slack | bhm_err +32.6 ps (slow), +28.5 ps (fast), with placement parasitics. No routed figure | `syn/pnr_signoff.tcl` on the clock tree result of `make pnr-err` |
| RTL line and branch coverage, cover points | at least 90 % of lines and branches, every cover point | 99.6 % of lines, 96.1 % of branches, 142 of 150 cover bins (missed), over the 175 tests that pass | `make coverage JOBS=3` |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- The tracker does not implement the amended same-line rules of the interface specification
  (Requests that meet: election by age with reads past YIELD_LIMIT, the yield to a read only after
  YIELD_LIMIT, no yield of a commit head to a read, and the handover of ownership from write to
  write). It still yields at once to a passed read and snoops for every write of a line. The change
  was built and passes the slice unit tests, `top_handover_same_port`, `top_handover_two_ports`,
  `top_p2_cam_back_to_back`, `top_c3_reads_against_owned_stream` and the other use case 4 tests,
  but with it `top_uc4_contended` and `top_c4_yield_quarantine_chain` stop at the request watchdog
  (the item after next), so it is held back. The same-line tests of design review rows SL-1 to SL-5 and C-2 to
  C-6 therefore run against the earlier rules.
- bhm_own now holds a write's release request until the write's OWNED report has left its event
  queue. Before, a release could reach the ordering unit ahead of a queued OWNED report and fire its
  assertion `a_rel_owned`, which the held-back tracker change showed in `top_uc4_ro_ido`. No test of
  the landed design had shown it, and no directed test of that order has been written.
- With the held-back tracker change, `top_uc4_contended` and `top_c4_yield_quarantine_chain` stop
  at the request watchdog although the tracker follows the specification: a write that yields to a
  read past YIELD_LIMIT waits out that read's quarantine (about 1,040 cycles, independent of the
  timeout) when the read's snoop times out, on top of YIELD_LIMIT and the wait behind its port's
  head, and every request ordered behind the write waits too. The specification's yield rule and its
  completion bound conflict in this case (design review row C-4).
- The message model found a new case (design review row M6): a successor write's SRI can overtake a
  RELEASED answer of its line that waits behind other answers. The specification now says a line
  elects no request while an answer to one of its inbound snoops waits to be sent. The RTL has not
  been examined for it, and its planned test `top_m6_successor_behind_queued_answer` is not written.
- The specification puts the end of a quarantine at most 16 cycles after the later of the response
  bound and the return of the speculative read, and the testbench's inbound answer allowance uses
  that figure. The snoop unit's timer scan (microarchitecture, section Snoop unit) ends it 4 cycles
  past the response bound at the earliest, plus up to 15 cycles of scan and one for every other
  timer event served ahead, so the figure can be exceeded when many timer events fall due together.
  No test has shown it.
- `top_perf_write_rate`: ports 0 to 3 sustain 0.745, 0.763, 0.768 and 0.761 lines per cycle against
  0.76, so port 0 misses by 0.015. The shorter snoop result path and commit path cut the snoop step
  by about 2 cycles and the commit to W handshake step by about 0.5 cycles in the mean, but the
  write trackers of a slice are still held about 80 cycles against their budget of 84. Counters in a
  private build of the tracker show where: 63 or more of a slice's 64 write trackers are in use in
  about 42 % of the cycles, and port 0 is at its cap of 24 in about 6 % of them. Every released write
  of this test is alone on its line, so it issues its new SI one cycle after the release and owns the
  line again 46 cycles later, which is longer than its remaining wait to become commit head. Port 0's
  commit head was a released write still acquiring its line in about 13 % of the cycles (175
  releases). The early reacquire of the amended same-line rules cannot shorten this. More write
  trackers per slice (72 or 80) with a higher per-port cap, which the plan allows as a redesign, have
  not been built.
- `top_p2_cam_back_to_back`: four ports meeting on one line return correct data, but a request
  exceeds the completion bound of the snoop timeout plus 2,000 cycles (3,546 cycles with the bound
  lifted). Every write of a line issues its own SRI or SI after the previous write's write-back, so
  each write holds the line about 72 cycles (47 of them the snoop), and strict ordering chains the
  12 writes per line across the test's lines. The handover of ownership from a committed write to
  the next write of the line removes most of it (the test passes with it), and it is held back (see
  the first item).
- `top_random_calm`: exceeds the completion bound (4,910 cycles with the bound lifted). A strictly
  ordered read waits for every older write of its port, and a port commits only about one write per
  43 cycles, because most commit heads reach the head still waiting for their line and must acquire
  it with a snoop. With the bound lifted, 2 of 2,731 inbound snoops are answered after more than 64
  cycles (longest 66).
- `top_random_strict`: stops at the request watchdog at cycle 2,816 (bound 2,512), for the reason
  given for `top_random_calm` (5,778 cycles with the bound lifted).
- `top_random_ro`: stops the same way at cycle 2,816 (5,379 cycles with the bound lifted). An earlier
  run, with the watchdog raised on an earlier design, failed with the model error "device write
  lands on line 0x400025 while agent 5 holds a shared copy" at the refresh write of a read answered
  MODIFIED. The model could produce that error on a correct design, because it matched such a refresh
  to a pending device write with the same bytes, and it now takes such a write as the refresh. The
  error was not seen again, but the earlier event was not reproduced, so its cause is not proven.
- `top_random_ro_ido`: stops the same way at cycle 2,816 (5,328 cycles with the bound lifted).
- `top_inbound_release`: exceeds the completion bound while eight agents contend for 16 lines
  (5,141 cycles with the bound lifted), for the reason given for `top_random_calm`, with a commit
  every 66 to 79 cycles per port. With the bound lifted, 10 of 1,261 inbound snoops are answered
  after more than 64 cycles (longest 67).
- `top_memory_errors`: exceeds the completion bound for the same reason (4,649 cycles with the bound
  lifted). With the bound lifted, 5 of 1,666 inbound snoops are answered after more than 64 cycles
  (longest 67).
- `top_fabric_random_faults`: stops at the request watchdog at cycle 3,584 (bound 2,512), for the
  reason given for `top_random_calm`. With the bound lifted it stops at its own check that every
  enabled fault kind was applied ("no fabric fault of kind 3 was applied"), because at one fault
  per 1,000 snoops no missing answer is drawn at this seed.
- `top_fabric_contended_faults`: stops at the request watchdog at cycle 2,816 for the same reason.
  With the bound lifted every request completes (longest 6,175 cycles) and the test stops at "no
  fabric fault of kind 7 was applied". At `+verilator+seed+1` with the bound lifted, a run of its
  traffic found a reference model error: a write that was one of several candidates of a faulted
  snoop, and was later shown to have failed, kept expecting OKAY for its burst while the design
  correctly answered SLVERR. The model is fixed, and that run now passes (10 request-failing faults,
  all on contended snoops, longest request 5,339 cycles, 11 of 1,999 inbound snoops answered after
  more than 64 cycles, the longest after 1,039, not examined).
- `top_fabric_window_answers`: stops the same way at cycle 2,304 (bound 2,128 at a timeout of 128).
  With the bound lifted it passes (longest request 5,437 cycles), and 18 of 1,838 inbound snoops are
  answered after more than 64 cycles, the longest after 1,051 while its line was in quarantine.
- `top_fabric_poison_forward`: stops the same way at cycle 2,816. With the bound lifted it passes
  (longest request 5,300 cycles), and 2 of 2,160 inbound snoops are answered after more than 64
  cycles (longest 66).
- `top_fabric_poison_fatal`: stops the same way at cycle 2,816. With the bound lifted it passes
  (longest request 4,669 cycles), and 4 of 2,079 inbound snoops are answered after more than 64
  cycles (longest 67).
- The inbound answer check is on in every test, with the allowance of the test plan (Inbound
  answer allowance) in place of the 64 cycles where a quarantine, memory AW or W backpressure or a
  slow outbound answer delays the answer. No test answers over its allowance. Up to their stop at the
  request watchdog, the random tests with backpressure answer up to 90 cycles against allowances of
  94 to 98, and the fabric fault tests up to 1,027 cycles in a quarantine. The figures given above
  for answers after more than 64 cycles with the bound lifted were taken on an earlier design and
  have not been measured again.
- `top_handover_same_port`: two writes of one port to one line take two outbound snoops instead of
  one (2 on every one of the 8 lines), because the handover is held back (see the first item).
- `top_handover_two_ports`: two writes of two ports to one line take two outbound snoops instead of
  one (2 on every one of the 8 lines), for the same reason.
- `top_c3_reads_against_owned_stream`: stops at the request watchdog at cycle 2,816 (bound 2,512).
  Port 0's owned writes yield at once to the passed reads of ports 1 to 3 and acquire their lines
  again one by one at the commit head (design review row C-3). The test passes with the held-back
  tracker change.
- The random fabric fault tests check that every enabled fault kind was applied, and at one fault
  per 1,000 snoops whether a kind is drawn at all depends on the seed. The occupancy test
  `top_occ_no_leak_after_random` queues one directed fault of every kind ahead of its random phase
  for this reason. The other random fabric tests do not yet.
- Design review rows C-3 and C-4: a yield to a passed read makes every owned write that is not its
  port's commit head acquire its line again at the head, one snoop round trip per line, and a yield
  lets a read's snoop timeout and quarantine delay a write of another port. Either can exceed the
  completion bound. `top_c3_reads_against_owned_stream` builds C-3 and fails (listed above).
  `top_c4_yield_quarantine_chain` builds C-4 and passes on the landed design (longest request 1,951
  of 2,064 cycles), and stops at the request watchdog with the held-back tracker change, as the
  design review expects of C-4. Row C-5: an owned commit head whose burst is not validated yet
  yields to a passed read and acquires the line again, once per snoop round trip
  (`top_c6_abort_after_yield` shows 23 outbound snoops on its line: 19 SRs of its reads and 4 SIs
  of the write).
- The completion bound cannot hold against every fabric the specification allows. The fabric may
  answer any snoop just under the timeout, and a strictly ordered chain of writes on lines whose
  snoops are answered that way waits a multiple of the timeout. The tests use single slow answers.
- A hand run of the top testbench with `+seed=N` alone draws the test sequence and the processes it
  forks from `+verilator+seed`, because `$urandom(seed)` reseeds only Verilator's shared generator.
  The runner adds `+verilator+seed+N`, and the first line of each test's log is the command that
  repeats the run.
- The tracker occupancy tests fill slice 0 only, and count write trackers on the outbound snoop
  channel, because memory writes carry AWID 0 and the interface does not tie a write tracker to its
  memory write. Their exact per-port shares are checked for one arrival order of the ports.
- The reference model takes a memory write whose bytes equal the line's value as the refresh while
  an agent keeps a shared copy. Where no agent holds a copy, a refresh is still matched first to a
  pending device write with the same bytes, which could cause a false error later. No run showed it.
- The fault model's candidates for a request-failing fault are every outstanding request of the
  snoop's kind on the line, without the election order, so a design that failed the wrong one of
  two contending requests would be accepted. The TIMEOUT record of an answer inside the window is
  pinned only when one candidate settles alone, the RPOISON upper bound allows one record per
  poisoned fetch of the line by any read, and poison is taken per line, not per byte.
- A read fetched with poisoned data and fetched again because it became stale logs no RPOISON
  record for that first fetch, under either policy. The interface specification's wording ("logs
  RPOISON for each fetch that returns poisoned data") is looser than this.
- The elaboration check runs at the reduced tracker counts (16 read, 8 write); at full size Yosys did
  not finish within 15 minutes. The full-size design is read by `make lint` and by the first step
  of `make synth`, which reads and elaborates the whole block at full size in 17 minutes.
- The tracker misses setup at 575 MHz after its second attempt. Synthesized alone and hierarchical
  (`make synth-trk SYNTH_HIERARCHICAL=1`), it misses by 87.4 ps at 226 endpoints, and inside the
  hierarchical full slice by 25.6 ps at 180 endpoints, both before this round's arbiter change. The
  remaining paths run from the allocation through the yield check's done bits, from the read
  return's pull wait into the wake request register, and through the 192-wide round-robin mask of the
  snoop issue arbiter. `bhm_rr_arb` now picks in groups of 16 above 32 requesters, with a grant equal
  to the flat pick, and alone at 192 requesters it improves from +228.5 to +394.4 ps (`make
  synth-rr_arb`). The tracker has not been synthesized again with it. The seen-bit and wake request
  changes are not in the landed RTL.
- This round's write path changes add three paths that have not been synthesized: from the commit
  input register through a pick over the ports and a 64-way select of the write's state into the
  write buffer's read command (bhm_own), from the memory write input into the AW and W registers
  (bhm_mem), and from the result queue's pushes through its head into the snoop answer register
  (bhm_snp, which met setup by only 67.7 ps before). Their setup slack is unknown.
- The full slice does not finish flat on this machine (`make synth-slice_full`, stopped after about
  42 minutes in ABC, the third time). Hierarchical (`make synth-slice_full SYNTH_HIERARCHICAL=1`) it
  finishes, without optimization across unit boundaries, and misses setup. With the reworked tracker
  it maps to 568,910 cells and misses by 112.5 ps at 191 endpoints: 180 in the tracker (up to 25.6
  ps) and 11 from the commit input through the own unit into its inbound snoop answer register
  (112.5 ps), a path that meets setup by 83.2 ps when the own unit is mapped flat. The own unit
  now registers its commit input, which cuts that path at the unit boundary, and the write path
  changes to the own, snoop and memory units have not been synthesized yet.
- The whole block (`make synth`) does not finish flat on this machine (stopped after 1 hour 31
  minutes of synthesis at 8.6 GB in an earlier round). Hierarchical (`make synth
  SYNTH_HIERARCHICAL=1`, on the RTL before this round's changes) it read and elaborated in 45
  minutes and was still in its second coarse synthesis pass, ahead of technology mapping, after 2
  hours of synthesis at 11.1 GB, when it was stopped with the session. Block timing stands on the
  units of `syn/results.rst` and their boundary constraints.
- Port delays are now taken from the clock pin of one of the block's own flops (`syn/bhm.sdc`), so
  that after clock tree synthesis they carry each corner's insertion delay. On bhm_err after clock
  tree synthesis, with placement parasitics and the sign-off script run by hand, inputs meet hold at
  both corners (worst +32.6 ps at the slow corner and +28.5 ps at the fast corner), where 988 inputs
  missed by up to 55 ps before. The reference flop is an arbitrary one, so the input hold margin can
  be optimistic by the tree's skew (about 30 to 40 ps). No routed block has been checked yet.
- The crossbar keeps each write queue's head and next lines in registers and the rest in two
  register files per port. It maps to 219,861 cells (299,400 before) and meets setup by 55.8 ps
  (`make synth-xbar`, run on the first version of the change, which differs from the landed one in
  the routes' registered ready), so it and the port group (321,464) are still above the flow's
  40,000-cell size for layout. `xbar_drain` and `top_perf_write_rate` keep their figures.
- The port group change that merged the first-set searches was checked for equivalence only in
  part: `bhm_ord_pick` is equivalent (123 of 123 partitions), `bhm_ord` before the class-search
  change proved 91 of 102 partitions (the 11 open ones are the repacked tables and their readers),
  and neither the read return unit nor the class-search change was checked formally. They rest on
  the unit and top-level tests. The ordering unit's generated simulation model grew from 3.2 to 5.4
  MB with the per-group mask decodes.
- No layout (`make pnr`) has finished on the current RTL. `make pnr` now also takes bhm_err, bhm_mem
  and bhm_csr at full size, and `syn/pnr_check.py` fails a block unless every net is routed, the
  router reports no DRC violation, and setup and hold slack are not negative at either corner. It has
  been run only on hand-made inputs. The gate-level reset check passes for the reduced slice on the
  RTL before the tracker rework and for the port group before this round's changes.
- `make formal` passes (eight proofs by induction or PDR, and the same properties under random
  stimulus in Verilator), but it took 746 s on a loaded machine, above the five minutes that would
  put it into CI, so CI does not run it. The inbound snoop queue's proof is of safety only (answered
  at most once, never without an accepted snoop, its entry never freed unanswered); that every
  accepted snoop is answered is not proved. The credit proofs are of the port-side counters
  against a model of the crossbar queues.
- `make coverage` misses its cover point target: 142 of 150 bins are hit. No test sends an inbound
  snoop to a line held by a failed write or by a write that skipped its snoop, or an inbound READ to
  a line in quarantine, and no run put a CLEAN answer on an SI of a port in the RO mode (test plan,
  Coverage). The 16 tests listed here as failing write no coverage data, so their share is not in
  the figures.
- `top_uc4_strict` runs different fabric, agent and memory traffic in the coverage build than in
  `make test` at the same seed (the same bursts, but 1,543 against 1,499 inbound snoops, and its
  longest request 1,711 against 1,504 cycles). The coverage build changes the random draws or the
  random initial state of some part of the testbench, and which part was not found. Both runs pass
  on the current RTL. Its earlier stop at the request
  watchdog in the coverage build was on older RTL and was not reproduced.
- `make regress` has not been run in full. Two seeds of `top_fabric_poison_fatal_one_line` at ten
  times its length both stopped at the request watchdog at cycle 2,816.
- The protocol model runs took 6 to 219 seconds each under a load average of 30 to 40. The
  message model's program with a free yield-limit event did not finish within five minutes, so
  programs v0 to v3 and the pipeline model treat every waiting read as past the yield limit at once.
  The models leave out the timeout and quarantine, non-snooped writes, aborts and write chains longer
  than two (see the protocol models document, section Limits).
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
