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
| `make model` | the Murphi models under rumur (not in CI) |
| `make synth`, `make synth-<block>` | synthesis and setup timing on ASAP7 (not in CI) |
| `make pnr`, `make gls` | layout of the reduced slice and of one port group, and the gate-level reset check (not in CI) |

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | 0.49 to 0.50 (missed) | `make test TESTS=top_perf_write_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 184 (missed) | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 62 of 2,983 | `make test TESTS=top_perf_write_rate` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only | no negative slack | slice (16/8 trackers) -442 ps, bhm_own -343 ps, bhm_xbar +746 ps, bhm_err +1,001 ps, bhm_csr +626 ps | `make synth-<block>` (see `syn/results.rst`) |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- `top_perf_write_rate`: each port sustains 0.71 to 0.74 lines per cycle against 0.76. The write
  trackers are held 83.5 cycles on average against a budget of 84, so the slices limit the rate.
  About 20 of those cycles are the wait for commit, caused by releases of owned lines to the
  agents' loads (93 to 196 per port in the window) and by the backlog behind each such stall,
  which drains at one commit per cycle.
- `top_random_ro`: fails at cycle 17,864 with the model error "device write lands on line 0x400025
  while agent 5 holds a shared copy", raised at the refresh write of a read whose SR was answered
  MODIFIED, which the model matches to a pending device write of that line. It fails since the
  memory AW runs ahead of W, the write completions have a queue per slice and port and the
  ordering unit registers its events; whether the fault lies in one of these changes or is only
  uncovered by their timing has not been found.
- `top_p2_cam_back_to_back`: four ports meeting on one line return correct data, but a request waits
  longer than the completion bound of the snoop timeout plus 2,000 cycles (3,124 cycles with the
  bound lifted). A read now keeps its line about 56 cycles, from activation to its snoop answer, but
  an owned write keeps its line until its port's order lets it commit and its write-back has passed
  (up to 1,630 cycles here), and strict ordering chains these waits across the lines of the test.
- `top_random_calm`: the completion bound is exceeded for the same reason (6,619 cycles with the
  bound lifted). With the bound lifted, 2 of 2,609 inbound snoops are answered after more than 64
  cycles (longest 66).
- `top_inbound_release`: the completion bound is exceeded for the same reason while eight agents
  contend for 16 lines (5,266 cycles with the bound lifted). With the bound lifted, 7 of 1,326
  inbound snoops are answered after more than 64 cycles (longest 66).
- `top_memory_errors`: the completion bound is exceeded for the same reason (6,689 cycles with the
  bound lifted). With the bound lifted, 2 of 1,725 inbound snoops are answered after more than 64
  cycles (longest 65).
- The random tests with pressure pass only under their raised request limit of 20,000 cycles. Their
  longest requests take 8,711 (strict), 7,750 (RO) and 6,914 (RO and IDO) cycles against 2,512,
  for the same reason as above.
- `M06`: the mutant that never sets the quarantine-done flag of a write tracker survives
  slice_random_1. Its second test slice_fail_free ended with "requests did not complete" when the
  fault was switched into a copy of the split tracker design. The row has not been run again with
  `make mutants`.
- `M07`: the mutant that keeps a write's release request pending survives slice_races. Its second
  test slice_release_count failed with "release request for a write not owned" on a copy of the split
  tracker design with the fault switched in. The row has not been run again with `make mutants`.
- `M08`: the mutant that inverts the failed-state test of the write tracker free survives
  slice_random_3. Its second test slice_fail_free ended with "requests did not complete" on a copy
  of the split tracker design with the fault switched in. The row has not been run again with
  `make mutants`.
- `M12`: the mutant that inverts the wait-state test of a tracker handover survives slice_same_line.
  Its second test slice_stale_own failed with "ready report for a read not in flight" on a copy of the
  split tracker design with the fault switched in. The row has not been run again with
  `make mutants`.
- `M13`: the mutant that drops the mark of fetched reads when a write takes their line survives
  slice_random_1. The mutated line acts only for a write that is owned without a snoop, so the first
  two cases of slice_stale_own did not catch it. Its third case, a write that skips its snoop on a
  coherent line, passes without the fault and has not been run with it.
- `M30`: the mutant that clears the one-hot select of the inbound search's second stage survives
  slice_insnp. Before the tracker split it changed the winner of the election after a release in
  slice_random_bp, and
  slice_elect_age, written for that case, passes without the fault and has not been run with it.
- slice_fail_free, slice_release_count, slice_stale_own and slice_elect_age passed on the design as
  it stood when they were committed, and have not been run against the later merges.
- The elaboration check runs at the reduced tracker counts (16 read, 8 write); at full size Yosys did
  not finish within 15 minutes. The full-size design is read by `make lint` and by the first step
  of `make synth`, which reads and elaborates the whole block at full size in 25 minutes.
- The full block did not finish synthesis (killed after 33 minutes in coarse optimization at 7.5
  GB), and the full slice with its tracker (`make synth-slice_full`) was stopped after 40 minutes
  before technology mapping, so block timing stands unit by unit and the tracker and port group
  units have no figure on the current RTL (`syn/results.rst`).
- With the clock insertion delay in the minimum input delay, inputs meet hold at the fast corner
  after clock tree synthesis of bhm_err, but 988 inputs miss hold at the slow corner by up to 55 ps,
  because one minimum input delay cannot follow the insertion delay from corner to corner.
- The crossbar (290,334 cells) and the port group (329,126) are still above the flow's 40,000-cell
  size for layout. Most crossbar cells hold the 16 write queues' lines, and most port group cells are
  the indexed reads, range masks and compares of the 256-entry tables of bhm_ord and bhm_dat.
- Layout (`make pnr`) and the gate-level check (`make gls`) have not been run to completion.
- Not yet covered by a top-level test: read starvation behind continuous writes (design review row
  R2-6).
- `top_fabric_random_faults`: random traffic with about one fabric fault per 100 snoops exceeds the
  completion bound (5,204 cycles with the bound lifted), and the same traffic without faults exceeds
  it too (2,652 cycles at the watchdog), for the reason given for `top_random_calm`. With the bound
  lifted every response, value and record matched the model.
- The fabric model puts a fault that fails a request (CLEAN on SRI or SI, a missing, late or
  data-less answer) only on a snoop whose line has a single outstanding request of that snoop's
  kind in the model, so random runs never fail a request on a contended line.
- The fabric model sends no answer between T and T + 256 cycles after a snoop, where the slice may
  take it or treat it as late, and the model does not predict the RPOISON record of poisoned snoop
  data returned to a read.
- The agent write-back test (`top_r2_writeback_cancel`) runs write-backs on both sides of the
  bridge's snoop, but its fabric keeps fabric rule 1, so the failing case of design review row R2-3 (a write-back accepted
  after its MODIFIED answer) is never produced.
- `top_uc4_strict`: the use case 4 acceptance test stops at the request watchdog. At cycle 2,816
  reads and writes accepted near cycle 300 are still unanswered against the bound of 2,512 cycles
  (timeout 512 plus 2,000), with 1,029 bursts accepted. The record matching, data checks and fault
  counts are therefore not reached. Whether these requests are slow or stuck has not been found.
- `top_uc4_ro`: stops the same way at cycle 3,072.
- `top_uc4_ro_ido`: stops the same way at cycle 2,816 (bound 2,256 at a timeout of 256).
- `top_uc4_fatal`: stops the same way at cycle 2,816.
- `top_drain_traffic`: every port streams ordered writes and reads to lines of its own, with no
  agents and no faults, and writes accepted near cycle 220 have no B at cycle 2,816, on all four
  ports alike, so the drain handshake is never reached. B responses keep arriving (94 bursts by
  cycle 2,792), so the block is slow under this load rather than stuck. Whether the drain request,
  made about 300 cycles after the traffic starts, adds to the wait has not been found.
- Coverage and formal proofs are not built yet.
- `top_read_fetched_then_written`: a read whose ordering point has passed still holds its line
  until its memory data returns, so another port's write to the line waits for the read instead of
  completing during its 600-cycle memory fetch. The tracker does not yet release the line at MISS
  or CLEAN as Line transactions, Reads, step 3 of the interface specification requires.
- The message model's longer runs take 82 to 125 seconds, and up to 240 seconds under a heavier load,
  so they stay close to the five-minute limit. The read-behind-write run (`bhm_msg_v1`) did not finish within it after reads began to
  leave their line at MISS or CLEAN, so its agents request only its shared line.
- The tests `top_p1_refusal_after_free`, `top_p3_cam_holder_leaves`, `top_p4_inbound_behind_alloc`,
  `top_p5_refetch_rejoins_idle_line` and `top_r2_read_election_starvation` pass on a tracker that
  still holds a read's line until its memory data returns. They have not yet been run against the
  rule changes of Line transactions, Reads.
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
