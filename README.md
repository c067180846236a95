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
  An Inv turns queued shared grants of its line into use-once grants, and
  Defers and error completions never wait for data credit.
- Address map of 32 ranges with power-of-two interleave over up to eight
  nodes, uncached flag and partition firewall, two pipelined lookup ports.
- Remote request tracker (16 to 128 entries) with a line CAM, merged reads,
  the parked-forward slot, use-once grants after an Inv, writeback and recall
  entries outside the request entries. A read leaves only once its
  remote-line directory way is secured, and a directory victim is recalled
  from the socket into a recall entry with its own pool buffer.
- Home tracker with 64 entries, a line CAM, per-line chains, and an eviction
  buffer that back-invalidates or recalls export-directory victims. A socket
  snoop is served beside an entry that waits for its own socket read, and a
  waiting snoop takes the data of a socket write that the entry has not yet
  sent (the local-versus-remote race). A socket write is held while a socket
  snoop of its line is in the link agent's input stage or waits behind an
  eviction entry. The tracker is split into intake, work and entry-table
  modules.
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
| Home pipeline model (planned one-pass sequencing, cut down) | no error | no error, 273,891 states, 121,102 states in the snoop run and 36,797 states in the liveness run | `make model` |
| Unit and top-level tests | all pass | 107 pass, 13 fail, each failure listed in `dv/known_fail.txt` | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_ise`, and `bnc_rld` and `bnc_exd` at 512 and 8192 sets; missed by `bnc_ht` (-1661.3 ps) and `bnc_rrt` (-883.7 ps); `bnc_top` not finished; see "Results" | `make synth TOP=<unit>` |
| Request path, unloaded | <= 12 cycles | 12 cycles | `make test-top_latency` |
| Home path, unloaded | <= 16 cycles | 14 cycles (worst node) | `make test-top_latency` |
| Remote reads per cycle, one controller at the default parameters | >= 0.45 | 0.148 (test fails) | `make test-top_one_req_throughput` |
| Throughput per node, four nodes | >= 0.45 reads/cycle | not measured | `make test-long` (`top_throughput`) |
| Home requests per cycle, one controller | >= 0.45 | 0.446 sustained of 0.450 offered, backlog within its allowance (test passes) | `make test-top_one_home_throughput` |
| Mutants killed | 30 of 30 | 29 of 30 killed, 1 surviving and listed in `dv/known_survivors.txt`, 0 waived | `make mutants` |
| CI time, 8 cores | lint, test and elab about 10 minutes, mutants at most 20 | 2,472 s in all: lint 49 s, test 1,886 s, elab 213 s, mutants 324 s (13,658 s of processor time in test), measured on 8 cores in a clean clone with an empty HOME | `.ci/run` |

## Known issues

- The uncached and message path (`bnc_ucm`) is not built. Every UcRd, UcWr and IntMsg from the socket is refused as a decode error. A snoop answer cannot carry an error flag, so a snoop that meets an uncorrectable directory set is answered RspI without one. The reference model's uncached-order checks are not written.
- The random tests at the four-node top ran only their final read sweep until the socket model's drain was fixed. They now run their traffic with one REQ and two SNP and RSP socket credits. `top_random_1`, `top_random_7` and `top_reset_mid_traffic` pass. `top_random_5` finds a socket snooped for a line before it has sent that line's CompAck, and `top_random_4` a CompAck later than 64 cycles, neither analysed. The other random tests check every load correct but fail their stimulus check, because a node is never out of SNP credit or never issues a WbMtoI in that seed (`dv/known_fail.txt` gives each). The first-response check skips an edge when either the RSP or the DAT credit is zero, which is looser than the specification.
- `top_cex_recall_wb` reads home memory before a recall's PutM has been written, so its second half fails on the testbench's timing. Whether that PutM carries the right data is not checked.
- After a reset of one controller alone, the switch accepts one flit from it (`top_one_reset_alone`, `top_one_reset_alone_stream`), where every such flit should be dropped. These tests passed on the packet layer's branch and fail on the merged tree. Not analysed.
- One controller sustains 0.148 of the 0.45 remote reads per cycle (`top_one_req_throughput`). Each read costs the RRT three operations on its RLD port (allocate, update and unmark), and the unmark stalls the port behind the update. On modified copies, removing the unmark gave 0.284, and the link agent's four-beat window and the RRT's release work, which runs only in idle resolve cycles, were the next limits. None of these is fixed.
- The home tracker sustains 0.446 of the 0.45 requests per cycle offered in `top_one_home_throughput`, which passes within its backlog allowance of 64 requests. The test measured 1.996 export directory operations per request, because every request, a read of a HOME line included, costs an allocating lookup and a final update or mark clear. The one-pass sequencing in the architecture's "Home directory sequencing" section is planned, and the nine cases of its review are resolved in the specification and the cut-down pipeline model, but it is not built, so the RTL tests of those cases are not written. The pipeline model follows the planned sequencing, so the built two-operation sequencing is no longer model-checked.
- A fabric read refused by the address check has already sent its allocating lookup, so in a full export directory set it takes a victim and another node loses its line (`top_one_refused_victim`, review case H4). The cancel that fixes it belongs to the planned sequencing and is not built.
- `bnc_ht` misses 1667 ps by 1661.3 ps (`make synth TOP=bnc_ht` after the split). The worst path runs from an invalidation mask bit through the forward pick and the read of the picked entry. An earlier attempt that registered every pick reached -394.6 ps but added three cycles to the home path, and the restructuring that moves the picks a cycle ahead was not started. The victim-relink and snoop-hold fixes since are not synthesized.
- `bnc_rrt` misses 1667 ps by 883.7 ps at the output port and by 409.3 ps register to register (the background-work pick over 144 terms broadcast into every entry). `bnc_top` has not been synthesized to a result: the run with its units kept apart passed its checks and the word-level optimization but had not finished mapping. `make pnr` has not been run.
- The request path is exactly at its 12-cycle limit. An early RLD lookup whose request merges into another entry leaves a way without permission until it is chosen as a victim, which costs capacity only.
- At 64 pool buffers the snoop engine's idle entries held the whole class minimum and shared part of their class. At most four idle entries now hold a reservation, and recall buffers come from the RRT class. A recall can still wait about 100 cycles for an RRT buffer while the set's WbMtoIs hold theirs.
- A fabric port offers REQ and RSP credit only against the pool buffers it holds. At 0.148 reads per cycle the switch never waited for RSP credit. By estimate from the counts the held buffers allow about one flit per cycle per port, but this is not measured at the target rate.
- The RRT's guard against a late recall victim after a writeback poll has a unit case that also passes on the unguarded RTL, so the race was never reproduced.
- A refused write's first response depends on the socket sending its data promptly, which the specification does not bound. A one-beat completion from the socket is not taken as a whole line.
- The four-node tests at the default parameters (`top_random_full`, `top_throughput`) are in `make test-long` and have never run to a result. The four-node copies of the wide cases are still in the four-node testbench, but no make target runs them.
- `bnc_sla_tx.sv` is 705 lines, over the 600-line guide. The snoop hold added to the flit packer compares the snoop's line with all 32 CompAck table entries and is not synthesized.
- `make model` runs the home pipeline model cut down (one exported value, at most one snoop entry and then only over two lines in a one-way set, liveness at two entries). `bnc_msg` exceeded its 300 s limit on a loaded machine.
- M003 survives its test and is listed in `dv/known_survivors.txt` as equivalent by reasoning, not proven with eqy.
- The test step uses about 13,700 s of processor time, because every test build compiles at `-O0`, so on two cores it would take well over the ten-minute aim.
- Coverage and formal runs are not set up yet.
