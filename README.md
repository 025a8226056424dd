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
| write rate per port, four ports, strictly ordered 256-byte bursts | at least 0.76 lines per cycle | 0.740, 0.772, 0.779 and 0.756 (missed on ports 0 and 3) | `make test TESTS=top_perf_write_rate` |
| idle coherent read miss, AR to first R beat | at most 176 cycles | 175 | `make test TESTS=top_perf_read_latency` |
| inbound snoop answer under the write streams | at most 64 cycles | longest 61 of 2,937 | `make test TESTS=top_perf_write_rate` |
| slice line rate, four ports writing | one line per cycle | 1.00 | `make test TESTS=slice_rate` |
| setup slack at 575 MHz, slow corner, synthesis only, full size | no negative slack | port group +4.9 ps, bhm_xbar +806 ps, bhm_err +1,001 ps, bhm_csr +626 ps, bhm_own +1 ps, bhm_snp +116 ps and bhm_mem +1,013 ps (the last three on their previous RTL), bhm_trk -104.9 ps at 784 endpoints (missed); the full slice and the whole block have no figure | `make synth-<block>` (see `syn/results.rst`) |

The figures of the protocol models (state counts and run times) are in `doc/protocol_models.rst`.

## Known issues

- `top_perf_write_rate`: ports 1 and 2 sustain 0.772 and 0.779 lines per cycle, but ports 0 and 3
  reach only 0.740 and 0.756 against 0.76. The write trackers of a slice are held close to their
  budget of 84 cycles, and about 20 of those cycles are the wait for commit, which grows with
  releases of owned lines to the agents' loads and with the backlog behind each such stall, drained
  at one commit per cycle.
- `top_random_strict`: stops at the request watchdog at cycle 2,816 (bound 2,512), for the reason
  given for `top_p2_cam_back_to_back`. It passed before only under a request watchdog raised to
  20,000 cycles, which the test plan no longer allows.
- `top_random_ro`: stops the same way at cycle 2,816. In a run of the write path changes (memory AW
  ahead of W, write completions queued per slice and port, ordering events registered at the
  input) on the design before the same-line and read return changes, with the watchdog raised, it
  failed with the model error "device write lands on line 0x400025 while agent 5 holds a shared
  copy" at the refresh write of a read answered MODIFIED. Whether that is a fault of the design or
  of the model's matching of memory writes has not been found, and the test now stops before that
  point. It is a possible data corruption and is open.
- `top_random_ro_ido`: stops the same way at cycle 2,816.
- bhm_dat compares the ordering point of an IDO read line that has not passed with its class head
  again every four cycles. When a class has no pending write, its head is the ordering unit's tail,
  which can move by up to 64 lines a cycle, so in a full window the compare could wrap and hold the
  read until its timeout. This was found by reading the RTL, and no test reproduces it.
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
- `top_uc4_strict`: the use case 4 acceptance test stops at the request watchdog at cycle 5,120
  (bound 2,512, timeout 512 plus 2,000), before its record matching, data checks and fault counts
  are reached, for the reason given for `top_p2_cam_back_to_back`. `top_uc4_fatal` passes on its
  seed, with 15 port and fabric faults and 9 memory errors in 2,000 requests.
- `top_uc4_ro`: stops the same way at cycle 3,840.
- `top_uc4_ro_ido`: stops the same way at cycle 3,072 (bound 2,256 at a timeout of 256).
- Coverage and formal proofs are not built yet.
- The message model's longer runs take 82 to 125 seconds, and up to 240 seconds under a heavier load,
  so they stay close to the five-minute limit. The read-behind-write run (`bhm_msg_v1`) did not finish within it after reads began to
  leave their line at MISS or CLEAN, so its agents request only its shared line.
- The pipeline model counts an elected tracker that has not issued its snoop as a snoop outstanding;
  the design answers an inbound snoop MISS in that state, as the interface specification states, and
  makes sure the MISS reaches the fabric ahead of the snoop. The models do not cover that choice.
