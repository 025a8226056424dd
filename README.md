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
- A slice takes a memory read beat and a snoop data beat in every cycle without back-pressure: the
  read buffer has a bank for each, and the later write of a read tracker decides its line.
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
| `make synth`, `make synth-<block>` | synthesis of every distinct unit at full size and setup timing of the block linked from their netlists (`make synth-link`, `LINK_TOP=top`, `slice` or `port_group`), or synthesis and timing of one block, on ASAP7 (not in CI) |
| `make pnr` | layout of every unit on its own, at full size or at its layout size (below), each passed or failed by `syn/pnr_check.py`. make stops at the first block that fails, and `make -k pnr` runs them all. `make pnr-<block>` lays out one block of `PD_BLOCKS` (not in CI) |
| `make gls` | gate-level reset check of one synthesized block in Icarus (`GLS_BLOCK=slice`, the reduced slice, or `port_group`): every flop starts unknown, every request valid is held low and data inputs stay unknown, and every control output must be known in each of the 200 cycles after reset. No request is sent (not in CI) |
| `make gls-top` | top-level tests of `dv/tb/tests.txt` (`GLS_TOP_TESTS`, default `top_random_strict`) with the four memory masters, the error unit and the register unit as their synthesized netlists on the ASAP7 cell models, the other units as RTL with every RAM wrapper on the register file tile models, checked by the reference model (not in CI) |
| `make gls-mem` | the memory master's unit tests on the same netlists and models as `make gls-top` (not in CI) |

