# Barrage-NC

Barrage-NC is a cache-coherent node controller. One controller sits beside
each single-socket server and joins up to 32 of them into one shared-memory
machine over two 256-bit fabric ports. Toward its socket it is the home of
every remote line and one more caching agent for the local lines that other
nodes hold. The design is SystemVerilog for one 600 MHz clock on ASAP7.

```
                 socket link (4 message slots + 1 data slot per flit)
                                   |
                               +---+----+
                               |  SLA   |  flit packing, credits, Defer,
                               +---+----+  CompAck table
              +--------------+-----+-------+-------------+
              |              |             |             |
          +---+---+      +---+---+     +---+---+     +---+---+
          | AMAP  |      |  RRT  |<--->|  ISE  |     |  HT   |<--> EXD
          +-------+      +---+---+     +---+---+     +---+---+   (export
          32 ranges          |  \       /  |             |        directory)
                             |   \     /   |             |
                             |    RLD      |             |
                             | (remote-line directory)   |
              +--------------+-------------+-------------+
              |        line buffer pool (LBP)            |
              +--------------+---------------------------+
                             |
                         +---+----+
                         |  FPL   |  routing, credits, CRC-32C,
                         +--+--+--+  sequence numbers, go-back-N replay
                            |  |
                   fabric port 0  fabric port 1
                                   CSR (APB, error logs, counters, irq)
```

## Features

- Socket link agent: four message slots and a data slot per flit, credits on
  four channels, Defer for every remote read, deferred responses, a CompAck
  table that keeps the snoop engine off a line until the socket's CompAck.
- Address map of 32 ranges with power-of-two interleave over up to eight
  nodes, uncached flag and partition firewall, two pipelined lookup ports.
- Remote request tracker (16 to 128 entries) with a line CAM, merged reads,
  the parked-forward slot, use-once grants after an Inv, writeback and recall
  entries outside the request entries. A read leaves only once its
  remote-line directory way is secured.
- Home tracker with 64 entries, a line CAM, per-line chains, and an eviction
  buffer that back-invalidates or recalls export-directory victims. A socket
  snoop is served beside an entry that waits for its own socket read, and a
  waiting snoop takes the data of a socket write that the entry has not yet
  sent (the local-versus-remote race).
- Two 16-way directories on single-port RAM banks with whole-row
  read-modify-write, SECDED per way, a clearing sweep after reset and error
  injection through a register. Export entries are at most 60 bits with
  four 5-bit pointers that overflow to a 16-bit pair vector.
- Incoming snoop engine for forwards and invalidations with three-hop data
  straight to the requester.
- Fabric packet layer: routing table with a hashed choice between ports,
  three virtual networks with cumulative credits, CRC-32C per flit, sequence
  numbers, cumulative acks, nak, replay timer and replay limit. REQ and RSP
  credit is offered only against pool buffers held at the port, so every
  credited data packet is sunk.
- One line buffer pool for all in-flight data, with per-class minimums and a
  shared remainder, and a poison bit per beat.
- APB registers: configuration, routing table, address map, per-class error
  logs with a first address and a count, event counters, error interrupt.
  The C header is `sw/bnc_regs.h`.

The uncached and message path (`bnc_ucm`) is not built. The controller
refuses uncached requests from its socket as decode errors.

## Using it

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test with assertions on; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the default, minimum and layout parameter sets |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | Runs the due rows of the mutant table `dv/mutants.tsv` |
| `make model` | Murphi protocol models (needs `apt-get install rumur`, not run in CI) |
| `make synth TOP=<unit> PARAMS="..."` | Synthesis to ASAP7 and setup timing at 600 MHz (not run in CI) |
| `make test-long` | Four-node tests at the default parameters (`top_random_full`, `top_throughput`), whose build takes tens of minutes (not in CI) |
| `make test-<name>` | One test, log in `build/tests/<name>.log` |

