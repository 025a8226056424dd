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

The test command is `make lint test mutants elab formal`. `.ci/run` installs what it needs and runs these
targets, with the elaboration beside the others.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced tracker build (16 read, 8 write) |
| `make test` | every test of `dv/tb/tests.txt` and `dv/unit/*/tests.txt` (`TESTS=<glob>` for a subset) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make elab` | Yosys reads the whole design at the reduced tracker counts and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | every test with Verilator line and user coverage in `$(BUILD)/cov`, merged into the RTL line and branch figures and the testbench's cover points (not in CI) |
| `make regress` | the random top-level tests at ten times their length over 20 seeds (`SEEDS=<n>`), each run with its seed and command (not in CI) |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, first-set search, window decode, tracker quota, port credits and inbound snoop queue (with its answer bound), and the same properties in Verilator, `FV_JOBS` (6) checks at a time |
| `make model` | the Murphi models under rumur (not in CI) |
| `make synth`, `make synth-<block>` | synthesis and setup timing on ASAP7 (not in CI) |
| `make pnr`, `make gls` | layout of bhm_err, bhm_mem and bhm_csr at full size, of the reduced slice and of one port group, and the gate-level reset check (not in CI) |

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | 0.796, 0.798, 0.815 and 0.804 at the test's seed | `make test TESTS=top_perf_write_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 175 | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 60 | `make test TESTS=top_perf_write_rate` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only, full size | no negative slack | port group +76.0 ps, bhm_xbar +39.2 ps, bhm_err +933.2 ps, bhm_csr +626.1 ps, bhm_mem +863.2 ps, bhm_own +55.2 ps, bhm_snp +1.1 ps, bhm_ord +362.1 ps, reduced slice +111.1 ps, `bhm_rr_arb` at 192 requesters +394.4 ps. Missed: bhm_trk -87.2 ps at 221 endpoints (hierarchical, with the same-line logic) and the full slice -112.5 ps at 191 endpoints (hierarchical, before the same-line logic, not run again). The whole block has no figure | `make synth-<block>` (see `syn/results.rst`) |
| layout at 575 MHz, both corners | no router DRC violation, no negative setup or hold slack | bhm_err passes: 0 DRC violations, setup +515.2 ps (slow) and +964.5 ps (fast), hold +41.4 ps (slow) and +37.2 ps (fast). bhm_mem not finished (stopped in detailed routing; setup +451.7 ps, hold +0.9 ps after global routing), bhm_csr not laid out | `make pnr-err`, `make pnr-mem`, `make pnr-csr` |
| RTL line and branch coverage, cover points | at least 90 % of lines and branches, every cover point | 99.6 % of lines, 96.1 % of branches, 142 of 150 cover bins (missed), over the 175 tests that pass | `make coverage JOBS=3` |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- The completion bound is missed under agent contention. The tracker follows the same-line rules
  of the interface specification (Requests that meet): election by age with reads past YIELD_LIMIT,
  the bounded yield, the hold and handover, and the hold kept through a yield. With them
  `top_perf_write_rate`, `top_handover_*`, `top_p2_cam_back_to_back`,
  `top_c3_reads_against_owned_stream`, `top_sl1` to `top_sl5`, `top_c4_yield_no_snoop`,
  `top_uc4_strict`, `top_uc4_ro`, `top_uc4_ro_ido`, `top_uc4_contended` and
  `top_fabric_random_faults` (2,504 of 2,512 cycles, so with little margin) pass.
  The random tests, `top_inbound_release`, `top_memory_errors` and the fabric fault tests listed
  below stop at the request watchdog. In every one traced no request is stuck and no wake is lost.
  The requests named wait for older writes of their strictly ordered port, and the eight agents'
  inbound snoops to the few shared lines release every owned write that is not a commit head and
  end its hold, so each commit waits for a fresh acquisition of its line, at 60 to 90 cycles a step
  and often behind reads of the line that each take their own SR. At cycle 1,500 of
  `top_random_strict` 255 of 256 write trackers are busy and each port holds 40 to 75 uncommitted
  write lines. With the agents idle (a local run, not in the list) `top_random_strict` and
  `top_random_calm` meet the bound (1,762 and 1,552 cycles). Two rule changes were tried on local
  copies and neither meets the bound: ranking only reads whose ordering point has passed in group
  1 (longest request 3,369 cycles in `top_random_calm` and 4,296 in `top_random_strict`, against
  3,851 and 5,265 without it on the same RTL, before the inbound snoop queue and read poison
  changes), and in addition letting a passed read take memory data without an SR after a MISS or
  CLEAN answer of its line (4,492 in `top_random_strict`). Neither is in the design. The lifted-bound figures of the
  tests below are hand runs of each test's command with `+req_limit=100000` on the current RTL.
