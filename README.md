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
| `make coverage` | every test with Verilator line and user coverage in `$(BUILD)/cov`, merged into the RTL line figure and the testbench's cover points (not in CI) |
| `make regress` | the random top-level tests at ten times their length over 20 seeds (`SEEDS=<n>`), each run with its seed and command (not in CI) |
| `make model` | the Murphi models under rumur (not in CI) |
| `make synth`, `make synth-<block>` | synthesis and setup timing on ASAP7 (not in CI) |
| `make pnr`, `make gls` | layout of the reduced slice and of one port group, and the gate-level reset check (not in CI) |

## Measured results

| figure | requirement | measured | target that measured it |
|---|---|---|---|
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | 0.745, 0.763, 0.768 and 0.761 (missed on port 0) | `make test TESTS=top_perf_write_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 175 | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 58 of 2,989 | `make test TESTS=top_perf_write_rate` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only, full size | no negative slack | port group +76.0 ps, bhm_xbar +806 ps, bhm_err +1,001 ps, bhm_csr +626 ps, bhm_own +83.2 ps, bhm_snp +67.7 ps, bhm_mem +912.6 ps. Missed: bhm_trk -87.4 ps at 226 endpoints and the full slice -112.5 ps at 191 endpoints, both mapped hierarchically. The whole block has no figure | `make synth-<block>` (see `syn/results.rst`) |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- `top_perf_write_rate`: ports 0 to 3 sustain 0.745, 0.763, 0.768 and 0.761 lines per cycle against
  0.76, so port 0 misses by 0.015. The shorter snoop result path and commit path cut the snoop step
  by about 2 cycles and the commit to W handshake step by about 0.5 cycles in the mean, but the
  write trackers are still held about 80 cycles against their budget of 84, because the wait for
  commit grew (22.4 cycles in slice 0, 28.9 on port 0 with 175 releases granted). That wait grows
  with releases of owned lines to the agents' loads and with the backlog behind each such stall,
  drained at one commit per cycle. The figures come from a testbench build compiled with -O0 to
  save compile time; the cycle counts do not depend on the C++ optimization.
- `top_p2_cam_back_to_back`: four ports meeting on one line return correct data, but a request
  exceeds the completion bound of the snoop timeout plus 2,000 cycles (3,546 cycles with the bound
  lifted). Every write of a line issues its own SRI or SI after the previous write's write-back, so
  each write holds the line about 72 cycles (47 of them the snoop), and strict ordering chains the
  12 writes per line across the test's lines. Handing ownership from a committed write to the next
  write of the line without a new snoop would remove most of it and has not been built.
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
  slow outbound answer delays the answer. The figures given above for answers after more than 64
  cycles were taken with the bound lifted and have not been measured again against the allowance.
  Up to their stop at the request watchdog, answers exceed their allowance in `top_random_strict`
  (one, 69 cycles against 68), `top_random_ro` (three, up to 86 against 82) and
  `top_fabric_poison_forward` (one, 66 against 65), none in a quarantine. Their cause has not been
  examined. The tests that pass with the check on show longest answers of 1,005 cycles against
  1,079 (`top_inbound_quarantine_answer`), 306 against 363 (`top_dr3_refresh_window`) and 71 to 79
  against 84 to 90 (the `top_uc4` tests).
- `top_handover_same_port`: two writes of one port to one line take two outbound snoops instead of
  one (2 on every one of the 8 lines), because the handover of ownership from write to write has
  not been built.
- `top_handover_two_ports`: two writes of two ports to one line take two outbound snoops instead of
  one (2 on every one of the 8 lines), for the same reason.
- `top_c3_reads_against_owned_stream`: stops at the request watchdog at cycle 2,816 (longest
  request 2,607 cycles, bound 2,512). Port 0's owned writes yield at once to the passed reads of
  ports 1 to 3 and acquire their lines again one by one at the commit head (design review row
  C-3). The wait of a read for the yield limit and the early reacquire are not built yet.
- The random fabric fault tests check that every enabled fault kind was applied, and at one fault
  per 1,000 snoops whether a kind is drawn at all depends on the seed. The occupancy test
  `top_occ_no_leak_after_random` queues one directed fault of every kind ahead of its random phase
  for this reason. The other random fabric tests do not yet.
- Design review rows C-3 and C-4: a yield to a passed read makes every owned write that is not its
  port's commit head acquire its line again at the head, one snoop round trip per line, and a yield
  lets a read's snoop timeout and quarantine delay a write of another port. Either can exceed the
  completion bound. `top_c3_reads_against_owned_stream` builds C-3 and fails (listed above).
  `top_c4_yield_quarantine_chain` builds C-4 for the yield limit and passes on the current design
  (longest request 1,957 of 2,064 cycles), where a write yields at once, so it has not yet shown the
  case under the specified limit. Row C-5: an owned commit head whose burst is not validated yet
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
  (`make synth-trk SYNTH_HIERARCHICAL=1`), it misses by 87.4 ps at 226 endpoints, against 104.9 ps
  at 784 endpoints for the first attempt mapped flat, and inside the hierarchical full slice by 25.6
  ps at 180 endpoints. The flat `make synth-trk` run of the reworked RTL ended without a result
  after at least 36 minutes in ABC. The remaining paths run from the allocation through the yield
  check's done bits, from the read return's pull wait into the wake request register (a new register
  loaded from the table's next state), and through the 192-wide round-robin mask of the snoop issue
  arbiter. Proposed next steps, not built: clear the allocated tracker's seen bit after the
  per-entry loop instead of before it, compute the wake request one cycle late with the taken entry
  masked, and a two-level pick in `bhm_rr_arb`.
- The full slice does not finish flat on this machine (`make synth-slice_full`, stopped after about
  42 minutes in ABC, the third time). Hierarchical (`make synth-slice_full SYNTH_HIERARCHICAL=1`) it
  finishes, without optimization across unit boundaries, and misses setup. With the reworked tracker
  it maps to 568,910 cells and misses by 112.5 ps at 191 endpoints: 180 in the tracker (up to 25.6
  ps) and 11 from the commit input through the own unit into its inbound snoop answer register
  (112.5 ps), a path that meets setup by 83.2 ps when the own unit is mapped flat. The own unit
  now registers its commit input, which cuts that path at the unit boundary, and the write path
  changes to the own, snoop and memory units have not been synthesized yet.
- The whole block (`make synth`) does not finish on this machine. It read and elaborated in 17
  minutes at 3.2 GB, passed the coarse optimization and was stopped after 1 hour 31 minutes of
  synthesis in fine optimization at 8.6 GB, ahead of technology mapping. Block timing stands on the
  units of `syn/results.rst` and their boundary constraints.
- With the clock insertion delay in the minimum input delay, inputs meet hold at the fast corner
  after clock tree synthesis of bhm_err, but 988 inputs miss hold at the slow corner by up to 55 ps,
  because one minimum input delay cannot follow the insertion delay from corner to corner. The
  insertion delay is taken from the error unit's clock tree, not from a tree of the whole block.
- The crossbar (299,400 cells) and the port group (321,464) are still above the flow's 40,000-cell
  size for layout. Most crossbar cells hold the 16 write queues' lines. Register files for the
  queued lines cut the crossbar to 163,430 cells (one per port) or 177,819 (two per port), but each
  lowered the write rate of at least one port, so neither was kept. A head and a next register per
  queue with the rest in register files has not been built.
- The port group change that merged the first-set searches was checked for equivalence only in
  part: `bhm_ord_pick` is equivalent (123 of 123 partitions), `bhm_ord` before the class-search
  change proved 91 of 102 partitions (the 11 open ones are the repacked tables and their readers),
  and neither the read return unit nor the class-search change was checked formally. They rest on
  the unit and top-level tests. The ordering unit's generated simulation model grew from 3.2 to 5.4
  MB with the per-group mask decodes.
- Layout (`make pnr`) has not been run on the current RTL. The gate-level reset check passes for the
  reduced slice on the RTL before the tracker rework and for the port group on the current RTL.
- Coverage and formal proofs are not built yet.
- The message and pipeline model runs took 62 to 148 seconds under a load average near 19, close to
  the five-minute limit, so each pipeline program runs on its own. The read-behind-write run
  (`bhm_msg_v1`) did not finish within the limit after reads began to leave their line at MISS or
  CLEAN, so its agents request only its shared line.
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