The block is far past the 40,000 cells that the requirements set for a layout, so `make pnr` lays
it out unit by unit from the one configuration (`syn/config.mk`) and constraint file
(`syn/bhm.sdc`). The error unit, the register unit and the memory master (40,227 cells) are laid
out at full size (`err`, `csr`, `mem`). The other units are far past 40,000 cells at full size and
are laid out smaller:
the tracker, snoop and own units at 16 read and 8 write trackers (`trk_reduced`, `snp_reduced`,
`own_reduced`), the crossbar at one port and two slices (`xbar_reduced`), and the port, ordering and
read return units at the port group's table sizes under `BHM_LAYOUT_REDUCED` (`port_reduced`,
`ord_reduced`, `dat_reduced`), as the microarchitecture gives under Storage. At those sizes the
tracker (49,079 cells), the own unit (81,471), the port (73,456), the ordering unit (44,770) and the
read return unit (49,406) are still past 40,000 (`make synth-<block>`). The logic of
bhm_slice, bhm_port_group and bhm_top outside their units is timed with the whole block by `make
synth` and is not laid out.

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | missed: 0.742, 0.767, 0.774 and 0.784 at the test's seed, with a home node that never holds AWREADY or WREADY low. With a home node that held W for a cycle behind its AW, 0.794, 0.780, 0.787 and 0.806 at the same seed, and at seeds 1 to 5, on RTL of an earlier round, lowest 0.764 (port 1, seed 5) | `make test TESTS=top_perf_write_rate`, `make regress TESTS=top_perf_write_rate SEEDS=5` |
| read rate per port, four ports, 256-byte bursts of lines that miss everywhere | at least 0.76 lines per cycle | 0.768 on every port at the test's seed | `make test TESTS=top_perf_read_rate` |
| slice read rate, one slice read by four ports | 0.76 lines per cycle | 0.765 | `make test TESTS=slice_read_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 175 | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer, use case 3 (eight agents contending, no memory or snoop channel stall) | at most 64 cycles | longest 63 (`top_inbound_release`) and 49 (`top_dr9_head_stall`) | `make test TESTS='top_inbound_release top_dr9_head_stall'` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 59 | `make test TESTS=top_perf_write_rate` |
| completion bound under use case 4, one fault per 100 requests | every request within the snoop timeout plus 2,000 cycles | met at the tests' seeds by `top_uc4_strict`, `top_uc4_ro`, `top_uc4_ro_ido` and `top_uc4_fatal`. At ten times length `top_uc4_strict`, `top_uc4_ro` and `top_uc4_fatal` pass at every seed run (longest 2,352 of 2,512 cycles) and `top_uc4_ro_ido` misses at 7 of 15 runs (up to 2,490 of 2,256 cycles): seeds 1 to 10 before the tracker table split and the testbench's new generators (35 of 40 pass), seeds 1 to 5 after them (18 of 20 pass). Seeds 11 to 20 not run | `make test TESTS='top_uc4_*'`, `make regress TESTS='top_uc4_strict top_uc4_ro top_uc4_ro_ido top_uc4_fatal' SEEDS=20` (stopped after seed 10) and `SEEDS=5` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only, full size | no negative slack | Units alone: bhm_port +395.4 ps, bhm_ord +298.9 ps, bhm_dat +84.9 ps, bhm_xbar +36.6 ps, bhm_own +42.1 ps, bhm_snp +86.3 ps, bhm_mem +889.7 ps, bhm_err +982.1 ps, bhm_csr +607.6 ps. Missed: the tracker, -26.0 ps at 4 endpoints before the read buffer hold (Known issues). Linked from unit netlists, on netlists of earlier RTL: port group +103.4 ps, and the whole block -43.1 ps at 16 endpoints, every one inside a tracker | `make synth-<unit>`, `make synth-link` (see `syn/results.rst`) |
| layout at 575 MHz, both corners | no router DRC violation, no negative setup or hold slack | Not met. Routed on the current configuration: bhm_ord at its layout size fails setup by 42.5 ps at the slow corner, and bhm_dat at its layout size fails hold by 13.4 ps at the fast corner, both with 0 DRC violations. The other blocks were not routed on it (Known issues). The last routed layouts of bhm_err and bhm_csr passed, before the tap cell change | `make pnr-ord_reduced`, `make pnr-dat_reduced`, `make pnr-err`, `make pnr-csr` (see `syn/results.rst`, Layout) |
| gate-level check | the synthesized netlist passes one top-level test and leaves reset from unknown state with every control output known | `top_random_strict` passes with the four memory masters, the error unit and the register unit as synthesized netlists on the ASAP7 cell models and every RAM wrapper on the register file tile models, the other units as RTL. The memory master's 12 unit tests pass on its netlists. The reduced slice's netlist leaves reset with every control output known in Icarus. All on the RTL before the read buffer hold and the registered slot release, which change no netlist of the gate-level top run | `make gls-top SIM_OPT=-O0`, `make gls-mem SIM_OPT=-O0`, `make gls` |
| RTL line and branch coverage, cover points | at least 90 % of lines and branches, every cover point | 99.7 % of lines (3,591 of 3,602), 95.7 % of branches (5,689 of 5,942), 146 of 150 cover bins, over 175 of the 225 tests (174 pass), run in parts on the RTL before the tracker table split. The tests for the four missed bins did not run | `make coverage JOBS=2 SIM_OPT=-O0`, in parts (test plan, Coverage) |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- Use case 4 in long runs. On the RTL before the tracker table split and the testbench before its
  per-model random generators, `make regress TESTS='top_uc4_strict top_uc4_ro top_uc4_ro_ido top_uc4_fatal'
  SEEDS=20 JOBS=3` was stopped after 40 of its 80 runs (seeds 1 to 10, test plan, Regression), and
  35 passed. `top_uc4_strict`, `top_uc4_ro` and `top_uc4_fatal` passed at every seed run (longest
  requests up to 2,103, 2,352 and 2,309 of 2,512 cycles). `top_uc4_ro_ido` (timeout 256, bound
  2,256 cycles) failed at seeds 2, 4, 6, 7 and 9. Seeds 2, 7 and 9 stopped at the request watchdog
  on reads open 2,324, 2,490 and 2,269 cycles, and seeds 4 and 6 failed the test's check of its
  longest request at 2,334 and 2,265 cycles. Each late request is a read waiting behind older reads
  of its port and AXI ID that were returned one after another, each about one memory round trip
  after it reached the head of its ID and long after its ordering point: non-snooped reads issued
  before their ordering point, and a read whose watch fired after that point. At seeds 2 and 7 a
  write waiting for a quarantine first held the ordering point for about 1,100 cycles. Traced at
  the ports only. The likely cause, read from the design and not confirmed by a trace inside it:
  the slice judges the ordering point of an IDO read against its port's head rather than its
  requester class's head (microarchitecture, Tracker), so under RO_IDO the early refetch of a
  stale read does not start before bhm_dat pulls the read, and the reads of one ID are fetched
  again one at a time at their pulls. A fix needs the class heads in the slice, or a stale check
  from bhm_dat ahead of the pull, and was not built. Seeds 11 to 20 were not run, so use case 4's
  long-run acceptance is not shown. The earlier passes of `top_uc4_strict` at seeds 1 to 3 came
  from the previous version of the test, at one fault per 75 requests. On the design with the
  split and the testbench with the new generators, `make regress` of the same tests with `SEEDS=5`
  passed 18 of 20 runs, and `top_uc4_ro_ido` failed at seeds 1 and 2 (2,271 and 2,298 cycles, not
  traced). The slice testbench opens
  the data window of a read fetched again at the start of its second fetch and fails a second
  fetch that starts before the read's ordering point.
- `top_uc4_ro_ido` at ten times its length and seed 8 (`make regress`, test plan, Regression)
  stopped at a reference model error, on the RTL before the early refetch. Traced with the design's
  events, the design was right and the model wrong: it carried the order of an aborted burst on to
  the older writes of its port. The model is fixed, and the run then stops at the request watchdog
  at cycle 6,656 (a read accepted at 4,206, longest request 2,279 cycles). On the current RTL it
  passes (longest request 2,215 cycles).
- The completion bound (the snoop timeout plus 2,000 cycles) is not met under agent contention,
  which lies outside its conditions (interface specification, Requests that meet, Completion
  bound). The tests that load the block beyond those conditions (`top_inbound_release`, the four
  random tests, `top_memory_errors`, `top_fabric_contended_faults`, `top_fabric_window_answers`,
  `top_fabric_poison_forward`, `top_fabric_poison_fatal`, `top_h2_inbound_around_yield`,
  `top_h2_nonsnooped_yield` and the use case 4 stress tests) check every request against its own contention bound instead and pass
  (test plan, Contention bound, `make test`). Measured before the early refetch, their longest
  requests took 1,722 to 5,185 cycles and up to 737 requests per test took longer than the timeout
  plus 2,000. No request took longer than its contention bound. The bounds come to tens or hundreds
  of thousands of cycles, because every older write line of the port without its B and every
  request counted on the lines adds a step of S + W + 64 cycles, so the check shows that no request
  is stuck rather than a tight latency. The check's failure path fires on a deliberate test fault,
  applied to a copy of the testbench only, that makes the design take its memory B late (test plan,
  Contention bound, Planted fault): `top_h2_inbound_around_yield` and `top_h2_nonsnooped_yield`
  stop at the check of open requests, and `top_h2_nonsnooped_yield` fails at the request's
  completion when the fault ends between its bound and the next check. Where the specification's text leaves a choice the testbench takes the
  smaller bound.
- `top_c4_yield_quarantine_chain`: the case of design review rows C-4 and H-2, with an agent load
  reaching the slice while the home node holds the refresh of the yielded write's CPU line, so the
  read issues SR and waits out its quarantine. Port 0's write of the second line has no response
  after 2,064 cycles (request watchdog at cycle 2,304). A hand run with `+req_limit=100000`
  passes every other check, each line takes one SR and its fault, and the longest request takes
  2,259 cycles. The design review gives no fix. Row H-2's other case, a yielding write that skipped
  its own snoop, is built by `top_h2_nonsnooped_yield` with one faulted line, and it passes
  (longest request 1,425 cycles).
- `top_h2_inbound_around_yield` (row H-2) takes 2,258 cycles against the 2,064 of its completion
  bound and passes its contention bound (15,192 cycles).
- Design review row H-3: quarantine ends leave the snoop unit on their own output and may pass
  their tracker's TIMEOUT and LATE_MOD results. The snoop unit tests measure at most 11 cycles
  after the response bound there (`snp_quar_end_64`), against 15 allowed, and
  `top_h3_quarantine_end` passes at the ports. The tracker still leaves a quarantine only after its
  TIMEOUT result has arrived, so a TIMEOUT result held in the result queue past the response bound
  by a stalled error record channel delays the line's release. At the top level the error unit
  never stalls (interface specification, Errors), and no slice or top-level test builds that case.
  The record path delays it without a stall as well (design review row RF-6): each TIMEOUT result
  may wait 24 cycles for every logging result ahead of it, so with a timeout of 512 and 40 snoops
  unanswered in consecutive cycles the last result can arrive about 1,750 cycles after its snoop,
  beyond the 1,040 cycles of the contention bound's F. No test builds that case, and the proposed
  fix (the quarantine end taking the failure itself, so no result waits for the record path) was
  not built.
- A read's passed ordering point was judged afresh every cycle from the port's head, so a read that
  waited while the head ran half the sequence space past it counted as ahead again, made no owner
  yield and snooped instead of taking a held line (the cause of `top_uc4_ro` and `top_uc4_fatal`
  exceeding the bound).
  The mark now stays set until the tracker is used again. No slice test builds that case.
- The inbound answer check is on in every test, with the allowance of the test plan (Inbound
  answer allowance) where a quarantine, memory AW or W backpressure or a slow outbound answer
  delays the answer.
- The stale poisoned fetch: the specification now says a fetch whose data is not returned may log
  RPOISON but need not, because no device consumed its poison, and the reference model requires a
  record only for the returned data (`top_poison_stale_fetch` passes). The design logs one record
  for a line fetched twice from poisoned data.
- The fault model orders the candidates of a request-failing fault by the election order within one
  port only (a younger read while an older read of its port has issued no SR since its AR, an
  ordered write behind an unlanded older write of its port). Candidates of different ports are not
  ordered. The TIMEOUT record of an answer inside the window is pinned only when one candidate
  settles alone. The model counts the CPU lines that SRI and SI answers deliver with MODIFIED data
  and requires each in the next full-line write of its line. A full-line write that fits both such
  a refresh and a pending device write with the same bytes is settled at that write's B, or by a
  second landing of its bytes before it. No test run reached that case. The fabric model's check of
  fabric rule 7 cannot see when the slice decided an answer, so an answer queued longer than a
  successor's snoop round trip would not be flagged.
- Setup at 575 MHz (`syn/results.rst`). The tracker misses by 26.0 ps at 4 endpoints (`make
  synth-trk SYNTH_HIERARCHICAL=1`, 331,219 cells) on the RTL before the read buffer hold, which adds
  one term to the pool request. With that hold, while the early return of a directly answered read
  also looked up the queued answer bit of its tracker, it missed by 281.8 ps at 89 endpoints, from
  the memory data's tracker index through the early return into the read quota (334,528 cells).
  That lookup was removed, and the tracker was not synthesized again on the final RTL. The table is split into bhm_trk_tbl (553 lines of logic) and bhm_trk_tbl_rd (291), with
  the allocation written after the per-entry update. An earlier split that let the allocation cross
  the new boundary twice missed by 264.1 ps at 2,214 endpoints. The own unit's release answers
  (`i_rel_rsp`) come from a register in the crossbar through wiring only, so their path into the own
  unit's inbound snoop queue starts at a register and meets setup (+42.1 ps, `make synth-own`).
  A register at the own unit's input as well was tried, alone and with the write freed in the cycle
  its inbound answer is sent. The register alone gave 0.791, 0.748, 0.786 and 0.790 lines per cycle
  at the test's seed, and with the early free `make regress TESTS=top_perf_write_rate SEEDS=5`
  fell below 0.76 at seeds 2, 3 and 5 (lowest 0.720). Each loss came with about twice as many
  granted releases on one port. It is not in the design. The commit input is registered at the own
  unit's input.
- The whole block is timed by `make synth`, which links the unit netlists under bhm_top. Linked
  (`make synth-link LINK_TOP=top` with `LINK_NETLISTS` naming netlists built earlier) with the
  tracker before its table split, it misses by 43.1 ps at 16 endpoints, the tracker's 4 in each
  slice, and every path outside the trackers meets setup (`syn/results.rst`, Block timing). The
  link took about 10 minutes and 14 GB. It was not repeated with the split tracker. Some of the unit
  netlists are of RTL a little older than the design's, with the same logic as far as the unit's
  files go (listed in `syn/results.rst`), and the ordering, read return and snoop units' netlists
  are from before the FIFO's registered empty flag.
- Layout: `make pnr` fails, and no block passes `syn/pnr_check.py` on the current configuration.
  bhm_ord at its layout size misses setup by 42.5 ps at the slow corner (TNS -217.1 ps) from the
  window head pointer, whose fanout of over 150 reaches the commit pick through three buffer
  stages, to `o_commit`. bhm_dat at its layout size misses hold by 13.4 ps at the fast corner (TNS
  -1,768.5 ps) on the write data pins of its return buffer tiles, which the hold repair before
  routing had met on estimated parasitics. Neither was run a second time. bhm_snp's detailed
  routing was stopped by the kernel for lack of memory (12.8 GB, second pass), bhm_xbar's was
  stopped in pin access to leave memory to the test run, bhm_own stopped in clock tree synthesis to leave memory to a
  router, and bhm_err, bhm_csr, bhm_mem, bhm_trk and bhm_port reached global routing but were not
  routed (figures in `syn/results.rst`, Layout). The detailed router needs 12 to 23 GB a block here,
  so routers run one at a time. The last routed layouts of bhm_err and bhm_csr passed, but were not
  run again after the tap cell change. bhm_trk, bhm_own, bhm_port, bhm_ord and bhm_dat are still
  past 40,000 cells at their layout sizes. The glue of the slice, the port group and the top is not
  laid out.
- The port group's unit tests run at its layout size too (`port_reduced_*`, `ord_reduced_*`,
  `dat_reduced_*`). The ordering bench holds its delayed owned reports for a time scaled with the
  window (150 cycles at 256 entries, 75 at 128), because at 150 cycles a 128-entry window cannot
  keep the stream rate that `ord_*_stream_held` checks. The port bench does not check the burst
  limit directly. No crossbar test runs on the register file tiles at the crossbar's layout size.
- The snoop unit's split into bhm_snp, bhm_snp_tmr and bhm_snp_out was proved equivalent to the
  unit it replaced with eqy at the reduced tracker counts (3,110 of 3,110 partitions, with three
  internal nets left unmatched). At full size 1,140 of 5,843 partitions were proved when the run
  was stopped, and the rest were not run.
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
- The random and fabric fault rows of `make regress` and `top_uc4_contended` ran at seeds 1 to 20
  on the RTL and testbench before this round's changes (240 runs, test plan, Regression). Every one
  failed on the completion bound, 239 at the request watchdog and one (`top_uc4_contended`, seed
  2) at the test's end-of-run check (2,549 cycles). None failed on a data check, an assertion or an
  inbound answer. They were not run against the contention bound.
- The protocol models leave out the timeout and quarantine, non-snooped writes, aborts and write
  chains longer than two, and programs bhm_msg_v2 and v3 restrict the agents to one line to stay
  under five minutes (see the protocol models document). The rule that a read ahead of its
  ordering point ranks last on a held line (row H-1) is shown safe by the models, not needed,
  because they have no snoop timeout. The early refetch of a stale read is not in the models. On
  the current models `make model` passes all nine programs (the longest, bhm_msg_v1, 1,411,314
  states in 162 s at a load average of about 25).
- The completion bound cannot hold against every fabric the specification allows. The fabric may
  answer any snoop just under the timeout, and a strictly ordered chain of writes on lines whose
  snoops are answered that way waits a multiple of the timeout (interface specification, Requests
  that meet, Not bounded). The tests use single slow answers, and the use case 4 tests answer
  outbound snoops after 40 to 59 cycles.
- A hand run of the top testbench with `+seed=N` alone draws the test sequence and the processes it
  forks from `+verilator+seed`, because `$urandom(seed)` reseeds only Verilator's shared generator.
  The runner adds `+verilator+seed+N`, and the first line of each test's log is the command that
  repeats the run. The fabric, agent, memory and master models draw from `+seed`.
- The tracker occupancy tests fill slice 0 only, and count write trackers on the outbound snoop
  channel, because memory writes carry AWID 0 and the interface does not tie a write tracker to its
  memory write. Their exact per-port shares are checked for one arrival order of the ports.
- The elaboration check runs at the reduced tracker counts (16 read, 8 write); at full size Yosys did
  not finish within 15 minutes. The full-size design is read by `make lint` and by the first step
  of `make synth-top`, which reads and elaborates the whole block at full size in 17 minutes.
- Port delays are now taken from the clock pin of one of the block's own flops (`syn/bhm.sdc`), so
  that after clock tree synthesis they carry each corner's insertion delay. On bhm_err after clock
  tree synthesis, with placement parasitics and the sign-off script run by hand, inputs meet hold at
  both corners (worst +32.6 ps at the slow corner and +28.5 ps at the fast corner), where 988 inputs
  missed by up to 55 ps before. The reference flop is an arbitrary one, so the input hold margin can
  be optimistic by the tree's skew (about 30 to 40 ps). On bhm_csr after clock tree synthesis, run
  the same way, every input meets hold (+30.4 ps at the slow corner and +24.4 ps at the fast
  corner). On the routed bhm_csr every constrained input bit meets hold at both corners (worst +40.5 ps at
  the slow corner and +33.6 ps at the fast corner, `make pnr-inputs-csr`).
- The crossbar keeps each write queue's head and next lines in registers and the rest in two
  register files per port. It maps to 219,598 cells and meets setup by 38.3 ps (`make
  synth-xbar`, with the FIFO's registered empty flag, which now drives the tracker's request
  valid from a flop). Before its payload read request took the slice's pop last, the RTL missed by 31.6
  ps at 65 register file read address pins. The worst path is still the pop to that address, most
  of it unbuffered fan-out before placement. It and the port group's units are laid out at their
  layout sizes only. `xbar_drain` and `top_perf_write_rate` keep their figures.
- The port group change that merged the first-set searches was checked for equivalence only in
  part: `bhm_ord_pick` is equivalent (123 of 123 partitions), `bhm_ord` before the class-search
  change proved 91 of 102 partitions (the 11 open ones are the repacked tables and their readers),
  and neither the read return unit nor the class-search change was checked formally. They rest on
  the unit and top-level tests. The ordering unit's generated simulation model grew from 3.2 to 5.4
  MB with the per-group mask decodes.
- The coverage build drew other fabric, agent and memory traffic than `make test` at the same seed,
  because Verilator's shared generator served the testbench's model and agent blocks in the
  scheduler's order. The models now draw from generators of their own seeded from `+seed` (test
  plan, Random draws in the two builds). `top_fabric_random_faults`, `top_uc4_strict` and
  `top_fabric_poison_fatal_one_line` give the same logs in both builds and pass. Every random
  test's traffic at a given seed changed with it, so the `make regress` runs listed here, all made
  with the earlier testbench, cannot be repeated as they were.
- `make coverage` was not run to its end on the current RTL. 175 of the 225 tests ran
  (`SIM_OPT=-O0`, in parts, before the tracker table split), giving 99.7 % of lines, 95.7 % of
  branches and 146 of 150 cover bins. The 7 crossbar unit tests, the 7 `env_loop` tests and 36
  top-level tests did not run (test plan, Coverage), among them the tests of the four missed bins.
  No exclusion is used. The line numbers of bhm_trk_tbl in the test plan's coverage lists are those
  before the split.
- `top_fabric_poison_fatal_one_line` passes only if an agent store makes its line MODIFIED before a
  snoop of slice 1, because its directed poison fault fits only a MODIFIED answer. At another seed
  it can fail its check that every directed fault was applied without a design fault.
- The group pick of `bhm_ord_pick` and the grouped pick of `bhm_rr_arb` keep their own first-set
  searches, because the versions built on `bhm_ord_first` lost setup slack when synthesized alone:
  `bhm_ord_pick` fell from 715.7 to 624.1 ps (`make synth-ord_pick PD_UNITS=ord_pick`), and the
  arbiter at 192 requesters from 394.4 ps to 360.0, 331.5 and 372.5 ps in three versions
  (`make synth-rr_arb`).
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
- Shared code not yet merged: the crossbar route still works out its skid buffers' next count
  beside the FIFO's own (bhm_fifo computes the same next count for its registered empty flag but
  does not output it), the tracker table writes its free, wake and pool tests inline and again in
  its assertions (the functions that would serve both were part of an earlier table split,
  which was not kept), and the one-hot select of a picked tracker's line is one function in
  bhm_trk_iss only, while the other tracker modules keep their own selects at other widths.
  Giving bhm_fifo an output of its next count would leave 23 instances with an unconnected
  output, which the lint target flags, so the crossbar route keeps its own count.
- The tracker table split was proved equivalent with eqy at the reduced tracker counts to the table
  with the allocation written after its per-entry update (3,156 of 3,156 partitions), and the
  one-step refetch to the table before it (3,431 of 3,431). The step between them was not proved.
  It differs only where a tracker allocated in a cycle is also changed by that cycle's update, or a
  read tracker is in the ownership marking state, and rests on the assertion a_alloc_idle and the
  tests (the 45 slice and tracker unit tests give the same logs before and after the split).
- `top_perf_write_rate`: port 0 writes 0.742 lines per cycle against 0.76 at the test's seed
  (ports 1 to 3 0.767, 0.774 and 0.784). The write trackers of every slice stay full (62 of 64 busy
  on average), so a slice's rate is set by how long a write tracker is held. Without agents a
  tracker is held about 63 cycles and every port makes 0.958. The test's agents load lines that are
  owned and not yet committed, each such load costs a release and a fresh SI round trip, and the
  hold grows to 70 to 79 cycles. The port with the most granted releases is the slowest (port 0
  had 212 at this seed, port 3 62). With the home node that held W a cycle behind its AW, seeds 1
  to 5 give 0.780, 0.790, 0.857, 0.782 and 0.777 as the lowest port, and with the current one
  0.742, 0.819, 0.786, 0.809 and 0.768, so the faster home node moves which loads land on owned
  lines rather than slowing writes. Measured by hand runs of the top testbench with temporary
  probes. The test's agents pick among the 160 newest lines queued at the masters, which at this
  rate covers every line in flight. No design change was made.
- The read rate has almost no margin. A read tracker answered from its arriving memory data is held
  168 cycles at the tests' 160-cycle memory round trip, and 128 trackers carry 0.762 lines per cycle
  at that hold time against the 0.76 needed (`slice_read_rate` 0.765, `top_perf_read_rate` 0.768).
  A read answered after its data arrived (its pull came late), one whose line a CPU holds modified,
  or one without the speculative memory read is held longer, so such traffic runs below 0.76.
- `top_readpath_poison_fatal` passes at its seed on the current RTL. On the RTL before the read
  buffer hold it failed: an inbound INVALIDATE to line 0x406028 of slice 2 was answered
  RELEASED 74 cycles after its handshake against the test's allowance of 72 (64, and 8 because the
  SI took 48 cycles). The SI for the line's next write was issued 7 cycles after the inbound
  handshake, and the write's memory data handshake came 17 cycles after its MISS, with the memory
  channel idle. The specification gives no figure for the time from MISS to the write-back, so
  whether the design or the allowance is wrong is not decided, and the path is unchanged.
- Found by reading, not tested: the reference model's group check lets the oldest stored value of a
  line match a read even when the line was replaced before the read's AR, so a read that returned
  that stale value would pass the model. The read buffer tests compare every read with the line's
  value themselves and do not depend on it. Other tests do.
- Found by reading: in the read return unit a picked answer loses the answer register to a direct
  answer from arriving memory data, and nothing bounds how many cycles in a row that can happen. No
  answer is lost, and no test has shown a long wait.
- The snoop unit counts stray and illegal responses that wait for an error record in 16-bit counts
  that wrap rather than saturate. The interface specification puts a flood of 65,535 waiting
  records outside its scope, so a wrap loses records only beyond that limit.
- A write-back is picked only while fewer than 256 picked write-backs have their completion in the
  own unit. A write-back for an inbound snoop therefore waits, and its answer with it, while the
  home node holds back 256 responses. At the testbench latencies this never happens.
- The reference model does not fail a line that still owes the memory write of an SR answered
  MODIFIED when the test ends. A missed refresh is seen only if a later access of the line reads
  memory.
- The crossbar queues placements, pulls and pulled data per (source, destination) pair, which
  grows it to 305,619 cells (219,598 before), and bhm_dat holds 192 return slots per port. Both are
  laid out only at their layout sizes.
- The gate-level top-level test covers the memory masters, the error unit and the register unit as
  netlists, and `top_random_strict` is its only test. The other units are RTL, with their RAM
  wrappers on the tile models, because the full block does not finish synthesis here. Verilator
  starts every flop from a random value and has no unknown state, so `make gls-top` and `make
  gls-mem` check function, not the spread of unknown values. The error and register unit netlists
  have had no check from unknown state. `make gls-mem` runs slice 1's netlist only, and the
  netlists of slices 0, 2 and 3 run only in `make gls-top`. A failing test in `make gls-top` hides
  the results of the tests after it.
- The register file tiles of the RAM wrapper run in the unit tests of the memory master, the snoop
  unit and the crossbar (`mem_tiles_*`, `snp_tiles_*`, `xbar_tiles_*`, in `make test`). The tile
  models hold their output while read enable is low and return the old contents for a read of an
  entry written at the same edge. The platform's Liberty does not state either, so both are
  assumptions. Only the memory master was shown not to depend on them (its tile tests pass with
  both returning random data). The own unit's line buffers and the read return unit ran on tiles
  only in `make gls-top`, not in `make test`.
- A WRAP read that comes back to its start line replays that line from one of two stash entries per
  port. A third such burst waits at issue until an entry is free and holds back the later ARs of its
  port, so back-to-back reads of that shape run at about two per read latency. No figure is
  specified for them.
- The contention bound counts at most eight writes of a slice ahead of a write that an inbound
  snoop waits for. Read from the memory master's queues, up to nine can be ahead (two urgent
  queued, two in the buffer read, three issued and two ordinary writes issued while the registered
  ready lags), and a stream of waited-for writes can keep passing an ordinary write. Not run.
- The inbound answer table of the interface specification has no row for a line whose outbound
  snoop has been handed to the snoop unit and has not yet had its handshake. The design waits for
  that snoop, as for an outstanding one.
- `top_drained_sticky` was not run on the RTL before the DRAINED hold, so it is not shown to fail
  there. The reference model checks each group of R beats of a WRAP line on its own, so a torn
  line is caught by `top_wrap_read_one_line`'s own comparison of the two groups, not by the model.
  The ordering unit tests build failures of a prefix of a burst's lines only, because a single
  failed line behind an owned older line of its burst is not passed at the head before the
  validation.