- A read's passed ordering point was judged afresh every cycle from the port's head, so a read that
  waited while the head ran half the sequence space past it counted as ahead again, made no owner
  yield and snooped instead of taking a held line (the cause of `top_uc4_ro` and `top_uc4_fatal`
  exceeding the bound).
  The mark now stays set until the tracker is used again. No slice test builds that case.
- `slice_same_line`: fails its check that every write of a line takes its own snoop ("same-line
  writes did not each take a snoop"), because writes of one line now take it from each other by
  handover, as the specification requires. The check belongs to the earlier rules.
- `slice_yield_read`: holds the commit head's snoop answer for the whole test and bounds the passed
  read's wait at 400 cycles. With YIELD_LIMIT the read waits longer, and the held answer times out
  first ("unexpected error event"). Stopping the commit head in the test's ordering model instead,
  and adding YIELD_LIMIT to the bound, makes it pass. That change is a raised bound and is not made.
- `slice_no_ping_pong`: the same as `slice_yield_read` ("passed read waited on an owned write that
  has not committed" at its 200-cycle bound). With the commit heads stopped in the ordering model,
  port 1's write moved to another line and YIELD_LIMIT added to the bound, it passes.
- `M11`: not run. Its test `slice_same_line` fails without the mutant (see above), and a row
  counts only when its tests pass on the design. It was killed before the same-line change.
- `M12`: not run, for the same reason as `M11`. It was killed before the same-line change.
- `M14`: not run, for the same reason as `M11`. It was killed before the same-line change.
- `top_c4_yield_quarantine_chain`: the read that a yielded write gives its line to now reads memory
  without an SR, so the SR whose answer the test withholds is never issued, and the test stops at
  its own check "1 directed faults were never applied" (longest request 1,126 of 2,064 cycles). The
  case of design review row C-4 no longer arises in it, and a case where it still can (row H-2) has
  no test.
- `top_h2_inbound_around_yield`: the case of design review row H-2 on two consecutive lines of a
  strict port at a snoop timeout of 64. Each read issues one SR after the RELEASED answer and
  waits out a quarantine, and port 0's write of the second line has no response after 2,064 cycles
  (request watchdog at cycle 2,304, 2,263 cycles with the bound lifted, every other check passing).
  The design review gives no fix. The row's other case, a yielding write that skipped its own
  snoop, has no test.
- Design review row H-3: quarantine ends no longer pass through the snoop unit's timer scan or its
  result queue. An end reaches the tracker 4 cycles after the response bound, one cycle later for
  every other end picked ahead of it, and 4 cycles after its tracker's own TIMEOUT or LATE_MOD
  result when that result is still on its way (microarchitecture, Snoop unit). That result waits
  in the result queue behind the results ahead of it, so a LATE_MOD completed near the response
  bound behind a backlog, or a TIMEOUT held by a stalled error record channel, still makes its end
  late by that wait. The snoop unit tests measure at most 17 cycles after the bound at the unit's
  output where no error channel stalls (`snp_late_edge` and `snp_quar_end_mix`, behind a LATE_MOD
  of the bound), so one cycle more than the specification's 16 even before the tracker applies
  it, and 738 to 1,874 cycles in the tests that stall the error channel for thousands of cycles
  (`snp_err_stall`, `snp_err_owed*`). Counted from the later of the bound and the tracker's own last
  result, every snoop unit test stays at or below 11 cycles. A separate quarantine end input of the
  tracker table, which this change does not have, would let an end also pass its own tracker's
  queued results.
- `snp_quar_end_64`: every snoop faulted, every tracker busy and a timeout of 64 cycles. A TIMEOUT
  result leaves 7 cycles after the unit test's allowance (40 cycles plus the results pending at
  its expiry), because the quarantine ends of back-to-back timed-out snoops take the output
  register ahead of the result queue. Its declaration meets the specified T + 256 cycles, and its
  quarantine end check passes up to that point.
- `top_uc4_fatal`: stops at the request watchdog at cycle 3,072 (bound 2,512). With the bound lifted
  it passes every other check and its longest request takes 2,826 cycles. Since the use case 4
  tests queue one fabric fault of every kind ahead of their random phase, they inject one fault per
  68 to 74 requests (one per 86 to 95 before), against the one per 100 at which the requirements
  state the use case's acceptance, and the random rate was not lowered to make room for the
  directed faults. The other use case 4 tests pass (longest requests 1,722 to 2,173 cycles).
- `top_random_calm`: stops at the request watchdog (bound 2,512, cycle 2,816). The requests named
  (writes accepted at cycles 274 to 278) wait for older writes of their port (see the first item).
  A hand run of its command with `+req_limit=100000` passes every other check, with the longest
  request at 4,353 cycles.
- `top_random_strict`: as `top_random_calm`. The requests named are reads accepted at cycles 281 to
  284. With the bound lifted the longest request takes 5,185 cycles.
- `top_random_ro`: stops at the request watchdog at cycle 2,816, as `top_random_calm`. With the
  bound lifted the longest request takes 4,472 cycles. An earlier run failed with a model error at
  a refresh write that the model then matched to a device write, which is fixed. The event was not
  reproduced.
- `top_random_ro_ido`: stops at the request watchdog at cycle 2,816, as `top_random_calm`. With the
  bound lifted the longest request takes 4,347 cycles.
- `top_inbound_release`: the acceptance test of use case 3 stops at the request watchdog at cycle
  3,328 (bound 2,512). No request is stuck. With the bound lifted (`+req_limit=1000000`) it passes
  every other check, its longest request takes 4,503 cycles, and all 1,049 inbound snoops are
  answered within 64 cycles (longest 63). The wait is queueing: the test holds back only the
  requests not yet presented, so every port keeps up to 64 bursts in the block while eight agents
  contend for the 16 lines, and a write that is not its port's commit head is released by the
  agent snoop that waited on its SRI (769 SRI and SI for 418 write lines). About one request per
  60 cycles completes per port, so the youngest of about 64 waits about 64 times as long. Whether
  the completion bound is meant to hold at this load is open.
- `top_memory_errors`: stops at the request watchdog at cycle 2,816, as `top_random_calm`. With the
  bound lifted the longest request takes 3,686 cycles.
- `top_fabric_contended_faults`: stops at the request watchdog at cycle 2,816 (bound 2,512). A hand
  run of its command with `+req_limit=30000` passes, with the longest request at 4,243 cycles. Its
  directed faults at cycle 117 (an answer after the timeout on line 0x400026 and a missing answer
  on line 0x40000d) keep both lines in quarantine until about cycle 1,160, so port 2 completes its
  first write at cycle 1,249, and the backlog behind the strict port order then drains no faster
  than in `top_fabric_poison_forward`.
- `top_fabric_window_answers`: stops at the request watchdog (bound 2,128 at a timeout of 128). No
  request is stuck. With the bound lifted it passes every other check, its longest request takes
  4,486 cycles (5,264 before the quarantine end change), and 5 of 1,576 inbound snoops are answered
  after more than 64 cycles, the longest after 1,033 while its line was in quarantine, all within
  their allowance. The first request over the bound (a port 1 read accepted at cycle 140) waited
  behind reads of its line served one at a time and an owned write that held the line for 430
  cycles, before any snoop had timed out, so the cause is the same queueing as in
  `top_inbound_release`, with quarantines on top.
- `top_fabric_poison_forward`: stops at the request watchdog at cycle 2,816 (bound 2,512). A hand
  run of its command with `+req_limit=30000` passes, with the longest request at 3,986 cycles. No
  single request is starved. Through the run each port holds about 30 write and 30 to 50 read bursts
  and completes about one write burst per 50 to 100 cycles, and its strictly ordered reads wait for
  the older writes. Consecutive snoops of one line are 50 to 59 cycles apart in 40 % of cases (each
  read of a line shared by an agent takes its own SR and CLEAN), and 1,218 of the 1,624 inbound
  snoops to the test's 48 lines are answered RELEASED, after which the released write snoops its
  line again behind the line's other requests. A run of a copy of the tracker with event prints
  counted 2 to 18 snoops for 176 of the 643 coherent write lines and two SRs for 287 of the 600 read
  lines. On line 0x400009 of slice 2, the first line of port 1's write accepted at
  cycle 146 takes the line by handover at cycle 253, is released at cycle 522, waits while four
  reads snoop it at 54-cycle steps (two of them younger and past YIELD_LIMIT), and snoops it again
  at cycle 766. The burst answers at cycle 1,068.
- `top_fabric_poison_fatal`: stops at the request watchdog (cycle 2,816), as
  `top_fabric_poison_forward`. With read poison counted in the returned bytes it no longer stops
  at the model error of cycle 921, and a hand run with `+req_limit=30000` passes with 4 RPOISON
  records (the model allows 4 to 28) and the longest request at 4,213 cycles.
- The inbound answer check is on in every test, with the allowance of the test plan (Inbound
  answer allowance) where a quarantine, memory AW or W backpressure or a slow outbound answer
  delays the answer. The allowance uses the specification's quarantine end, which the design can
  exceed (row H-3).
- The stale poisoned fetch: the specification now says a fetch whose data is not returned may log
  RPOISON but need not, because no device consumed its poison, and the reference model requires a
  record only for the returned data (`top_poison_stale_fetch` passes). The design logs one record
  for a line fetched twice from poisoned data.
- The fault model orders the candidates of a request-failing fault by the election order within one
  port only (a younger read while an older read of its port has issued no SR since its AR, an
  ordered write behind an unlanded older write of its port). Candidates of different ports are not
  ordered. The TIMEOUT record of an answer inside the window is pinned only when one candidate
  settles alone. The refresh of a released, yielded, aborted or failed write's CPU line is not
  tracked by the model and can still be matched to a pending device write with the same bytes.
  The fabric model's check of fabric rule 7 cannot see when the slice decided an answer, so an
  answer queued longer than a successor's snoop round trip would not be flagged.
- `top_perf_write_rate` meets 0.76 on every port at its seed (0.796, 0.798, 0.815, 0.804 with the
  handover). Other seeds were not measured on the landed tracker. On the earlier rules, 80 write
  trackers per slice gave 0.751 to 0.802 at another seed, so the margin depends on the seed.
- Setup at 575 MHz (`make synth-trk`, hierarchical, `syn/results.rst`): the tracker with the
  same-line logic misses by 87.2 ps at 221 endpoints. One group runs from the read return unit's
  answer pick, through two reductions over its grant, into the table's pool request registers
  (-87.2 ps, 29 endpoints). The other runs from the allocation through `snoop_nxt` into
  `owned_nxt` and on to the yield check's done bits (-51.4 ps, 192 endpoints). RTL fixes are
  proposed in `syn/results.rst` and have not been built. The byte span lookup that read poison now
  uses (a 128-entry span table read by the tag of the memory and snoop data) was not synthesized.
  The full slice (-112.5 ps hierarchical) was last synthesized before the same-line logic and has
  no new figure (its run was stopped in technology mapping). The own and snoop units' paths that
  failed after the write path changes (-77.1 and -75.4 ps) are fixed (+55.2 and +168.1 ps). After
  the quarantine end change the snoop unit meets setup with only +1.1 ps, through the pop decision
  of its result queue into the load enable of the RAM read stage, and a run one small change
  earlier gave +81.4 ps. The own unit was not synthesized again after its inbound snoop queue
  stopped starting lookups while an answer waits, which adds one term to the lookup load. The port
  group was not synthesized again after the shared decode changes. The crossbar drives the
  tracker's `i_rq_valid` from its request queue's count compare rather than from a flop, so that
  unit boundary has no register.
- The whole block (`make synth SYNTH_HIERARCHICAL=1 PD_CORES=2`, on main as of the start of this
  round, at low priority beside the other runs) read and elaborated in 20 minutes at 3.4 GB. After
  3 hours of its synthesis step, at a peak of 10.6 GB, it was in technology mapping and had mapped
  6 modules (the register unit, its counters and the four ports' data units). The mapping takes
  every instance on its own, so identical instances are not mapped once, and the run was left
  unfinished at the end of the round. Flat it did not finish in an earlier round (1 hour 31
  minutes at 8.6 GB). Block timing stands on the units of `syn/results.rst` and their boundary
  constraints.
- Layout: bhm_err passes `syn/pnr_check.py` (`make pnr-err`, 2 hours 22 minutes). `make pnr-mem`
  did not finish: its first attempt was stopped in detailed routing, in pin access, after 2 hours
  16 minutes, and its fast-corner hold margin after global routing is +0.9 ps, so the routed
  layout may miss hold. A second run took it up at detailed routing and was stopped in the first
  optimization iteration at 40 % with 1,709 violations, at 10.1 GB (`syn/results.rst`). bhm_csr, the reduced slice and the port group were not laid out. The
  gate-level reset check (`make gls`) passes on the reduced slice's netlist of an earlier round.
- `make formal` runs in CI beside the tests. Its last full run took 290 s at a load average of 34 to
  39 on 8 cores, and one run at a load of about 40 took 338 s and stopped the read tracker quota
  proof at the 300 s limit then in force (now 600 s per task). The five-minute figure therefore
  depends on the load. The first full run with the inbound snoop queue's proof without a gap
  between snoops took 549 s at a load average of about 25, with every task passed and the read
  tracker quota proof the longest at 449 s. Run one after another at a load of about 20, the
  queue's four tasks took 98, 140, 52 and 42 s (bounded proof and cover, free proof and cover),
  against 40, 94, 35 and 29 s for the proof with the gap, so the figures in the test plan (Formal
  proofs) are of the earlier proof. A later full run of `make formal` on the same proofs took 106
  s at a load average of about 10, with every task passed.
- `make regress` has not been run in full. Of the five rows that pass in `make test`, 46 runs at
  ten times their length ended (`top_uc4_strict` and `top_uc4_ro` at seeds 1 to 20,
  `top_uc4_ro_ido` at seeds 1 to 5 and 7), and all failed on the completion bound, 45 at the request
  watchdog on reads and one (`top_uc4_ro`, seed 3) at the test's own bound check (2,657 cycles). The
  use case 4 tests answer outbound snoops after 40 to 59 cycles and inject faults at about one per
  86 requests, which is outside the conditions of the bound. `top_uc4_fatal`,
  `top_fabric_random_faults` and the rest of `top_uc4_ro_ido` did not run (test plan, Regression).
- The protocol models leave out the timeout and quarantine, non-snooped writes, aborts and write
  chains longer than two, and programs bhm_msg_v2 and v3 restrict the agents to one line to stay
  under five minutes (see the protocol models document). The rule that a read ahead of its
  ordering point ranks last on a held line (row H-1) is shown safe by the models, not needed,
  because they have no snoop timeout.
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
- The elaboration check runs at the reduced tracker counts (16 read, 8 write); at full size Yosys did
  not finish within 15 minutes. The full-size design is read by `make lint` and by the first step
  of `make synth`, which reads and elaborates the whole block at full size in 17 minutes.
- Port delays are now taken from the clock pin of one of the block's own flops (`syn/bhm.sdc`), so
  that after clock tree synthesis they carry each corner's insertion delay. On bhm_err after clock
  tree synthesis, with placement parasitics and the sign-off script run by hand, inputs meet hold at
  both corners (worst +32.6 ps at the slow corner and +28.5 ps at the fast corner), where 988 inputs
  missed by up to 55 ps before. The reference flop is an arbitrary one, so the input hold margin can
  be optimistic by the tree's skew (about 30 to 40 ps). No routed block has been checked yet.
- The crossbar keeps each write queue's head and next lines in registers and the rest in two
  register files per port. It maps to 211,694 cells and meets setup by 39.2 ps (`make
  synth-xbar`). Before its payload read request took the slice's pop last, the RTL missed by 31.6
  ps at 65 register file read address pins. The worst path is still the pop to that address, most
  of it unbuffered fan-out before placement. It and the port group (321,464 cells) are above the
  flow's 40,000-cell size for layout. `xbar_drain` and `top_perf_write_rate` keep their figures.
- The port group change that merged the first-set searches was checked for equivalence only in
  part: `bhm_ord_pick` is equivalent (123 of 123 partitions), `bhm_ord` before the class-search
  change proved 91 of 102 partitions (the 11 open ones are the repacked tables and their readers),
  and neither the read return unit nor the class-search change was checked formally. They rest on
  the unit and top-level tests. The ordering unit's generated simulation model grew from 3.2 to 5.4
  MB with the per-group mask decodes.
- `make coverage` has not been run on the whole list since five directed tests of the 8 bins it
  missed were added (`top_inbound_failed_write`, `top_inbound_failed_writeback`,
  `top_inbound_nonsnooped_write`, `top_inbound_quarantine_read`, `top_ro_si_clean`). The earlier
  whole-list run hit 142 of 150 bins, and `make coverage TESTS='<the five>'` hits the other 8, so
  no merged figure has been measured (test plan, Coverage). The tests that fail write no coverage
  data, so their share is not in the figures.
- `top_uc4_strict` runs different fabric, agent and memory traffic in the coverage build than in
  `make test` at the same seed (the same bursts, but 1,543 against 1,499 inbound snoops, and its
  longest request 1,711 against 1,504 cycles). The coverage build changes the random draws or the
  random initial state of some part of the testbench, and which part was not found. Both runs pass
  on the current RTL. Its earlier stop at the request
  watchdog in the coverage build was on older RTL and was not reproduced.
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
- The port group slack figure is of the RTL before the shared group and place decode
  (`bhm_ord_select`) and the head stop search through `bhm_ord_first`. Those changes were proved
  equal to the logic they replace with Yosys equivalence checks of each replaced piece, not of the
  whole units, and the port group was not synthesized again. The crossbar's figure above is of the
  current RTL, with its write line header types.
  The ordering unit alone meets setup by 362.1 ps with them, against 346.8 ps before (`make
  synth-ord`).
  The group pick of `bhm_ord_pick` and the grouped pick of `bhm_rr_arb` keep their own first-set
  searches, because the versions built on `bhm_ord_first` lost setup slack when synthesized alone:
  `bhm_ord_pick` fell from 715.7 to 624.1 ps (`make synth-ord_pick PD_UNITS=ord_pick`), and the
  arbiter at 192 requesters from 394.4 ps to 360.0, 331.5 and 372.5 ps in three versions
  (`make synth-rr_arb`).
