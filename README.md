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
  entries outside the request entries.
- Home tracker with 64 entries, a line CAM, per-line chains, and an eviction
  buffer that back-invalidates or recalls export-directory victims.
- Two 16-way directories on single-port RAM banks with whole-row
  read-modify-write, SECDED per way, a clearing sweep after reset and error
  injection through a register. Export entries are at most 60 bits with
  four 5-bit pointers that overflow to a 16-bit pair vector.
- Incoming snoop engine for forwards and invalidations with three-hop data
  straight to the requester.
- Fabric packet layer: routing table with a hashed choice between ports,
  three virtual networks with cumulative credits, CRC-32C per flit, sequence
  numbers, cumulative acks, nak, replay timer and replay limit.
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
| `make test-long` | Top-level tests on the 32-node and default builds, which take tens of minutes to build (not in CI) |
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
| Unit and top-level tests | all pass | 57 pass, 19 fail, each failure listed in `dv/known_fail.txt` | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_rld` and `bnc_exd` at 512 sets; missed by `bnc_ht` (-1624.8 ps) and `bnc_exd` at 8192 sets (-179.6 ps); see "Results" | `make synth TOP=<unit>` |
| Request path, unloaded | <= 12 cycles | 9 cycles | `make test-top_latency` |
| Home path, unloaded | <= 16 cycles | 15 cycles | `make test-top_latency` |
| Throughput per node | >= 0.45 reads/cycle | not measured (written, never run to a result) | `make test-long` |
| Mutants killed | 30 of 30 | 21 of 30, survivors listed in `dv/known_survivors.txt` | `make mutants` |
| CI time of lint, test and elab, 8 cores | about 10 minutes | lint 124 s (135 s CPU); the four-node build 1972 s, of which 1253 s compiling two joined C++ files, since split; both at a load average of about 28 | `.ci/run` |

## Known issues

- The uncached and message path (`bnc_ucm`) is not built. Every UcRd, UcWr and IntMsg from the socket is refused as a decode error.
- The home tracker serves a socket snoop beside an entry that waits for its own socket read, and hands a waiting snoop the data of a socket write it has not sent. `ht_directed` and `ht_random_snoop_1` to `_3` cover it, but the four-node race tests (`top_race_gone_read`, `top_home_wb_cross_snoop`) have not been run on it, and the four-node test of a local upgrade against a remote RdOwn is not written.
- A socket snoop that meets a home writeback already sent is answered after the writeback's completion, without data (see "Protocol state tables"). Rule 4 of the link is kept from the moment the snoop reaches the home tracker, so a write issued while the snoop is still in the link agent's input queue is sent after the snoop arrived at the controller.
- A socket snoop waiting behind a request entry that a directory victim then relinks behind its eviction entry stays behind the request, so the eviction entry's recall can write the socket while that snoop waits. This was found by reasoning and no test reaches it.
- The protocol model's findings on writebacks that cross a snoop (the receiver applies a writeback while it still records the sender as owner, and a crossing WbMtoI keeps its data) are in the specification; the home tracker does not follow them yet.
- The seven directed tests that the model's counterexamples call for (`top_cex_*` in the verification plan) are not written.
- `bnc_ht` misses 1667 ps by about 1.6 ns (`make synth TOP=bnc_ht`). A first attempt that registered every pick reached -394.6 ps but added three cycles to the home path, so it was not taken; a second attempt should allocate the pool buffer while the directory answer is on its way to win the cycles back.
- `bnc_exd` at 8192 sets and four banks misses by 179.6 ps on unbuffered macro chip enables (`make synth TOP=bnc_exd PARAMS="EXD_SETS=8192 DIR_BANKS=4"`), to be checked after layout; `bnc_rrt` and `bnc_ise` have not been synthesized alone, and `make pnr` has not been run.
- An early RLD lookup whose request then merges into, or waits behind, another entry of its line is dropped, and a way it installed stays in the directory with no permission until it is chosen as a victim. The recall of such a way finds the socket without the line, so the cost is capacity only.
- Changing a FRESH or GONE line costs the home tracker three directory operations on its one port, which limits home throughput below the 0.45 reads per cycle target on such lines.
- The throughput target (0.45 line reads per cycle per node) has not been measured.
- A fabric port offers REQ and RSP credit only against the pool buffers it holds, so each of the two networks has at most 2 open credits per port at 64 buffers and 14 at 256. On a link with a long round trip this bounds the data a port can receive; its effect on the throughput target is not measured, and the rule has not been through the independent design review.
- A snoop answer cannot carry an error flag, so a snoop that meets an uncorrectable directory set is answered RspI without one.
- The reference model's uncached-order and poison checks are not written.
- `bnc_ht.sv` is over the 600-line guide.
- Most four-node directed and random tests fail (listed in `dv/known_fail.txt`). The main causes found so far: `top_writeback` and `top_request_behind_putm` check the fabric log too early or count a packet from before their hold (test faults), the snoop engine waits on the CompAck table for a deferred response that cannot be sent (`top_inv_before_deferred`), a line recalled while its WbMtoI arrives gets no PutM (`top_upgrade_recall`), and an error completion after an uncorrectable export-directory error carries no poisoned data. The home tracker's snoop answers used to reach the socket with address 0. They now carry the snooped line, but `top_inv_sharers`, `top_random_2` and `top_random_3` have not been rerun since.
- The 32-node and full-size four-node tests (`make test-long`), the fabric-side node model tests and the throughput test have been written but never run to a result.
- Mutants that survive their unit tests are listed in `dv/known_survivors.txt`.
- CI has not been timed whole on an idle machine. The CI figures above come from a clean clone on the 8-core development machine while seven other people were building (load average 25 to 45), where every step took several times its CPU time, and the four-node build ran before its C++ files were kept apart.
- Coverage and formal runs are not set up yet.
