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

- `top_perf_read_latency`: an idle coherent miss returns its first R beat 184 cycles after AR,
  against 176. The memory AR leaves 11 cycles after the device AR (budget 8), because the
  speculative read waits for the snoop handshake, and the device R follows the memory R by 13 cycles
  (budget 8). The bypass of the read buffer needs a pull that can wait in the slice before the data
  arrives, which is not built.
- `top_perf_write_rate`: each port sustains 0.49 to 0.50 lines per cycle against 0.76. The test's
  hold times show write trackers held 124 cycles against a budget of 84 (64 trackers at 0.76 lines
  per cycle). bhm_mem loads AW and W of a write together, and a home node that raises WREADY only
  for an address it already holds (the testbench memory) then takes one write every second cycle.
  Letting AW run ahead of W, and giving write completions a queue per slice and port (one queue
  per slice serves about two thirds of a full stream), raised the rate to 0.71 to 0.74 with the
  trackers then held 83.5 cycles, but `top_random_ro` then failed with a model error, so both
  changes are not in the design.
- `top_p2_cam_back_to_back`: four ports meeting on one line return correct data, but a request waits
  longer than the completion bound of the snoop timeout plus 2,000 cycles (5,198 cycles with the
  bound lifted). A read stays its line's active tracker through its 160-cycle memory fetch, a read
  fetched before a write takes the line is fetched again, and strict ordering chains these waits
  across the lines of the test.
- `top_random_calm`: the completion bound is exceeded for the same reason (11,772 cycles with the
  bound lifted); every value returned is correct.
- `top_inbound_release`: the completion bound is exceeded for the same reason while eight agents
  contend for 16 lines.
- `top_memory_errors`: the completion bound is exceeded for the same reason.
- `M18`: the mutant of the dispatch response select in bhm_dat survives every dat test. It appears
  equivalent on reachable states (a line is pulled only after an OKAY ready report), which eqy cannot
  show, and both waivers are already used.
- `M06`: the mutant that never sets the quarantine-done flag of a write tracker survives
  slice_random_1, which times out no write snoop. A test that times out a write's snoop and checks
  that its tracker is freed after the quarantine is still to be written.
- `M07`: the mutant that keeps a write's release request pending survives slice_races. A test that
  checks the number of release requests per inbound snoop is still to be written.
- `M08`: the mutant that inverts the failed-state test of the write tracker free survives
  slice_random_3, which fails no write. A test with failed writes (CLEAN on SRI or SI, timeouts)
  that checks every tracker is freed is still to be written.
- `M12`: the mutant that inverts the wait-state test of a tracker handover survives slice_same_line.
  A same-line test that checks which tracker holds the line after each handover is still to be
  written.
- `M13`: the mutant that drops the mark of fetched reads when a write takes their line survives
  slice_random_1, whose reads are not checked against their ordering point. A slice test of a read
  fetched before a same-port write takes the line is still to be written.
- `M20`: the mutant that narrows the cast of the completion queue's one-bit pop increment survives
  slice_basic. By reading it is equivalent (the increment keeps its value at either width); an eqy
  proof has not been run.
- `M30`: the mutant that clears the one-hot select of the inbound search's second stage survives
  slice_insnp; no slice test yet shows its effect.
- The elaboration check runs at the reduced tracker counts (16 read, 8 write); at full size Yosys did
  not finish within 15 minutes. The full-size design is read by `make lint`.
- The full block did not finish synthesis (stopped after 30 minutes in coarse optimization), so
  block timing stands unit by unit. bhm_own fails setup on the write-back pick into the read buffer
  address and bhm_snp on the snoop data tag to the tracker entry (`syn/results.rst`).
- Layout (`make pnr`) and the gate-level check (`make gls`) have not been run to completion.
- `rtl/bhm_trk.sv` holds about 1,550 lines and is due to be split.
- Not yet covered by a top-level test: design-review rows DR-6, DR-7, DR-8 and DR-10 (snoop response
  faults and a stalled port), the yield of a non-head owner to another port's commit head, the
  fatal poison policy, traffic during a drain, agent write-backs racing a snoop, and read starvation
  behind continuous writes (design review row R2-6).
- Coverage and formal proofs are not built yet.
- The message model's second program takes about 190 seconds, close to the five-minute limit.
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