`.ci/run` runs lint, test, elab and mutants and prints the wall-clock and CPU
time of each step and of the whole run. `make test` ends with its ten slowest
tests. The documents are in `doc/`:
the interface specification, architecture, protocol state tables,
verification plan, design review and results.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Protocol model, messages, 3 nodes, 2 lines | no error | no error, 2,239,844 states | `make model` |
| Home pipeline model | no error | no error, 234,556 states | `make model` |
| Unit and top-level tests | all pass | 97 pass, 12 fail, each failure listed in `dv/known_fail.txt` | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_ise`, and `bnc_rld` and `bnc_exd` at 512 and 8192 sets; missed by `bnc_ht` (-1624.8 ps); `bnc_rrt` and `bnc_top` not finished; see "Results" | `make synth TOP=<unit>` |
| Request path, unloaded | <= 12 cycles | 12 cycles | `make test-top_latency` |
| Home path, unloaded | <= 16 cycles | 13 cycles | `make test-top_latency` |
| Throughput per node | >= 0.45 reads/cycle | not measured | `make test-long` (`top_throughput`) |
| Home requests per cycle, one controller | >= 0.45 | 0.304 (backlog grows, test fails) | `make test-top_one_home_throughput` |
| Mutants killed | 30 of 30 | 29 of 30 killed, 1 surviving and listed in `dv/known_survivors.txt`, 0 waived | `make mutants` |
| CI time, 8 cores | lint, test and elab about 10 minutes, mutants at most 20 | 2,070 s in all: lint 72 s, test 1,614 s, elab 125 s, mutants 259 s (11,181 s of processor time in test), measured on 8 cores | `.ci/run` |

## Known issues

- The uncached and message path (`bnc_ucm`) is not built. Every UcRd, UcWr and IntMsg from the socket is refused as a decode error.
- The remote-line directory never recalls a victim at the top level: once a set is full, later remote lines of that set are granted without a recall or never complete (`top_one_low_remote`, `top_cex_recall_wb`, `top_request_behind_putm`).
- An Inv that meets a deferred response queued in the link agent for a data credit waits on the CompAck table, and the socket returns that credit only after a write that needs the InvAck, so the machine deadlocks (`top_inv_before_deferred`). The fix planned in the link agent (turning a queued, unsent completion of the line into a use-once grant when such an Inv is taken) is not built.
- A WbMtoI that meets the snoop-pending mark gets no first response within 64 cycles (`top_cex_wb_before_snoop`). A line recalled while its WbMtoI arrives gets no PutM and the next read hangs (`top_upgrade_recall`). `top_cex_victim_update` ends in the watchdog, not analysed.
- The home tracker sends a socket writeback while a socket snoop of the line is unanswered in `ht_random_snoop_1`, and its entry outlives its bound in `top_cex_sharer_data`. `top_home_wb_cross_snoop` no longer reaches its crossing. None of these is analysed yet.
- The home tracker keeps the no-write rule for a socket snoop only from the moment the snoop reaches it, so a writeback issued while the snoop is still in the link agent's input queue is sent. A socket snoop waiting behind a request that a directory victim then relinks behind its eviction entry is not moved with it. Both were found by reasoning, and no test reaches them.
- The remote request tracker may lose a line's data if a recall victim reaches its CAM only after a writeback poll has ended that line's writeback without a PutM. This was found by reasoning and is not tested.
- `bnc_ht` misses 1667 ps by about 1.6 ns (`make synth TOP=bnc_ht`, worst path a pick over 96 entries, a read of the picked entry and the decision in one cycle). Two attempts were made: one registered every pick and reached -394.6 ps but added three cycles to the home path, and the restructuring that moves the picks a cycle ahead was not started. The socket snoop handling added since is not synthesized. `bnc_ht.sv` is over the 600-line guide.
- Changing a FRESH or GONE line costs the home tracker three directory operations on its one port. One controller sustains 0.304 home requests per cycle against 0.45 offered (`top_one_home_throughput`). The one-pass sequencing is not designed.
- The throughput target (0.45 line reads per cycle per node) has not been measured, and neither has the eviction-bound read rate.
- A fabric port offers REQ and RSP credit only against the pool buffers it holds, so each of the two networks has at most 2 open credits per port at 64 buffers and 14 at 256. Its effect on the throughput target is not measured, and the rule has not been through an independent design review.
- The request path is exactly at its 12-cycle limit, so any added stage or an RLD bank conflict on the early lookup would push it over. The early lookup starts when the request leaves the request queue, one cycle after decode. An early lookup whose request merges into another entry leaves a way without permission until it is chosen as a victim, which costs capacity only.
- A Defer queued behind an error completion waits for that line's data credit. A refused write's completion is outside the first-response argument. A one-beat completion from the socket is not taken as a whole line (the controller sends no UcRd to the socket today).
- After a lone controller reset the packet layer checker's `credit_not_overdrawn_a` fires because the switch keeps its credit count, as the specification says (`top_one_reset_alone`).
- A snoop answer cannot carry an error flag, so a snoop that meets an uncorrectable directory set is answered RspI without one. The reference model's uncached-order and poison checks are not written.
- `bnc_top` has not been synthesized to a result, the rows for `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl` and `bnc_sla` in "Results" name no commit, and `make pnr` has not been run.
- The four-node tests at the default parameters (`top_random_full`, `top_throughput`) are in `make test-long` and have never run to a result. The four-node copies of the wide cases are still in the four-node testbench, but no make target runs them since the one-controller harness took them over.
- M003 survives its test and is listed in `dv/known_survivors.txt` as equivalent by reasoning, not proven with eqy.
- The CI figure comes from one run of `.ci/run` in a clean clone with an empty HOME while other synthesis jobs still ran on the machine. The test step alone uses about 11,000 s of processor time, because every test build compiles at `-O0`, so on two cores it would take well over the ten-minute aim.
- Coverage and formal runs are not set up yet.
